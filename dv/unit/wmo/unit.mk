# ----------------------------------------------------------------------------
# unit.mk
# RVWMO squash decision unit test build and run
# ----------------------------------------------------------------------------

WMO_UNIT_DIR  := dv/unit/wmo
WMO_BUILD_DIR := build/unit-wmo
WMO_SEEDS     ?= 1 2 3
WMO_SOURCES   := rtl/lgh_pkg.sv \
                 rtl/lgh_age_prefix.sv \
                 rtl/lgh_sq_rd_order.sv \
                 rtl/lgh_lq_wmo.sv \
                 rtl/chk/lgh_sq_rd_order_sva.sv \
                 rtl/chk/lgh_lq_wmo_sva.sv \
                 $(WMO_UNIT_DIR)/lgh_wmo_tb.sv

UNIT_BINS += $(WMO_BUILD_DIR)/Vlgh_wmo_tb

include dv/run_limit.mk

.PHONY: unit-wmo

$(WMO_BUILD_DIR)/Vlgh_wmo_tb: $(WMO_SOURCES) $(WMO_UNIT_DIR)/wmo_test.cpp
	@mkdir -p $(WMO_BUILD_DIR)
	+verilator --cc --exe --build --assert -Wall \
	  --top-module lgh_wmo_tb --Mdir $(WMO_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17" \
	  $(WMO_SOURCES) $(abspath $(WMO_UNIT_DIR)/wmo_test.cpp)

unit-wmo: $(WMO_BUILD_DIR)/Vlgh_wmo_tb
	@for seed in $(WMO_SEEDS); do \
	  $(call unit_run,unit-wmo seed $$seed,$(WMO_BUILD_DIR)/Vlgh_wmo_tb $$seed); \
	done
