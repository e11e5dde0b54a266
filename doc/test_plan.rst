==============================
Lagginhorn-LSU Test Plan
==============================

1. Structure
============

The block is verified at two levels. The hardest units have a self-checking
testbench of their own, each driven from a C++ model of the unit's neighbours.
The whole block runs in the top-level testbench, where two to four instances
of ``lgh_lsu`` share a C++ home node and memory, each driven by a behavioral
ROB and dispatch model, and where every run is checked against the
transaction-level TSO reference model and the axiomatic rf, co and fr
checker. Every test runs with assertions on, from random initial state, on a
fixed seed, under a cycle watchdog.

The make targets are listed below.

==============  ===============================================================
Target          Contents
==============  ===============================================================
test-ref        Self-test of the reference model, the checker and the litmus
                outcome sets
unit-dtlb       DTLB with walker slots, against a C++ translation model
unit-up         Cache arrays, update pipe and atomics unit, against a C++ line
                model and a reference AMO ALU
unit-sq         Store queue, against a byte model of the youngest older store
unit-lq         Load queue and store buffer, against queue and memory models
unit-coh        Coherence controller with the MSHR file, against a home-node
                model, an update-pipe model and requester models
unit-ssp        Store-set predictor, against a C++ table model
unit-prefetch   Stride prefetcher, against a stream and counter model
unit-wmo        RVWMO squash decision of the LQ, against a pairwise model
test-top        Top-level tests of section 3 on the default and minimal builds
test-soak       Longer random runs of the top-level tests (outside CI)
regress         Seed sweep of the random top-level tests on both builds
                (outside CI, section 11)
model           Murphi models of the message protocol, the update pipe, the
                RVWMO squash rule, AMOCAS groups, paired departures and the
                fast-path commit (outside CI)
==============  ===============================================================

2. Unit Tests
=============

The unit tests cover the cases below. Each one fails when a run reaches too
few of its listed cases.

=============  ===============================================================
Target         Cases
=============  ===============================================================
unit-dtlb      Lookups on four ports and on three with one store pipe, walker
               responses of every size, page and access faults, joins, refused
               misses, overlapping installs of all nine size pairs, every
               SFENCE.VMA form including a response in the same cycle
unit-up        Snoops of every kind, installs with and without victims, drains
               with fail, cancel and rewind, head installs, Upgrades, writeback
               hits, LR hold expiry, SC success and failure, the collide flag.
               Directed ECC cases, among them ways lost to an uncorrectable
               update-pipe tag under an Inv, a FwdGetM and a drain with its
               install (lost_inv, lost_fwdgetm, lost_drain_install), an
               install into a full set whose lost way is taken as the free way
               and keeps its line through idle cycles (lost_install_free), and
               the victim order against a reference tree pseudo-LRU
               (victim_order)
unit-sq        Forwarding from one and two stores, data and address in any
               order, PA synonyms, every replay cause, hand-off order, FENCE,
               AMO, SFENCE.VMA, walker park and replay, flushes, a full queue
unit-lq        Dispatch, commit, flush at the tail of a full queue, every wake
               cause, replay pick, squash marks (also by a lost set) and the
               oldest-load exemption,
               commit winning over squash, SB merge, drain, rewind and install,
               bursts of 2 to 8 stores to one line that must leave as one drain
unit-coh       Random traffic, slow credit return, slow PutAck with dirty
               evictions, LR hold, MSHR exhaustion, FwdGetM one cycle after a
               grant, Get after its own Put, Inv during SM_A, requests for a
               victim in flight, the evictable-way refusal, CompAck credit
               starvation, reset in mid-traffic. The snoop wait is checked for
               every buffered snoop to the atomics line, held or not. An
               Upgrade answered with data after its shared way is lost
               (upgrade_tag_lost).
               Prefetch and probe requests with the demand reserve, one Get
               credit and held lines.
unit-ssp       Lookups of four slots a cycle, training, LFST clears by address,
               flush and sweep, the periodic clear, waits named only for older
               stores whose address is unknown
unit-prefetch  Stream allocation and training, distance and degree, page ends,
               issued, dropped and useful counts
unit-wmo       The RVWMO squash decision of 64 entries and the oldest
               read-ordering operation of 48 SQ entries against a pairwise
               model on random queues: loads kept, also past an older load
               without its value on another line, squashes by an older load
               with an unknown address, on the line and in the lost set, and
               by FENCE r, FENCE.TSO, AMO.aq, LR.aq and SC.aq, and TSO mode
=============  ===============================================================

3. Top-Level Tests
==================

The top-level tests are listed in ``dv/tb/tests.list`` with their seeds and
expected results. They cover the features and review findings below.

======================  =======================================================
Test                    Purpose
======================  =======================================================
basic                   Stores and loads of every size, sign extension
forward                 A load behind a store to its address at issue offsets
                        0 to 4 (R1)
commit_race             A load issued in every cycle around the commit of an
                        older store to its address (R2)
store_after_load        An older store's address 0 to 6 cycles after the load
                        to its bytes, both committed as early as possible
faults                  Page and access faults on loads and stores (R10)
permissions             Permission matrix and bare mode (R18)
sfence                  PTE change, SFENCE.VMA, access, refetch (R20, S3)
flush_tlb_miss          Fresh Sv48 pages reached first by a load or store
                        that the core flushes 1 to 6 cycles after its issue,
                        on both load pipes and every store port. Walks whose
                        requesters were all flushed must occur on every pipe
                        and must fill the DTLB, so a later access to the page
                        sends no second walk while fewer leaves than DTLB
                        entries have been answered since (specification
                        sections 4 and 5.1). At most 8 walks are in flight,
                        every walk is answered, and values match the
                        reference model
sq_full, lq_full        Full queues and the wrap bit (R11)
disp_not_ready          Slots load, store, load, store presented while ready
                        is low and no flush is presented, three times with
                        the LQ full of 61 misses (home answering after about
                        100 cycles) and three times with the SQ full behind a
                        store held at commit. The block must allocate none of
                        them (specification section 2.2). The positions of
                        slot 0 must stay at the core model's own tails, every
                        later dispatch must get the positions of that count,
                        and every value must match the reference model
fence_full_sb           FENCE behind a store buffer full of misses, one hart
fence_full_sb_4         The same, contended on four harts (R22)
inv_race                Invalidations in the cycle a load reads the array (S5)
aba                     Another hart writes the same value back
litmus_*                MP, SB, IRIW, 2+2W, CoRR, WRC, SB with fences, AMO and
                        LR/SC litmus tests, judged against the enumerated TSO
                        outcome sets; MP never shows r2=0 and SB must show
                        (0,0)
tso_random_2, _4        Random multi-hart runs with heavy sharing and eviction
                        pressure, checked by the rf, co and fr checker (R3)
tso_atomics             Random runs with AMOs and LR/SC
slow_home               Slow home credit return and slow PutAck, snoop bound
                        checked (R6, R13)
reset_mid               Reset in mid-traffic and an access on every input in
                        the first cycle after reset (R21)
registers               Register map and reset values
atomics                 Every AMO opcode on 32 and 64 bits, LR and SC
lr_hold_limit           An SC committed long after a snoop reached its
                        reserved line. The hold must stay within 32 cycles,
                        the answer within 48, and the SC must fail
amo_upgrade_inv         An Inv that reaches the block while the Upgrade of an
                        AMO on an S line is open. The InvAck must leave within
                        48 cycles, and the AMO result must match the
                        reference model
misaligned              Misaligned accesses across words, lines and pages,
                        performed in the default build and faulting in the
                        minimal build
measure_load_to_use     Load-to-use on a hit and with SQ forwarding, and in
                        the default build of a split load whose halves both
                        hit (at most 10 cycles)
measure_throughput      Sustained loads per cycle
lost_tag_inv            A way whose update-pipe tag is uncorrectable, with
                        scrubs off, meets an Inv while its hart loads a flag
                        and then the data (L2). No flag=1 with data=0, and the
                        later load misses and returns the new value
lost_tag_store          The same way after a drain and the install of its
                        GetM (L3). The hart reads its own store
lost_tag_set            Loads of another line of the lost way's set behind a
                        held FENCE are squashed (L1)
lost_tag_fwdgetm        A dirty line with such a tag meets FwdGetM. SnoopAck
                        is answered, the loss is logged and the data is lost
lost_tag_*_scrub        The same three cases with scrubs on
ecc_tag_lost,           A load executed on a lost line is named on the squash
ecc_tag_lost_lr         port before it commits, and an LR reservation in the
                        set of a way lost after the LR makes its SC fail
ecc_tag_tso             Random uncorrectable tag injections on one hart under
                        four-hart TSO traffic on one set
