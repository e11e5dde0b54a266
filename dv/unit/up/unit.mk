# ----------------------------------------------------------------------------
# unit.mk
# Update pipe unit test build and run
# ----------------------------------------------------------------------------

UP_UNIT_DIR      := dv/unit/up
UP_BUILD_DIR     := build/unit-up
UP_ECC_BUILD_DIR := build/unit-up-ecc
UP_SEEDS         ?= 1 2 3
UP_SOURCES       := rtl/lgh_pkg.sv \
                    rtl/lgh_ecc_enc.sv \
                    rtl/lgh_ecc_dec.sv \
                    rtl/lgh_ecc_scrub.sv \
                    rtl/lgh_ram_1r1w.sv \
                    rtl/lgh_dcache.sv \
                    rtl/lgh_amo_alu.sv \
                    rtl/lgh_update_pipe_arb.sv \
                    rtl/lgh_update_pipe_lookup.sv \
                    rtl/lgh_update_pipe_check.sv \
                    rtl/lgh_update_pipe_exec.sv \
                    rtl/lgh_update_pipe_resp.sv \
                    rtl/lgh_update_pipe.sv \
                    rtl/lgh_amo.sv \
                    rtl/chk/lgh_dcache_chk.sv \
                    rtl/chk/lgh_update_pipe_chk.sv \
                    rtl/chk/lgh_amo_chk.sv \
                    $(UP_UNIT_DIR)/lgh_up_tb.sv

include dv/run_limit.mk

.PHONY: unit-up
UNIT_BINS += $(UP_BUILD_DIR)/Vlgh_up_tb

$(UP_BUILD_DIR)/Vlgh_up_tb: $(UP_SOURCES) $(UP_UNIT_DIR)/up_test.cpp
	+verilator --cc --exe --build --assert \
	  --top-module lgh_up_tb --Mdir $(UP_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17" \
	  $(UP_SOURCES) $(abspath $(UP_UNIT_DIR)/up_test.cpp)

# Directed error-correction cases on the same bench
$(UP_ECC_BUILD_DIR)/Vlgh_up_tb: $(UP_SOURCES) $(UP_UNIT_DIR)/ecc_test.cpp
	@mkdir -p $(UP_ECC_BUILD_DIR)
	verilator --cc --exe --build -j 2 --assert \
	  --top-module lgh_up_tb --Mdir $(UP_ECC_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17" \
	  $(UP_SOURCES) $(abspath $(UP_UNIT_DIR)/ecc_test.cpp)

unit-up: $(UP_BUILD_DIR)/Vlgh_up_tb $(UP_ECC_BUILD_DIR)/Vlgh_up_tb
	@for seed in $(UP_SEEDS); do \
	  $(call unit_run,unit-up seed $$seed,$(UP_BUILD_DIR)/Vlgh_up_tb $$seed); \
	done
	@$(call unit_run,unit-up ecc,$(UP_ECC_BUILD_DIR)/Vlgh_up_tb)
