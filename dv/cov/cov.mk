# ----------------------------------------------------------------------------
# cov.mk
# Line, branch and cover-point coverage of the RTL
# ----------------------------------------------------------------------------

ifndef TB_VFLAGS
include dv/tb/tb.mk $(wildcard dv/unit/*/unit.mk)
endif

COV_DIR      := dv/cov
COV_BUILD    := build/cov
COV_TOPS     := default minimal
COV_UNITS    := coh lq sb sq up up-ecc dtlb ssp prefetch wmo
COV_HOOK_SV  := $(COV_DIR)/lgh_cov_dump.sv
COV_HOOK_CPP := $(abspath $(COV_DIR)/lgh_cov_dump.cpp)
COV_HOOK     := $(COV_HOOK_SV) $(COV_HOOK_CPP)
COV_VFLAGS   := --coverage-line --coverage-user
COV_REPORT   := $(COV_DIR)/cov_report.py
COV_EXCLUDE  := $(COV_DIR)/exclusions.txt
COV_MIN      := 90
COV_RUNS     := $(foreach top,$(COV_TOPS),$(COV_BUILD)/$(top)/tests.status) \
                $(foreach unit,$(COV_UNITS),$(COV_BUILD)/unit-$(unit)/tests.status)

# Each build binds the hook into its own top, written as it is built
cov_bind = mkdir -p $(dir $(1)) && echo 'bind $(2) lgh_cov_dump u_cov_dump ();' > $(1)

# The data of a failing run is kept, and its status is checked after the report
cov_run = rm -rf $(COV_BUILD)/$(1)/data && mkdir -p $(COV_BUILD)/$(1)/data && \
          status=0 && ( $(2) ) > $(COV_BUILD)/$(1)/tests.log 2>&1 || status=$$?; \
          echo $$status > $(COV_BUILD)/$(1)/tests.status; \
          echo "coverage run $(1): exit $$status"

cov_file = +verilator+coverage+file+$(abspath $(COV_BUILD))/$(1)/data/run

.PHONY: coverage cov-build cov-report

cov-build: $(foreach top,$(COV_TOPS),$(COV_BUILD)/$(top)/Vlgh_lsu) \
           $(COV_BUILD)/unit-coh/Vlgh_coh_tb $(COV_BUILD)/unit-lq/Vlgh_lq \
           $(COV_BUILD)/unit-sb/Vlgh_sb $(COV_BUILD)/unit-sq/Vlgh_sq_tb \
           $(COV_BUILD)/unit-up/Vlgh_up_tb $(COV_BUILD)/unit-up-ecc/Vlgh_up_tb \
           $(COV_BUILD)/unit-dtlb/Vlgh_dtlb_tb $(COV_BUILD)/unit-ssp/Vlgh_ssp_tb \
           $(COV_BUILD)/unit-prefetch/Vlgh_prefetch $(COV_BUILD)/unit-wmo/Vlgh_wmo_tb

# ----------------------------------------------------------------------------
# Top-level testbench
# ----------------------------------------------------------------------------

# The data of the previous model is removed with it
$(COV_BUILD)/%/Vlgh_lsu: $(TB_SRCS) $(TB_HDRS) $(TB_RTL) $(TB_FILELIST) $(COV_HOOK)
	@rm -rf $(COV_BUILD)/$*/data
	@$(call cov_bind,$(COV_BUILD)/$*/lgh_cov_bind.sv,lgh_lsu)
	+verilator $(TB_VFLAGS) --build $(COV_VFLAGS) $(if $(filter minimal,$*),$(TB_MINIMAL)) \
	  -Mdir $(COV_BUILD)/$* -f $(TB_FILELIST) $(TB_CHECKERS) \
	  $(COV_HOOK_SV) $(COV_BUILD)/$*/lgh_cov_bind.sv $(TB_SRCS) $(COV_HOOK_CPP) \
	  -CFLAGS "$(TB_CFLAGS) $(if $(filter minimal,$*),-DLGH_TB_MINIMAL)" -o Vlgh_lsu \
	  > $(COV_BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/$*/build.log; exit 1; }

# One top-level model is built at a time to bound the memory of the build
$(COV_BUILD)/minimal/Vlgh_lsu: | $(COV_BUILD)/default/Vlgh_lsu

# Every listed test is a job of its own with its own data, and runs again
# only when its model is built again or its status is removed
define cov_top_rules
$(COV_BUILD)/$(1)/logs-top/%.log.status: $(COV_BUILD)/$(1)/Vlgh_lsu
	@rm -f $(COV_BUILD)/$(1)/data/$$*-*.dat && mkdir -p $(COV_BUILD)/$(1)/data
	@bash $(TB_RUN) run $$< $$* 1 \
	  "$(TB_PLUSARGS) +verilator+coverage+file+$(abspath $(COV_BUILD))/$(1)/data/$$*"
	@echo "coverage run $(1) $$*: exit $$$$(cat $$@)"

$(COV_BUILD)/$(1)/tests.status: $(foreach job,$(call tb_jobs,$(1)),$(COV_BUILD)/$(1)/logs-top/$(job).log.status)
	@status=0; bash $(TB_RUN) summary $(COV_BUILD)/$(1)/logs-top $(TB_LIST) $(1) top \
	  > $(COV_BUILD)/$(1)/tests.log 2>&1 || status=$$$$?; \
	echo $$$$status > $$@; \
	echo "coverage run $(1): exit $$$$status"
endef
$(foreach top,$(COV_TOPS),$(eval $(call cov_top_rules,$(top))))

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------

$(COV_BUILD)/unit-coh/Vlgh_coh_tb: $(COH_SOURCES) $(COH_CPP) $(COH_HEADERS) $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-coh/lgh_cov_bind.sv,lgh_coh_tb)
	+verilator --cc --exe --build --assert -Wno-fatal $(COV_VFLAGS) \
	  --top-module lgh_coh_tb --Mdir $(COV_BUILD)/unit-coh \
	  -CFLAGS "-O1 -std=c++17 -I$(abspath $(COH_UNIT_DIR))" \
	  $(COH_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-coh/lgh_cov_bind.sv \
	  $(foreach file,$(COH_CPP),$(abspath $(file))) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-coh/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-coh/build.log; exit 1; }

