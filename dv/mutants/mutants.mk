# ----------------------------------------------------------------------------
# mutants.mk
# Mutant runs and table draws
# ----------------------------------------------------------------------------

BUILD         ?= build
MUTANT_DIR    := dv/mutants
MUTANT_COUNT  ?=
MUTANT_SEED   ?= lagginhorn
MUTANT_SINCE  ?=
MUTANT_FILES  ?=
MUTANT_JOBS   ?= 1

.PHONY: mutants mutants-draw mutants-prove

# The unmutated builds come first, so that every copy finds its unchanged
# objects in the compiler cache. A row marked equivalent counts only with its
# proof passing in the same run.
mutants: $(UNIT_BINS) tb-build mutants-prove
	+@MUTANT_BUILD=$(abspath $(BUILD))/mutants bash $(MUTANT_DIR)/run.sh -j $(MUTANT_JOBS)

# Never in CI, because the table must be committed before any run. A draw
# leaves out lgh_lsu.sv and lgh_pkg.sv unless MUTANT_FILES names the files.
mutants-draw:
	@bash $(MUTANT_DIR)/draw.sh -s $(MUTANT_SEED) $(if $(MUTANT_COUNT),-n $(MUTANT_COUNT)) \
	  $(if $(MUTANT_SINCE),-d $(MUTANT_SINCE)) $(addprefix -f ,$(MUTANT_FILES))

# Equivalence proofs of every row marked equivalent. prove.sh fails a row
# whose proof is not an eqy script.
mutants-prove:
	@for id in $$(awk -F'\t' '$$9 ~ /^equivalent/ { print $$1 }' $(MUTANT_DIR)/mutants.tsv); do \
	  MUTANT_BUILD=$(abspath $(BUILD))/mutants bash $(MUTANT_DIR)/prove.sh $$id || exit 1; \
	done
