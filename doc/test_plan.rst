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
test-top        Top-level tests of section 3 on the default and minimal builds
test-soak       Longer random runs of the top-level tests (outside CI)
regress         Seed sweep of the random top-level tests on both builds
                (outside CI, section 8)
model           Murphi models of the message protocol and the update pipe
                (outside CI)
==============  ===============================================================

2. Unit Tests
=============

The unit tests cover the cases below. Each one fails when a run reaches too
few of its listed cases.

=============  ===============================================================
Target         Cases
=============  ===============================================================
unit-dtlb      Lookups on three ports, walker responses of every size, page and
               access faults, joins, refused misses, overlapping installs of all
               nine size pairs, every SFENCE.VMA form including a response in the
               same cycle
unit-up        Snoops of every kind, installs with and without victims, drains
               with fail, cancel and rewind, head installs, Upgrades, writeback
               hits, LR hold expiry, SC success and failure, the collide flag
unit-sq        Forwarding from one and two stores, data and address in any
               order, PA synonyms, every replay cause, hand-off order, FENCE,
               AMO, SFENCE.VMA, walker park and replay, flushes, a full queue
unit-lq        Dispatch, commit, flush at the tail of a full queue, every wake
               cause, replay pick, squash marks and the oldest-load exemption,
               commit winning over squash, SB merge, drain, rewind and install,
               bursts of 2 to 8 stores to one line that must leave as one drain
unit-coh       Random traffic, slow credit return, slow PutAck with dirty
               evictions, LR hold, MSHR exhaustion, FwdGetM one cycle after a
               grant, Get after its own Put, Inv during SM_A, requests for a
               victim in flight, the evictable-way refusal, CompAck credit
               starvation, reset in mid-traffic. The snoop wait is checked for
               every buffered snoop to the atomics line, held or not.
               Prefetch and probe requests with the demand reserve, one Get
               credit and held lines.
unit-ssp       Lookups of four slots a cycle, training, LFST clears by address,
               flush and sweep, the periodic clear, waits named only for older
               stores whose address is unknown
unit-prefetch  Stream allocation and training, distance and degree, page ends,
               issued, dropped and useful counts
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
faults                  Page and access faults on loads and stores (R10)
permissions             Permission matrix and bare mode (R18)
sfence                  PTE change, SFENCE.VMA, access, refetch (R20, S3)
sq_full, lq_full        Full queues and the wrap bit (R11)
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
misaligned              Misaligned accesses (faults in this release)
measure_load_to_use     Load-to-use on a hit and with SQ forwarding, and in
                        the default build of a split load whose halves both
                        hit (at most 9 cycles)
measure_throughput      Sustained loads per cycle
======================  =======================================================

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

4. Cover Points
===============

The bound checkers carry the cover points below.

==========================  ===================================================
Cover point                 Event
==========================  ===================================================
c_shared_read               Two loads share one bank read
c_update_blocks_load        An update-pipe read takes a bank from a load
c_eviction                  An install evicts a valid line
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
ECC                          Double-bit data error in an S or E line and in an
                             M line (``ecc_double_clean``, ``ecc_double_dirty``)
ECC                          Single-bit tag error in the update pipe's copy of
                             an M line, then a FwdGetM (S4, ``ecc_tag_update``
                             and ``unit-up``), and in a load-pipe copy
                             (``ecc_tag_load``)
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
                             (``ssp_loop``), release by address, flush and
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
its status. At most two rows may be waived, each with its reason.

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

8. Seed Sweep
=============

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
``ssp_tso_4`` and ``pf_tso_streams``. A failing seed counts as a known
failure only when ``dv/tb/tests.list`` lists that test and seed with the
expectation ``fail`` for the build. Every other failure makes the target
fail.
