# ----------------------------------------------------------------------------
# syn.mk
# Synthesis, timing and layout with OpenROAD-flow-scripts
# ----------------------------------------------------------------------------

DESIGN       ?= lgh_lsu
SYN_BUILD    := $(abspath $(or $(BUILD),build)/syn)
SYN_CONFIG   := $(abspath syn/config.mk)
SYN_RESULTS  := $(SYN_BUILD)/results/asap7/$(DESIGN)/base
SYN_REPORTS  := $(SYN_BUILD)/reports/asap7/$(DESIGN)/base
SYN_CORES    ?= 2
SYN_FLOW     := $(MAKE) -C $(FLOW_HOME) --no-print-directory \
                DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD) \
                DESIGN=$(DESIGN) NUM_CORES=$(SYN_CORES)

# The unplaced netlist lacks the wire load that placement adds, so nets of more
# than 16 loads are split before timing.
SYN_MAX_FANOUT := 16

syn_flow_var  = $$($(SYN_FLOW) -s print-$(1) | sed -n 's/^$(1): //p')

# The platform bars every cell below x1 drive to ease routing, and the hold
# buffers HB1xp67 to HB4xp67 with them. Layout lifts the bar for those four
# alone. A flop fed from an input port with little logic needs more hold delay
# behind the clock tree than BUFx2 cells give within the repair budget.
SYN_LAYOUT_DONT_USE := *x1p*_ASAP7* A*xp*_ASAP7* F*xp*_ASAP7* HA*xp*_ASAP7* \
                       I*xp*_ASAP7* M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* \
                       X*xp*_ASAP7* SDF* ICG*

.PHONY: synth pnr syn-setup

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------

syn-setup:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts"; exit 1; }
	@if [ "$(DESIGN)" = lgh_lsu ]; then \
	  missing=0; \
	  for file in $$(sed -e 's://.*::' -e '/^[[:space:]]*$$/d' rtl/lgh_lsu.f); do \
	    [ -f "$$file" ] || { echo "missing source $$file"; missing=1; }; \
	  done; \
	  exit $$missing; \
	fi
	@mkdir -p $(SYN_BUILD)

# ----------------------------------------------------------------------------
# Synthesis and timing
# ----------------------------------------------------------------------------

synth: syn-setup
	$(SYN_FLOW) synth
	SYN_DESIGN=$(DESIGN) \
	SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
	SYN_SDC=$(abspath syn/constraints.sdc) \
	SYN_REPORT=$(SYN_BUILD)/$(DESIGN)_synth.rpt \
	SYN_DETAIL=$(SYN_BUILD)/$(DESIGN)_synth_paths.rpt \
	SYN_MAX_FANOUT=$(SYN_MAX_FANOUT) \
	SYN_LEFS="$(call syn_flow_var,TECH_LEF) $(call syn_flow_var,SC_LEF) $(call syn_flow_var,ADDITIONAL_LEFS)" \
	DONT_USE_CELLS="$(call syn_flow_var,DONT_USE_CELLS)" \
	WC_LIB_FILES="$(call syn_flow_var,WC_LIB_FILES)" \
	BC_LIB_FILES="$(call syn_flow_var,BC_LIB_FILES)" \
	  openroad -no_init -no_splash -threads $(SYN_CORES) -exit syn/sta.tcl \
	  > $(SYN_BUILD)/$(DESIGN)_sta.log 2>&1 || \
	  { tail -n 20 $(SYN_BUILD)/$(DESIGN)_sta.log; exit 1; }
	@cat $(SYN_BUILD)/$(DESIGN)_synth.rpt

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

pnr: syn-setup
	$(SYN_FLOW) synth
	$(SYN_FLOW) DONT_USE_CELLS="$(SYN_LAYOUT_DONT_USE)" route
	SYN_DESIGN=$(DESIGN) \
	SYN_ODB=$(SYN_RESULTS)/5_route.odb \
	SYN_SDC=$(SYN_RESULTS)/5_route.sdc \
	SYN_DRC=$(SYN_REPORTS)/5_route_drc.rpt \
	SYN_REPORT=$(SYN_BUILD)/$(DESIGN)_pnr.rpt \
	WC_LIB_FILES="$(call syn_flow_var,WC_LIB_FILES)" \
	BC_LIB_FILES="$(call syn_flow_var,BC_LIB_FILES)" \
	SET_RC_TCL="$(call syn_flow_var,PLATFORM_DIR)/setRC.tcl" \
	RCX_RULES="$(call syn_flow_var,RCX_RULES)" \
	  openroad -no_init -no_splash -threads 2 -exit syn/pnr_check.tcl \
	  > $(SYN_BUILD)/$(DESIGN)_pnr.log 2>&1 || \
	  { tail -n 20 $(SYN_BUILD)/$(DESIGN)_pnr.log; exit 1; }
	@cat $(SYN_BUILD)/$(DESIGN)_pnr.rpt
