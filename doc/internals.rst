=====================================
Lagginhorn-LSU Internal Interfaces
=====================================

This document gives the contract of every signal group between the units of
``lgh_lsu``. Types are the packed structs of ``lgh_pkg``. Signal names follow
source_destination_meaning_stage. A stage suffix names the stage of the
producer in which the value is valid, and a value marked *comb* is produced in
the same cycle as its request. The external ports are specified in the
Lagginhorn-LSU Interface Specification.

1. Conventions
==============

1.1 Positions and age
---------------------

Loads and stores are named by queue position (``lq_pos_t``, ``sq_pos_t``),
index plus wrap bit. ``lq_older(a, b)`` and ``sq_older(a, b)`` give program
order between a live position ``a`` and a live or limit position ``b`` (a tail,
a flush position, a recorded ``sq_older`` or ``lq_younger``). The same index
with opposite wrap bits can only mean a full queue, where ``b`` is the limit,
so ``a`` counts as older. A load records ``sq_older``, the SQ tail at
its dispatch, so every SQ entry older than that position is older than the
load. A store records ``lq_younger``, the LQ tail at its dispatch, so every LQ
entry at or after that position is younger than the store.

1.2 Flush
---------

A flush names the first flushed LQ and SQ positions. Every unit that holds an
operation at a position that is not older than the flushed position drops it
in the cycle of the flush. Commits in the same cycle apply to older entries and
are performed. Dispatch is ignored in a flush cycle.

1.3 Wake-up events in the parking cycle
---------------------------------------

A load is parked by its writeback, which the load pipe registers at the end
of LW and the LQ writes into the entry in the following cycle (LE). Every
wake-up event that occurs in the LE cycle is applied to the entry being
written, and so is a walker response of the LW cycle, so no event is lost
between the grant of a wait tag and the park. A unit that grants a wait tag (a
walker slot in LM, an MSHR in LW) guarantees that the event for that tag
occurs at least one cycle after the grant. A walker response of the LW cycle
for the load's slot is its own and wins over one of the LE cycle. The
untagged events (drain done, retirements, store data and address, ordering
completion) of the three cycles before LE are also applied, because the
condition that parked the load was sampled in its LT or LM cycle.

``lq_mshr_free_o`` is registered and pulses in the cycle after an entry is
freed. The SB wakes a refused ownership request on an MSHR retirement, a
writeback-buffer retirement or a retry pulse of the MSHR file
(``mshr_sb_retry``), which reach it as one bit, ``mshr_sb_retire_valid_i``.

1.4 Sizes and operations
------------------------

``size_e`` is three bits wide. Zacas and Zabha add the encodings below to
``lgh_pkg``.

===========  =====  ===========================================================
Name         Value  Meaning
===========  =====  ===========================================================
SIZE_Q       3'd4   16 naturally aligned bytes. Only an AMOCAS uses it, never a
                    load.
MOP_CASOP    3'd7   Operand entry of an AMOCAS group
AMO_CAS      4'd9   Compare-and-swap. An AMOCAS is an SQ operation ``MOP_AMO``
                    with ``amo`` set to AMO_CAS.
===========  =====  ===========================================================

An AMOCAS group is the AMOCAS followed by its operand entries in the next
slots of one dispatch cycle, one entry for sizes B to D and three for Q
(Lagginhorn-LSU Interface Specification, section 17). A byte or halfword AMO
is an ordinary ``MOP_AMO`` operation of size B or H.

2. Dispatch, Commit and Flush
=============================

The LQ and the SQ each take the dispatch vector, with every slot valid gated
by ``lsu_core_disp_ready_o``, and compute the position of every slot. A slot
presented while ready is low therefore allocates nothing. The table lists
the signals.

======================  =========  ==========================================
Signal                  Direction  Meaning
======================  =========  ==========================================
lq_disp_pos_o           LQ out     Per slot, the LQ position a load in that
                                   slot receives (the LQ tail plus the loads
                                   in lower slots); *comb* from flops
sq_disp_pos_o           SQ out     Per slot, the SQ position an SQ operation
                                   in that slot receives (STORE, AMO, LR, SC,
                                   FENCE, SFENCE, CASOP), selected from the
                                   tail and the three positions after it,
                                   which are kept in flops; *comb* from flops
lq_disp_ready_o         LQ out     Registered; at least four entries free
sq_disp_ready_o         SQ out     Registered from a count of free entries
                                   that is kept up to date by allocations,
                                   departures and flushes; at least four
                                   entries free
======================  =========  ==========================================

A load in slot k records ``sq_older = sq_disp_pos[k]``, and a store in slot k
records ``lq_younger = lq_disp_pos[k]``. ``commit_t.ld_count`` frees that many
LQ entries at the head. ``commit_t.st_count`` marks that many SQ entries
committed, starting at the oldest uncommitted one. An AMOCAS entry records
at dispatch how many operand entries follow it in the same cycle
(``sq_ctrl_t.opnd_count``).

3. Load Pipe
============

3.1 Issue and replay
--------------------

``lq_lp_replay_soon_o`` is *comb* from LQ flops and the commit and flush
ports, and says that the LQ presents a replay to that pipe in the next cycle. The pipe registers its inverse as the issue
ready, so a replay never meets an accepted issue. ``lq_lp_replay_la_o`` is a
flop and is always taken by the pipe. ``lq_lp_info_la_o`` is a *comb* read of
the ROB ID and ``sq_older`` of the position on ``lp_lq_info_idx_la_o``. The
pipe drives that position for a replay as well as for a new issue.

A replay with ``xlat.valid`` set carries the walker's answer. The pipe then
skips the DTLB, composes the PA with ``compose_pa`` and checks permission with
``perm_check``. A walker fault in ``xlat.result`` gives a page or access fault.
A replay with ``fill`` set reads the fill buffer of ``mshr`` in place of the
cache data.

3.2 Stage contracts
-------------------

The stages exchange the signals below.

=====  ======================================================================
Stage  Work and signals
=====  ======================================================================
LA     AGU (``lgh_agu``). ``lp_dc_req_la_o`` asks for the bank of the set,
       with the set and bank from an adder of the index bits beside the AGU
       (section 10). ``dc_lp_gnt_la_i`` is *comb*. A denied load is written
       back in LW as parked with ``WAKE_NEXT``.
LT     ``dc_lp_rd_lt_i`` (tags, states, 8-way bank data, ``collide``) arrives
       from the RAM outputs and is registered by the pipe.
       ``lp_tlb_lookup_lt_o`` gives ``tlb_lp_result_lt_i`` *comb*.
       ``lp_fwd_lt_o`` starts the SQ and SB search. A store in SM on
       ``sp_lp_bypass_sm_i`` that is older and overlaps the load parks it
       with ``WAKE_NEXT``.
LM     Tag compare and way select. ``lp_fwd_lm_o`` carries the PA for the
       confirm; ``sq_lp_fwd_lm_i`` and ``sb_lp_fwd_lm_i`` are *comb*.
       ``lp_tlb_miss_lm_o`` gives ``tlb_lp_miss_lm_i`` *comb*.
       ``lp_mshr_fill_rd_lm_o`` gives ``mshr_lp_fill_data_lm_i`` *comb*.
       ``lp_dc_touch_lm_o`` updates the pseudo-LRU on a hit.
       ``sp_lp_viol_sm_i`` is registered in LT. A store on it that is older
       and overlaps the load's PA parks the load with ``WAKE_NEXT``, because
       its address reached the SQ too late for the search and the LT bypass
       compares the VA alone (a synonym).
LW     Byte merge (SQ over SB over fill buffer over cache), alignment, sign
       extension. On a miss ``lp_mshr_req_lw_o`` gives ``mshr_lp_rsp_lw_i``
       *comb*, decoded from MSHR flops (section 8). The writeback and the
       result port are registered at the end of LW.
LE     ``lp_lq_wb_le_o`` presents the registered writeback to the LQ, the
       store-set predictor and the prefetcher, while the core sees the
       result. A flush that names the load clears its ``valid``.
=====  ======================================================================

The LE cycle adds no latency at the result port. A load that parks is
written into the LQ in LE and is picked for replay from its entry no earlier
than the cycle after LE. A load parked with ``WAKE_NEXT`` (a denied bank, the
first half of a split load) is therefore presented in LA three cycles after
its LW. The pick reads no writeback, because the replay arbitration behind
the load pipe's register does not fit in the cycle that drives
``lq_lp_replay_soon_o``.

3.3 Outcomes
------------

Every load that reaches LW writes ``lp_lq_wb_le_o`` once, in LE, with one of
three outcomes. ``LDO_DONE`` returns a value. It carries the PA, which the LQ
keeps for the snoop and ordering checks, and two flags. ``inv_hit`` says that
a line broadcast on ``up_lp_inv_u4_i`` matched the load while it was in LT, LM
or LW (LT compares the broadcast of the cycle registered and checks it in LM
against the PA). ``viol_hit`` says that a store in SM on ``sp_lp_viol_sm_i``
was older and overlapped the load while it was in LM or LW. The LQ compares
the broadcasts of the LE cycle with the registered PA and adds them to both
flags, and a first half of a split load that meets one there runs again, as in
LW. ``LDO_FAULT`` returns a fault. ``LDO_PARK`` names a wake-up cause and
tag.