$(COV_BUILD)/unit-lq/Vlgh_lq: $(LQ_SOURCES) $(LQ_UNIT_DIR)/lq_test.cpp dv/tb/lgh_tb_bits.h \
                              $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-lq/lgh_cov_bind.sv,lgh_lq)
	+verilator --cc --exe --build --assert -Wno-fatal $(COV_VFLAGS) \
	  --top-module lgh_lq --Mdir $(COV_BUILD)/unit-lq -CFLAGS "$(LQ_CFLAGS)" \
	  $(LQ_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-lq/lgh_cov_bind.sv \
	  $(abspath $(LQ_UNIT_DIR)/lq_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-lq/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-lq/build.log; exit 1; }

$(COV_BUILD)/unit-sb/Vlgh_sb: $(SB_SOURCES) $(LQ_UNIT_DIR)/sb_test.cpp dv/tb/lgh_tb_bits.h \
                              $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-sb/lgh_cov_bind.sv,lgh_sb)
	+verilator --cc --exe --build --assert -Wno-fatal $(COV_VFLAGS) \
	  --top-module lgh_sb --Mdir $(COV_BUILD)/unit-sb -CFLAGS "$(LQ_CFLAGS)" \
	  $(SB_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-sb/lgh_cov_bind.sv \
	  $(abspath $(LQ_UNIT_DIR)/sb_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-sb/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-sb/build.log; exit 1; }

$(COV_BUILD)/unit-sq/Vlgh_sq_tb: $(SQ_SOURCES) $(SQ_UNIT_DIR)/sq_test.cpp $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-sq/lgh_cov_bind.sv,lgh_sq_tb)
	+verilator --cc --exe --build --assert -Wno-fatal $(COV_VFLAGS) \
	  --top-module lgh_sq_tb --Mdir $(COV_BUILD)/unit-sq -CFLAGS "-O1 -std=c++17" \
	  $(SQ_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-sq/lgh_cov_bind.sv \
	  $(abspath $(SQ_UNIT_DIR)/sq_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-sq/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-sq/build.log; exit 1; }

$(COV_BUILD)/unit-up/Vlgh_up_tb: $(UP_SOURCES) $(UP_UNIT_DIR)/up_test.cpp $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-up/lgh_cov_bind.sv,lgh_up_tb)
	+verilator --cc --exe --build --assert -Wno-fatal $(COV_VFLAGS) \
	  --top-module lgh_up_tb --Mdir $(COV_BUILD)/unit-up -CFLAGS "-O1 -std=c++17" \
	  $(UP_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-up/lgh_cov_bind.sv \
	  $(abspath $(UP_UNIT_DIR)/up_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-up/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-up/build.log; exit 1; }

$(COV_BUILD)/unit-up-ecc/Vlgh_up_tb: $(UP_SOURCES) $(UP_UNIT_DIR)/ecc_test.cpp $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-up-ecc/lgh_cov_bind.sv,lgh_up_tb)
	+verilator --cc --exe --build --assert -Wno-fatal $(COV_VFLAGS) \
	  --top-module lgh_up_tb --Mdir $(COV_BUILD)/unit-up-ecc -CFLAGS "-O1 -std=c++17" \
	  $(UP_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-up-ecc/lgh_cov_bind.sv \
	  $(abspath $(UP_UNIT_DIR)/ecc_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-up-ecc/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-up-ecc/build.log; exit 1; }

$(COV_BUILD)/unit-dtlb/Vlgh_dtlb_tb: $(DTLB_SOURCES) $(DTLB_UNIT_DIR)/dtlb_test.cpp $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-dtlb/lgh_cov_bind.sv,lgh_dtlb_tb)
	+verilator --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
	  $(COV_VFLAGS) --top-module lgh_dtlb_tb --Mdir $(COV_BUILD)/unit-dtlb \
	  -CFLAGS "-O1 -std=c++17" \
	  $(DTLB_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-dtlb/lgh_cov_bind.sv \
	  $(abspath $(DTLB_UNIT_DIR)/dtlb_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-dtlb/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-dtlb/build.log; exit 1; }

$(COV_BUILD)/unit-ssp/Vlgh_ssp_tb: $(SSP_SOURCES) $(SSP_UNIT_DIR)/ssp_test.cpp $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-ssp/lgh_cov_bind.sv,lgh_ssp_tb)
	+verilator --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
	  $(COV_VFLAGS) --top-module lgh_ssp_tb --Mdir $(COV_BUILD)/unit-ssp \
	  -CFLAGS "-O1 -std=c++17" \
	  $(SSP_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-ssp/lgh_cov_bind.sv \
	  $(abspath $(SSP_UNIT_DIR)/ssp_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-ssp/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-ssp/build.log; exit 1; }

$(COV_BUILD)/unit-prefetch/Vlgh_prefetch: $(PF_SOURCES) $(PF_UNIT_DIR)/prefetch_test.cpp $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-prefetch/lgh_cov_bind.sv,lgh_prefetch)
	+verilator --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
	  $(COV_VFLAGS) --top-module lgh_prefetch --Mdir $(COV_BUILD)/unit-prefetch \
	  -CFLAGS "-O1 -std=c++17" \
	  $(PF_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-prefetch/lgh_cov_bind.sv \
	  $(abspath $(PF_UNIT_DIR)/prefetch_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-prefetch/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-prefetch/build.log; exit 1; }

$(COV_BUILD)/unit-wmo/Vlgh_wmo_tb: $(WMO_SOURCES) $(WMO_UNIT_DIR)/wmo_test.cpp $(COV_HOOK)
	@$(call cov_bind,$(COV_BUILD)/unit-wmo/lgh_cov_bind.sv,lgh_wmo_tb)
	+verilator --cc --exe --build --assert -Wno-fatal $(COV_VFLAGS) \
	  --top-module lgh_wmo_tb --Mdir $(COV_BUILD)/unit-wmo -CFLAGS "-O1 -std=c++17" \
	  $(WMO_SOURCES) $(COV_HOOK_SV) $(COV_BUILD)/unit-wmo/lgh_cov_bind.sv \
	  $(abspath $(WMO_UNIT_DIR)/wmo_test.cpp) $(COV_HOOK_CPP) \
	  > $(COV_BUILD)/unit-wmo/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/unit-wmo/build.log; exit 1; }

