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
TB_PROBES   := $(TB_DIR)/lgh_tb_probe.vlt
TB_CONFIGS  := default minimal
TB_MINIMAL  := -GSTORE_SET_EN=0 -GPREFETCH_EN=0 -GECC_EN=0 -GMISALIGN_EN=0 -GSTORE_PIPE2_EN=0

TB_SRCS     := $(abspath $(wildcard $(TB_DIR)/*.cpp)) \
               $(abspath $(TB_REF_DIR)/lgh_tso_model.cpp \
                         $(TB_REF_DIR)/lgh_tso_checker.cpp \
                         $(TB_REF_DIR)/lgh_litmus.cpp)
TB_HDRS     := $(wildcard $(TB_DIR)/*.h $(TB_REF_DIR)/*.h)
TB_RTL      := $(shell cat $(TB_FILELIST) $(TB_CHKLIST) | grep -v '^[-+]')
TB_CHECKERS := -f $(TB_CHKLIST) $(TB_PROBES)
TB_CFLAGS   := -std=c++17 -Wall -I$(abspath $(TB_DIR)) -I$(abspath $(TB_REF_DIR)) \
               $(addprefix -D,$(SIZE_DEFINES))
TB_VFLAGS   := --cc --exe --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style --top-module lgh_lsu $(addprefix +define+,$(SIZE_DEFINES))
TB_PLUSARGS := +verilator+rand+reset+2

# Generated model code is compiled at -O1, which halves its compile time
# against -O2 and simulates no slower
TB_OPT      := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

tb_params   = $(if $(filter minimal,$(1)),$(TB_MINIMAL))
tb_defines  = $(if $(filter minimal,$(1)),-DLGH_TB_MINIMAL)

# Test jobs of one configuration as name-seed, from the list
tb_jobs     = $(shell awk '!/^\#/ && NF >= 4 && ($$4 == "all" || $$4 == "$(1)") \
                { print $$1 "-" $$2 }' $(TB_LIST))
tb_status   = $(foreach job,$(call tb_jobs,$(1)),$(TB_BUILD)/$(1)/logs-top/$(job).log.status)

TB_BINS     := $(foreach config,$(TB_CONFIGS),$(TB_BUILD)/$(config)/Vlgh_lsu)

.PHONY: tb-build test-top test-top-one test-soak regress regress-runs regress-summary
.PRECIOUS: $(TB_BUILD)/%/Vlgh_lsu.mk

tb-build: $(TB_BINS)

# ----------------------------------------------------------------------------
# Build, once per configuration
# ----------------------------------------------------------------------------

# The model is generated again only when the RTL or the set of testbench
# sources changes. An edit to a testbench source recompiles that file alone.
$(TB_BUILD)/sources.txt: force
	@$(call stamp,$(TB_SRCS),$@)

# The queue sizes reach the RTL and the C++ alike, and a change of sizes in
# one build folder generates the model again
$(TB_BUILD)/sizes.txt: force
	@$(call stamp,$(SIZE_DEFINES),$@)

$(TB_BUILD)/%/Vlgh_lsu.mk: $(TB_RTL) $(TB_FILELIST) $(TB_CHKLIST) $(TB_PROBES) $(TB_BUILD)/sources.txt \
                           $(TB_BUILD)/sizes.txt
	@mkdir -p $(@D)
	verilator $(TB_VFLAGS) $(call tb_params,$*) -Mdir $(@D) -f $(TB_FILELIST) $(TB_CHECKERS) \
	  $(TB_SRCS) -CFLAGS "$(TB_CFLAGS) $(call tb_defines,$*)" -o Vlgh_lsu \
	  > $(@D)/verilate.log 2>&1 || { tail -40 $(@D)/verilate.log; exit 1; }

$(TB_BUILD)/%/Vlgh_lsu: $(TB_BUILD)/%/Vlgh_lsu.mk $(TB_SRCS) $(TB_HDRS)
	+@$(MAKE) --no-print-directory -C $(@D) -f Vlgh_lsu.mk $(TB_OPT) Vlgh_lsu \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------

# Every listed test of every configuration is its own job, so the tests of
# both builds share the job slots of make -j
define tb_config_rules
$(TB_BUILD)/$(1)/logs-top/%.log.status: $(TB_BUILD)/$(1)/Vlgh_lsu force
	@bash $(TB_RUN) run $$< $$* 1 "$(TB_PLUSARGS)"
endef
$(foreach config,$(TB_CONFIGS),$(eval $(call tb_config_rules,$(config))))

# The highest summary code is kept, so that a time-out (3) reaches the caller
test-top: $(foreach config,$(TB_CONFIGS),$(call tb_status,$(config)))
	@status=0; \
	for config in $(TB_CONFIGS); do \
	  bash $(TB_RUN) summary $(TB_BUILD)/$$config/logs-top $(TB_LIST) $$config top || \
	    { code=$$?; [ $$code -le $$status ] || status=$$code; }; \
	done; \
	exit $$status

# One test of one configuration, as the mutant rows of units without a unit
# test run it (TB_TEST=name, TB_CONFIG=default). A test listed with several
# seeds runs its first seed of that build. The summary reads a copy of the
# list without the other seeds, so that their status files are not judged.
TB_TEST     ?=
TB_CONFIG   ?= default
test-top-one: $(TB_BUILD)/$(TB_CONFIG)/Vlgh_lsu
	@test -n "$(TB_TEST)" || { echo "test-top-one needs TB_TEST"; exit 1; }
	@list=$(TB_BUILD)/$(TB_CONFIG)/tests-$(TB_TEST).list; \
	awk -v name="$(TB_TEST)" -v config="$(TB_CONFIG)" \
	  '$$1 == name && ($$4 == "all" || $$4 == config) && kept++ { next } { print }' $(TB_LIST) > $$list; \
	job=$$(awk -v name="$(TB_TEST)" -v config="$(TB_CONFIG)" \
	  '$$1 == name && ($$4 == "all" || $$4 == config) { print $$1 "-" $$2 }' $$list); \
	test -n "$$job" || { echo "test $(TB_TEST) of build $(TB_CONFIG) is not in $(TB_LIST)"; exit 1; }; \
	bash $(TB_RUN) run $< $$job 1 "$(TB_PLUSARGS)"; \
	bash $(TB_RUN) summary $(TB_BUILD)/$(TB_CONFIG)/logs-top $$list $(TB_CONFIG) top "$(TB_TEST)"

test-soak: tb-build
	@status=0; \
	for config in $(TB_CONFIGS); do \
	  bash $(TB_RUN) $(TB_BUILD)/$$config/Vlgh_lsu $(TB_LIST) $$config soak "$(TB_PLUSARGS)" \
	    || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Seed sweep of the random tests, outside CI
# ----------------------------------------------------------------------------

REGRESS_SEEDS ?= 200
REGRESS_START ?= 1
REGRESS_DIR   ?= build/regress
REGRESS_TESTS ?= tso_random_2 tso_random_4 tso_atomics ecc_random_tso ecc_tag_tso \
                 misalign_tso ssp_tso_2 ssp_tso_4 pf_tso_streams \
                 wmo_random_2 wmo_random_4 wmo_atomics \
                 zabha_lanes_2 zabha_lanes_4 cas_lock_2 cas_lock_4 cas_pairs_2 cas_pairs_4
REGRESS_LIST  := $(shell seq $(REGRESS_START) $$(($(REGRESS_START) + $(REGRESS_SEEDS) - 1)))

# Jobs go seed by seed across every test and build, so that a sweep cut short
# has run each test about equally often
regress_status = $(foreach seed,$(REGRESS_LIST),$(foreach test,$(REGRESS_TESTS), \
                   $(foreach config,$(TB_CONFIGS), \
                     $(REGRESS_DIR)/$(config)/logs-regress/$(test)-$(seed).log.status)))

# The sweep runs a copy of each binary, renamed into place, so that a rebuild
# while the sweep runs does not mix revisions within one sweep. A job whose
# status is newer than the copy is not run again.
$(REGRESS_DIR)/%/Vlgh_lsu: $(TB_BUILD)/%/Vlgh_lsu
	@mkdir -p $(@D)
	cp $< $@.new && mv $@.new $@

define regress_config_rules
$(REGRESS_DIR)/$(1)/logs-regress/%.log.status: $(REGRESS_DIR)/$(1)/Vlgh_lsu
	@bash $(TB_RUN) run $$< $$* 1 "$(TB_PLUSARGS)" regress
endef
$(foreach config,$(TB_CONFIGS),$(eval $(call regress_config_rules,$(config))))

# The copies are made by a make of their own first. Otherwise the runs of the
# build whose model finishes first take every job slot, and the other build's
# runs wait until that whole sweep has ended.
regress:
	+@$(MAKE) --no-print-directory $(foreach config,$(TB_CONFIGS),$(REGRESS_DIR)/$(config)/Vlgh_lsu)
	+@$(MAKE) --no-print-directory regress-runs
	@$(MAKE) --no-print-directory regress-summary

regress-runs: $(regress_status)

regress-summary:
	@status=0; \
	for config in $(TB_CONFIGS); do \
	  bash $(TB_RUN) sweep $(REGRESS_DIR)/$$config/logs-regress $(TB_LIST) $$config \
	    $(REGRESS_START) $(REGRESS_SEEDS) $(REGRESS_TESTS) || status=1; \
	done; \
	exit $$status