The wake-up causes and their tags are listed below.

================  ===========  ================================================
Cause             Tag          Woken by
================  ===========  ================================================
WAKE_NEXT         none         The next cycle
WAKE_WALK         walker slot  ``tlb_wake`` for that slot; ``WAKE_TAG_ANY``
                               wakes on any walker response
WAKE_FILL         MSHR index   ``up_installed_u4`` for that MSHR
WAKE_MSHR_FREE    none         Any MSHR or writeback-buffer retirement
WAKE_STORE_DATA   SQ index     Store data written to that SQ entry
WAKE_STORE_ADDR   SQ index     Store address written to that SQ entry
WAKE_DRAIN        none         Any ``up_sb_done_u4``
WAKE_SCRUB        none         Scrub done (ECC builds)
WAKE_ORDER        none         Any ordering-operation completion
================  ===========  ================================================

3.4 Misses
----------

``lp_mshr_req_lw_o`` allocates or merges. ``accepted`` parks the load with
``WAKE_FILL`` on the returned MSHR. Otherwise the load parks with
``WAKE_MSHR_FREE``. Each pipe is answered from its own request, the MSHR
file's flops and, for pipe 1, whether pipe 0's request opens an entry. A miss
to a new line is refused for room only when fewer than two entries are free
after pipe 0's allocation. The MSHR file refuses a merge into an entry whose
install has entered the update pipe. From the install on, the LQ treats every
load merged on that MSHR as executed on the MSHR's line (rule 3 of the
ordering rules), and the replay reads the fill buffer.

3.5 Squash marks
----------------

The LQ keeps the PA word and byte mask of every executed load, and of the
second half of a split load once that half has read. Each cycle it marks the
executed, uncommitted loads that the broadcasts of that cycle hit. The
sources are listed below.

====================  =========================================================
Source                Loads marked
====================  =========================================================
``up_inv_u4``         Every load with a half on the named line, except the
                      exempt oldest load (rule 2 of the ordering rules)
``up_lost_u4``        Every load with a half in the named set (PA bits 11 to
                      6), except the exempt oldest load
``sp_viol_sm``        Every load at or after ``lq_younger`` with a half that
                      overlaps either half of the store
LE writeback          A load written back as ``LDO_DONE`` with ``viol_hit``
                      set, or with ``inv_hit`` set and not exempt, each flag
                      including the broadcasts of the LE cycle
====================  =========================================================

A mark is held until the entry is freed. The squash request names the oldest
marked load and is registered, and a load that commits in the cycle of its
mark is never reported. A broadcast mark is reported from the held marks, two
cycles after the broadcast. A writeback mark is added to the held marks as
the request is chosen, so it is reported in the cycle after LE. This is
needed because the core sees the result in LE and can commit the load in the
next cycle. The LE broadcasts are checked in the LE cycle, so the squash
check of a line is complete in the U4 cycle of its broadcast, as before. The
snoop answer in U5 therefore still leaves after the check (rule 4 of the
ordering rules).

The marks, the LE comparison and the squash request are kept in
``lgh_lq_squash`` and the wake-up events in ``lgh_lq_wake``, apart from the
entry storage and replay scheduling of ``lgh_lq``. The flush position is
compared with the position of each entry (index and wrap bit) instead of a
distance from the head, and ``lgh_lq`` hands the flushed entries to
``lgh_lq_squash``. The squash pick runs over the held marks alone and leaves
out the flush. The load pipe clears the valid of a flushed writeback, so the
valid arrives late, and each writeback mark is placed against the held pick
by age with its valid applied last. The loads reported to the store-set predictor on ``lq_ssp_viol`` include a
load freed by a commit or flush in the same cycle, whether it was marked by
the SM store or met it in LE, to keep the flush compare off that output.

In RVWMO mode the marks of ``up_inv_u4`` and ``up_lost_u4`` are taken from
``lgh_lq_wmo`` instead, in the cycle of the broadcast, and the other sources
are unchanged. The mode is ``core_lsu_ctx_i.rvwmo`` registered in the LQ.
Each entry keeps three flags for the decision, listed below.

==========  ===================================================================
Flag        Set by
==========  ===================================================================
value       An LE writeback with ``LDO_DONE`` or ``LDO_FAULT``
known       An LE writeback of the first half with ``pa_valid``
split       An LE writeback with ``split``
==========  ===================================================================

Every flag is cleared when the entry is allocated or freed. A load is armed
for the first half while it is executed, and for the second half while the
split module reports that half on the broadcast. An executed load hit by a
broadcast is marked when an older uncommitted load without its value has an
unknown address or a half on the line (in the set for ``up_lost_u4``), or
when ``sq_lq_rd_order`` is older than its ``sq_older``. A split load without
its value counts as having an unknown address, and a second half on a
broadcast counts for both broadcasts of the cycle, because the second half's
address is held in ``lgh_lq_split``. Both only add marks.

``sq_lq_rd_order`` is registered in the SQ by ``lgh_sq_rd_order``. It names
the oldest entry whose orders-reads bit is set, taken at dispatch from
``orders_reads``, among the entries that neither depart nor are flushed in
that cycle. The entries dispatched in that cycle are left out, because no
load younger than them can be executed in the next cycle. The position
therefore names the same operation as the TSO ordering position or a younger
one, so a mark in RVWMO mode is also a mark in TSO mode.

3.6 Way prediction
------------------

The way predictor (``lgh_way_pred``) holds the µtags of every set and way in
flops (64 x 8 x 9 bits) with a read port per load pipe and one write port.
Its signals are listed below.

=======================  ==============  =====================================
Signal                   Direction       Timing and contents
=======================  ==============  =====================================
lp_wp_set_la             Load pipe to    *comb*, the set index of the bank
                         predictor       request in LA
wp_lp_utags_la           Predictor to    *comb*, the eight µtags of that set,
                         load pipe       read from the flops and registered by
                                         the pipe at the end of LA
lp_wp_fix_lw             Load pipe to    Decode of LW registers: a hit on the
                         predictor       PA with no prediction or another
                                         predicted way, its set, hit way, LQ
                                         position and hash
up_wp_install_u4         Update pipe to  Decode of U4 registers: the install
                         predictor       of a fill, its set and way and the
                                         µtag carried by the MSHR
regs_lp_wp_off           Registers to    Flop, CONTROL bit 4
                         load pipes
lp_regs_slow_hit         Load pipe to    Flop, a slow hit in the LE cycle
                         registers
=======================  ==============  =====================================

The predictor takes one write a cycle, the install before the older of the
two corrections, and writes it at the end of that cycle. The write clears
every other valid way of the set with the same hash. A read in the cycle of
the write returns the old µtags, because the flops change at the clock edge.

In LT the pipe compares the registered µtags with ``utag_hash`` of the
registered VA and registers the one-hot prediction. In LM it selects the
predicted word and its check bits and poison flag from the LT registers,
checks the word, merges the bytes of ``sq_lp_fwd_lm`` and ``sb_lp_fwd_lm``,
aligns and sign-extends, and registers the result and its valid at the end of
LM. The valid depends on the SQ and SB confirm of the same cycle. The slow
result register of LW drives the port when it is valid, and it takes the
fast result of the load in LW when both were valid, which is the held result
of the specification (section 19.2). The skipped slot is the issue-ready flop
cleared at the end of a cycle in which the LM load leaves for the slow path
and the LT load has a prediction and can still take the fast path, with the
fast path on. A replay that
arrives in that slot is parked as a denied load.

Every request that can cause a fill carries a ``utag_t``: the load pass's
``lp_mshr_req_lw``, the SB head's ``sb_mshr_req``, the atomic's
``amo_mshr_req`` (from the VA of the SQ head), the SB's ownership probe in
``sb_up_probe``, and the prefetch in ``pf_up_req``, both of which reach the
MSHR file in ``up_mshr_pf_req_u2``. The SB keeps the hash of each entry's VA
line from its allocation. The prefetcher keeps the µtag of
the training access of each stream from ``lsu_pf_access``. The MSHR keeps the
µtag of the request that allocated it and hands it over with the install in
``mshr_up_install``, and the update pipe carries it to U4.

4. Forwarding Search
====================

The SQ and the SB both answer the same search. ``lp_fwd_lt_o`` carries the
load's VA word, byte mask, LQ position and ``sq_older``, and each unit
registers its own selection. ``lp_fwd_lm_o`` carries ``valid`` (the load is
still in LM) and the PA word, and ``fwd_rsp_t`` returns *comb* in LM.

The SQ picks, per byte, the youngest entry older than ``sq_older`` whose VA
covers that byte. It answers replay with ``WAKE_STORE_DATA`` when a picked
entry has no data, ``WAKE_ORDER`` when an older AMO, LR or SC that has not
completed overlaps the load, and ``WAKE_DRAIN`` when the PA confirm
disagrees: a picked entry's PA differs from the load's, or an older entry
matches on PA without having matched on VA. A store whose address is not
known is not waited for. The store-to-load check of the store pipe covers it.

