# ----------------------------------------------------------------------------
# model.mk
# Murphi protocol models checked with rumur
# ----------------------------------------------------------------------------

MODEL_DIR   := dv/model
MODEL_BUILD := build/model
MODEL_NAMES := lgh_msg lgh_msg_lost lgh_pipe
MODEL_CC    := cc
MODEL_FLAGS := -O2 -mcx16

.PHONY: model
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .log,$(MODEL_NAMES)))

# One thread, so the run time matches the five-minute limit on one core.
# The checker exits non-zero on any error, and the grep fails a run that
# did not reach its final report.
$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	rumur --threads 1 --colour off --output $@ $<

# The message model again with ways lost to tag errors, at three harts and
# one line, because two lines with a lost way exceed the five-minute limit
$(MODEL_BUILD)/lgh_msg_lost.m: $(MODEL_DIR)/lgh_msg.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  HART_COUNT  *: \)2;/\13;/' \
	    -e 's/^\(  LINE_COUNT  *: \)2;/\11;/' \
	    -e 's/^\(  ERROR_LIMIT  *: \)0;/\12;/' $< > $@
	grep -q '^  ERROR_LIMIT *: 2;' $@

$(MODEL_BUILD)/lgh_msg_lost.c: $(MODEL_BUILD)/lgh_msg_lost.m
	rumur --threads 1 --colour off --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_FLAGS) -o $@ $< -lpthread

$(MODEL_BUILD)/%.log: $(MODEL_BUILD)/%.bin
	./$< > $@.tmp 2>&1 || (tail -n 40 $@.tmp; exit 1)
	grep -q "No error found" $@.tmp
	grep -E "states, .* rules fired" $@.tmp
	mv $@.tmp $@