cover_sc_younger_load   Store, FENCE, LR, SC held at commit and a load of one
                        line. Every operation must complete (L6)
======================  =======================================================

The tests ``lost_tag_*`` run in the default build alone, because the
minimal build has no ECC.

Every top-level run also checks that every snoop is answered within 48
cycles, that every issued load returns exactly one result and every store
address one completion, and that no control output is unknown after reset.

The LR hold-off is measured on every snoop, in ``unit-coh`` against the
requester model and in every top-level run by the home node, which reads the
reservation hold and the snoop issue to U0 inside each block. A snoop may be
held by an LR reservation only in cycles 1 to 32 after its arrival (section
6.6 of the specification). The assertion ``a_lr_hold_from_arrival`` checks the
same bound on every snoop-buffer entry, and ``a_hold_starts_clear`` checks
that a hold never starts on a line with a waiting snoop. In ``lr_hold_limit``
the SC commits about 300 cycles after its dispatch, and the hold can then end
only at the reservation's own limit.

3.1 RVWMO Mode
--------------

Every hart of a top-level run is given its memory model by the test, and the
core model drives it on ``ctx.rvwmo``. The core model dispatches FENCE with
its predecessor and successor sets and its fence mode, and AMO, LR and SC with
aq and rl. A plain FENCE is FENCE rw,rw, so every test of the table above runs
in TSO mode with the fences it had before. The axiomatic checker receives the
FENCE sets, aq, rl and the mode of every hart, and a hart that ran any phase
in RVWMO mode is checked under RVWMO.

The squash check of the core model follows the mode. In TSO mode a load that
returned its value before its line was lost must not commit unless rule 2
exempts it. In RVWMO mode it must not commit only when, at the snoop answer,
an older FENCE with r in its successor set (or FENCE.TSO), or an older AMO, LR
or SC with aq, has not completed, or an older load has no result and has
either not issued or a half on the lost line (specification section 16.3).
An older load that issued to another line is never counted, because its
address may not yet be known inside the block. Judged at the answer, every
condition can only have been true at the invalidation, so the check never
fails a block that squashes more.

The litmus tests of this section use fresh lines in every iteration, a
warm-up phase that places the lines, and directed issue delays. Each one
also counts the iterations that reached the race it is after, from the lines
lost under loads that held a value, and fails when fewer than 5 did (3 for
``wmo_corr_merged`` and ``wmo_corr_split``). In ``wmo_mp`` an iteration counts
only when the load of y was issued at least 4 cycles before x was lost and
then returned the new value, so that each one could show the relaxation. The
RVWMO tests are listed below with the review row (W1 to W6) each one covers.

=====================  ========================================================  ======
Test                   Cases and checks                                          Row
=====================  ========================================================  ======
wmo_mp                 MP without fences, writer in TSO mode and reader in       W1
                       RVWMO mode. The reader holds x and the writer holds y
                       in M, so the load of y misses and the load of x hits,
                       and the load of y is issued 1 to 60 cycles late. The
                       outcome y=1, x=0 must appear in 300 iterations
wmo_mp_fences          The same with FENCE w,w on the writer and FENCE r,r on    W1
                       the reader, both in RVWMO mode. y=1, x=0 must never
                       appear
wmo_mp_acquire         The same without the reader's FENCE, with LR.aq and       W1
                       AMOSWAP.aq in place of the load of y, in alternate
                       iterations. y=1, x=0 must never appear
wmo_sb                 SB without fences in RVWMO mode. (0,0) must appear        W6
wmo_sb_fences          SB with FENCE w,r on both harts in RVWMO mode. (0,0)      W6
                       must never appear
wmo_corr               CoRR with one reader in TSO mode and one in RVWMO         W2
                       mode. The younger load hits early and the older one
                       is issued up to 40 cycles late. The second value must
                       never precede the first in coherence order
wmo_corr_merged        CoRR in RVWMO mode with two merged misses. The older      W2
                       load a reads x and parks on an older store of its low
                       half whose address comes after the issue and whose
                       data comes 80 to 120 cycles late, so it gives its fill
                       up. The younger load b reads the high half. A remote
                       store to the high half is swept over the time until a
                       replays. a must never return the new high half while b
                       keeps the old one. The axiomatic checker takes one size
                       per location, so this test is judged by its outcome and
                       the squash check alone
wmo_corr_split         Default build. A split load across lines A and B with a   W3
                       younger load of B, and a store to B swept until the
                       split load returns (CoRR on B). Then MP over a flag and
                       A with FENCE w,w and FENCE r,r, where the reader holds
                       A but not B, so an Inv of A can reach the split load
                       between its passes. flag=1 with the old A is never
                       allowed
wmo_random_2, _4       Random runs on 2 and 4 harts (4 translated) with          W1
                       heavy sharing and recalls, harts in both modes, FENCEs
                       of random sets including FENCE.TSO and FENCE w,r,
                       checked by the axiomatic checker. Snoop latency is
                       measured on every snoop
wmo_atomics            The same on 3 harts with AMO, LR and SC of random aq      W1
                       and rl
wmo_squash_count       One program and seed on 4 contended harts, run once       --
                       with every hart in TSO mode and once in RVWMO mode. The
                       log carries the line ``SQUASHES wmo_squash_count seed
                       <seed> tso <count> rvwmo <count>``. The figures are
                       only reported, because the specification relates the
                       squashes of the two modes only within one state
wmo_mode_change        Hart 0 alternates TSO and RVWMO phases of random          --
                       traffic while harts 1 to 3 keep running. Each phase
                       starts on a drained block, and its first load is
                       dispatched in the first cycle after the change. MODEL
                       is read in every change cycle, in the cycle after and
                       every 2000 cycles, and bit 0 must equal the mode
                       presented one cycle before the accept. FEATURE bit 4
                       must be set
wmo_mode_traffic       The same traffic and changes without the register         --
                       reads
commit_race_wmo        The tests commit_race and inv_race in RVWMO mode, in      W4
inv_race_wmo           which loads read rows written in the same cycle
sfence_wmo             The test sfence in RVWMO mode                             W5
=====================  ========================================================  ======

The test ``wmo_mp`` needs the relaxation of RVWMO mode, and the test
``wmo_mode_change`` needs the MODEL register and FEATURE bit 4. Every other
test of the table must pass also on a block that treats both modes as TSO,
which RVWMO allows.

Note that the two runs of ``wmo_squash_count`` differ in timing even on a
block that treats both modes alike, because the first RVWMO phase starts one
cycle later behind its context change. On such a block seed 1 gave 4615
squashes in TSO mode and 4484 in RVWMO mode. The counts of the block as it
is are given in the Lagginhorn-LSU Measured Results, section 5.4.

3.2 Zacas and Zabha
-------------------

The core model dispatches an AMOCAS as its group, the AMOCAS entry followed
by one operand entry (three for Q), in consecutive slots of one dispatch
cycle. It sends the data of every entry once, in a random order or at
directed delays, commits the group in one cycle with or without its data,
and checks that the AMOCAS and then each operand entry report once, in SQ
order. The reference model performs byte and halfword AMOs and AMOCAS of
every size, and the core model checks every loaded value against it,
including the high doubleword of a Q, which the first operand entry reports.
The tests below also check their loaded values and the memory afterwards
against arithmetic of their own, written apart from the reference model.

The directed tests run one hart with full dispatch, issue and commit width,
so that a delay given to an operation is exact. The commit cycle of an
AMOCAS is then its dispatch cycle plus its commit delay. Where a test sets
the state of a line by hand, it switches the prefetcher off first. The tests
are listed below with the review row (Z1 to Z4) that each one covers.

=====================  ========================================================  ======
Test                   Cases and checks                                          Row
=====================  ========================================================  ======
zabha_ops              Every AMO opcode on bytes and halfwords at every lane     --
                       of a word, with operands across the sign bit, carries
                       out of the lane and noise above the lane. The loaded
                       value must be sign-extended, also for MINU and MAXU,
                       and the rest of the word must be unchanged, as must
                       the next word after a top lane
zacas_sizes            AMOCAS of every size at every aligned place in 16         --
                       bytes, with a matching compare and with compares that
                       miss in their lowest or their highest bit (the high
                       doubleword for Q), on lines in M and on misses. The
                       loaded value and both doublewords afterwards are
                       checked, and FEATURE bits 5 and 6 must be set
zacas_z1_sweep         A younger load of each size that overlaps the AMOCAS,     Z1
                       issued 0 to 8 cycles after its commit with the SB
                       empty, for a matching and a missing compare of every
                       size, with the line in M and in S (720 races). The
                       load must return the value after the AMOCAS. Every
                       offset must be reached in every case, and an AMOCAS
                       on an S line must send an Upgrade and one on an M line
                       no request
