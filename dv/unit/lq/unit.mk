# ----------------------------------------------------------------------------
# unit.mk
# Load queue and store buffer unit tests
# ----------------------------------------------------------------------------

LQ_UNIT_DIR  := dv/unit/lq
LQ_BUILD_DIR := build/unit-lq
LQ_SEEDS     ?= 1 2 3 4
LQ_CFLAGS    := -O1 -std=c++17 -I$(abspath dv/tb)
LQ_SOURCES   := rtl/lgh_pkg.sv \
                rtl/lgh_age_prefix.sv \
                rtl/lgh_lq_wmo.sv \
                rtl/lgh_lq_split.sv \
                rtl/lgh_lq_wake.sv \
                rtl/lgh_lq_squash.sv \
                rtl/lgh_lq.sv \
                rtl/chk/lgh_lq_chk.sv
SB_SOURCES   := rtl/lgh_pkg.sv \
                rtl/lgh_sb.sv \
                rtl/chk/lgh_sb_chk.sv \
                rtl/chk/lgh_sb_order_sva.sv

include dv/run_limit.mk

.PHONY: unit-lq
UNIT_BINS += $(LQ_BUILD_DIR)/lq/Vlgh_lq $(LQ_BUILD_DIR)/lq-minimal/Vlgh_lq $(LQ_BUILD_DIR)/sb/Vlgh_sb

$(LQ_BUILD_DIR)/lq/Vlgh_lq: $(LQ_SOURCES) $(LQ_UNIT_DIR)/lq_test.cpp dv/tb/lgh_tb_bits.h
	@mkdir -p $(LQ_BUILD_DIR)/lq
	+verilator --cc --exe --build --assert -Wno-fatal \
	  --top-module lgh_lq --Mdir $(LQ_BUILD_DIR)/lq -CFLAGS "$(LQ_CFLAGS)" \
	  $(LQ_SOURCES) $(abspath $(LQ_UNIT_DIR)/lq_test.cpp)

# The minimal build has one store-address pipe
$(LQ_BUILD_DIR)/lq-minimal/Vlgh_lq: $(LQ_SOURCES) $(LQ_UNIT_DIR)/lq_test.cpp dv/tb/lgh_tb_bits.h
	@mkdir -p $(LQ_BUILD_DIR)/lq-minimal
	+verilator --cc --exe --build --assert -Wno-fatal -GSP_N=1 \
	  --top-module lgh_lq --Mdir $(LQ_BUILD_DIR)/lq-minimal \
	  -CFLAGS "$(LQ_CFLAGS) -DLGH_TB_MINIMAL" \
	  $(LQ_SOURCES) $(abspath $(LQ_UNIT_DIR)/lq_test.cpp)

$(LQ_BUILD_DIR)/sb/Vlgh_sb: $(SB_SOURCES) $(LQ_UNIT_DIR)/sb_test.cpp dv/tb/lgh_tb_bits.h
	@mkdir -p $(LQ_BUILD_DIR)/sb
	+verilator --cc --exe --build --assert -Wno-fatal \
	  --top-module lgh_sb --Mdir $(LQ_BUILD_DIR)/sb -CFLAGS "$(LQ_CFLAGS)" \
	  $(SB_SOURCES) $(abspath $(LQ_UNIT_DIR)/sb_test.cpp)

unit-lq: $(LQ_BUILD_DIR)/lq/Vlgh_lq $(LQ_BUILD_DIR)/lq-minimal/Vlgh_lq $(LQ_BUILD_DIR)/sb/Vlgh_sb
	@for seed in $(LQ_SEEDS); do \
	  $(call unit_run,unit-lq lq seed $$seed,$(LQ_BUILD_DIR)/lq/Vlgh_lq $$seed); \
	  $(call unit_run,unit-lq lq minimal seed $$seed,$(LQ_BUILD_DIR)/lq-minimal/Vlgh_lq $$seed); \
	  $(call unit_run,unit-lq sb seed $$seed,$(LQ_BUILD_DIR)/sb/Vlgh_sb $$seed); \
	done
