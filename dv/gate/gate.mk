# ----------------------------------------------------------------------------
# gate.mk
# Netlist simulation and reset X-check
# ----------------------------------------------------------------------------

GATE_DIR      := dv/gate
GATE_BUILD    ?= $(BUILD)/gate
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SYN_DIR  ?= $(BUILD)/syn/results/asap7
# Verilator needed more than 5 GB with lgh_lq and lgh_sq added as well
GATE_UNITS    ?= lgh_update_pipe lgh_mshr
# GATE_WHOLE=1 replaces the whole RTL top by the block netlist
GATE_WHOLE    ?= 0
GATE_TESTS    ?= basic-1 tso_random_2-1
GATE_PARAMS   := lgh_update_pipe:ECC_EN=1
GATE_MACRO    := $(GATE_DIR)/lgh_gate_macro.v
GATE_FLOP     := $(GATE_DIR)/lgh_gate_cells.v

# The whole block, or one unit with GATE_TOP=<unit>
GATE_TOP      ?= lgh_lsu
GATE_NETLIST  ?= $(GATE_SYN_DIR)/$(GATE_TOP)/base/1_2_yosys.v

gate_netlist  = $(GATE_SYN_DIR)/$(1)/base/1_2_yosys.v
gate_params   = $(foreach item,$(filter $(1):%,$(GATE_PARAMS)),--param $(patsubst $(1):%,%,$(item)))

.PHONY: gate gate-reset gate-setup

gate-setup:
	@test -n "$(FLOW_HOME)" && test -d "$(GATE_CELL_DIR)" || \
	  { echo "FAIL gate: FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts"; exit 1; }

# ----------------------------------------------------------------------------
# Unit netlists inside the RTL top, default build
# ----------------------------------------------------------------------------