zacas_q_forward        Loads of 1 to 8 bytes in either doubleword of an          Z2
                       AMOCAS.Q target, issued 1 to 20 cycles after dispatch,
                       with the Q address issued after 2 cycles. Then the Q
                       address is issued 24 cycles after dispatch, after the
                       load has its value. Such a load must be named on the
                       squash port, and at least half of these loads must
                       return before the Q address
zacas_late_data        Groups whose entries get their data 24 to 48 cycles       Z3
                       after dispatch in a shuffled order, after the commit,
                       while 40 younger stores fill the SQ behind them. Q
                       groups start at the last four SQ indexes (44 to 47 at
                       the full size) and 0, so that
                       three of them wrap the end of the SQ, and a D group
                       ends at index 0
zacas_ecc_fail         Default build. A single-bit error is placed in the        Z4
                       word of an AMOCAS whose compare misses, and a second
                       single-bit injection is armed, with scrubs off. The
                       AMOCAS must log the first error and take the second
                       injection with its write-back (ECC_INJECT bit 0 reads
                       0), and a later load must find the second error, by
                       its syndrome in ECC_INFO. Every size, and Q with the
                       error in either word
zacas_misaligned       AMOs and AMOCAS of H, W and D at every misaligned place   --
                       of a word, and AMOCAS.Q at eight places of 16 bytes,
                       in bare mode and on a writable, a read-only and an
                       unmapped page. Each takes the store/AMO misaligned
                       fault ahead of any page fault, also in the default
                       build. Byte atomics never fault
zacas_fault_ro         AMOCAS of every size with a matching and a missing        --
                       compare, and AMOs of every size, on a read-only page
                       and on a page with D clear. Each takes the store/AMO
                       page fault and changes nothing. The same AMOCAS on a
                       writable page performs
zacas_flush            Groups flushed behind an older load that faults, with     Z3
                       their address and data 1 to 20 cycles after dispatch,
                       and groups flushed by their own misaligned fault with
                       their data in, whose entries the next group then takes
                       with its data after its commit. Then AMOCAS, AMO, store
                       and load traffic over four lines with random flushes.
                       The core model fails every report of a flushed entry
                       after the flush cycle
zacas_upgrade_inv      An Inv that reaches the block while the Upgrade of an     --
                       AMOCAS.Q on an S line is open, with matching and missing
                       compares. The InvAck must leave within 48 cycles
zacas_snoop            FwdGetM and FwdGetS to the line of an AMOCAS.Q held in    --
                       M, sent from 6 cycles before to 26 cycles after its
                       commit. Every answer must leave within 48 cycles
measure_amocas         Cycles from the commit of an AMOCAS to the last ordering  --
                       completion of its group, and of an AMO to its
                       completion, for each size on a line in M and on a miss
                       with the home answering in 10 cycles. The log carries
                       the lines ``MEASURE amocas_hit_m_<size> <cycles>``,
                       ``MEASURE amocas_miss_<size> <cycles>`` and the same
                       for ``amo``. The figures are only reported
=====================  ========================================================  ======

The random tests below run two or four harts, mixed in TSO and RVWMO mode
with random aq and rl bits, under the cycle checker and the snoop bound,
with recalls and random flushes. They are in ``make regress``.

=====================  ========================================================
Test                   Traffic and checks
=====================  ========================================================
zabha_lanes_2,         Each byte or halfword lane of a word belongs to one
zabha_lanes_4          hart, and its neighbours to other harts. The owner
                       writes it with all nine opcodes and plain stores. Every
                       loaded value and every final lane must match the
                       test's own arithmetic
cas_lock_2,            A W lock and a D lock taken with AMOCAS, each around a
cas_lock_4             counter and a shadow copy read and written with plain
                       loads and stores, and released by a store, AMOSWAP or
                       AMOCAS. The final counts must be exact, the counter
                       and shadow equal, and each counter value read once
                       inside the lock
cas_pairs_2,           Pairs (n, ~n) updated by AMOCAS.Q and read by AMOCAS.Q
cas_pairs_4            and by plain loads of the halves. No AMOCAS.Q may
                       return a torn pair, and the successful AMOCAS.Q of a
                       pair must form one chain from (0, 0) to the final value
=====================  ========================================================

The update-pipe checker carries a cover point for a matching and for a
missing compare of each size, ``c_cas_b_success`` to ``c_cas_q_failure``.
The tests aimed at them are ``zacas_sizes``, which runs both outcomes of
every size on lines in M and on misses, and ``zacas_z1_sweep``.

3.3 Second Store-Address Pipe
------------------------------

The core model drives the store issue, data and completion ports as arrays.
When two store-port operations are ready in a cycle it issues both with a
probability of one half, older on port 0 or on port 1 at random, and it
sends data on both data ports, never for one entry on both in a cycle. A
directed test can name the address port and the data port of an operation,
and two operations ready in one cycle on different ports issue together. A
completion must come once, on the port of the issue or on port 0, where a
replay reports. The random tests report how many stores each port issued,
and in the default build they fail if port 1 was never used. On the minimal
build a named port 1 maps to port 0. The tests below cover specification
section 18 and the review rows S1 and S2.

=========================  ====================================================
Test                       Cases and checks
=========================  ====================================================
measure_store_throughput   2,048 8-byte stores to consecutive addresses of
                           lines held in M, issued two a cycle with their
                           data and committed as they complete. Stores per
                           cycle from the first issue to the last drain,
                           which must reach 1.8 in the default build, and is
                           reported in the minimal build
stream_snoops,             Snoops to the stream's lines and to other lines
stream_snoops_lr           during the paired stream, also with an LR
                           reservation held (S2). Every answer within 48
                           cycles
store_ports_directed       Directed ports and equal delays issue together in
                           both age orders, and AMOCAS data split across the
                           data ports
sp2_sm_pair_load           Two overlapping stores in SM in one cycle, older on
                           port 0 and on port 1, and a load 0 to 4 cycles
                           after them, the younger store's data early or late
                           on either port
sp2_viol_both_pipes        Late addresses on both pipes in one cycle, each
                           overlapping another younger executed load. The
                           older load must be named first
sp2_tlb_miss_pair,         Two misses to one page in one cycle, and four
sp2_tlb_miss_four          misses with 6 or 7 long walks holding the walker.
                           Walks must equal the pages missed
sp2_cross_page_pipe1       Every page-crossing store shape on pipe 1, the
                           second page missing, mapped, read-only, unmapped
                           or faulting (default build)
sp2_atomics_pipe1,         AMOs, LR/SC, AMOCAS and SFENCE.VMA on pipe 1 beside
sp2_sfence_pipe1           a store on pipe 0 in the same cycle
sp2_pair_departure_loads   A load issued in every cycle from 4 before to 8
                           after the commit of a pair, to either store's bytes
                           or across both
sp2_park_race,             A predicted load parking in the cycle its store's
sp2_set_hold_other_pipe    address is written by either pipe, and a store
                           held behind an older store of its set released by
                           the other pipe's address
sp2_replay_beside_pipe1    SQ replays on pipe 0 while pipe 1 issues in the
                           same cycle
std_wake_port1,            S1: a load parked on store data that comes on data
std_wake_both              port 1, and on port 0 while port 1 carries another
                           entry's data
std_cas_ports,             AMOCAS operand data on both ports, and a store on
std_port1_walk             port 1 that waits for the walker
pair_drain_race,           A pair or a single store committed 0 to 12 cycles
pair_drain_mp              after an older store of its line, so that it meets
                           the youngest SB entry as it starts to drain, also
                           with a reader on another hart
pair_sb_full               A pair with 14 to 17 missing lines in the SB,
                           into the youngest entry's line, an older entry's
                           line or a new one
pair_refused               A pair refused for each condition: another line,
                           a split store, an AMO, FENCE, LR, SC, AMOCAS or
                           SFENCE.VMA, the entry behind not committed, late
                           data
pair_alias,                Two stores of one physical line through two
pair_alias_synonym         virtual pages, and loads through the other page
                           racing the stores (a synonym in LT while the store
                           is in SM)
pair_fence_sb,             FENCE behind pairs, in store buffering on two
pair_fence_miss            harts and behind ten pairs to missing lines
pair_overlap,              Overlapping bytes within a pair, the younger store
pair_overlap_mp            winning, read by later loads and by another hart
=========================  ====================================================

Three same-cycle races exist with one pipe as well. A store or pair merging
into the youngest SB entry in the cycle that entry starts to drain is
``pair_drain_race``, ``unit-lq`` (the SB bench) and the pair model. A walker
answer in the cycle a new miss joins its slot is ``unit-dtlb``. A load or a
held store that parks in the cycle its store's address is written is
``sp2_park_race``, ``sp2_set_hold_other_pipe`` and ``unit-lq``.

