# ----------------------------------------------------------------------------
# Makefile
# Lint, elaboration, tests and protocol models
# ----------------------------------------------------------------------------

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD       ?= build
TOP         := lgh_lsu
FILELIST    := rtl/lgh_lsu.f
CHECKLIST   := rtl/lgh_chk.f
MIN_PARAMS  := -GSTORE_SET_EN=0 -GPREFETCH_EN=0 -GECC_EN=0 -GMISALIGN_EN=0 -GSTORE_PIPE2_EN=0
BUILDS      := default minimal
params      = $(if $(filter minimal,$(1)),$(MIN_PARAMS),)

# Queue sizes. The reduced sizes serve the layout and netlist runs of the
# large units, and every other target takes the full sizes.
SIZES          ?= full
SIZES_REDUCED  := LGH_LQ_N=16 LGH_SQ_N=12 LGH_SB_N=4 LGH_MSHR_N=4 LGH_WB_N=2 LGH_TLB_N=16
SIZE_DEFINES   := $(if $(filter reduced,$(SIZES)),$(SIZES_REDUCED))
export SIZE_DEFINES
vl_sizes       = $(addprefix +define+,$(1))
sv_sizes       = $(addprefix -D,$(1))

# A stamp file takes a new time only when its text changes
stamp          = mkdir -p $(dir $(2)) && echo '$(1)' | cmp -s - $(2) || echo '$(1)' > $(2)

# ----------------------------------------------------------------------------
# Compiler cache
# ----------------------------------------------------------------------------

# Verilator's makefiles put OBJCACHE in front of every compile. The base
# directory makes the cache entries of the mutant copies match those of the
# tree they were copied from.
#
# The precompiled header is generated just before it is compiled, and ccache
# would compile a header that new afresh. Its bytes then differ from the
# cached copy, and every model file that includes it misses, so the mtime and
# ctime checks are relaxed. Every input is still hashed by content.
OBJCACHE    ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
export OBJCACHE
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all lint lint-reduced elab test model clean force

all: lint test elab

force:

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILDS)) $(if $(SIZE_DEFINES),,lint-reduced)

# Build, size defines and label
define lint_run
	@echo "lint verilator $(3)"
	@verilator --lint-only -Wall --top-module $(TOP) $(call params,$(1)) $(call vl_sizes,$(2)) \
	  -f $(FILELIST) -f $(CHECKLIST)
	@echo "lint slang $(3)"
	@slang -q -Wextra -Werror --top $(TOP) $(call params,$(1)) $(call sv_sizes,$(2)) \
	  -f $(FILELIST) -f $(CHECKLIST)
endef

lint-%:
	$(call lint_run,$*,$(SIZE_DEFINES),$*)

# Both builds at the reduced sizes as well, which SIZES=reduced lints already
lint-reduced: $(addprefix lint-reduced-,$(BUILDS))

lint-reduced-%:
	$(call lint_run,$*,$(SIZES_REDUCED),$* reduced)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab yosys $*"
	@ELAB_PARAMS="$(call params,$*)" ELAB_DEFINES="$(call sv_sizes,$(SIZE_DEFINES))" yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

include dv/tb/ref/ref.mk
include dv/tb/tb.mk
include $(wildcard dv/unit/*/unit.mk)

UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,unit-%,$(wildcard dv/unit/*/unit.mk))

include dv/cov/cov.mk
include dv/mutants/mutants.mk

test: test-ref $(UNIT_TESTS) test-top

# ----------------------------------------------------------------------------
# Protocol models, synthesis and layout, outside CI
# ----------------------------------------------------------------------------

include dv/model/model.mk
include syn/syn.mk
include dv/gate/gate.mk
include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)