The LM confirm of the SQ compares only the page number with the PA of
``lp_fwd_lm_o``. Translation keeps the page offset, so the load's PA word
within its page equals its VA word of LT, which the SQ registers, and the
entries' word bits are compared against that register. The two halves of a
split store lie in consecutive words, so the load's word matches at most one
of them, and each entry compares the page number of that half alone.

The operand entries of an AMOCAS group take no part in the search. An
AMOCAS.Q entry covers 16 bytes. In LT the load's byte mask is tested against
the half of the entry (``mask`` or ``second_mask``) that the load's address
bit 3 selects, and the LM confirm compares PA[55:4].

The SB picks, per byte, the youngest entry holding that byte, and confirms in
the same way. It answers replay with ``WAKE_DRAIN`` on a disagreement.

Store data written on the store-data port in the very cycle of the LM confirm
is not used by that confirm. The SQ then answers replay with ``WAKE_NEXT``,
because the data event comes before the park. ``WAKE_ORDER`` is answered only
while the overlapping atomic is still in the SQ in the LM cycle.

A departed SQ entry stays readable for the LM confirm in the cycle after it
leaves, and its slot is not reallocated before then. An SB entry stays visible
to LT and LM searches up to and including the cycle after its
``up_sb_done_u4``.

5. Store Pipe
=============

With ``STORE_PIPE2_EN`` the block has two identical store pipes
(``g_sp[0].u_sp`` and ``g_sp[1].u_sp``), and every signal of this section is
an array of ``SP_N`` entries, one per pipe, in ``lgh_lsu``. The units that take
the arrays (SQ, LQ, SSP, DTLB, load pipes) have a parameter ``SP_N`` that
``lgh_lsu`` sets to 2 or 1. Only pipe 0 takes ``sq_sp_replay_*``, and pipe 1
has its replay inputs tied off in ``lgh_lsu``, so its issue ready is high in
every cycle after reset. Each pipe reads the SQ through its own info port
(``sp_sq_info_idx_sa[i]``, ``sq_sp_info_sa[i]``), looks up the DTLB on its own
port, and writes, bypasses and searches through its own entry of
``sp_sq_wr_sm``, ``sp_lp_bypass_sm`` and ``sp_viol_sm``. The two SM writes
always name different SQ entries, and ``lgh_sq_chk`` asserts it.

The store pipe has the stages SA, ST, SM and SW. ``sq_sp_replay_soon_o`` and
``sq_sp_replay_sa_o`` behave as the load replay does, for SQ entries that
waited for the walker. SA reads ``sq_sp_info_sa_o`` (ROB ID, ``lq_younger``,
operation) *comb*. ST looks up the DTLB. SM writes ``sp_sq_wr_sm_o`` into the
SQ, with ``park`` and ``walk`` set on a DTLB miss. In SM the store is also
shown to loads in LT on ``sp_lp_bypass_sm_o`` and searches younger executed
loads on ``sp_viol_sm_o``. The LQ searches its executed entries with it and
raises a squash at the oldest overlapping one, and the load pipes flag their
loads in LM and LW. SW reports completion or a fault on the store completion
port. FENCE has no address and is not issued. SFENCE.VMA carries its VA as
the address and its ASID as store data. The core always sends both, and the
SQ waits for the address only when ``sfence_va`` is set and for the data only
when ``sfence_asid`` is set.

A store split across two words carries its second word in ``second_pa`` and
``second_mask`` (``second_va`` on the bypass) with ``split`` set. An
AMOCAS.Q uses the same fields for its upper doubleword without a split. SA
sets ``second_mask`` to 0xff with ``split`` clear, and ST sets ``second_pa``
to the PA plus 8, which is in the same page. The SQ write, the LT bypass
(``second_va`` is the VA word plus one) and the rule-5 search on
``sp_viol_sm_o`` therefore cover all 16 bytes. The second fields are
compared in every build, and only the AGU's split depends on
``MISALIGN_EN``. The AGU faults a Q whose address bit 3 is set, as it
faults every atomic that is not naturally aligned. The operand entries of an
AMOCAS group are never issued.

With the store-set predictor built, a plain store whose set has an older store
without an address is held. The signals between the store pipe, the predictor
and the SQ are listed below.

======================  =============  ======================================
Signal                  Direction      Meaning
======================  =============  ======================================
sp_ssp_sq_st_o          Store pipe     SQ position of the operation in ST,
                        out            from a flop
ssp_sp_hold_sm_o        Predictor out  Registered; the operation now in SM
                                       has a store wait that had not ended in
                                       its ST cycle
ssp_sq_wait_o           Predictor out  Registered; one wait bit per SQ entry,
                                       all clear while CONTROL bit 1 is clear
sp_sq_wr_t.hold         Store pipe     Set with ``park`` when SM holds a plain
                        out            store that neither missed the DTLB nor
                                       faulted
======================  =============  ======================================

The predictor sets an SQ entry's wait bit at D1 of the store's dispatch from
the LFST, in the same way as a load's wait. The bit is cleared by the address
of the predicted store, by the allocation of the entry and during a sweep. In
ST the predictor also compares the store address written in SM in that cycle,
so a store directly behind its predecessor is not held. A held store is
written into the SQ with ``park`` and ``hold``, ``walk`` is not used, and SM
raises no completion, no search of the LQ and no prefetcher training. It is
still shown on ``sp_lp_bypass_sm_o``, as a store that missed the DTLB is.

With two store pipes each pipe's address write clears LFST entries, load
waits and store waits, and releases a load in LA or a store in ST in the same
cycle, so a hold ends on the address write of either pipe. ``lq_ssp_viol``
carries the marks of each pipe, and each pipe keeps its own hit search of
the loads leaving LW. In the registered stage the violation whose load is
older by LQ age trains, pipe 0 winning a tie, and the other is dropped.
SSP_VIOL counts every violation found, so it can rise by two in a cycle.

The predictor registers ``sp_viol_sm_o``, ``lq_ssp_viol`` and the loads
leaving LW before it chooses the pair to train, because the marks come from a
search of the LQ and the loads from the LW merge. The pair is chosen two
cycles after the store's SM cycle, and the first SSIT write of the training is
issued in that same cycle. The SSP_VIOL counter counts at the choice, and
SSP_WAITS counts a cycle after LW. The flush clears the LFST a cycle after the
flush cycle, from a register. In that cycle D1 holds only the dispatch of the
flush cycle, which is never accepted, so no prediction reads a flushed LFST
entry. Dispatch acceptance and the D1 update still take the flush of their own
cycle, which is a block input.

Every predictor output but one comes from flops or from a short decode of
flops, which is the gate with the enable bit of CONTROL or the address compare
of the registered violation. ``ssp_lp_wait_la_o`` is a combinational crossing,
because the wait of the load named in LA must be released by the store address
written in SM in that same cycle. Its budget is 941 ps, as for the DTLB
crossings (section 6), and the unit synthesis of ``lgh_ssp`` uses 627 ps of
it.

6. Translation
==============

``tlb_lookup_t`` gives ``tlb_result_t`` *comb*. In bare mode, and for machine
mode, the result is a hit with the PA equal to the low 56 bits of the VA.
``tlb_miss_t`` allocates or joins a walker slot keyed by VPN and ASID and
answers *comb*. Its valid carries no flush compare, because the slot ranking
would pass the flush on to the grants of the other ports, so an operation
flushed in that cycle can start a walk. A refused miss parks with ``WAKE_WALK`` and ``WAKE_TAG_ANY``.
The DTLB has a lookup and a miss port for each load pipe and each store pipe,
four in the default build. The first four free slots are ranked from the
registered busy flags alone. Misses of one cycle to one VPN and ASID form a
group led by its lowest port, and every member takes the leader's slot. Each
leader that needs a walk takes the free slot of its rank among the leaders
that need one. A store miss is never refused: without a free slot it shares a
busy slot, other than the one broadcasting, whose answer makes every waiter
look up again. A slot is not joined in its broadcast cycle, so a miss in that
cycle is handled as a miss to a page not being walked and may send a walk of
its own.
``tlb_wake_o`` broadcasts every walker response for one cycle, after the
response is registered. After an SFENCE.VMA, a stale walk broadcasts with
``xlat.valid`` clear, and its waiters look up again. ``sq_tlb_sfence_o`` is a
one-cycle request and ``tlb_sq_sfence_done_o`` answers no earlier than the
next cycle.

The DTLB registers ``core_lsu_ctx_i`` and uses the registered context for its
lookups and for the ASID of a new walker slot. The core changes the context
only in a cycle without uncommitted memory operations and without dispatch
(Lagginhorn-LSU Interface Specification, section 2.1), so no lookup or miss
meets a change. Each entry's ASID match and its load and store permission
faults are decoded from the registered context ahead of the VPN compare.