3.4 Way Prediction
------------------

The core model commits a load no earlier than the second cycle after its
result, and a check of its own fails a run that commits earlier (specification
section 2.5). The random tests ``tso_random_2``, ``tso_random_4`` and
``wmo_random_4`` map every physical page through two virtual pages under each
of three ASIDs, with the ASID moving each virtual page to another physical
page, and switch the context between phases while nothing is uncommitted.
``misalign_tso`` reaches its pages through a second virtual window. Wrong and
missing predictions therefore occur in random runs. Every random test reads
WP_SLOW of each hart at the end and reports ``slow_hits`` with the number of
load results. The directed tests below cover specification section 19 and the
review rows V1 to V4. The timed tests derive the expected cycle of each load
from the µtag hash and write rules and the result-port rule of the
specification, and read WP_SLOW around their measured phases.

=========================  ====================================================
Test                       Cases and checks
=========================  ====================================================
measure_load_to_use        Best cycle of a predicted hit (3), of a load
                           forwarded entirely from the SQ (3), from the SB
                           (3), of a mix of forwarded and cache bytes (3), of
                           a hit after a correction (3), of a hit in another
                           way (4), of a hit with no prediction (4), and of a
                           split load (10)
measure_throughput         Loads per cycle (1.6 at least) and the share of L1
                           hits returned in cycle 3 (95 % at least), from
                           WP_SLOW and from the latency of every load
measure_throughput_wp_off  The same with CONTROL bit 4 set: 1.6 loads a cycle
                           at least, no result in cycle 3, and WP_SLOW equal
                           to the hits (V3)
wp_slow_then_fast          A slow hit and two predicted hits behind it: both
                           held to cycle 4, the skipped slot seen as a late
                           issue, and the next predicted load in cycle 3
wp_slow_run                A run of slow hits takes no skipped slot until a
                           load with a prediction follows it (V3)
wp_ctrl_toggle             CONTROL bit 4 set and cleared between loads, each
                           load following the value of specification section
                           19.4
wp_registers               FEATURE bit 8, CONTROL bit 4 and WP_SLOW
wp_synonym                 A synonym pair accessed alternately: alternate slow
                           hits, counted in WP_SLOW
wp_hash_alias              Two lines of one set whose virtual tags fold to one
                           hash, accessed alternately
wp_asid_switch             One virtual address mapped to two lines under two
                           ASIDs: a slow hit after the switch, then 3 cycles
wp_snoop_between           Inv or FwdGetM arriving 13 cycles before to 13
                           after a predicted load, with and without an older
                           miss: a miss, a fast result or a squash as the
                           arrival gives, never a stale value committed
wp_evict_refill            The predicted way evicted and its set refilled
                           between LA and LM, swept over 41 issue cycles
wp_install_and_fix         A slow hit reaching LW in the U4 cycle of an
                           install into its own set, swept over 45 offsets: a
                           dropped correction costs one more slow hit
wp_two_fixes               Slow hits of both pipes in LW in one cycle: the
                           older load's correction is written
wp_forward_wrong_pred      Every byte forwarded from the SQ, the SB or both,
                           with a wrong prediction or none: cycle 3 (V4)
wp_split_fault             A page-crossing load whose first pass hits its
                           predicted way and whose second page faults: one
                           report, the fault (V1, default build)
wp_ecc_pred                A correctable and an uncorrectable data error, a
                           poisoned word and a one-bit tag error in the
                           predicted way: the slow path with the replay, scrub
                           or fault of specification section 10 (default
                           build)
=========================  ====================================================

3.5 MSHRs and CompAck
---------------------

The home node of every top-level run fails a GetS, GetM or Upgrade that
meets an open Get of the same hart on its line or on its MSHR index, from the
request until the CompAck arrives (TSO and RVWMO Reference Model and
Checkers, section 7). The tests below drive an ownership request close
behind a grant whose CompAck is held up, and the 16 MSHRs of specification
section 1.1. The home can grant every Get a fixed number of cycles after
taking it and counts the Gets open at once, which is the number of MSHRs in
use seen at the port. Both tests switch the prefetcher off where it is
built.

=========================  ====================================================
Test                       Cases and checks
=========================  ====================================================
compack_pending            Hart 0 holds four lines in M and two in S. A load's
                           GetS for a new line X goes out while hart 1 holds
                           X, so X is granted S, and an older store to X
                           waits at the SB head. The home grants each Get 70
                           cycles after taking it and then sends FwdGetM for
                           the four M lines and Inv for the two S lines, so
                           that the answers hold the response-out wires
                           while the install's CompAck waits, behind the
                           CompAcks of two more lines loaded beside X. The
                           store's commit is swept over 25 cycles across the
                           grant and the snoops over 20 offsets from 5 cycles
                           before the first Data beat. The Upgrade or GetM
                           for X must follow the CompAck of its grant in a
                           later cycle, and at least 5 rounds must send the
                           CompAck right behind a snoop answer. A random run
                           of two harts on 4 lines with recalls at a rate of
                           0.1 a cycle follows
mshr_sixteen               16 Get credits and every Get granted 300 cycles
                           after the home takes it. A store to line S and 60
                           loads of other lines are dispatched four a cycle,
                           each load issued 1 to 3 cycles after its
                           dispatch, and the store's address and data at
                           cycle 40. The store's GetM must leave before the
                           first grant, and 16 Gets must be open at once.
                           Then 60 loads alone must reach 15 open Gets and
                           never exceed 15 (specification section 15.5).
                           Four rounds of fresh lines draw their own issue
                           delays
=========================  ====================================================

4. Cover Points
===============

The bound checkers carry the 84 cover points below. Of the 18 that belong to
the second store-address pipe, all but ``c_store_in_sm``,
``c_same_page_misses`` and ``c_violation_both_pipes`` are built only with two
store pipes. The last 19 belong to way prediction and are built in both
builds. An install that writes its µtag invalid has no cover point, because no
request of the block reaches it: the only fill request without a virtual
address would be a prefetch of a stream trained by the second pass of a split
load alone, and a stream takes the µtag of every later access with one. The
proof of the way predictor writes invalid µtags from its free inputs.

==========================  ===================================================
Cover point                 Event
==========================  ===================================================
c_shared_read               Two loads share one bank read
c_update_blocks_load        An update-pipe read takes a bank from a load
c_eviction                  An install evicts a valid line
c_victim_released           A scrub names its clean line as a victim in U2,
                            keeps it and returns the writeback entry in U3
                            (``ecc_random_tso``, ``ecc_tag_tso``)
c_lost_way                  A way is lost to an uncorrectable update-pipe tag
                            and its set is broadcast in U4 (``ecc_tag_tso``,
                            ``ecc_tag_lost``, ``lost_tag_*``)
c_drain_fail                A drain finds its line absent or not writable
c_drain_cancel              A failing drain cancels a younger drain
c_drain_stalled             A drain waits at U0
c_install_stalled           An install waits at U0
c_hold_expires              An LR hold reaches its 32-cycle bound
c_lr_hold_limit             A snoop is held in the 32nd cycle after arrival
c_snoop_from_writeback      A snoop is answered from the writeback buffer
c_wb_data_split_by_snoop    A snoop answer splits the beats of a WbData
c_takeover                  A head or AMO request takes over a GetM entry
c_upgrade_lost              An Inv moves an Upgrade from SM_A to IM_D
c_merge_full                An MSHR entry holds the most merged loads
c_two_loads_one_line        Both load pipes miss on one line in one cycle
c_full                      The load queue is full
c_fill_replay               A replay reads a fill buffer
c_squash_and_commit         A squash mark and a commit meet on one load
c_kept                      An armed load on an invalidated line keeps its
                            value in RVWMO mode
c_by_unknown                An RVWMO squash whose only cause is an older load
                            without its value and with an unknown address
c_by_line                   An RVWMO squash whose only cause is an older load
                            without its value on the invalidated line
c_by_set                    An RVWMO squash whose only cause is an older load
                            without its value in the lost set
c_by_order                  An RVWMO squash whose only cause is an older
                            FENCE with r in its successor set, FENCE.TSO, or
                            AMO, LR or SC with aq
c_mode_change               The memory model changes
c_behind_head               The oldest read-ordering operation is not at the
                            SQ head
c_opnd_data_after_commit    An AMOCAS operand entry receives its data after
                            its group has committed
c_quad_load_replay          A load replays on an AMOCAS.Q entry
c_wait_predicted            A load in the second dispatch slot is predicted
                            to wait for an older store (``ssp_tso_2``,
                            ``ssp_tso_4``)
