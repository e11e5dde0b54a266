# ----------------------------------------------------------------------------
# model.mk
# Murphi protocol models checked with rumur
# ----------------------------------------------------------------------------

MODEL_DIR   := dv/model
MODEL_BUILD := build/model
MODEL_NAMES := lgh_msg lgh_msg_lost lgh_pipe lgh_pipe_scrub lgh_wmo lgh_cas lgh_pair lgh_fast
MODEL_BROKEN := lgh_msg_broken_retire \
                lgh_wmo_broken_w1 lgh_wmo_broken_w2 lgh_wmo_broken_w3 \
                lgh_cas_broken_z1 lgh_cas_broken_z2 lgh_cas_broken_z3 \
                lgh_pair_broken_drain lgh_pair_broken_order lgh_fast_broken_window
MODEL_CC    := cc
MODEL_FLAGS := -O2 -mcx16

.PHONY: model
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .log,$(MODEL_NAMES))) \
       $(addprefix $(MODEL_BUILD)/,$(addsuffix .cex,$(MODEL_BROKEN)))

# One thread, so the run time matches the five-minute limit on one core.
# The checker exits non-zero on any error, and the grep fails a run that
# did not reach its final report.
$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	rumur --threads 1 --colour off --output $@ $<

# The message model again with ways lost to tag errors, at three harts and
# one line, because two lines with a lost way exceed the five-minute limit.
# The two covers that need a second line are removed.
$(MODEL_BUILD)/lgh_msg_lost.m: $(MODEL_DIR)/lgh_msg.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  HART_COUNT  *: \)2;/\13;/' \
	    -e 's/^\(  LINE_COUNT  *: \)2;/\11;/' \
	    -e 's/^\(  ERROR_LIMIT  *: \)0;/\12;/' \
	    -e '/^cover "a CompAck waits behind a snoop answer"/,/^  endexists;/d' \
	    -e '/^cover "a Get is open beside a queued CompAck"/,/^  endexists;/d' $< > $@
	grep -q '^  ERROR_LIMIT *: 2;' $@
	grep -q '^cover "an Upgrade waits for the CompAck of its line"' $@
	! grep -q '^cover "a CompAck waits behind' $@
	! grep -q '^cover "a Get is open beside' $@

$(MODEL_BUILD)/lgh_msg_lost.c: $(MODEL_BUILD)/lgh_msg_lost.m
	rumur --threads 1 --colour off --output $@ $<

# The pipeline model again with scrubs of B beside its ownership request.
# Scrubs and the liveness check together take the run past five minutes, so
# this run checks the invariants and deadlock only, and the base run checks
# liveness without scrubs.
$(MODEL_BUILD)/lgh_pipe_scrub.m: $(MODEL_DIR)/lgh_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  SCRUBS  *: \)false;/\1true;/' \
	    -e '/^liveness "every run completes"/,/^  finished();/d' $< > $@
	grep -q '^  SCRUBS *: true;' $@
	! grep -q '^liveness' $@

$(MODEL_BUILD)/lgh_pipe_scrub.c: $(MODEL_BUILD)/lgh_pipe_scrub.m
	rumur --threads 1 --colour off --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_FLAGS) -o $@ $< -lpthread

$(MODEL_BUILD)/%.log: $(MODEL_BUILD)/%.bin
	./$< > $@.tmp 2>&1 || (tail -n 40 $@.tmp; exit 1)
	grep -q "No error found" $@.tmp
	grep -E "states, .* rules fired" $@.tmp
	mv $@.tmp $@

# The message model with an MSHR that retires when its install queues the
# CompAck, so its line and index are free while the CompAck waits
$(MODEL_BUILD)/lgh_msg_broken_retire.m: $(MODEL_DIR)/lgh_msg.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  BUSY_UNTIL_SENT  *: \)true;/\1false;/' $< > $@
	grep -q '^  BUSY_UNTIL_SENT *: false;' $@

# The squash model with the rules of the first RVWMO plan, each of which
# must fail. W1 counts every older load without its value as a blocker, so
# the relaxed MP outcome is never reached. W2 gives a merged load its value
# at the install, and W3 gives a split load its value after its first half.
$(MODEL_BUILD)/lgh_wmo_broken_w1.m: $(MODEL_DIR)/lgh_wmo.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  return !has_value(j)\) & (!address_known(j) | touches(j, l));/\1;/' $< > $@
	grep -q '^  return !has_value(j);' $@

$(MODEL_BUILD)/lgh_wmo_broken_w2.m: $(MODEL_DIR)/lgh_wmo.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(    if h < halves(i) & \)half\[i\]\[h\] != H_READ then/\1!armed(half[i][h]) then/' $< > $@
	grep -q '^    if h < halves(i) & !armed(half\[i\]\[h\]) then' $@

$(MODEL_BUILD)/lgh_wmo_broken_w3.m: $(MODEL_DIR)/lgh_wmo.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(    if h\) < halves(i) \(& half\[i\]\[h\] != H_READ then\)/\1 = 0 \2/' $< > $@
	grep -q '^    if h = 0 & half\[i\]\[h\] != H_READ then' $@

