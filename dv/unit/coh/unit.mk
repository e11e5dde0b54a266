# ----------------------------------------------------------------------------
# unit.mk
# Coherence controller and MSHR unit test build and run
# ----------------------------------------------------------------------------

COH_UNIT_DIR  := dv/unit/coh
COH_BUILD_DIR := build/unit-coh
COH_SEEDS     ?= 1 2 3
COH_RANDOM    := random slow_credit slow_putack lr_hold r23 pf_random
COH_DIRECTED  := compack_credit fwdgetm_grant get_after_put upgrade_inv upgrade_tag_lost victim_request all_ways_sm_a reset_mid \
                 compack_slots compack_wait sixteen_misses amo_last_entries amo_takeover pf_one_credit \
                 pf_reserve pf_held
COH_RTL       := $(filter rtl/lgh_mshr% rtl/lgh_coh%,$(shell cat rtl/lgh_lsu.f))
COH_SOURCES   := rtl/lgh_pkg.sv \
                 $(COH_RTL) \
                 rtl/chk/lgh_mshr_chk.sv \
                 rtl/chk/lgh_mshr_alloc_chk.sv \
                 rtl/chk/lgh_mshr_proof_sva.sv \
                 rtl/chk/lgh_coh_chk.sv \
                 rtl/chk/lgh_coh_snoop_credit_sva.sv \
                 rtl/chk/lgh_coh_rspo_credit_sva.sv \
                 $(COH_UNIT_DIR)/lgh_coh_tb.sv
COH_CPP       := $(COH_UNIT_DIR)/coh_test.cpp \
                 $(COH_UNIT_DIR)/coh_env.cpp \
                 $(COH_UNIT_DIR)/coh_pipe.cpp \
                 $(COH_UNIT_DIR)/coh_req.cpp
COH_HEADERS   := $(COH_UNIT_DIR)/coh_env.h \
                 $(COH_UNIT_DIR)/coh_bits.h
COH_PLUSARGS  := +verilator+rand+reset+2

include dv/run_limit.mk

.PHONY: unit-coh
UNIT_BINS += $(COH_BUILD_DIR)/Vlgh_coh_tb

$(COH_BUILD_DIR)/Vlgh_coh_tb: $(COH_SOURCES) $(COH_CPP) $(COH_HEADERS)
	+verilator --cc --exe --build --assert \
	  --top-module lgh_coh_tb --Mdir $(COH_BUILD_DIR) \
	  -CFLAGS "-O1 -std=c++17 -I$(abspath $(COH_UNIT_DIR))" \
	  $(COH_SOURCES) $(foreach file,$(COH_CPP),$(abspath $(file)))

unit-coh: $(COH_BUILD_DIR)/Vlgh_coh_tb
	@for seed in $(COH_SEEDS); do \
	  $(call unit_run,unit-coh seed $$seed,$(COH_BUILD_DIR)/Vlgh_coh_tb $(COH_PLUSARGS) \
	    +verilator+seed+$$seed $(COH_RANDOM) $$seed); \
	done
	@$(call unit_run,unit-coh directed,$(COH_BUILD_DIR)/Vlgh_coh_tb $(COH_PLUSARGS) $(COH_DIRECTED) 1)