c_group_store_then_load     A dispatch group holds a store in the first slot
                            and, in the second, a load predicted to wait
                            (``ssp_tso_2``, ``ssp_tso_4``)
c_violation                 The predictor receives a store-to-load ordering
                            violation (``ssp_tso_2``, ``tso_random_4``,
                            ``wmo_squash_count``)
c_load_parks                The predictor holds a load in load pipe 0 for its
                            predicted store (``ssp_tso_2``, ``ssp_tso_4``)
c_store_held                A store address is held in SM behind the previous
                            store of its set (``ssp_tso_2``, ``ssp_tso_4``)
c_same_row_training         Training writes a load entry and a store entry of
                            one SSIT row in one cycle (``unit-ssp``, and
                            rarely random top-level runs such as
                            ``tso_atomics``)
c_issue                     The prefetcher issues a request for a trained
                            stream (``pf_streams``, ``pf_tso_streams``)
c_useful                    A demand access reaches a line the prefetcher
                            issued, and the useful count rises
                            (``pf_streams``, ``pf_tso_streams``)
c_train_store_pipe1         The prefetcher trains on a store access of store
                            pipe 1 (``pf_store_pipes``)
c_cas_b_success             An AMOCAS.B finds its compare value
c_cas_b_failure             An AMOCAS.B misses its compare value
c_cas_h_success             An AMOCAS.H finds its compare value
c_cas_h_failure             An AMOCAS.H misses its compare value
c_cas_w_success             An AMOCAS.W finds its compare value
c_cas_w_failure             An AMOCAS.W misses its compare value
c_cas_d_success             An AMOCAS.D finds its compare value
c_cas_d_failure             An AMOCAS.D misses its compare value
c_cas_q_success             An AMOCAS.Q finds its compare value
c_cas_q_failure             An AMOCAS.Q misses its compare value
c_pair                      Two stores leave the SQ as a pair
                            (``measure_store_throughput``, ``pair_*``)
c_pair_refused_commit       The head leaves alone because the store behind
                            it is not committed
c_pair_refused_kind         The head leaves alone because the entry behind it
                            is no plain store (``pair_refused``)
c_pair_refused_split        The head leaves alone because the store behind it
                            is split (``pair_refused``)
c_pair_refused_data         The head leaves alone because the store behind it
                            has no data (``pair_refused``)
c_pair_refused_line         The head leaves alone because the store behind it
                            is in another line by PA or VA (``pair_refused``,
                            ``pair_alias``)
c_pair_merged               A pair coalesces into the youngest SB entry
c_pair_allocated            A pair takes a new SB entry
c_two_addr_writes           Both store pipes write an SQ address in one cycle
c_two_data_writes           Both data ports write in one cycle
c_store_in_sm               A load in LT meets an older overlapping store in
                            SM
c_two_stores_first_older    A load in LT meets two older overlapping stores in
                            SM, the one of pipe 0 older (``sp2_sm_pair_load``)
c_two_stores_second_older   The same with the store of pipe 1 older
                            (``sp2_sm_pair_load``)
c_viol_both_pipes           Both search ports mark loads in one cycle
                            (``sp2_viol_both_pipes``, ``unit-lq``)
c_violation_both_pipes      The predictor receives violations of both pipes
                            in one cycle (``unit-ssp``)
c_same_page_misses          Two DTLB misses of one cycle to one page share a
                            slot (``sp2_tlb_miss_pair``, ``unit-dtlb``)
c_replay_beside_issue       An SQ replay enters pipe 0 while pipe 1 takes an
                            issue (``sp2_replay_beside_pipe1``)
c_wp_fast_way_0 to _7       A fast result from way 0 to 7 (eight points)
c_wp_fast_forwarded         A fast result with every byte forwarded
                            (``wp_forward_wrong_pred``)
c_wp_held                   A fast result held behind a slow one
c_wp_handover               A held result followed by an unheld fast result,
                            the return to 3-cycle mode (``wp_slow_then_fast``)
c_wp_skip                   The skipped issue slot
c_wp_skip_replay            A replay turned away in the skipped slot
c_wp_fix_dropped            A correction dropped for an install or for the
                            other pipe's older load
c_wp_duplicate_cleared      A µtag write clears an equal hash in its set
                            (``wp_hash_alias``)
c_wp_fix_both_pipes         Corrections from both pipes in one cycle
                            (``wp_two_fixes``)
c_wp_fix_pipe_1_older       The same with pipe 1's load older
c_wp_install_and_fix        An install and a correction in one cycle
                            (``wp_install_and_fix``)
c_wp_read_written_set       A read of the set written in the same cycle
==========================  ===================================================

5. Option Cases
===============

The cases of the optional units and the tests that run them are listed below.
Each test reads FEATURE and checks the not-built behaviour in the minimal
build.

===========================  ==================================================
Unit                         Case and test
===========================  ==================================================
ECC                          Single-bit data error under a load, corrected,
                             scrubbed and counted (``ecc_single_data``)
ECC                          Single-bit data error injected into the next
                             update-pipe write, corrected without effect on a
                             value and logged as corrected (``ecc_correct``)
ECC                          Double-bit data error in an S or E line and in an
                             M line (``ecc_double_clean``, ``ecc_double_dirty``)
ECC                          Single-bit tag error in the update pipe's copy of
                             an M line, then a FwdGetM (S4, ``ecc_tag_update``
                             and ``unit-up``), and in a load-pipe copy
                             (``ecc_tag_load``)
ECC                          Two flipped tag bits (5 and 30) injected into load
                             pipe 0's copy by an install, found by a load of
                             that pipe in its own way, which parks without a
                             Get until the scrub, and in another valid way of
                             the set of a hit. The scrub must log an
                             uncorrectable error (ECC_STATUS bit 1 alone,
                             ECC_UCOUNT 1, ECC_COUNT 0, ECC_INFO array 2 with
                             the syndrome of the two bits), the interrupt must
                             follow CONTROL bit 3, and every load must return
                             the reference value (``ecc_tag_double``, default
                             build)
ECC                          Poisoned fill on both builds (``ecc_poison_fill``)
ECC                          Random single-bit injections under multi-hart TSO
                             traffic (``ecc_random_tso``)
ECC                          Interrupt raise, mask and clear (``ecc_irq``)
ECC                          A way lost to an uncorrectable tag in the update
                             pipe's copy, found by a snoop to another line of
                             the set. The executed, uncommitted load of the
                             lost line must be named on the squash port, and
                             its replay fetches the line again
                             (``ecc_tag_lost``)
ECC                          A way lost in the set of an LR reservation. The
                             SC must fail, while the same LR and SC pair
                             without the loss must succeed
                             (``ecc_tag_lost_lr``)
ECC                          Random uncorrectable tag injections on the hart
                             that only loads, under four-hart TSO traffic with
                             atomics on one set (``ecc_tag_tso``)
Misaligned split             Random split loads and stores on two harts with
                             the TSO checker (``misalign_tso``)
Misaligned split             Second-half faults of a load, a store and a walk
                             (``misalign_page_fault``)
Misaligned split             An Inv of either line between the halves, a split
                             load forwarded from two stores, and a flush or
                             squash between the halves (``misalign_inv_first``,
                             ``misalign_inv_second``, ``misalign_forward``,
                             ``misalign_flush``)
Store-set predictor          Trained loop with the predictor off and on
                             (``ssp_loop``), the same with four iterations in
                             flight and store addresses out of order
                             (``ssp_loop_deep``, specification section 14.6),
                             release by address, flush and
                             commit (``ssp_release``), the sweep after reset
                             (``ssp_sweep``), random runs (``ssp_tso_2``,
                             ``ssp_tso_4``) and the unit test ``unit-ssp``
Prefetcher and probes        Strided streams with the prefetcher off and on
                             (``pf_streams``), a FENCE behind a full store
                             buffer of misses (``pf_fence_probes``), lines
                             held or taken by another hart (``pf_held_lines``,
                             ``pf_taken_lines``), random streams with the TSO
                             checker (``pf_tso_streams``), and the unit tests
                             ``unit-prefetch``, ``unit-coh`` and ``unit-up``
Prefetcher and probes        A write stream over three cold pages, one store
                             a phase, with its addresses all on store pipe 1,
                             all on pipe 0 and alternating between the pipes,
                             each run with the prefetcher off and on
                             (``pf_store_pipes``, default build). A line whose
                             first Get reaches the home before its store issues
                             was prefetched ahead. With the prefetcher on, at
                             least half of the lines after the third of each
                             page must be prefetched ahead, a quarter of each
                             pipe's lines among them, each by a GetM, and the
                             demand misses must fall by at least a quarter.
                             The lines are then read back one load a phase,
                             with the prefetcher and the scrub off. A line
                             prefetched ahead holds the µtag of its training
                             store, so every read-back hit to it must return
                             in cycle 3 (specification sections 19.1 and
                             19.3). WP_SLOW must count every read-back hit of
                             cycle 4 and none of cycle 3