The signals that the DTLB drives out of its unit are listed below. A
combinational crossing has a budget, which is the time the DTLB may take
from its inputs to its outputs. The budget is 941 ps, the clock period less
the 706 ps port delays of the synthesis constraints on either side, and the
unit synthesis of ``lgh_dtlb`` times it.

======================  ================================  ==================
Signal                  Timing                            Budget (used)
======================  ================================  ==================
tlb_lp_result_lt_o,     *comb* crossing. A load or store  941 ps (796 ps)
tlb_sp_result_st_o      translates in its LT or ST cycle
                        so that its PA is registered for
                        the tag compare of the 4-cycle
                        hit
tlb_lp_miss_lm_o,       *comb* crossing. The missing      941 ps (812 ps)
tlb_sp_miss_sm_o        operation parks in its own cycle
                        with the walker slot, which
                        depends on the misses of the
                        other ports in that cycle
tlb_wake_o              Registered walker response. Only  Flops
                        ``xlat.valid`` is gated by the
                        SFENCE.VMA request of the cycle
tlb_sq_sfence_done_o    Registered                        Flops
lsu_ptw_req_valid_o     Lock flop or any busy slot not    Block port
                        yet sent
lsu_ptw_req_o           Key flops of the slot picked by   Block port
                        rotation among the 8 slot flops
======================  ================================  ==================

7. Store Queue, Store Buffer and Atomics
========================================

The SQ hands one committed store a cycle to the SB on ``sq_sb_*``, or two
with ``pair`` set (section 7.1). FENCE,
SFENCE.VMA, AMO, LR and SC leave the SQ head only when committed and when
``sb_sq_empty_i`` is set. FENCE completes on the ordering-completion port at
once. SFENCE.VMA sends ``sq_tlb_sfence_o`` and completes, with ``refetch``
set, on ``tlb_sq_sfence_done_i``. AMO, LR and SC are handed to ``lgh_amo`` on
``sq_amo_*`` and complete on ``amo_sq_done_*``. ``sq_lq_order_o`` names the
oldest FENCE, AMO, LR or SC that has not completed.

The SQ keeps a copy of its head entry in flops (``lgh_sq_head_copy``), so the
hand-off and the ordering requests leave in the same cycle as a direct read of
the head would. In every cycle the copy either holds or, when the head
departs, takes the entry after the head or after its AMOCAS group, and both
candidates are read through one-hot selects of flops. The address, data and
flush of the cycle are applied to each candidate by a compare of SQ indexes,
so the copy always equals the head entry and no input reaches it through a
read of the queue. An allocation into an empty queue is applied
from the first dispatch slot. ``sq_lq_order_o`` is registered in
``lgh_sq_order``, which also registers ``sq_lq_rd_order_o`` (section 3.5).
The module searches the entries of the current cycle, and the departure, a
flush and the dispatch only select the value of the next cycle, so
``sq_lq_order_o`` changes in the same cycle as a search of the queue would.
The sources of the SQ's signals to other units are given in the following
table.

=========================  ============  ====================================
Signal                     Destination   Source
=========================  ============  ====================================
sq_disp_pos_o              LQ, SSP,      Tail positions in flops, selected by
                           core          the dispatch vector
sq_disp_ready_o            Core          Flop
sq_sb_valid_o, sq_sb_o     SB            Head copy, with the valid decoded
                                         from its flags and a registered
                                         commit compare. ``pair`` and the
                                         ``pair_*`` fields come from the copy
                                         of the entry behind the head, and
                                         ``pair`` is a decode of the two
                                         copies (two line compares and the
                                         flags) with a registered commit
                                         flag
sq_amo_valid_o, sq_amo_o   Atomics       Head copy, with the valid also gated
                                         by ``sb_sq_empty_i`` and, for an
                                         AMOCAS, by the data flags of its
                                         operand entries
sq_amo_opnd_valid_o,       Atomics       Flops of ``lgh_sq_group``
sq_amo_opnd_o
sq_tlb_sfence_o            DTLB          Head copy, as ``sq_amo_valid_o``
sq_core_ord_done_*         Core, LQ      Flops
sq_lq_order_o,             LQ            Flops of ``lgh_sq_order``
sq_lq_rd_order_o
sq_sp_replay_sa_o          Store pipe    Flops
sq_sp_replay_soon_o        Store pipe    OR of the replay-pending flops
sq_sp_info_sa_o            Store pipes   *comb* read of the entry named by
                                         ``sp_sq_info_idx_sa_i``, one read
                                         port per pipe
sq_lp_fwd_lm_o             Load pipes    *comb* PA confirm and data select of
                                         the forwarding search
=========================  ============  ====================================

Two of these cross the boundary combinationally. The store pipe reads
``sq_sp_info_sa_o`` in SA because the operation of an issued store is known
only in the SQ, and the AGU in SA needs it. The read selects 18 bits from the
flops of one SQ entry (48 to 1 at the full size) and is given 500 ps. The
forwarding confirm is part of the LT and LM forwarding search of section 4.

An entry written with ``hold`` keeps its address invalid and waits for its bit
of ``ssp_sq_wait_i`` to be clear. It then becomes pending for replay, as an
entry woken by the walker does, and replays without a translation. The bit is
sampled from the cycle after the hold is written, so a wait that ended while
the store was in SM still releases it.

An operand entry of an AMOCAS group is allocated with its address valid,
because it is never issued. ``lgh_sq_group`` reads the operand entries
behind the head through one-hot selects rotated from the head flops. Their
data flags gate the hand-off of the AMOCAS, which is otherwise handed off
as an AMO is. The module sends the first operand entry in the cycle of the hand-off
and one more in each following cycle, each through a register, so
``sq_amo_opnd_*`` carries one operand entry a cycle from the cycle after the
hand-off. The port has no ready, because the atomics unit always takes it.
The ``slot`` field names the operand as listed below.

====  ====================  ==============================
Slot  Sizes B, H, W and D   Size Q
====  ====================  ==============================
0     Compare value         Swap value, high doubleword
1     Not used              Compare value, low doubleword
2     Not used              Compare value, high doubleword
====  ====================  ==============================

The group stays in the queue until the AMOCAS completes, and then departs as
one. The head advances past every entry of the group, and the free count
takes them all back in that cycle. The AMOCAS reports on the ordering
completion port as an AMO does. ``lgh_sq_head`` keeps the ROB IDs of the
operand entries, because the group has left the queue, and reports them one
a cycle in the following cycles. The first operand entry of a Q carries
``amo_sq_done.data_hi``, and every other operand entry reports zero. No
ordering operation is handed off at the head while these reports are
pending.

7.1 Paired departures
---------------------

With ``SP_N`` of 2 the head copy also keeps a copy of the entry behind the
head. After a single departure the behind copy takes the entry two places
behind the old head, and after a pair the head copy takes it and the behind
copy the entry three places behind, so both copies are again read through
one-hot selects of flops, with the writes of both pipes, both data ports and
the flush applied by index compares. ``lgh_sq_pair`` sets ``pair`` when both
copies hold committed plain stores (``MOP_STORE``, not split, address and
data valid, no fault) and they lie in one line by PA and by VA. The commit of
the behind entry is a flop computed from the head and commit positions of the
previous cycle. On a pair the head and the free count advance by two. An
entry freed by a departure is not written by a new allocation before the
next cycle, so both departing entries stay readable to the LM confirm of a
load that matched them in LT. With ``SP_N`` of 1 ``pair`` is tied to 0.

The SB takes a pair as one write: the two words are merged into one line
mask and data, the younger store's bytes written over the older one's, and
the result coalesces into the youngest entry or allocates a new one exactly
as a single store. ``merge_possible`` and the drain start are both decided
from registered state, and an entry that is offered for drain in the cycle
takes no store or pair, so the drain carries every byte written into its
entry. The pair model of the protocol models checks this rule.

7.2 Store buffer and atomics
----------------------------

The SB drains its head and the entries behind it on ``sb_up_drain_*``.
``up_sb_fail_u2`` names a drain that found its line absent or not writable,
with ``shared`` set when the line is in S. The SB then rewinds to that entry
and ignores the drains behind it. ``up_sb_done_u4`` names a drain or install
that wrote an entry. The head's ownership request goes to the MSHR file on
``sb_mshr_*`` with ``head`` set. While the head waits, up to ``SB_PROBE_N``
younger entries (eight at the full size) each send one ownership probe on
``sb_up_probe_*`` into the update pipe, which asks the MSHR file for a
non-binding GetM or Upgrade only when the line is not held in M or E.
``sb_up_head_*`` always shows the head entry, so that an install flagged
``sb_head`` can perform its store.

``lgh_amo`` attempts an atomic directly in the update pipe on
``amo_up_req_valid_o``. It collects the operand entries of an AMOCAS in its
one set of three operand registers, marked per slot, and raises the request
only when every operand that the size needs is in. ``amo_up_req_o`` is
stable from then on while the atomic is pending, but not before. When the
line is not in M or E, ``up_amo_rsp_u5`` returns
``performed`` clear, ``lgh_amo`` requests ownership on ``amo_mshr_*``, and the
install flagged ``amo`` performs the atomic. ``amo_coh_hold_o`` names the
line of the reservation or of the current atomic, and its ``valid`` holds
that line against snoops. ``coh_amo_snp_wait_i`` says a snoop waits on the
named line, held or not. An AMO or LR does not enter the update pipe, and an
LR opens no reservation, while it is set. The reservation is cleared after
32 cycles of waiting, which start in the cycle after the snoop's arrival. A
broadcast on ``up_inv_u4`` for the reserved line also clears it.