# Same seeds and arguments as the unit runs
$(COV_BUILD)/unit-coh/tests.status: $(COV_BUILD)/unit-coh/Vlgh_coh_tb
	@$(call cov_run,unit-coh,\
	  for seed in $(COH_SEEDS); do \
	    $< $(COH_PLUSARGS) +verilator+seed+$$seed $(call cov_file,unit-coh) \
	      $(COH_RANDOM) $$seed || exit 1; \
	  done; \
	  $< $(COH_PLUSARGS) $(call cov_file,unit-coh) $(COH_DIRECTED) 1)

$(COV_BUILD)/unit-lq/tests.status: $(COV_BUILD)/unit-lq/Vlgh_lq
	@$(call cov_run,unit-lq,\
	  for seed in $(LQ_SEEDS); do $< $$seed $(call cov_file,unit-lq) || exit 1; done)

$(COV_BUILD)/unit-sb/tests.status: $(COV_BUILD)/unit-sb/Vlgh_sb
	@$(call cov_run,unit-sb,\
	  for seed in $(LQ_SEEDS); do $< $$seed $(call cov_file,unit-sb) || exit 1; done)

$(COV_BUILD)/unit-wmo/tests.status: $(COV_BUILD)/unit-wmo/Vlgh_wmo_tb
	@$(call cov_run,unit-wmo,\
	  for seed in $(WMO_SEEDS); do $< $$seed $(call cov_file,unit-wmo) || exit 1; done)

