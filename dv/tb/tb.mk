# ----------------------------------------------------------------------------
# tb.mk
# Top-level testbench build and test runs
# ----------------------------------------------------------------------------

TB_DIR      := dv/tb
TB_REF_DIR  := $(TB_DIR)/ref
TB_BUILD    := build/tb
TB_LIST     := $(TB_DIR)/tests.list
TB_RUN      := $(TB_DIR)/run_tests.sh
TB_FILELIST := rtl/lgh_lsu.f
TB_CHKLIST  := rtl/lgh_chk.f
TB_MINIMAL  := -GSTORE_SET_EN=0 -GPREFETCH_EN=0 -GECC_EN=0 -GMISALIGN_EN=0

TB_SRCS     := $(abspath $(wildcard $(TB_DIR)/*.cpp)) \
               $(abspath $(TB_REF_DIR)/lgh_tso_model.cpp \
                         $(TB_REF_DIR)/lgh_tso_checker.cpp \
                         $(TB_REF_DIR)/lgh_litmus.cpp)
TB_HDRS     := $(wildcard $(TB_DIR)/*.h $(TB_REF_DIR)/*.h)
TB_RTL      := $(shell cat $(TB_FILELIST) $(TB_CHKLIST) | grep -v '^[-+]')
TB_CHECKERS := -f $(TB_CHKLIST)
TB_CFLAGS   := -std=c++17 -O2 -Wall -I$(abspath $(TB_DIR)) -I$(abspath $(TB_REF_DIR))
TB_VFLAGS   := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style --top-module lgh_lsu
TB_PLUSARGS := +verilator+rand+reset+2

TB_BIN_DEFAULT := $(TB_BUILD)/default/Vlgh_lsu
TB_BIN_MINIMAL := $(TB_BUILD)/minimal/Vlgh_lsu

.PHONY: tb-build test-top test-soak

tb-build: $(TB_BIN_DEFAULT) $(TB_BIN_MINIMAL)

$(TB_BIN_DEFAULT): $(TB_SRCS) $(TB_HDRS) $(TB_RTL) $(TB_FILELIST)
	@mkdir -p $(TB_BUILD)/default
	verilator $(TB_VFLAGS) -Mdir $(TB_BUILD)/default -f $(TB_FILELIST) $(TB_CHECKERS) \
	  $(TB_SRCS) -CFLAGS "$(TB_CFLAGS)" -o Vlgh_lsu > $(TB_BUILD)/default/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/default/build.log; exit 1; }

# The minimal build runs the same tests with the options cleared
$(TB_BIN_MINIMAL): $(TB_SRCS) $(TB_HDRS) $(TB_RTL) $(TB_FILELIST)
	@mkdir -p $(TB_BUILD)/minimal
	verilator $(TB_VFLAGS) $(TB_MINIMAL) -Mdir $(TB_BUILD)/minimal -f $(TB_FILELIST) \
	  $(TB_CHECKERS) $(TB_SRCS) -CFLAGS "$(TB_CFLAGS) -DLGH_TB_MINIMAL" -o Vlgh_lsu \
	  > $(TB_BUILD)/minimal/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/minimal/build.log; exit 1; }

test-top:
	@status=0; \
	for build in default minimal; do \
	  $(MAKE) --no-print-directory $(TB_BUILD)/$$build/Vlgh_lsu || status=1; \
	  bash $(TB_RUN) $(TB_BUILD)/$$build/Vlgh_lsu $(TB_LIST) $$build top "$(TB_PLUSARGS)" \
	    || status=1; \
	done; \
	exit $$status

test-soak:
	@status=0; \
	for build in default minimal; do \
	  $(MAKE) --no-print-directory $(TB_BUILD)/$$build/Vlgh_lsu || status=1; \
	  bash $(TB_RUN) $(TB_BUILD)/$$build/Vlgh_lsu $(TB_LIST) $$build soak "$(TB_PLUSARGS)" \
	    || status=1; \
	done; \
	exit $$status
