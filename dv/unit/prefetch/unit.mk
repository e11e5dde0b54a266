# ----------------------------------------------------------------------------
# unit.mk
# Stride prefetcher unit test build and run
# ----------------------------------------------------------------------------

PF_UNIT_DIR  := dv/unit/prefetch
PF_BUILD_DIR := build/unit-prefetch
PF_SEEDS     ?= 1 2 3 4
PF_SOURCES   := rtl/lgh_pkg.sv \
                rtl/lgh_prefetch.sv \
                rtl/chk/lgh_prefetch_chk.sv

include dv/run_limit.mk

.PHONY: unit-prefetch

$(PF_BUILD_DIR)/Vlgh_prefetch: $(PF_SOURCES) $(PF_UNIT_DIR)/prefetch_test.cpp
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  --top-module lgh_prefetch --Mdir $(PF_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17" \
	  $(PF_SOURCES) $(abspath $(PF_UNIT_DIR)/prefetch_test.cpp)

unit-prefetch: $(PF_BUILD_DIR)/Vlgh_prefetch
	@for seed in $(PF_SEEDS); do \
	  $(call unit_run,unit-prefetch seed $$seed,$(PF_BUILD_DIR)/Vlgh_prefetch $$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed); \
	done
