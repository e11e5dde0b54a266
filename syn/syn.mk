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
SYN_MAKE     := $(MAKE) -C $(FLOW_HOME) --no-print-directory \
                DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD)
SYN_FLOW     := $(SYN_MAKE) DESIGN=$(DESIGN) NUM_CORES=$(SYN_CORES)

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

.PHONY: synth synth-netlist pnr pnr-grt syn-setup

# ----------------------------------------------------------------------------
# Units of the block
# ----------------------------------------------------------------------------

# Each unit instance of lgh_lsu is synthesized on its own by the stock flow,
# in parallel make jobs, largest first. A row holds the module, the instance
# and the parameters of the instance in the default build.
SYN_UNITS          := sq lq mshr dtlb up sb ssp dc coh wp lp0 lp1 pf regs sp0 sp1 amo

syn_unit_lq        := lgh_lq          u_lq
syn_unit_sq        := lgh_sq          u_sq
syn_unit_mshr      := lgh_mshr        u_mshr
syn_unit_sb        := lgh_sb          u_sb
syn_unit_up        := lgh_update_pipe u_up                  ECC_EN 1
syn_unit_dtlb      := lgh_dtlb        u_tlb
syn_unit_dc        := lgh_dcache      u_dc                  ECC_EN 1
syn_unit_coh       := lgh_coh         u_coh
syn_unit_ssp       := lgh_ssp         g_ssp.u_ssp
syn_unit_lp0       := lgh_load_pipe   g_lp[0].u_lp          MISALIGN_EN 1 ECC_EN 1 ECC_ARRAY 2
syn_unit_lp1       := lgh_load_pipe   g_lp[1].u_lp          MISALIGN_EN 1 ECC_EN 1 ECC_ARRAY 3
syn_unit_pf        := lgh_prefetch    g_prefetch.u_prefetch
syn_unit_sp0       := lgh_store_pipe  g_sp[0].u_sp          MISALIGN_EN 1
syn_unit_sp1       := lgh_store_pipe  g_sp[1].u_sp          MISALIGN_EN 1
syn_unit_regs      := lgh_regs        u_regs                STORE_SET_EN 1 PREFETCH_EN 1 \
                                                            ECC_EN 1 MISALIGN_EN 1 \
                                                            STORE_PIPE2_EN 1
syn_unit_amo       := lgh_amo         u_amo
syn_unit_wp        := lgh_way_pred    u_wp

syn_module         = $(word 1,$(syn_unit_$(1)))
syn_units_of       = $(foreach unit,$(SYN_UNITS),$(if $(filter $(1),$(call syn_module,$(unit))),$(unit)))
syn_instance       = $(word 2,$(syn_unit_$(1)))
syn_params         = $(wordlist 3,$(words $(syn_unit_$(1))),$(syn_unit_$(1)))
syn_unit_netlist   = $(SYN_BUILD)/results/asap7/$(call syn_module,$(1))/block_$(1)/1_2_yosys.v

# Modules are named as in a synthesis of the whole block, module$lgh_lsu.path,
# so that the two load pipes, which differ in a parameter, do not share one.
syn_block_name     = $(call syn_module,$(1))$$lgh_lsu.$(call syn_instance,$(1))

SYN_BLOCK          := $(SYN_BUILD)/block
SYN_BLOCK_TOP      := $(SYN_BUILD)/results/asap7/lgh_lsu/block_top/1_2_yosys.v
SYN_BLOCK_NETLISTS := $(foreach unit,$(SYN_UNITS),$(SYN_BLOCK)/$(unit).v) $(SYN_BLOCK)/top.v

# The flow skips a unit whose netlist is newer than the sources
$(SYN_BLOCK)/%.v: force
	@mkdir -p $(@D)
	$(SYN_MAKE) DESIGN=$(call syn_module,$*) FLOW_VARIANT=block_$* NUM_CORES=1 \
	  VERILOG_TOP_PARAMS="$(call syn_params,$*)" $(call syn_unit_netlist,$*) \
	  > $(SYN_BLOCK)/$*.log 2>&1 || { tail -n 20 $(SYN_BLOCK)/$*.log; exit 1; }
	sed -e 's/\$$$(call syn_module,$*)\./$$lgh_lsu.$(call syn_instance,$*)./g' \
	    -e 's/^module $(call syn_module,$*)(/module \\$(call syn_block_name,$*) (/' \
	    $(call syn_unit_netlist,$*) > $@

