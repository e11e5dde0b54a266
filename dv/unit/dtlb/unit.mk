# ----------------------------------------------------------------------------
# unit.mk
# DTLB unit test build and run
# ----------------------------------------------------------------------------

DTLB_UNIT_DIR   := dv/unit/dtlb
DTLB_BUILD_DIR  := build/unit-dtlb
DTLB_SEEDS      ?= 1 2 3
DTLB_SOURCES    := rtl/lgh_pkg.sv \
                   rtl/lgh_dtlb_walk.sv \
                   rtl/lgh_dtlb.sv \
                   rtl/chk/lgh_dtlb_chk.sv \
                   $(DTLB_UNIT_DIR)/lgh_dtlb_tb.sv

include dv/run_limit.mk

.PHONY: unit-dtlb
UNIT_BINS += $(DTLB_BUILD_DIR)/Vlgh_dtlb_tb

$(DTLB_BUILD_DIR)/Vlgh_dtlb_tb: $(DTLB_SOURCES) $(DTLB_UNIT_DIR)/dtlb_test.cpp
	+verilator --cc --exe --build --assert --x-assign unique --x-initial unique \
	  --top-module lgh_dtlb_tb --Mdir $(DTLB_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17" \
	  $(DTLB_SOURCES) $(abspath $(DTLB_UNIT_DIR)/dtlb_test.cpp)

unit-dtlb: $(DTLB_BUILD_DIR)/Vlgh_dtlb_tb
	@for seed in $(DTLB_SEEDS); do \
	  $(call unit_run,unit-dtlb seed $$seed,$(DTLB_BUILD_DIR)/Vlgh_dtlb_tb $$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed); \
	done