The fields that carry the operands and the loaded values of an atomic are
listed below.

=====================  ========================================================
Field                  Meaning
=====================  ========================================================
amo_up_req_t.data      Swap value (low doubleword for Q), AMO operand or SC
                       store value
amo_up_req_t.data_hi   Swap value, high doubleword, from slot 0. It is read for
                       Q alone.
amo_up_req_t.cmp       Compare value, from slot 1 for Q (low doubleword) and
                       from slot 0 otherwise. It is read for AMO_CAS alone.
amo_up_req_t.cmp_hi    Compare value, high doubleword, from slot 2. It is read
                       for Q alone.
up_amo_rsp_t.data      Loaded value, sign-extended for B, H and W, the low
                       doubleword for Q, and zero for SC
up_amo_rsp_t.data_hi   Loaded value, high doubleword for Q, and zero otherwise
amo_sq_done_t.data_hi  ``up_amo_rsp_t.data_hi`` of the atomic, which the SQ
                       reports on the first operand entry
=====================  ========================================================

8. Update Pipe, MSHR File and Coherence Controller
==================================================

The update pipe takes, in priority order, ``coh_up_snp_*``, ``amo_up_req_*``,
``mshr_up_install_*``, ``sb_up_drain_*``, scrubs from its own scrub queue, and
last the ownership probes (``sb_up_probe_*``) ahead of prefetches
(``pf_up_req_*``), which are taken only when no other source has a request. Each ready is *comb* in U0. U0
also asks ``up_coh_reserve_u0_o`` for what the operation may need and is
granted *comb*. Every install reserves a CompAck credit, and a data install
also reserves a writeback entry and a Put credit. Snoops, atomics and drains
reserve nothing. A CompAck reservation holds one of 8 CompAck queue slots in
the coherence controller until the CompAck leaves. A writeback entry reserved and not
used is returned in U3 on ``up_coh_wb_release_u3_o``, together with its Put
credit. An operation is admitted to U1 only when no operation on its set is in
U1 to U4 in the admission cycle, because the U0 tag read would otherwise meet
a U4 write of the same row.
The U1 data read (``up_dc_data_rd_u1_o``) names only the set and the banks,
which are known from the operation, and enables every way of those banks. The
way is chosen by the tag compare late in U1 and registered, and the dcache
selects it in U2 with ``up_dc_data_way_u2_o``. A data install selects its
victim way, a scrub its own way and every other operation its hit way. A load
granted on a claimed bank has the same set and reads the same row. The victim
choice matches the barred lines, the SB head's line and the line held by
``lgh_amo`` against the stored tag codewords within one bit, as the hit compare
does, so it does not wait for the tag correction. The scrub requests of the
load pipes are registered before the scrub queue merges them, so a scrub asked
for by a load enters U0 at the earliest two cycles after the request.
U2 looks up the snooped line in the writeback buffer
(``up_coh_wb_lookup_u2_o``). The coherence controller registers the result
and returns it in U3 on ``coh_up_wb_match_u3_i``. U2 names the victim of an
install on ``up_coh_victim_u2_o``, exactly two cycles after the U0
reservation of its writeback entry. A scrub of a line in S or E that no
entry of ``mshr_up_barred_i`` names is named there too, before the words are
checked, so that no request for the line starts while the scrub decides. The
scrub decides the drop from the registered data check, and U3 releases the
entry of a line that stays. The writeback buffer then pulses
``coh_wb_retire_o``, so a requester that waited on the line retries.
U4 writes the arrays, sends
``up_coh_evict_u4_o`` for a victim, ``up_installed_u4_o`` for an install,
``up_mshr_fill_upd_u4_o`` for every store it writes, and ``up_inv_u4_o`` for
every line it invalidates or evicts. A downgrade to S is not broadcast. U5
sends ``up_coh_snp_rsp_u5_o`` and ``up_coh_compack_u5_o``. With ``from_wb``
set, the pipe names SnoopData for FwdGetS and FwdGetM and InvAck for Inv,
with ``dirty`` clear and no data, and the coherence controller takes the
message, the dirty flag and the data from the writeback entry.
``dc_lp_rd_t.collide`` is set when U4 writes the load's set (its tag, its
state or the data of its bank) in the load's LA or LT cycle.

U0 copies the operand and the compare value of an atomic into every lane of
their doubleword at the access size, so U3 works on the loaded doubleword in
place, without a shift. An atomic reads every bank in U1, and U2 registers
its doubleword and, for a Q, the odd doubleword of its pair
(``up_check_t.word_hi``). In U3 ``lgh_amo_alu`` computes the lanes of every
width with one adder that has a spare bit above each byte. An AMOCAS
compares the loaded value with ``cmp`` over the bytes of its access, and a
Q also compares the high doubleword with ``cmp_hi``, 128 bits in all. The
write merge selects the atomic's bytes before the compare is known. A failed
AMOCAS drops only the write enables of those bytes, which then hold the
loaded value, so a doubleword rewritten for its correction stays intact. An
uncorrectable error in either doubleword of a Q faults it. U3 sign-extends
the loaded value of a B, H or W atomic for ``up_amo_rsp_u5``.

The MSHR file sends Gets on ``mshr_coh_req_*``, takes response-in traffic on
``coh_mshr_rspi_*``, and presents a complete grant on ``mshr_up_install_*``.
It moves an entry in SM_A to IM_D when ``up_inv_u4`` names its line.
The MSHR file does not take ``up_lost_u4``, which names a set and no line.
The home serves an Upgrade from a block that lost its copy to a tag error as a
GetM, so an entry in SM_A that receives Data goes to READY when both beats are
in and presents a data install (``upgrade`` clear). The update pipe places the
line in a free or victim way and performs the SB head's store, as for a GetM.
``mshr_up_barred_o`` lists the line of every Upgrade and GetM entry from its
allocation until its install reaches U4, because a GetM can be sent for a line
still held in S. The victim choice skips these lines together with the SB
head's line and the line held by ``lgh_amo``. The MSHR file refuses an Upgrade
or GetM when the barred entries of its set, the SB head's line and the held
line in that set would reach WAYS-1, and opens none in the set of an install
accepted in the previous cycle, whose victim is chosen from the list before
the new entry shows. It retires an entry when the install is done, its
CompAck has been on the response-out wires (``coh_mshr_compack``, decoded
from the output register of the controller and registered in the entry) and
every LQ entry merged on it has been released on ``lq_mshr_free``, and pulses
``mshr_retire_o``. Until then the entry keeps its index and its line busy, so
no Get or Upgrade for the line and no Get on the index can leave while the
CompAck waits behind snoop answers. A load, SB head or atomic refused for the
line waits for this retirement, which is pulsed at the earliest in the cycle
after the CompAck. The retirement only reads the wires, so no snoop answer
waits for it. The LQ releases an entry when it is freed and when its
load finishes or parks after reading the fill buffer, so a merged load never
holds an MSHR until it commits. A load that parks there (for example behind an
older SC to its bytes) gives the fill up and reads the cache when it replays.
Otherwise the entry, and with it an ownership request of the SB head for the
same line, could wait on the SC, which waits on the SB through a FENCE.
``coh_wb_lines_o`` lists the writeback buffer, and every requester waits for a
matching entry to retire before it allocates an MSHR for the line.

The answers to the load pipes are decoded from flops. The entries offered in a
cycle are chosen at the end of the previous one from the entries that its
allocations leave free, with the entry that retires added, and are registered
as the lowest, the highest and a third free entry, with the counts of one to
three free entries. Offers and counts are therefore exact. The choice reads
the allocation decisions of the cycle, and in the unit synthesis of
``lgh_mshr`` the registered picks close with +487 ps. A load's answer compares
its line with the entry lines and the writeback lines and selects a registered
entry. Pipe 1 also reads the valid and the line of pipe 0's request and
whether pipe 0 opens an entry. Pipe 0 takes the lowest entry and needs two
free. Pipe 1 takes the highest, with three free, or with two free when pipe 0
opens none. On pipe 0's line it merges into the entry that pipe 0 finds or
opens, and it needs room for two merged loads when the entry exists. The store
side takes the third entry, and with two free the one that pipe 1 does not
take, so the SB head or an atomic opens an entry whenever one is free. An
atomic, SB or prefetch request for a line that a load pipe asks for in the
same cycle is refused, whatever the load's answer. A prefetch, a probe and an
SB or atomic request that is not for the SB head open an entry only while at
least ``PF_MSHR_FREE`` entries are free (four at the full size).

A head request refused while an entry is free, because of the atomic's
request, a load pipe's request for its line or an install in U1 on its set,
is followed in the next cycle by a pulse on ``mshr_sb_retry``, and the SB
drains the head again. A head refused for its line, its set or a lack of
room waits for a retirement, since only a retirement removes that cause.

