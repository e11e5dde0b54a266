# ----------------------------------------------------------------------------
# unit.mk
# DTLB unit test build and run
# ----------------------------------------------------------------------------

DTLB_UNIT_DIR   := dv/unit/dtlb
DTLB_BUILD_DIR  := build/unit-dtlb
DTLB_SEEDS      ?= 1 2 3
DTLB_PIPES      := 2 1
DTLB_SOURCES    := rtl/lgh_pkg.sv \
                   rtl/lgh_dtlb_walk.sv \
                   rtl/lgh_dtlb.sv \
                   rtl/chk/lgh_dtlb_chk.sv \
                   $(DTLB_UNIT_DIR)/lgh_dtlb_tb.sv

include dv/run_limit.mk

.PHONY: unit-dtlb
UNIT_BINS += $(foreach pipes,$(DTLB_PIPES),$(DTLB_BUILD_DIR)/sp$(pipes)/Vlgh_dtlb_tb)

# One model per number of store pipes
$(DTLB_BUILD_DIR)/sp%/Vlgh_dtlb_tb: $(DTLB_SOURCES) $(DTLB_UNIT_DIR)/dtlb_test.cpp
	@mkdir -p $(@D)
	+verilator --cc --exe --build --assert --x-assign unique --x-initial unique \
	  --top-module lgh_dtlb_tb -GSP_N=$* --Mdir $(DTLB_BUILD_DIR)/sp$* \
	  -CFLAGS "-O1 -std=c++17 -DDTLB_STORE_PIPES=$*" \
	  $(DTLB_SOURCES) $(abspath $(DTLB_UNIT_DIR)/dtlb_test.cpp)

unit-dtlb: $(foreach pipes,$(DTLB_PIPES),$(DTLB_BUILD_DIR)/sp$(pipes)/Vlgh_dtlb_tb)
	@for pipes in $(DTLB_PIPES); do \
	  for seed in $(DTLB_SEEDS); do \
	    $(call unit_run,unit-dtlb sp$$pipes seed $$seed,$(DTLB_BUILD_DIR)/sp$$pipes/Vlgh_dtlb_tb \
	      $$seed +verilator+rand+reset+2 +verilator+seed+$$seed); \
	  done; \
	done