$(COV_BUILD)/unit-sq/tests.status: $(COV_BUILD)/unit-sq/Vlgh_sq_tb
	@$(call cov_run,unit-sq,\
	  for seed in $(SQ_SEEDS); do $< $$seed $(call cov_file,unit-sq) || exit 1; done)

$(COV_BUILD)/unit-up/tests.status: $(COV_BUILD)/unit-up/Vlgh_up_tb
	@$(call cov_run,unit-up,\
	  for seed in $(UP_SEEDS); do $< $$seed $(call cov_file,unit-up) || exit 1; done)

$(COV_BUILD)/unit-up-ecc/tests.status: $(COV_BUILD)/unit-up-ecc/Vlgh_up_tb
	@$(call cov_run,unit-up-ecc,$< $(call cov_file,unit-up-ecc))

$(COV_BUILD)/unit-dtlb/tests.status: $(COV_BUILD)/unit-dtlb/Vlgh_dtlb_tb
	@$(call cov_run,unit-dtlb,\
	  for seed in $(DTLB_SEEDS); do \
	    $< $$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(call cov_file,unit-dtlb) \
	      || exit 1; \
	  done)

$(COV_BUILD)/unit-ssp/tests.status: $(COV_BUILD)/unit-ssp/Vlgh_ssp_tb
	@$(call cov_run,unit-ssp,\
	  for seed in $(SSP_SEEDS); do \
	    $< $$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(call cov_file,unit-ssp) \
	      || exit 1; \
	  done)

$(COV_BUILD)/unit-prefetch/tests.status: $(COV_BUILD)/unit-prefetch/Vlgh_prefetch
	@$(call cov_run,unit-prefetch,\
	  for seed in $(PF_SEEDS); do \
	    $< $$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(call cov_file,unit-prefetch) \
	      || exit 1; \
	  done)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------

coverage: $(COV_RUNS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cov-report

# Each build is reported with the unit data, which has no build of its own.
# The data already written is merged and reported, and nothing is run. A top
# takes the data of the jobs now listed from its own folder, and every job
# must have written some.
COV_UNIT_DATA = $(foreach unit,$(COV_UNITS),$(COV_BUILD)/unit-$(unit)/data)

cov-report:
	@status=0; \
	$(foreach top,$(COV_TOPS),jobs_$(top)='$(call tb_jobs,$(top))';) \
	for top in $(COV_TOPS); do \
	  out=$(COV_BUILD)/report-$$top; \
	  rm -rf $$out && mkdir -p $$out; \
	  listed=jobs_$$top; data=""; \
	  for job in $${!listed}; do \
	    files="$$(find $(COV_BUILD)/$$top/data -name "$$job-*.dat" 2>/dev/null | sort || true)"; \
	    [ -n "$$files" ] || { echo "FAIL coverage: no coverage data of $$top $$job"; status=1; }; \
	    data="$$data $$files"; \
	  done; \
	  if [ -z "$${data// /}" ]; then \
	    echo "FAIL coverage: no coverage data was written for $$top"; status=1; continue; \
	  fi; \
	  data="$$data $$(find $(COV_UNIT_DATA) -name '*.dat' 2>/dev/null | sort)"; \
	  verilator_coverage --write $$out/merged.dat $$data; \
	  verilator_coverage --write-info $$out/merged.info $$out/merged.dat; \
	  verilator_coverage --annotate $$out/annotated $$out/merged.dat > /dev/null; \
	  echo "coverage of the $$top build"; \
	  python3 $(COV_REPORT) --info $$out/merged.info --data $$out/merged.dat \
	    --exclude $(COV_EXCLUDE) --minimum $(COV_MIN) --build $$top > $$out/report.txt || status=1; \
	  cat $$out/report.txt; \
	  echo; \
	done; \
	for run in $(COV_RUNS); do \
	  if [ ! -f $$run ] || [ "$$(cat $$run)" != 0 ]; then \
	    echo "FAIL coverage: a run failed or did not run, see $$(dirname $$run)/tests.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