# The AMOCAS model with the faults of the first plan. Z1 takes each entry of
# the group out of the SQ as it passes the head, Z2 matches a Q entry on its
# low doubleword only, and Z3 hands the AMOCAS over with its own data alone.
$(MODEL_BUILD)/lgh_cas_broken_z1.m: $(MODEL_DIR)/lgh_cas.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  return sq\[p\]\.owner != NO_OP\);/\1 \& !handed(p);/' $< > $@
	grep -q '^  return sq\[p\]\.owner != NO_OP & !handed(p);' $@

$(MODEL_BUILD)/lgh_cas_broken_z2.m: $(MODEL_DIR)/lgh_cas.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  return !load_high\) | operands = 3;/\1;/' $< > $@
	grep -q '^  return !load_high;' $@

$(MODEL_BUILD)/lgh_cas_broken_z3.m: $(MODEL_DIR)/lgh_cas.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^  & group_has_data()$$/  \& sq[position[OP_CAS]].has_data/' $< > $@
	grep -q '^  & sq\[position\[OP_CAS\]\]\.has_data$$' $@

# The pair model with a merge that ignores the drain starting in the same
# cycle, and with the older store of a pair written over the younger one
$(MODEL_BUILD)/lgh_pair_broken_drain.m: $(MODEL_DIR)/lgh_pair.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(                  & sb\[youngest_at\]\.state = SB_OPEN\)$$/\1;/' \
	    -e '/^                  & !(start & youngest_at = 0);$$/d' $< > $@
	grep -q '^                  & sb\[youngest_at\]\.state = SB_OPEN;$$' $@

$(MODEL_BUILD)/lgh_pair_broken_order.m: $(MODEL_DIR)/lgh_pair.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^      write_word(sb\[youngest_at\], head);$$/      write_word(sb[youngest_at], head + count - 1);/' \
	    -e 's/^        write_word(sb\[youngest_at\], head + 1);$$/        write_word(sb[youngest_at], head);/' $< > $@
	grep -q '^      write_word(sb\[youngest_at\], head + count - 1);$$' $@

# The fast-path model with a commit allowed in the cycle after the result
# and a load marked in LT or LM still taking the fast path
$(MODEL_BUILD)/lgh_fast_broken_window.m: $(MODEL_DIR)/lgh_fast.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  COMMIT_WAIT   : \)2;/\11;/' \
	    -e 's/^\(  FAST_UNMARKED : \)true;/\1false;/' $< > $@
	grep -q '^  COMMIT_WAIT   : 1;' $@
	grep -q '^  FAST_UNMARKED : false;' $@

$(addprefix $(MODEL_BUILD)/,$(addsuffix .c,$(MODEL_BROKEN))): %.c: %.m
	rumur --threads 1 --colour off --output $@ $<

$(MODEL_BUILD)/lgh_msg_broken_retire.cex: MODEL_EXPECT := Get on a transaction index still open
$(MODEL_BUILD)/lgh_wmo_broken_w1.cex: MODEL_EXPECT := cover "RVWMO mode shows MP with r1=1 and r2=0" not hit
$(MODEL_BUILD)/lgh_wmo_broken_w2.cex: MODEL_EXPECT := RVWMO mode returns an outcome that RVWMO allows
$(MODEL_BUILD)/lgh_wmo_broken_w3.cex: MODEL_EXPECT := RVWMO mode returns an outcome that RVWMO allows
$(MODEL_BUILD)/lgh_cas_broken_z1.cex: MODEL_EXPECT := a younger load returns the value of the AMOCAS or a later one
$(MODEL_BUILD)/lgh_cas_broken_z2.cex: MODEL_EXPECT := a younger load returns the value of the AMOCAS or a later one
$(MODEL_BUILD)/lgh_cas_broken_z3.cex: MODEL_EXPECT := the atomics unit takes the data of every entry of its group
$(MODEL_BUILD)/lgh_pair_broken_drain.cex: MODEL_EXPECT := the drained entry holds exactly the drained stores
$(MODEL_BUILD)/lgh_pair_broken_order.cex: MODEL_EXPECT := the SB or the array holds the youngest departed store
$(MODEL_BUILD)/lgh_fast_broken_window.cex: MODEL_EXPECT := a load commits no later than the cycle after a broadcast of its line

# A broken variant passes only when the checker stops on its own error
$(MODEL_BUILD)/%.cex: $(MODEL_BUILD)/%.bin
	@test -n '$(MODEL_EXPECT)' || { echo "$*: no MODEL_EXPECT names its error"; exit 1; }
	if ./$< > $@.tmp 2>&1; then tail -n 40 $@.tmp; echo "$*: no error found"; exit 1; fi
	grep -q '$(MODEL_EXPECT)' $@.tmp || (tail -n 40 $@.tmp; exit 1)
	grep -E "states, .* rules fired" $@.tmp
	mv $@.tmp $@
