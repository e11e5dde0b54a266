# ----------------------------------------------------------------------------
# mutants.mk
# Mutant runs and table draws
# ----------------------------------------------------------------------------

BUILD         ?= build
MUTANT_DIR    := dv/mutants
MUTANT_COUNT  ?=
MUTANT_SEED   ?= lagginhorn
MUTANT_JOBS   ?= 1

.PHONY: mutants mutants-draw

mutants:
	@MUTANT_BUILD=$(abspath $(BUILD))/mutants bash $(MUTANT_DIR)/run.sh -j $(MUTANT_JOBS)

# Never in CI, because the table must be committed before any run
mutants-draw:
	@bash $(MUTANT_DIR)/draw.sh -s $(MUTANT_SEED) $(if $(MUTANT_COUNT),-n $(MUTANT_COUNT))