===========================  ==================================================

6. Mutants
==========

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults drawn by
``make mutants-draw``. Every row names the test that must kill it. A row of a
unit with a unit test names that target (``unit-lq``). A row of a unit without
one names a single top-level test (``top:sfence``), which runs on the default
build only. ``make mutants`` applies each row of the units listed in
``dv/mutants/enabled.txt`` to its own copy of the tree and runs the test
there. A row is killed when its test fails, including by its own watchdog. A
row that survives needs a new test or an equivalence proof with eqy, named in
its status, and ``make mutants`` runs every such proof first
(``make mutants-prove``). A row marked equivalent or waived that its test
kills fails the run. At most two rows may be waived, each with its reason.
A later draw only adds rows. With ``MUTANT_SINCE`` set to a revision, it draws
only from lines added or changed since that revision, which is how the rows of
a new feature are drawn.

7. Continuous Integration
=========================

``.ci/run`` runs ``make -j N --output-sync=target lint test elab formal
mutants`` with N the number of cores, so that every build, test and mutant
shares the job slots of one make. The following rules keep the run short:

1. Each testbench configuration (default and minimal) is generated and
   compiled once and reused by every top-level test.
2. Every listed top-level test of every configuration is a make job of its
   own. A new test needs only its line in ``dv/tb/tests.list``, and a new
   configuration its name in ``TB_CONFIGS`` and its parameters in
   ``tb_params``.
3. Every compile goes through ccache when it is installed, and ``.ci/run``
   installs it. The mutant copies build after the unmutated tree, so they
   compile only the generated files their fault changes.
4. The generated model code is compiled at -O1, which takes half the time of
   -O2 and simulates no slower.

8. Formal Proofs
================

``make formal`` runs one SymbiYosys job for each harness in ``dv/formal``. A
harness instantiates one unit at its full size (the RVWMO decision at 8 LQ and
6 SQ entries, the way predictor at 4 sets), resets it in the first cycle
and leaves every other input free, except where it assumes an obligation of a
neighbor (section 8.3). A job passes only when every property holds in every
reachable state, proven by k-induction at the stated depth or by PDR, and
when its cover task reaches every cover statement of the harness within the
cover depth. The covers name the activity that the proof is about (for the
MSHR file an entry opened, merged and retired), so that an assumption that
rules it out fails the job instead of leaving a vacuous proof. A failed or
undecided task, a cover not reached, or a task that runs past its limit
(``FORMAL_LIMIT``, 1,800 s, for a proof and ``FORMAL_COVER_LIMIT``, 600 s,
for a cover task) fails the target. A job runs again when any file of its
script changes. The properties that section 8.2 pairs with a checker assertion
are also asserted in every top-level build by bound checkers in ``rtl/chk``.

8.1 Jobs
--------

The jobs are listed below with the processor time of each task under
``make formal -j2`` at a load average of 7 to 9. The cover task runs with
yices, except for ``lgh_coh_snoop``, which uses boolector, and ``lgh_lq``,
which uses bitwuzla.

===================  ======================  ================  ======  =====  =======  =======
Job                  Unit                    Proof engine      Depth   Cover  Proof    Cover
                                                                       depth  CPU (s)  CPU (s)
===================  ======================  ================  ======  =====  =======  =======
``lgh_sb``           Store buffer            smtbmc yices      8       20     57       2
``lgh_coh_snoop``    Snoop buffer credits    abc pdr           PDR     12     66       2
``lgh_coh_rspo``     CompAck queue credits   smtbmc yices      12      20     2        1
``lgh_mshr``         MSHR file               smtbmc bitwuzla   1       12     19       10
``lgh_lq``           Load queue              smtbmc bitwuzla   1       6      188      20
``lgh_update_pipe``  Update pipe             smtbmc yices      8       8      27       21
``lgh_lq_wmo``       RVWMO decision, 8 LQ    smtbmc yices      4       5      2        1
                     and 6 SQ entries
``lgh_way_pred``     µtag uniqueness, 4      smtbmc yices      4       12     6        1
                     sets
===================  ======================  ================  ======  =====  =======  =======

The times of ``lgh_way_pred`` were taken in the clean CI run of 5599034
(``.ci/run``), with the eight other jobs of that run on the machine's cores.

The MSHR and load-queue proofs close at depth 1 because their harnesses
assert induction invariants (``i_*``) that tie the port-side models to the
entry state. These invariants are proven together with the properties.

8.2 Properties
--------------

The properties of the MSHR file, the load queue, the update pipe and the way
predictor are listed below with the assertion that checks each one in
simulation.

======================  ======================  ==============================================
Proof property          Checker assertion       Statement
======================  ======================  ==============================================
``p_one_primary``       ``a_one_primary``       No two busy MSHR entries hold the same line.
``p_merge_limit``       ``a_merge_limit``       An entry takes at most 8 merged loads
                                                (``MSHR_SEC_N``). The load that opened it is
                                                not counted.
``p_credit_mirror``     ``a_credit_mirror``     The Get credit count equals the credits
                                                returned less the Gets accepted, so it never
                                                goes below zero.
``p_credit_limit``      none                    The Get credit count never exceeds the home's
                                                grant (4 in the harness).
none                    ``a_credit_spent``      No Get is accepted without a credit.
``p_spec_reserve``      ``a_spec_reserve``      A non-binding Get is accepted only while 2
                                                credits are held, once 2 have been held.
``p_install_offered``   ``a_install_offered``   The install port is valid while any entry
                                                holds a complete grant (the last Data beat or
                                                UpgradeAck) that the pipe has not taken.
``p_install_granted``   ``a_install_granted``   The install names such an entry.
``p_retire_prompt``     ``a_retire_prompt``     An entry retires in every cycle in which some
                                                entry has had its install reported by U4 and
                                                has no merged load left.
``p_retire_installed``  ``a_retire_installed``  A retirement names such an entry.
``p_squash_live``       ``a_squash_live``       A squash names a load between the LQ head and
                                                tail, never a committed or flushed one.
``p_squash_marked``     ``a_squash_marked``     An executed load that has not committed, is
                                                not the exempt oldest load (in RVWMO mode,
                                                is not kept by the RVWMO rule), and whose line
                                                receives ``up_lq_inv_u4`` or whose set
                                                receives ``up_lq_lost_u4`` is squashed. From
                                                two cycles later, while it has not committed,
                                                the squash request is raised and names it or
                                                an older load.
``p_wmo_subset``        ``a_wmo_subset``        In RVWMO mode a load is marked by a broadcast
                                                only where TSO mode marks it.
``p_wmo_keep``          ``a_wmo_keep``          In RVWMO mode an executed load that is not
                                                split, is hit by a broadcast, and has no older
                                                load without its value at an unknown address,
                                                in a split load or on the line (in the set)
                                                and no older read-ordering operation is not
                                                marked.
``p_rule``              ``a_rule``              ``lgh_lq_wmo`` marks exactly the loads that
                                                the rule of every entry pair marks.
``p_subset``            ``a_subset``            ``lgh_lq_wmo`` marks no load that rules 1 and
                                                2 with the same ordering operation keep.
``p_tso_mode``          none                    ``lgh_lq_wmo`` marks no load in TSO mode.
``p_oldest``            ``a_oldest``            ``lgh_sq_rd_order`` names the oldest live
                                                entry of the previous cycle, by every pair.
``p_set_interlock``     ``a_set_interlock``     No operation is admitted to U1 while an
                                                operation on its set is in U1 to U4. A drain
                                                dropped in U1 behind a failing drain does not
                                                count.
``p_snoop_wait``        ``a_snoop_wait``        A snoop that stays at the head of the snoop
                                                source waits at most 4 cycles before it is
                                                accepted.
``p_wp_install``        none                    The way predictor is sent an install exactly
                                                when U4 holds the install of a fill, so an
                                                UpgradeAck writes no µtag.
``p_wp_install_set``    none                    The install names the set of that operation.
``p_wp_install_utag``   none                    The install carries the µtag that the
                                                operation took in U0 from its MSHR entry.
``p_pf_utag``           none                    A prefetch or probe request to the MSHR file
                                                in U2 comes from a prefetch or probe and
                                                carries its own µtag.
``p_no_equal_utags``    ``a_no_equal_utags``    No set holds two valid µtags with the same
                                                hash.
======================  ======================  ==============================================