The update pipe is built from ``lgh_update_pipe_arb`` (U0 and the scrub
queue), ``lgh_update_pipe_lookup`` (U1), ``lgh_update_pipe_check`` (U2),
``lgh_update_pipe_exec`` (U3) and ``lgh_update_pipe_resp`` (U4 and U5).
Every signal it sends to another unit leaves a register or a short decode of
the U1 to U4 registers, except the paths in the following table, which cross
combinationally. An arrival is given from the clock edge at the unit's port,
as the unit synthesis times it with 706 ps of input delay.

==============================  ===========  ==================================
Signal                          Arrival      Reason
==============================  ===========  ==================================
``up_*_ready_o``                1,210 ps     A ready answers a request in the
                                             cycle it is made, and each source
                                             pops its own registers on it
``up_coh_reserve_u0_o``         1,230 ps     The resources are granted in the
                                             cycle of the U0 choice
``up_dc_tag_rd_u0_o``           1,235 ps     The tag row of U1 is addressed by
                                             the U0 choice
``up_coh_victim_u2_o``          965 ps       A scrub's line is compared with
                                             the barred lines of the MSHR
                                             file in the cycle it is named
``up_dc_wr_u3_o``               1,240 ps     The cache keeps its own copies of
                                             the U4 write register, one per
                                             bank and tag copy
==============================  ===========  ==================================

9. Storage
==========

The L1 data banks, their check bits and the three tag copies are held in
``fakeregfile_64x64`` macros behind ``lgh_ram_1r1w``. The default build has
64 data macros, 8 check-bit macros and 21 tag macros, and the minimal build,
whose tags carry no check bits, has 64 data and 18 tag macros. The store-set
predictor holds its SSIT in 8 more macros (four copies of two), so the default
build has 101. The macro has 64 rows, one read port and one write port with a
per-bit mask. Every other array is held in flops, because its accesses do not fit those ports. The large
arrays are listed below at the full sizes, with the accesses that rule out the
macro.

========================  ===============  =================================  =================================
Storage                   Size (bits)      Accesses in one cycle              Reason for flops
========================  ===============  =================================  =================================
MSHR fill buffer          16 x 512         One 256-bit beat write, one        Three reads, one of them a whole
                                           byte-masked U4 store write, two    line, and two writes
                                           64-bit load reads (LM), one
                                           whole-line install read
SB line data and mask     16 x 576         One byte-masked merge write, the   Two whole-line reads, and the
                                           drain and head lines read whole,   forwarding read takes a word of
                                           and per load pipe one word of      every entry at once
                                           every entry (LM)
SB PA and VA lines        16 entries       Compared with both load pipes      Searched by address
                                           (LT, LM)
Writeback data            8 x 512          One whole-line write (U4), one     Two reads, and 8 rows fill an
                                           whole-line snoop read and one      eighth of a macro
                                           256-bit beat read
Snoop answer data         4 x 512          One whole-line write (U5), one     Four rows
                                           256-bit beat read
LQ word and byte mask     64 x 61          Compared with every U4             Searched by address
                                           invalidation, lost set and
                                           store-pipe violation
LQ replay fields          64 x 137         Two writes (one per load pipe at   Two writes, and a wake-up writes
                                           LE), walk and fill wake-up writes  many entries at once
                                           to many entries, one replay read
                                           per pipe over the 32 entries it
                                           serves
SQ VA, PA, mask and data  48 x 192         Searched by both forwarding        Searched by address, and three
                                           units, head read for the SB        reads
DTLB entries              48 x 105         Two load lookups and one store     Fully associative
                                           lookup compare every entry
L1 state and pseudo-LRU   64 x 16, 64 x 7  Three reads (two load pipes, U1),  Three reads, and the state resets
                                           one U4 write and three touches     to Invalid
========================  ===============  =================================  =================================

10. Unit Boundaries
===================

A signal that leaves a unit for another is taken from a flop or from a short
decode of flops (a compare, a valid gate, a select between registered
sources), and the logic of a cycle stays inside one unit. The constraints
give every unit port 706 ps outside the unit, and a unit synthesis
(``make synth DESIGN=<unit>``) times the unit alone against them and reports
the worst slack through each port bus. The arrival of an output is the clock
period less the 706 ps output delay and that slack, and an output fed from an
input includes the 706 ps input delay. A path that must cross a boundary
combinationally is a crossing. Its budget is the producer's arrival at its
port and the remainder of the 2,353 ps cycle for the consumer, and it closes
when the consumer's slack on that input is at least the arrival less 706 ps.
The whole-block synthesis (``make synth`` for ``lgh_lsu``) maps every unit on
its own and joins the netlists, and ``syn/sta.tcl`` follows its near-critical
paths pin by pin and reports the worst setup path across each unit boundary,
so a chain of crossings through several units is timed as one path. The
figures below come from the unit syntheses at the full sizes. The whole-block
slacks of the signals not yet registered come from the whole-block run on
d9a004a, before the LQ squash pick and Zacas and Zabha changed the RTL. On
the final RTL the worst path between two units has +179.5 ps after buffering.
The crossings into and out of the cache arrays are timed with the margins of
the port timing (Lagginhorn-LSU Interface Specification, section 2.10). The
arrivals at the cache and the times that its consumers accept are read at the
cache boundary in the whole-block synthesis of d171252 after buffering. The
bank request and the cache's outputs come from the load pipe and the cache of
8d3c42b, each synthesized alone and timed alike with its inputs at those
arrivals. These figures are the port delays of the cache's layout
(``syn/lgh_dcache.sdc``).

Every signal between the units is listed below under its name in ``lgh_lsu``,
grouped by the producing unit. A crossing gives the arrival and the remainder
in ps (arrival / remainder) and, where the consumer was synthesized, the latest
arrival that the consumer accepts. A signal marked not yet registered breaks
the rule without a reason that requires the crossing.

==========================  ==============  ======================================
Signal                      To              Class and source
==========================  ==============  ======================================
Load queue (``lgh_lq``), sections 1 to 3
----------------------------------------------------------------------------------
lq_disp_pos                 SQ, SSP, core   Decode. Tail flops plus the count of
                                            loads in lower slots, 1,129 ps from
                                            the dispatch valids
lq_disp_ready               Core, SSP       Flop
lq_lp_replay_la             Load pipes      Flop
lq_lp_replay_soon           Load pipes      Crossing, 1,324 / 1,029 ps. The pipe
                                            registers its inverse as the issue
                                            ready, so a replay never meets an
                                            accepted issue. The value is the
                                            replay pick of the LQ flops, gated
                                            by the commit count and by one
                                            compare of the flush position with
                                            the picked position.
lq_lp_info_la               Load pipes      Crossing, 1,103 / 1,250 ps. Neither
                                            an issue nor a replay carries the
                                            ROB ID, which only the LQ holds, and
                                            the pipe registers the read in LA.
lq_mshr_free                MSHR file       Flop
lq_ssp_viol                 SSP             Not yet registered, 1,480 / 873 ps.
                                            Search of the LQ with sp_viol_sm,
                                            one mark vector per store pipe.
                                            The predictor registers it at its
                                            port (section 5). Whole-block slack
                                            +711 ps.
Store queue (``lgh_sq``), section 7
----------------------------------------------------------------------------------
sq_disp_pos                 LQ, SSP, core   Decode. Tail flops selected by the
                                            dispatch vector, 1,281 ps from the
                                            dispatch valids
sq_disp_ready               Core, SSP       Flop
sq_sb_valid                 SB              Decode. Head copy flags and the
                                            registered commit compare
sq_sb                       SB              Flop. Head copy
sq_amo_valid                Atomics         Decode. Head copy gated by
                                            sb_sq_empty and by the data flags
                                            of the AMOCAS group, read through
                                            one-hot selects
sq_amo                      Atomics         Flop. Head copy
sq_amo_opnd_valid           Atomics         Flop. Operand port register
sq_amo_opnd                 Atomics         Flop. Operand port register
sq_tlb_sfence               DTLB            Decode. Head copy gated by
                                            sb_sq_empty
sq_lq_order                 LQ              Flop
sq_lq_rd_order              LQ              Flop
lsu_core_ord_done_valid_o   LQ, core        Flop
sq_sp_replay_sa             Store pipe      Flop
sq_sp_replay_soon           Store pipe      Decode. OR of the replay-pending
                                            flops
sq_sp_info_sa               Store pipe      Crossing, 1,179 / 1,174 ps. The
                                            operation of an issued store is
                                            known only in the SQ, and the AGU
                                            needs it in SA.
sq_lp_fwd_lm                Load pipes      Crossing, 1,572 / 781 ps. PA
                                            confirm and data select of the
                                            forwarding search (section 4).
                                            Only the page number of the PA
                                            enters the confirm, with one
                                            compare per entry.
                                            The confirm also feeds the fast
                                            result's valid flop in LM, which
                                            the pipe accepts up to 2,096 ps
                                            (+1,390.6 ps at its port budget),
                                            and the data feeds the fast result
                                            flops, accepted up to 1,925 ps.