# The top is synthesized flat with every unit as a black box, whose instances
# are then pointed at the unit netlists. The hierarchical flow would need an
# area for each black box.
$(SYN_BLOCK)/top.v: force
	@mkdir -p $(@D)
	$(SYN_MAKE) DESIGN=lgh_lsu FLOW_VARIANT=block_top NUM_CORES=1 SYNTH_HIERARCHICAL=0 \
	  SYNTH_BLACKBOXES="$(sort $(foreach unit,$(SYN_UNITS),$(call syn_module,$(unit))))" \
	  $(SYN_BLOCK_TOP) > $(SYN_BLOCK)/top.log 2>&1 || { tail -n 20 $(SYN_BLOCK)/top.log; exit 1; }
	SYN_TOP_NETLIST=$(SYN_BLOCK_TOP) SYN_OUTPUT=$@ \
	SYN_CELLS='$(foreach unit,$(SYN_UNITS),$(call syn_instance,$(unit)) $(call syn_block_name,$(unit)))' \
	  yosys -q -l $(SYN_BLOCK)/top_cells.log -c syn/block.tcl

$(SYN_BUILD)/results/asap7/lgh_lsu/base/1_2_yosys.v: $(SYN_BLOCK_NETLISTS)
	@mkdir -p $(@D)
	cat $^ > $@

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
	$(SYN_MAKE) DESIGN=$(DESIGN) macro-libs

# ----------------------------------------------------------------------------
# Synthesis and timing
# ----------------------------------------------------------------------------

# The block runs SYN_CORES unit jobs at once, each on one core
synth-netlist: syn-setup
ifeq ($(DESIGN),lgh_lsu)
	+$(MAKE) --no-print-directory -j $(SYN_CORES) $(SYN_RESULTS)/1_2_yosys.v
else
	$(SYN_FLOW) synth
endif

synth: synth-netlist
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

# A unit is laid out with the parameters of its first instance in the default
# build, and a module that is no unit of the block with its own defaults.
PNR_PARAMS        ?= $(call syn_params,$(firstword $(call syn_units_of,$(DESIGN))))

pnr: syn-setup
	$(SYN_FLOW) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" synth
	$(SYN_FLOW) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" DONT_USE_CELLS="$(SYN_LAYOUT_DONT_USE)" route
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

# The same layout stopped after global routing, for a unit whose detailed
# routing needs more memory than the machine has. It is timed with wire
# parasitics estimated from the placement and from the global routes.
pnr-grt: syn-setup
	$(SYN_FLOW) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" synth
	$(SYN_FLOW) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" DONT_USE_CELLS="$(SYN_LAYOUT_DONT_USE)" grt
	SYN_DESIGN=$(DESIGN) \
	SYN_ODB=$(SYN_RESULTS)/5_1_grt.odb \
	SYN_SDC=$(SYN_RESULTS)/5_1_grt.sdc \
	SYN_REPORT=$(SYN_BUILD)/$(DESIGN)_grt.rpt \
	WC_LIB_FILES="$(call syn_flow_var,WC_LIB_FILES)" \
	BC_LIB_FILES="$(call syn_flow_var,BC_LIB_FILES)" \
	SET_RC_TCL="$(call syn_flow_var,PLATFORM_DIR)/setRC.tcl" \
	  openroad -no_init -no_splash -threads 2 -exit syn/grt_check.tcl \
	  > $(SYN_BUILD)/$(DESIGN)_grt.log 2>&1 || \
	  { tail -n 20 $(SYN_BUILD)/$(DESIGN)_grt.log; exit 1; }
	@cat $(SYN_BUILD)/$(DESIGN)_grt.rpt
