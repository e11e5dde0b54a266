# ----------------------------------------------------------------------------
# unit.mk
# Store queue unit test build and run
# ----------------------------------------------------------------------------

SQ_UNIT_DIR   := dv/unit/sq
SQ_BUILD_DIR  := build/unit-sq
SQ_ONE_DIR    := build/unit-sq-one
SQ_SEEDS      ?= 1 2 3
SQ_SOURCES    := rtl/lgh_pkg.sv \
                 rtl/lgh_sq_fwd.sv \
                 rtl/lgh_sq_head.sv \
                 rtl/lgh_age_prefix.sv \
                 rtl/lgh_sq_rd_order.sv \
                 rtl/lgh_sq_head_copy.sv \
                 rtl/lgh_sq_write.sv \
                 rtl/lgh_sq_pair.sv \
                 rtl/lgh_sq_group.sv \
                 rtl/lgh_sq_order.sv \
                 rtl/lgh_sq.sv \
                 rtl/chk/lgh_sq_chk.sv \
                 rtl/chk/lgh_sq_head_chk.sv \
                 rtl/chk/lgh_sq_rd_order_sva.sv \
                 $(SQ_UNIT_DIR)/lgh_sq_tb.sv

include dv/run_limit.mk

.PHONY: unit-sq
UNIT_BINS += $(SQ_BUILD_DIR)/Vlgh_sq_tb $(SQ_ONE_DIR)/Vlgh_sq_tb

$(SQ_BUILD_DIR)/Vlgh_sq_tb: $(SQ_SOURCES) $(SQ_UNIT_DIR)/sq_test.cpp
	+verilator --cc --exe --build --assert -Wall \
	  --top-module lgh_sq_tb --Mdir $(SQ_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17" \
	  $(SQ_SOURCES) $(abspath $(SQ_UNIT_DIR)/sq_test.cpp)

# The same test with one store pipe, as in the minimal build
$(SQ_ONE_DIR)/Vlgh_sq_tb: $(SQ_SOURCES) $(SQ_UNIT_DIR)/sq_test.cpp
	+verilator --cc --exe --build --assert -Wall -GSP_N=1 \
	  --top-module lgh_sq_tb --Mdir $(SQ_ONE_DIR) \
	  -CFLAGS "-O1 -std=c++17 -DSQ_ONE_PIPE" \
	  $(SQ_SOURCES) $(abspath $(SQ_UNIT_DIR)/sq_test.cpp)

unit-sq: $(SQ_BUILD_DIR)/Vlgh_sq_tb $(SQ_ONE_DIR)/Vlgh_sq_tb
	@for seed in $(SQ_SEEDS); do \
	  $(call unit_run,unit-sq seed $$seed,$(SQ_BUILD_DIR)/Vlgh_sq_tb $$seed); \
	  $(call unit_run,unit-sq one pipe seed $$seed,$(SQ_ONE_DIR)/Vlgh_sq_tb $$seed); \
	done