Store buffer (``lgh_sb``)
----------------------------------------------------------------------------------
sb_sq_ready                 SQ              Crossing, not measured, accepted up
                                            to 1,027 ps. A ready answers the
                                            store offered in its own cycle,
                                            which may join the youngest entry.
sb_sq_empty                 SQ              Decode. Pointer compare
sb_lp_fwd_lm                Load pipes      Crossing, not measured. PA confirm
                                            and data select of the forwarding
                                            search (section 4). As
                                            sq_lp_fwd_lm, the pipe accepts it
                                            up to 2,058 ps into the fast valid
                                            and 1,923 ps into the fast result.
sb_up_drain_valid           Update pipe     Decode. Ownership state and pointer
                                            compares
sb_up_drain                 Update pipe     Not yet registered, not measured,
                                            accepted up to 1,125 ps. Entry at
                                            the send pointer, read from the line
                                            storage. Whole-block slack +540 ps.
sb_up_head_valid            Update pipe,    Decode. Pointer compare
                            MSHR file
sb_up_head                  Update pipe,    Not yet registered, not measured,
                            MSHR file       accepted up to 1,118 ps. Entry at
                                            the head pointer, read from the line
                                            storage. Whole-block slack +246 ps
                                            into the update pipe and +339 ps
                                            into the MSHR file.
sb_mshr_req_valid           MSHR file       Decode. Ownership state and pointer
                                            compare
sb_mshr_req                 MSHR file       Not yet registered, not measured,
                                            accepted up to 975 ps. Line of the
                                            head entry, read by the head pointer.
                                            Whole-block slack +373 ps.
sb_up_probe_valid           Update pipe     Decode. OR over the eight entries
                                            behind the head
sb_up_probe                 Update pipe     Not yet registered, not measured,
                                            accepted up to 1,135 ps. Line and
                                            µtag of the oldest unprobed entry,
                                            picked among eight and read.
                                            Whole-block slack +411 ps before
                                            the µtag was added.
Atomics (``lgh_amo``)
----------------------------------------------------------------------------------
amo_sq_ready                SQ              Decode. State flop
amo_sq_done_valid           SQ              Decode. State flop
amo_sq_done                 SQ              Decode. Result and operation flops,
                                            with the cause decoded from the kind
amo_up_req_valid            Update pipe     Not yet registered, not measured,
                                            accepted up to 1,263 ps. State flops
                                            gated by a compare with
                                            coh_amo_snp_wait, which is a search
                                            of the snoop buffer in the same
                                            cycle. Whole-block slack +285 ps.
amo_up_req                  Update pipe     Decode. Operation and operand flops,
                                            with a 2:1 select of the compare
                                            value by size
amo_mshr_req_valid          MSHR file       Decode. State flop
amo_mshr_req                MSHR file       Flop. Line of the operation
amo_coh_hold                Coherence,      Decode. Reservation or operation
                            update pipe,    line, selected by the reservation
                            MSHR file       flop
Load pipes (``lgh_load_pipe`` and ``lgh_agu``), section 3
----------------------------------------------------------------------------------
lp_lq_info_idx_la           LQ, SSP         Decode. LQ replay flop or the core's
                                            issue, selected by the replay valid
lp_dc_req_la                Cache           Crossing, 1,077 / 1,276 ps (valid
                                            1,054 ps, bank 982 ps), accepted up
                                            to 1,559 ps. The set and bank come
                                            from an adder of the index bits of
                                            the issue beside the AGU, or from
                                            the replay's registered address,
                                            and the cache sets the bank address
                                            and read enable from the request
                                            without the grant, so that the RAMs
                                            are read for LT.
lp_dc_touch_lm              Cache           Decode. Tag compare of LM registers
                                            with the hit gate
lp_tlb_lookup_lt            DTLB            Decode. LT register and valid gate
lp_fwd_lt                   SQ, SB          Flop. LT register
lp_fwd_lm                   SQ, SB          Flop. LM register
lp_tlb_miss_lm              DTLB            Decode. LM registers without the
                                            flush compare
lp_mshr_fill_rd_lm          MSHR file       Decode. LM register and valid gate
lp_mshr_req_lw              MSHR file       Decode. LW registers, flush compare
                                            and the registered forwarding masks
lp_lq_wb_le                 LQ, SSP,        Decode. LE register and flush
                            prefetcher      compare
lp_up_scrub                 Update pipe     Not yet registered, not measured. Its
                                            valid comes from the ECC decode of
                                            the LW word. The update pipe
                                            registers it at its port.
                                            Whole-block slack +1,134 ps.
lp_wp_set_la                Way predictor   Crossing, 1,045 / 1,308 ps. The set
                                            index of lp_dc_req_la, so that the
                                            µtags of the set are registered in
                                            LA.
lp_wp_fix_lw                Way predictor   Decode. LW registers, the flush
                                            compare and the one-hot prediction
                                            against the hit way, about 1,117 ps
lp_regs_slow_hit            Registers       Flop. LE register
Store pipe (``lgh_store_pipe`` and ``lgh_agu``), section 5
----------------------------------------------------------------------------------
sp_sq_info_idx_sa           SQ              Decode. SQ replay flop or the core's
                                            issue, selected by the replay valid
sp_tlb_lookup_st            DTLB            Decode. ST register and valid gate
sp_ssp_sq_st                SSP             Flop. ST register
sp_tlb_miss_sm              DTLB            Decode. SM registers without the
                                            flush compare
sp_sq_wr_sm                 SQ, LQ, SSP     Decode. SM register, flush compare
                                            and the registered predictor hold.
                                            The ``walk`` field passes the DTLB
                                            miss answer on, within the crossing
                                            of tlb_sp_miss_sm.
sp_lp_bypass_sm             Load pipes      Decode. SM register and flush
                                            compare
sp_viol_sm                  LQ, SSP, load   Decode. SM register, flush compare
                            pipes,          and the registered predictor hold
                            prefetcher
DTLB (``lgh_dtlb``), section 6
----------------------------------------------------------------------------------
tlb_lp_result_lt            Load pipes      Crossing, 1,503 / 850 ps. The PA is
                                            registered in LT for the tag compare
                                            of the 4-cycle hit.
tlb_sp_result_st            Store pipe      Crossing, 1,499 / 854 ps. As
                                            tlb_lp_result_lt, in ST.
tlb_lp_miss_lm              Load pipes      Crossing, 1,382 / 971 ps. The load
                                            parks in its own cycle with the
                                            walker slot.
tlb_sp_miss_sm              Store pipe      Crossing, 1,545 / 808 ps. As
                                            tlb_lp_miss_lm, in SM.
tlb_wake                    LQ, SQ          Decode. Registered response, with
                                            ``xlat.valid`` gated by the
                                            SFENCE.VMA request
tlb_sq_sfence_done          SQ              Flop
Store-set predictor (``lgh_ssp``), section 5
----------------------------------------------------------------------------------
ssp_lp_wait_la              Load pipes      Crossing, 1,333 / 1,020 ps. The wait
                                            is released by the store address
                                            written in SM in the same cycle.
ssp_sp_hold_sm              Store pipe      Decode. Hold flop gated by the
                                            CONTROL enable
ssp_sq_wait                 SQ              Decode. Wait flops gated by the
                                            CONTROL enable
ssp_regs_stat               Registers       Decode. Counter flops and the
                                            registered violation
MSHR file (``lgh_mshr``), section 8
----------------------------------------------------------------------------------
mshr_lp_rsp_lw              Load pipes      Crossing, 1,406 / 947 ps. A miss
                                            learns in LW whether it is accepted,
                                            from its request and the registered
                                            offers, and parks in LE. Pipe 1's
                                            answer also reads whether pipe 0's
                                            request opens an entry.
mshr_lp_fill_data_lm        Load pipes      Crossing, 1,227 / 1,126 ps. A fill
                                            replay takes the fill-buffer word in
                                            LM in place of the cache data.
mshr_lp_fill_poison_lm      Load pipes      Crossing, 1,164 / 1,189 ps. As
                                            mshr_lp_fill_data_lm.
mshr_sb_req_ready           SB              Crossing, 1,378 / 975 ps. A ready
                                            answers the request of its own
                                            cycle, which a load pipe's request
                                            for the same line refuses.
mshr_amo_req_ready          Atomics         Crossing, 1,362 / 991 ps. As
                                            mshr_sb_req_ready.
mshr_up_pf_ready            Prefetcher      Crossing, 1,474 / 879 ps. As
                                            mshr_sb_req_ready, for the Get asked
                                            for in U2.
mshr_sb_retry               SB              Flop. Head request refused for a
                                            cause of its own cycle
mshr_up_install_valid       Update pipe     Decode. OR of the ready entries
mshr_up_install             Update pipe     Not yet registered, 821 / 1,532 ps,
                                            accepted up to 1,146 ps. Lowest
                                            ready entry, read with its line from
                                            the fill buffer. Whole-block slack
                                            +348 ps.
