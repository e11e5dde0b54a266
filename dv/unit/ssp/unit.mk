# ----------------------------------------------------------------------------
# unit.mk
# Store-set predictor unit test build and run
# ----------------------------------------------------------------------------

SSP_UNIT_DIR  := dv/unit/ssp
SSP_BUILD_DIR := build/unit-ssp
SSP_SEEDS     ?= 1 2 3
SSP_SOURCES   := rtl/lgh_pkg.sv \
                 rtl/lgh_ram_1r1w.sv \
                 rtl/lgh_ssp_ssit.sv \
                 rtl/lgh_ssp_viol.sv \
                 rtl/lgh_ssp.sv \
                 rtl/chk/lgh_ssp_chk.sv \
                 $(SSP_UNIT_DIR)/lgh_ssp_tb.sv

include dv/run_limit.mk

.PHONY: unit-ssp

$(SSP_BUILD_DIR)/Vlgh_ssp_tb: $(SSP_SOURCES) $(SSP_UNIT_DIR)/ssp_test.cpp
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  --top-module lgh_ssp_tb --Mdir $(SSP_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17" \
	  $(SSP_SOURCES) $(abspath $(SSP_UNIT_DIR)/ssp_test.cpp)

unit-ssp: $(SSP_BUILD_DIR)/Vlgh_ssp_tb
	@for seed in $(SSP_SEEDS); do \
	  $(call unit_run,unit-ssp seed $$seed,$(SSP_BUILD_DIR)/Vlgh_ssp_tb $$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed); \
	done
