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
MIN_PARAMS  := -GSTORE_SET_EN=0 -GPREFETCH_EN=0 -GECC_EN=0 -GMISALIGN_EN=0
BUILDS      := default minimal
params      = $(if $(filter minimal,$(1)),$(MIN_PARAMS),)

.PHONY: all lint elab test model clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint:
	@for build in $(BUILDS); do \
	  params="$$( [ $$build = minimal ] && echo '$(MIN_PARAMS)' || true )"; \
	  echo "lint verilator $$build"; \
	  verilator --lint-only -Wall --top-module $(TOP) $$params -f $(FILELIST) -f $(CHECKLIST); \
	  echo "lint slang $$build"; \
	  slang -q -Wextra -Werror --top $(TOP) $$params -f $(FILELIST) -f $(CHECKLIST); \
	done

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(BUILDS); do \
	  params="$$( [ $$build = minimal ] && echo '$(MIN_PARAMS)' || true )"; \
	  echo "elab yosys $$build"; \
	  ELAB_PARAMS="$$params" yosys -q -l $(BUILD)/elab/$$build.log -c syn/elab.tcl; \
	done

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
include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)