mshr_up_barred              Update pipe     Decode. Entry lines and a message
                                            decode
mshr_coh_req_valid          Coherence       Decode. Pending and hold flops and
                                            the credit count
mshr_coh_req                Coherence       Not yet registered, 814 / 1,539 ps,
                                            accepted up to 2,258 ps. Lowest
                                            pending entry and its line.
                                            Whole-block slack +1,464 ps.
mshr_lq_retire              LQ, SB          Not yet registered, 689 / 1,664 ps.
                                            Lowest retiring entry and its line.
                                            Whole-block slack +1,367 ps into the
                                            LQ and +1,607 ps into the SB.
Update pipe (``lgh_update_pipe``), section 8
----------------------------------------------------------------------------------
up_coh_snp_ready            Coherence       Crossing, 1,041 / 1,312 ps. Each
                                            ready answers a request in the cycle
                                            it is made, and the source pops its
                                            own registers on it.
up_amo_req_ready            Atomics         Crossing, 1,022 / 1,331 ps. As
                                            up_coh_snp_ready.
up_mshr_install_ready       MSHR file       Crossing, 1,183 / 1,170 ps. As
                                            up_coh_snp_ready.
up_sb_drain_ready           SB              Crossing, 1,208 / 1,145 ps. As
                                            up_coh_snp_ready.
up_sb_probe_ready           SB              Crossing, 1,172 / 1,181 ps. As
                                            up_coh_snp_ready.
up_pf_req_ready             Prefetcher      Crossing, 1,170 / 1,183 ps. As
                                            up_coh_snp_ready.
up_coh_reserve_u0           Coherence       Crossing, 1,230 / 1,123 ps. The
                                            resources are granted in the cycle
                                            of the U0 choice.
up_dc_tag_rd_u0             Cache           Crossing, 1,235 / 1,118 ps, and
                                            1,550 ps at the cache, which
                                            accepts it up to 2,018 ps. The tag
                                            row of U1 is addressed by the U0
                                            choice.
up_dc_data_rd_u1            Cache           Decode. U1 register (set and banks)
up_dc_data_way_u2           Cache           Flop. Way registered at the end of
                                            U1
up_sb_fail_u2               SB              Decode. U2 register
up_mshr_pf_req_u2           MSHR file,      Decode. U2 register
                            prefetcher
up_coh_wb_lookup_u2         Coherence       Decode. U2 register
up_coh_victim_u2            Coherence       Crossing, 965 / 1,388 ps. A scrub's
                                            line is compared with the barred
                                            lines in the cycle it is named.
up_coh_wb_release_u3        Coherence       Decode. U3 register
up_dc_wr_u3                 Cache           Crossing, 1,240 / 1,113 ps, and
                                            1,386 ps at the cache, which
                                            accepts it up to 1,750 ps. The
                                            cache keeps its own copies of the
                                            U4 write register.
up_sb_done_u4               SB, LQ          Flop. U4 register
up_installed_u4             LQ, MSHR file   Flop. U4 register
up_inv_u4                   LQ, load        Flop. U4 register, whose compares
                            pipes, MSHR     in the consumers are the squash
                            file, atomics,  broadcast
                            prefetcher
up_lost_u4                  LQ, load        Flop. U4 register, as up_inv_u4
                            pipes, atomics
up_mshr_fill_upd_u4         MSHR file       Flop. U4 register
up_coh_evict_u4             Coherence       Flop. U4 register
up_dc_touch_u4              Cache           Flop. U4 register
up_lq_scrub_done_u4         LQ              Flop. U4 register
up_wp_install_u4            Way predictor   Decode. U4 registers of an install
                                            that writes its tag, with the µtag
                                            carried from the MSHR
ecc_regs_event              Registers       Flop. U4 error event of the update
                                            pipe, and zero for the other sources
up_amo_rsp_u5               Atomics         Flop. U5 register
up_coh_snp_rsp_u5           Coherence       Flop. U5 register
up_coh_compack_u5           Coherence       Flop. U5 register
Way predictor (``lgh_way_pred``), section 3.6
----------------------------------------------------------------------------------
wp_lp_utags_la              Load pipes      Crossing. A 64-to-1 read of the µtag
                                            flops by lp_wp_set_la, 545 ps through
                                            the unit, into the LT register of
                                            the pipe. The architecture keeps the
                                            µtag compare in LT for this reason.
Cache arrays (``lgh_dcache``)
----------------------------------------------------------------------------------
dc_lp_gnt_la                Load pipes      Crossing, 1,556 / 797 ps, accepted
                                            up to 2,038 ps. The bank grant of
                                            the request of the same LA cycle,
                                            and a denied load parks with
                                            ``WAKE_NEXT``.
dc_lp_rd_lt                 Load pipes      Crossing, 593 / 1,760 ps, accepted
                                            up to 2,221 ps. RAM outputs of the
                                            read granted in LA, which the pipe
                                            registers for the 4-cycle hit.
dc_up_tag_u1                Update pipe     Crossing, 627 / 1,726 ps, accepted
                                            up to 1,014 ps. The tag row read for
                                            U0 returns from the macros for the
                                            U1 compare.
dc_up_data_u2               Update pipe     Crossing, 549 / 1,804 ps, accepted
                                            up to 1,491 ps. The banks read in U1
                                            return in U2, selected by the
                                            registered way.
dc_up_check_u2              Update pipe     Crossing, 549 / 1,804 ps, accepted
                                            up to 1,535 ps. Check bits of the
                                            same read.
ecc_regs_inject_used        Registers       Flop
Coherence controller (``lgh_coh``), section 8
----------------------------------------------------------------------------------
coh_up_snp_valid            Update pipe     Not yet registered, 1,081 / 1,272 ps
                                            with its inputs at 706 ps,
                                            accepted up to 1,269 ps. Search of
                                            the snoop buffer against the held
                                            line. Whole-block slack +529 ps.
coh_up_snp                  Update pipe     Not yet registered, 1,287 / 1,066 ps
                                            with amo_coh_hold at 706 ps,
                                            accepted up to 1,146 ps. Oldest
                                            eligible snoop, read with its line.
                                            Whole-block slack +195 ps.
coh_up_reserve_u0           Update pipe     Crossing, 1,316 / 1,037 ps (86 ps
                                            after the 1,230 ps request),
                                            accepted up to 1,457 ps. The grant
                                            returns in the cycle of the U0
                                            choice.
coh_up_wb_match_u3          Update pipe     Flop. Registered U2 lookup
coh_wb_lines                MSHR file       Crossing, 1,282 / 1,071 ps (317 ps
                                            after the 965 ps victim), accepted
                                            up to 1,083 ps. The victim is listed
                                            in its U2 cycle, because a request
                                            for its line accepted in that cycle
                                            would overlap its Put.
coh_wb_retire               LQ, SB          Flop
coh_mshr_req_ready          MSHR file       Decode. Get credit and Put turn
                                            flops
coh_mshr_rspi_valid         MSHR file       Decode. Response flop and a message
                                            decode
coh_mshr_rspi               MSHR file       Flop
coh_mshr_compack            MSHR file       Decode. Response-out register and a
                                            message compare, registered in the
                                            MSHR entry
coh_amo_snp_wait            Atomics         Not yet registered, 1,041 / 1,312 ps
                                            with amo_coh_hold at 706 ps. Search
                                            of the waiting snoops for the
                                            atomic's line. Whole-block slack
                                            +285 ps.
Prefetcher (``lgh_prefetch``)
----------------------------------------------------------------------------------
pf_up_req_valid             Update pipe     Flop
pf_up_req                   Update pipe     Flop
pf_regs_stat                Registers       Flop
Registers (``lgh_regs``)
----------------------------------------------------------------------------------
regs_ctrl                   SSP,            Flop
                            prefetcher,
                            update pipe
regs_ecc_inject             Cache           Flop
regs_ssp_cfg                SSP             Flop
regs_pf_cfg                 Prefetcher      Flop
regs_ctrl.wp_off            Load pipes      Flop. CONTROL bit 4
Top level (``lgh_lsu``)
----------------------------------------------------------------------------------
lsu_core_disp_ready_o       LQ, SQ, SSP,    Decode. AND of lq_disp_ready and
                            core            sq_disp_ready, which also gates the
                                            slot valids of the LQ and the SQ
lsu_pf_access               Prefetcher      Decode. LE writeback registers of
                                            both load pipes and SM violation
                                            registers of every store pipe, with
                                            their valid gates. The prefetcher
                                            registers it before use.
mshr_sb_retire_valid        SB              Decode. OR of coh_wb_retire,
                                            mshr_sb_retry and the valid of
                                            mshr_lq_retire, which is an OR of
                                            MSHR state flops
==========================  ==============  ======================================

One crossing does not close on these figures. The chain from
up_coh_victim_u2 through coh_wb_lines reaches the MSHR file after the latest
arrival that its synthesis accepts. In the cache's layout, lp_dc_req_la
misses the RAM address and up_dc_wr_u3 the bank write registers
(Lagginhorn-LSU Measured Results, section 4.5).