The install and retirement properties cover the life of an entry after its
grant is complete. The install port stays valid while such an entry waits for
the update pipe. An entry retires only after U4 has reported its install (four
cycles after the pipe takes it) and every load merged on it has been released,
and in every cycle in which such an entry waits, one of them retires. Note that
the MSHR file serves installs and retirements lowest-numbered entry first, so
the wait of one entry behind lower-numbered entries is not bounded under
sustained traffic.

For the load queue, a load counts as executed once it has been written back
with ``LDO_DONE``, or once the fill it parked for with ``WAKE_FILL`` has been
installed (rule 3), in both cases with a valid PA and ``second`` clear. A load
that holds an installed line and parks again without ``half_done`` gives the
line up and no longer counts as executed. The harness follows whether the
watched load holds a line (``watch_held_q``), and an induction invariant ties
this to the ``fill_q`` bit of its entry. The second half of a split load is
not checked by these two properties.

8.3 Assumptions
---------------

The obligations of the neighbors that each harness assumes are listed below.
Every other input is free in every cycle.

===================  ==========================================================
Job                  Assumption
===================  ==========================================================
``lgh_sb``           Stores are to one of 4 lines (PA[55:8] zero), and the
                     younger store of a pair is in the line of the older one
                     by PA and by VA.
``lgh_coh_snoop``    The home sends a snoop only on a snoop credit that it
                     holds. It returns its 4 snoop-response credits one per
                     cycle from the first cycle after reset, then one for
                     each answer after the answer's last beat.
``lgh_coh_snoop``    Snoop and hold lines are one of 4 lines.
``lgh_coh_rspo``     The home returns its 4 CompAck credits one per cycle from
                     the first cycle after reset, then one for each CompAck
                     it has received. No snoop answer or writeback beat is a
                     CompAck.
``lgh_mshr``         Request lines are one of 8 lines (PA[55:9] zero).
``lgh_mshr``         The home returns 4 Get credits, one per cycle, from the
                     first cycle after reset, then one for each Get it has
                     taken. The coherence controller takes a Get only while
                     it holds a credit.
``lgh_mshr``         Each Get is answered once, with Data in beat order
                     granting S, E or M for a GetS and M otherwise, or with
                     UpgradeAck for an Upgrade whose line has not been
                     invalidated since its entry was opened.
``lgh_mshr``         The update pipe reports an install in U4, four cycles
                     after it takes it, and sends no fill update.
``lgh_lq``           The core dispatches only while the LQ is ready, commits
                     no more loads than the LQ holds, flushes no committed
                     load, and commits no load at or after the one a squash
                     names.
``lgh_lq``           The two load pipes never write back one LQ entry in the
                     same cycle.
``lgh_lq``           The watched entry (``watch_i``) is chosen freely and held
                     from reset. It stands for every entry.
``lgh_lq``           The mode changes only while the LQ is empty and no
                     dispatch is presented. The read-ordering position is
                     older than the watched load only when the ordering
                     position is. A writeback with ``second`` or
                     ``half_done`` has ``split`` set.
``lgh_lq_wmo``       The SQ head index is below the SQ entry count.
``lgh_update_pipe``  None. The pipe is built with ``ECC_EN`` set, so scrubs
                     are among the sources.
``lgh_way_pred``     None.
===================  ==========================================================

8.4 Fault Checks
----------------

Each property was shown to fail on a scratch copy of the RTL with the one-line
fault below. Each faulted proof was run as a bounded check from reset, and the
step is that of the first failure of the property. The two retirement faults
were checked with every MSHR requester but load pipe 0 held idle, which keeps
the ten-step search short.

======================  ==================================================  ========
Property                Fault                                               Step
======================  ==================================================  ========
``p_one_primary``       ``lgh_mshr_alloc``: an atomic may open an entry     2
                        for the line a load pipe opens in the same cycle
                        (``!amo_lp_line`` dropped)
``p_merge_limit``       ``lgh_mshr``: ``merge_room`` compares with ``<=``   7
``p_credit_mirror``     ``lgh_mshr``: the credit count changes only when a  6
                        credit returns
``p_credit_limit``      ``lgh_mshr``: the credit count resets to 5          1
``p_spec_reserve``      ``lgh_mshr``: ``spec_credit_ok`` needs one credit   6
                        after two have been held
``p_install_offered``   ``lgh_mshr``: the install port drops while an       5
                        install waits
``p_install_granted``   ``lgh_mshr``: an entry in INSTALL is offered again  5
``p_retire_prompt``     ``lgh_mshr``: an entry that sent a Get never        10
                        retires
``p_retire_installed``  ``lgh_mshr``: an entry retires with merged loads    10
                        left
``p_squash_live``       ``lgh_lq``: ``mark_q`` keeps the marks of loads     5
                        freed in the cycle (``& ~free`` dropped)
``p_squash_marked``     ``lgh_lq``: ``inv_mark`` is set only for loads      5
                        that read a fill buffer
``p_squash_marked``     ``lgh_lq``: ``fill_q`` is set again when a load     7
                        that holds its fill parks on a new one
                        (``!fill_q`` dropped in the ``LDO_PARK`` branch)
``p_set_interlock``     ``lgh_update_pipe``: U4 is left out of the busy     5
                        sets
``p_snoop_wait``        ``lgh_update_pipe``: a snoop yields to a valid      6
                        atomic
``p_rule``              ``lgh_lq_wmo``: a load without its value in the     1
                        lost set is found by the line match
``p_rule``              ``lgh_lq_wmo``: a committing load counts as an      1
                        older load
``p_rule``              ``lgh_lq_wmo``: the ordering operation is compared  1
                        the other way round
``p_rule``              ``lgh_age_prefix``: the head entry counts as below  1
                        the head
``p_oldest``            ``lgh_sq_rd_order``: every live entry is taken as   2
                        the oldest
======================  ==================================================  ========

9. Coverage
===========

Line, branch and cover-point coverage is measured by ``make coverage``,
outside CI. Every RTL file is compiled with Verilator line and user coverage,
and a hook bound into each testbench top writes the counts at the end of the
run. Each build (default and minimal) runs every listed top-level test as a
job of its own. The unit tests run once, with the default parameters, and
their data is merged into the report of each build. The units measured are
``unit-coh``, ``unit-lq`` with its store-buffer test, ``unit-sq``,
``unit-up`` with its ECC cases, ``unit-dtlb``, ``unit-ssp``,
``unit-prefetch`` and ``unit-wmo``.

A build passes when at least 90 % of the lines and 90 % of the branches of
the files in ``rtl/`` are hit, every cover property in ``rtl/chk/`` is hit
and every run passes. A point that cannot be reached is excluded in
``dv/cov/exclusions.txt`` with the source text it must still match and the
reason. A cover property that a build does not generate (the checks of two
store pipes, which no unit bench holds, in the minimal build) is marked
``unbuilt-<build>`` there, and it must then be absent from that build's
data. The per-file figures of a build are written to
``build/cov/report-<build>/report.txt``.

The figures measured by ``make coverage`` on revision ee91960, with way
prediction, are listed below. Every run passed, and no line or branch was
excluded. The run took 47 minutes at ``-j 2`` beside a seed sweep, mutant
runs and syntheses. The new and changed files of way prediction are all at
100 % of lines and branches (``lgh_way_pred.sv``, ``lgh_load_pipe_fast.sv``,
``lgh_load_pipe_ecc.sv``, ``lgh_load_pipe_lw.sv``, ``lgh_mshr.sv``,
``lgh_update_pipe_resp.sv``), except the lines of ``lgh_load_pipe.sv``,
``lgh_regs.sv`` and ``lgh_sb.sv`` that the table of missed items below
names.

=========  ========  =========  ============  ================
Build      Lines     Branches   Cover points  Top-level tests
=========  ========  =========  ============  ================
default    98.7 %    99.0 %     83 of 83      166 passed
minimal    97.8 %    98.4 %     80 of 80      153 passed
=========  ========  =========  ============  ================

On 62c330f, with the second store-address pipe, the figures were 98.6 % and
98.9 % in the default build and 97.7 % and 98.4 % in the minimal build, with
64 and 61 cover points.

The release before measured 99.1 % and 98.9 % in the default build and
98.6 % and 98.3 % in the minimal build, with 47 cover points, on 93c60db.

On 93c60db, the top-level data alone, merged outside the make target without the unit
data, gives the figures below. Note that this merge counts fewer branch
points (1,763 in the default build and 1,518 in the minimal build, against
4,466 and 4,109 above), so its branch figures do not compare directly.

=========  ========  =========  ============
Build      Lines     Branches   Cover points
=========  ========  =========  ============
default    98.8 %    97.6 %     46 of 47
minimal    96.3 %    95.1 %     36 of 47
=========  ========  =========  ============

