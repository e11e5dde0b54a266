# ----------------------------------------------------------------------------
# gate.mk
# Netlist simulation and reset X-check
# ----------------------------------------------------------------------------

GATE_DIR      := dv/gate
GATE_BUILD    := build/gate
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SYN_DIR  ?= build/syn/results/asap7
# Verilator needed more than 5 GB with lgh_lq and lgh_sq added as well
GATE_UNITS    ?= lgh_update_pipe lgh_mshr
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
GATE_CHECKERS  = $(filter-out $(foreach unit,$(GATE_UNITS),rtl/chk/$(unit)_chk.sv), \
                   $(shell grep -v '^[-+]' $(TB_CHKLIST)))
GATE_VFLAGS   := $(TB_VFLAGS) -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-MULTIDRIVEN -Wno-UNOPTFLAT

$(GATE_BUILD)/units/%.v: $(GATE_SYN_DIR)/%/base/1_2_yosys.v $(GATE_DIR)/gate_prep.py
	@mkdir -p $(@D)
	@python3 $(GATE_DIR)/gate_prep.py --netlist $< --top $* --prefix gate_$*_ \
	  $(call gate_params,$*) --output $@

$(GATE_SYN_DIR)/%/base/1_2_yosys.v:
	@echo "FAIL gate: no netlist of $*, run make synth DESIGN=$* first"; exit 1

# The model is built again when the set of replaced units changes
$(GATE_BUILD)/units.txt: force
	@mkdir -p $(@D)
	@echo '$(GATE_UNITS)' | cmp -s - $@ || echo '$(GATE_UNITS)' > $@

$(GATE_BUILD)/default/Vlgh_lsu: $(foreach unit,$(GATE_UNITS),$(GATE_BUILD)/units/$(unit).v) \
                                $(GATE_BUILD)/units.txt $(TB_SRCS) $(TB_HDRS) $(GATE_MACRO) \
                                $(GATE_FLOP) | gate-setup
	@mkdir -p $(@D)
	@echo "gate build $(GATE_UNITS)"
	+@verilator $(GATE_VFLAGS) --build --build-jobs 3 -Mdir $(@D) \
	  $(GATE_RTL) $(GATE_CHECKERS) $(TB_PROBES) \
	  $(foreach unit,$(GATE_UNITS),$(GATE_BUILD)/units/$(unit).v) \
	  $(GATE_MACRO) $(GATE_FLOP) $(GATE_VCELLS) \
	  $(TB_SRCS) -CFLAGS "$(TB_CFLAGS)" -MAKEFLAGS "$(TB_OPT)" -o Vlgh_lsu \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

gate: $(GATE_BUILD)/default/Vlgh_lsu
	@status=0; \
	for job in $(GATE_TESTS); do \
	  bash $(TB_RUN) run $< $$job 1 "$(TB_PLUSARGS)"; \
	  log=$(GATE_BUILD)/default/logs-top/$$job.log; \
	  if [ "$$(cat $$log.status)" = 0 ] && grep -q '^PASS' $$log; then \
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
# then every input stays idle for sixteen cycles. Icarus runs out of memory
# on the whole block, so the block netlist is checked unit by unit, each unit
# with its own submodules. A unit netlist is checked whole.
GATE_ICELLS    = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_RESET_DIR = $(GATE_BUILD)/reset-$(GATE_TOP)
GATE_SPLIT     = $(if $(filter lgh_lsu,$(GATE_TOP)),--split)

gate-reset: gate-setup
	@test -f "$(GATE_NETLIST)" || \
	  { echo "FAIL gate-reset: no netlist $(GATE_NETLIST), run make synth DESIGN=$(GATE_TOP)"; exit 1; }
	@rm -rf $(GATE_RESET_DIR) && mkdir -p $(GATE_RESET_DIR)
	@python3 $(GATE_DIR)/gate_reset.py --netlist $(GATE_NETLIST) --top $(GATE_TOP) $(GATE_SPLIT) \
	  --output $(GATE_RESET_DIR)
	@status=0; \
	for bench in $$(find $(GATE_RESET_DIR) -name bench.v | sort); do \
	  dir=$$(dirname $$bench); name=$${dir#$(GATE_RESET_DIR)}; name=$${name#/}; \
	  netlist=$$dir/netlist.v; [ -f $$netlist ] || netlist=$(GATE_NETLIST); \
	  if ! iverilog -g2012 -o $$dir/sim -s lgh_gate_reset_tb $$bench $$netlist $(GATE_MACRO) \
	         $(GATE_ICELLS) > $$dir/build.log 2>&1; then \
	    echo "FAIL gate-reset $(GATE_TOP) $$name: Icarus build failed, see $$dir/build.log"; \
	    status=1; continue; \
	  fi; \
	  vvp -n $$dir/sim > $$dir/sim.log 2>&1 || true; \
	  grep -v '^warning: ce_in' $$dir/sim.log | grep -v 'finish called' | tail -n 22 | sed "s|^|$$name: |"; \
	  if grep -Eq '^RESULT .* state_x 0 control_x 0 unit_x 0 ' $$dir/sim.log; then \
	    echo "PASS gate-reset $(GATE_TOP) $$name"; \
	  else \
	    echo "FAIL gate-reset $(GATE_TOP) $$name"; status=1; \
	  fi; \
	done; \
	exit $$status