# Verilator cannot read the sequential UDPs of the library, so the flops come
# from local models
GATE_VCELLS    = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELL_DIR)/*RVT*.v)) \
                 $(GATE_CELL_DIR)/empty.v
GATE_RTL       = $(filter-out $(foreach unit,$(GATE_UNITS),rtl/$(unit).sv), \
                   $(shell grep -v '^[-+]' $(TB_FILELIST)))
GATE_CHKFILES  = $(shell grep -v '^[-+]' $(TB_CHKLIST))
GATE_CHECKERS  = $(filter-out $(GATE_UNBOUND),$(GATE_CHKFILES))

# A checker is left out when it binds to a replaced unit, or reaches into the
# instance of one from the top
gate_paren    := (
gate_instances = $(foreach unit,$(call syn_units_of,$(1)),$(call syn_instance,$(unit)))
gate_reaches   = $(foreach unit,$(GATE_UNITS),$(foreach instance,$(call gate_instances,$(unit)),-e '$(gate_paren)$(instance).'))
GATE_UNBOUND   = $(shell grep -l $(foreach unit,$(GATE_UNITS),-e '^bind $(unit) ') $(GATE_CHKFILES)) \
                 $(if $(gate_reaches),$(shell grep -lF $(gate_reaches) $(GATE_CHKFILES)))
GATE_JOBS     ?= 3
GATE_VFLAGS   := $(TB_VFLAGS) -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-MULTIDRIVEN -Wno-UNOPTFLAT

$(GATE_BUILD)/units/%.v: $(GATE_SYN_DIR)/%/base/1_2_yosys.v $(GATE_DIR)/gate_prep.py
	@mkdir -p $(@D)
	@python3 $(GATE_DIR)/gate_prep.py --netlist $< --top $* --prefix gate_$*_ \
	  $(call gate_params,$*) --output $@

$(GATE_SYN_DIR)/%/base/1_2_yosys.v:
	@echo "FAIL gate: no netlist of $*, run make synth DESIGN=$* first"; exit 1

# The model is built again when the set of replaced units or the sizes change
$(GATE_BUILD)/units.txt: force
	@$(call stamp,$(GATE_UNITS) $(SIZE_DEFINES),$@)

$(GATE_BUILD)/default/Vlgh_lsu: $(foreach unit,$(GATE_UNITS),$(GATE_BUILD)/units/$(unit).v) \
                                $(GATE_BUILD)/units.txt $(TB_SRCS) $(TB_HDRS) $(GATE_MACRO) \
                                $(GATE_FLOP) | gate-setup
	@mkdir -p $(@D)
	@echo "gate build $(GATE_UNITS)"
	+@verilator $(GATE_VFLAGS) --build --build-jobs $(GATE_JOBS) -Mdir $(@D) \
	  $(GATE_RTL) $(GATE_CHECKERS) $(TB_PROBES) \
	  $(foreach unit,$(GATE_UNITS),$(GATE_BUILD)/units/$(unit).v) \
	  $(GATE_MACRO) $(GATE_FLOP) $(GATE_VCELLS) \
	  $(TB_SRCS) -CFLAGS "$(TB_CFLAGS)" -MAKEFLAGS "$(TB_OPT)" -o Vlgh_lsu \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Whole-block netlist in place of the RTL top
# ----------------------------------------------------------------------------

# The block netlist is copied in only when it changed. A rule that named the
# synthesis result itself could start the synthesis of syn.mk.
GATE_WHOLE_DIR     = $(GATE_BUILD)/whole
GATE_WHOLE_NETLIST = $(call gate_netlist,lgh_lsu)

$(GATE_WHOLE_DIR)/block.v: force
	@mkdir -p $(@D)
	@test -f $(GATE_WHOLE_NETLIST) || \
	  { echo "FAIL gate: no netlist $(GATE_WHOLE_NETLIST), run make synth-netlist first"; exit 1; }
	@cmp -s $(GATE_WHOLE_NETLIST) $@ || cp $(GATE_WHOLE_NETLIST) $@

$(GATE_WHOLE_DIR)/sizes.txt: force
	@$(call stamp,$(SIZE_DEFINES),$@)

# The netlist keeps no record of the queue sizes it was synthesized at, and a
# port width that differs goes unreported where C++ drives the port. Every
# top port and probed signal is therefore compared with the RTL top at the
# sizes of this build.
$(GATE_WHOLE_DIR)/netlist.v: $(GATE_WHOLE_DIR)/block.v $(GATE_WHOLE_DIR)/sizes.txt $(TB_RTL) \
                             $(TB_PROBES) $(GATE_DIR)/gate_whole.py
	@python3 $(GATE_DIR)/gate_whole.py --netlist $< --top lgh_lsu --filelist $(TB_FILELIST) \
	  --package rtl/lgh_pkg.sv $(addprefix --define ,$(SIZE_DEFINES)) --probes $(TB_PROBES) \
	  --output $@ --hier $(@D)/hier.vlt

# Every checker binds to RTL internals, so none is built. The package is
# built alone for the sizes that the testbench compares with its own, and
# each unit is verilated as a block of its own.
$(GATE_WHOLE_DIR)/Vlgh_lsu: $(GATE_WHOLE_DIR)/netlist.v $(TB_SRCS) $(TB_HDRS) $(GATE_MACRO) \
                            $(GATE_FLOP) | gate-setup
	@echo "gate build whole block, $(or $(SIZE_DEFINES),full sizes)"
	+@verilator $(GATE_VFLAGS) --build --build-jobs $(GATE_JOBS) --hierarchical -Mdir $(@D) \
	  rtl/lgh_pkg.sv $< $(@D)/hier.vlt $(TB_PROBES) $(GATE_MACRO) $(GATE_FLOP) $(GATE_VCELLS) \
	  $(TB_SRCS) -CFLAGS "$(TB_CFLAGS)" -MAKEFLAGS "$(TB_OPT)" -o Vlgh_lsu \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------

GATE_BIN = $(if $(filter 1,$(GATE_WHOLE)),$(GATE_WHOLE_DIR),$(GATE_BUILD)/default)/Vlgh_lsu

gate: $(GATE_BIN)
	@test -n "$(strip $(GATE_TESTS))" || { echo "FAIL gate: GATE_TESTS is empty"; exit 1; }
	@status=0; \
	for job in $(GATE_TESTS); do \
	  bash $(TB_RUN) run $< $$job 1 "$(TB_PLUSARGS)"; \
	  log=$(dir $(GATE_BIN))logs-top/$$job.log; \
	  if [ "$$(cat $$log.status)" = 0 ] && grep -q "^PASS $${job%-*} seed $${job##*-}\$$" $$log; then \
	    echo "PASS gate $$job"; \
	  else \
	    echo "FAIL gate $$job, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Reset from X under Icarus
# ----------------------------------------------------------------------------

# Every flop and macro row starts at X. The reset is held for four cycles,
# at the end of which every reset flop and control output must be known, then
# every input stays idle for sixteen cycles. Icarus runs out of memory on the
# block netlist at full sizes, so that netlist is checked unit by unit, each
# unit with its own submodules. A unit netlist is checked whole.
#
# The block netlist is checked whole with GATE_WHOLE=1, which fits at the
# reduced sizes. Its units then see each other's outputs in place of idle
# inputs, and payload registers that load every cycle take X from the RAM
# rows and the flops without reset. Only the control outputs of the block
# must stay known after the reset, and the X counts of the state and of the
# unit outputs are reported.
GATE_ICELLS    = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_RESET_DIR = $(GATE_BUILD)/reset-$(GATE_TOP)$(if $(filter 1,$(GATE_WHOLE)),-whole)
GATE_SPLIT     = $(if $(filter lgh_lsu,$(GATE_TOP)),$(if $(filter 1,$(GATE_WHOLE)),,--split))
GATE_RESET_OK  = reset_state_x 0 reset_control_x 0 state_x $(if $(filter 1,$(GATE_WHOLE)),[0-9]+ control_x 0,0 control_x 0 unit_x 0)

gate-reset: gate-setup
	@test -f "$(GATE_NETLIST)" || \
	  { echo "FAIL gate-reset: no netlist $(GATE_NETLIST), run make synth DESIGN=$(GATE_TOP)"; exit 1; }
	@rm -rf $(GATE_RESET_DIR) && mkdir -p $(GATE_RESET_DIR)
	@python3 $(GATE_DIR)/gate_reset.py --netlist $(GATE_NETLIST) --top $(GATE_TOP) $(GATE_SPLIT) \
	  --output $(GATE_RESET_DIR)
	@status=0; benches=0; \
	for bench in $$(find $(GATE_RESET_DIR) -name bench.v | sort); do \
	  benches=$$((benches + 1)); \
	  dir=$$(dirname $$bench); name=$${dir#$(GATE_RESET_DIR)}; name=$${name#/}; \
	  netlist=$$dir/netlist.v; [ -f $$netlist ] || netlist=$(GATE_NETLIST); \
	  if ! iverilog -g2012 -o $$dir/sim -s lgh_gate_reset_tb $$bench $$netlist $(GATE_MACRO) \
	         $(GATE_ICELLS) > $$dir/build.log 2>&1; then \
	    echo "FAIL gate-reset $(GATE_TOP) $$name: Icarus build failed, see $$dir/build.log"; \
	    status=1; continue; \
	  fi; \
	  vvp -n $$dir/sim > $$dir/sim.log 2>&1 || true; \
	  grep -v '^warning: ce_in' $$dir/sim.log | grep -v 'finish called' | tail -n 22 | sed "s|^|$$name: |"; \
	  if grep -Eq '^RESULT .* $(GATE_RESET_OK) ' $$dir/sim.log; then \
	    echo "PASS gate-reset $(GATE_TOP) $$name"; \
	  else \
	    echo "FAIL gate-reset $(GATE_TOP) $$name"; status=1; \
	  fi; \
	done; \
	[ $$benches -gt 0 ] || { echo "FAIL gate-reset $(GATE_TOP): no bench was written"; status=1; }; \
	exit $$status