At the top level only ``wmo_lost_set`` reaches ``c_by_set``, an RVWMO squash
whose only cause is an older load in the lost set. The figures above were
taken before that test was added, when only ``unit-wmo`` reached it (1,438
hits). The minimal build has no ECC, so
no set is lost there, and ``c_lost_way`` and ``c_victim_released`` are
reached only by the ECC cases of ``unit-up``. The store-set predictor and the
prefetcher are not built there either, so their points are reached only by
``unit-ssp`` and ``unit-prefetch``.

The lines and branches still missed are listed below. None is excluded.

==========================  ==============================  ==================
File                        Item                            Reason
==========================  ==============================  ==================
``lgh_update_pipe_arb.sv``  Case arms of ``lane_copies``    Verilator never
                                                            counts an arm
                                                            that ends in a
                                                            return inside a
                                                            function. The
                                                            arms are reached
``lgh_lq_wake.sv``          Case arms of ``wake_hit``       The same
``lgh_sq.sv``               If arm of ``pos_diff``          The same
``lgh_amo.sv``              An AMO other than SC in         Not reached by
                            ``ST_WAIT_INSTALL`` whose       the tests
                            retried operation is not
                            performed (back to
                            ``ST_ATTEMPT``)
``lgh_store_pipe.sv``       ``CAUSE_LD_PAGE`` and           Not reached by
                            ``CAUSE_LD_ACCESS`` for an LR   the tests
                            whose walk faults
``lgh_sb.sv``               A head served while its         Not reached by
                            ownership request waits in      the tests
                            ``OWN_REQ``
``lgh_regs.sv``             Saturation of an event counter  A 32-bit counter
                                                            needs 2\ :sup:`32`
                                                            events, and a
                                                            write only clears
                                                            bits
``lgh_load_pipe.sv``        Else arm of ``if (ECC_EN)`` in  Fixed by the
                            the default build               build option
``lgh_agu.sv``              Split arm in the minimal build  Fixed by the
                                                            build option
Several                     Arms of ECC, the split and the  Fixed by the
                            store-set predictor in the      build option
                            minimal build, where they are
                            not built
``lgh_ecc_enc.sv``          Functions that build constant   Never run in
                            tables during elaboration       simulation
                            (20 % of the lines hit)
``lgh_ecc_dec.sv``          The same (61.5 % of the lines   Never run in
                            hit)                            simulation
==========================  ==============================  ==================

Random traffic rarely reaches some of the cover points. The directed
top-level tests below reach them and check the behaviour around them against
the specification and the reference model.

===================  ===========================  ==============================
Test                 Cover points                 Checks
===================  ===========================  ==============================
cover_lr_expiry      c_hold_expires,              A FwdGetM to a line reserved by
                     c_lr_hold_limit              an LR is held for exactly 32
                                                  cycles, the SnoopData carries
                                                  the stored value and the late
                                                  SC fails (specification
                                                  section 6.6)
cover_wb_split       c_wb_data_split_by_snoop     FwdGetMs swept over a dirty
                                                  eviction. The SnoopData and
                                                  WbData carry the stored values
                                                  and at least one snoop answer
                                                  goes between the WbData beats
                                                  (specification section 6.3)
cover_takeover       c_takeover                   Sixteen store misses behind a
                                                  slow home. Every line gets
                                                  exactly one ownership request
                                                  although probe GetMs are still
                                                  open at the head
                                                  (specification section 15.4)
wmo_lost_set         c_by_set                     Default build, in RVWMO mode,
                                                  on six sets. An older load
                                                  misses behind a slow home
                                                  while a younger load of
                                                  another line of its set hits.
                                                  The fill of the older load
                                                  finds a way of the set with an
                                                  uncorrectable update-pipe tag.
                                                  The younger load must be
                                                  squashed and the older one
                                                  must not, one loss is logged,
                                                  the lost line is fetched again
                                                  and the run passes the
                                                  axiomatic checker
                                                  (specification sections 10.7
                                                  and 16.3)
===================  ===========================  ==============================

The unit tests also reach ``c_wb_data_split_by_snoop`` and ``c_takeover``
(``unit-coh``) and ``c_hold_expires`` (``unit-up``).

The test ``cover_sc_younger_load`` stores to a line in each round, then runs
a FENCE, an LR and an SC of that line and a load of it, with the core holding
the SC commit back for 240 cycles. It found a deadlock: a load merged on the
line's miss parked behind the SC while holding the MSHR entry, so the SB
head's ownership request, the FENCE and the SC waited on one another. A load
that parks after reading its fill now releases the entry (rule 3), and the
test checks that every operation completes.

10. Netlist and Reset Checks
============================

Both checks run outside CI on netlists that are never committed.

``make gate`` runs the tests of ``GATE_TESTS`` (``basic`` and
``tso_random_2``, seed 1) on a netlist under Verilator. With ``GATE_WHOLE=1``
the whole RTL top is replaced by the block netlist of ``make synth-netlist``
at the sizes of the build. It fits in memory at the reduced sizes
(``SIZES=reduced``), and each unit is verilated as a block of its own. The
netlist keeps no record of its sizes, so every top port and probed signal is
first compared with the RTL top at the sizes of the build. Without
``GATE_WHOLE``, the unit netlists of ``GATE_UNITS`` (by default
``lgh_update_pipe`` and ``lgh_mshr``, each from ``make synth DESIGN=<unit>``)
replace their RTL in the default build, with their submodules renamed with
the unit as prefix. The combinational cells come from the ASAP7 RVT models.
The flops (``DFFHQx4`` and ``DFFASRHQNx1``) come from local models, because
Verilator does not read the sequential UDPs of the library. The register-file
macro is modelled after the RAM wrapper, and a read of the row being written
returns X. The checkers that bind to a replaced unit are left out, so on the
whole netlist the verdict is that of the testbench and its reference model.

``make gate-reset`` simulates a netlist under Icarus with the library cell
models, so that every flop and macro row starts at X. The reset is held for
four cycles and released, and every input is then held at zero for sixteen
cycles. The check fails when any of the following is X in those cycles:

1. A flop whose reset or set pin is driven by ``rst_ni``.
2. A valid, ready, credit, interrupt or dispatch-position output of the
   netlist top, or a payload output while its valid is high.
3. A one-bit or control output of a unit inside the top.

At the full sizes Icarus runs out of memory on the block netlist
(``GATE_TOP=lgh_lsu``, the default), which is then checked unit by unit, each
unit instance of the top with its own submodules. With ``GATE_WHOLE=1`` at
the reduced sizes the block is checked whole. Its units then see each other's
outputs in place of idle inputs, and payload registers that load every cycle
take X from the RAM rows and the flops without reset, so after the reset only
the control outputs of the block must stay known (item 2). A unit netlist is
checked whole with ``GATE_TOP=<unit>``, and the netlist path can be given with
``GATE_NETLIST``.

The results of this release are listed below.

=============  ======================================================  ======
Check          Netlist                                                 Result
=============  ======================================================  ======
gate           Whole block at the reduced sizes, 466,503 cells and     Pass
               101 macros, ``basic`` and ``tso_random_2``, with the
               cycle counts of the RTL at those sizes
gate-reset     The same netlist whole, 26,953 reset flops              Pass
=============  ======================================================  ======

11. Seed Sweep
==============

``make -j N regress`` runs every random top-level test on both builds over a
range of seeds, one make job per test, seed and build, and prints per test
and build the number of runs that passed, failed and did not run, with the
failing seeds. It is not part of ``make test``. The sweep runs copies of the
two testbench binaries, so a rebuild during a sweep does not change the
revision under test. A run whose log is newer than the copy is not repeated,
which lets an interrupted sweep resume, and ``make regress-summary`` prints
the counts so far. The variables are listed below.

==================  ==========================================  ==============
Variable            Meaning                                     Default
==================  ==========================================  ==============
``REGRESS_SEEDS``   Number of seeds per test and build          200
``REGRESS_START``   First seed                                  1
``REGRESS_TESTS``   Tests of the sweep                          The random
                                                                tests below
``REGRESS_DIR``     Folder of the binary copies and logs        build/regress
==================  ==========================================  ==============

The random tests are ``tso_random_2``, ``tso_random_4``, ``tso_atomics``,
``ecc_random_tso``, ``ecc_tag_tso``, ``misalign_tso``, ``ssp_tso_2``,
``ssp_tso_4``, ``pf_tso_streams``, ``wmo_random_2``, ``wmo_random_4``,
``wmo_atomics``, ``zabha_lanes_2``, ``zabha_lanes_4``, ``cas_lock_2``,
``cas_lock_4``, ``cas_pairs_2`` and ``cas_pairs_4``. A failing seed counts as a known
failure only when ``dv/tb/tests.list`` lists that test and seed with the
expectation ``fail`` for the build. Every other failure makes the target
fail.
