===============
Protocol Models
===============

The coherence protocol and the update pipe are model-checked in Murphi with
rumur before the coherence RTL is written. Six models are kept in
``dv/model``. The squash model (``lgh_wmo.m``, section 6) checks the
squash decision of RVWMO mode, and the AMOCAS model (``lgh_cas.m``, section
7) checks the life of an AMOCAS group in the store queue. The pair model
(``lgh_pair.m``, section 8) checks paired departures from the SQ into the
store buffer, and the fast-path model (``lgh_fast.m``, section 9) checks
the commit window of a load returned in cycle 3. The message model (``lgh_msg.m``) holds two L1s and the home
node and checks the protocol of the Coherence Port and Protocol section of
the architecture. The pipeline model (``lgh_pipe.m``) holds one L1's update
pipe cycle by cycle, with its load queue and store buffer, against an
abstract home and a second hart. ``make model`` generates each checker,
compiles it with ``cc -O2 -mcx16`` and runs it on one thread. The target is
not part of CI.

1. Message Model
================

1.1 Contents
------------

Each L1 holds the array states M, E, S and I, an MSHR state per line (IS_D,
IM_D, SM_A and the grant held in the fill buffer until it is installed) and
a writeback entry per line (MI_A, EI_A, SI_A, II_A). The home holds a
directory entry per line (I, S with a sharer set, or one owner), memory, the
open transaction and the queue of waiting Gets in arrival order. Every
message of the port is modeled, and the channels between an L1 and the home
are unordered, one slot per hart, line and channel.

Every Get and Upgrade carries the index of its MSHR as its transaction,
chosen freely among the free indices of its L1, and its CompAck carries the
same index. The install moves the CompAck into the response-out queue of its
L1. The CompAck leaves only in a step in which no snoop answer of that L1 is
waiting, because a snoop answer wins the response-out wires at every beat
boundary (specification section 6.3). The MSHR, with its line and its index,
stays busy until the CompAck has left, so no Get or Upgrade for the line and
no Get on the index is sent before then. The home takes a CompAck in the step
it leaves the block and records, from the acceptance of each Get until its
CompAck, which index of each L1 is open and on which line.

A message that arrives in a state that does not expect it stops the check
with an error. This covers both sides: an L1 that receives a grant it did
not ask for, a snoop for a line that is granted but not yet installed, or an
Inv to an owner, and a home that receives an InvAck or SnoopData it did not
ask for, a CompAck from a hart that is not the requester or with an index
that its Get did not carry, or a SnoopAck from the recorded owner. The home
also stops the check on a Get or Upgrade for a line on which the same L1
already has a Get queued, served or waiting for its CompAck, and on a Get
whose index is still open.

The sizes are given in the following table.

==========================  =====  ==========================================
Item                        Value  Note
==========================  =====  ==========================================
Harts                       2      scalarset, symmetry reduced
Lines                       2      scalarset, both in one set
Ways per set                2      so one Upgrade per set may be outstanding
Data values                 2      scalarset
MSHRs per L1                2      each with its own index
Writeback entries per L1    1
Snoop buffer entries        2      home grants as many snoop credits
Snoop-response credits      2      equal to the snoop buffer
Get, Put, CompAck credits   1      per L1, returned on acceptance
LR hold bound               1      abstract count of the 32-cycle bound
==========================  =====  ==========================================

Stores, AMOs, LR, SC, Gets, Upgrades and evictions are issued by the core
side at any time their guard allows. An AMO holds its line from its start to
its write, and a snoop to that line waits. An LR opens a reservation on a
line in M, a snoop to it waits, and each step of a waiting snoop advances
the hold count until the reservation is cleared. Neither hold starts on a
line on which a snoop already waits.

The options add three kinds of step. Prefetches and ownership probes send
GetS, GetM and Upgrade as non-binding requests, only while an MSHR stays
free for demand requests, and their installs perform no store. A scrub that
finds an uncorrectable word in a clean line drops it with the Put of an
eviction, and only when the line has no transaction open. A way lost to an
uncorrectable tag is dropped with no message at all, which clears a
reservation on it and leaves an Upgrade of the line outstanding. The home
follows the obligations of the specification for such ways: it serves an
Upgrade with data, serves a Get from the recorded owner as if that block
held nothing, and takes the data from memory when the recorded owner
answers a forwarded snoop with SnoopAck. An L1 accepts Data granting M for
an Upgrade and installs it over its own copy when that copy is still
valid.

1.2 Properties
--------------

The checks are listed below.

=========================  ==================================================
Check                      Form
=========================  ==================================================
Single writer              A line in E or M at one L1 is I at every other
Data value                 Every S, E or M copy, every MI_A or EI_A entry
                           whose Put is still in flight, every fill and memory
                           without an owner hold the last value written
One transaction per line   Never an MSHR and a writeback entry for one line
Holds                      AMO and LR holds only on lines in M
Evictable way              Upgrades and reservations never bar every way
Unexpected message         Error in every receive rule
Transaction per line       No Get for a line reaches the home while its L1
                           has a Get for the line open there, including one
                           waiting for its CompAck
Transaction per index      No Get reaches the home on an index whose
                           CompAck it has not received
Snoop not blocked          A snoop waits only for an AMO or LR hold on its
                           own line, and finds a snoop-response credit
Deadlock                   rumur stuttering detection
Progress                   From every state, a state is reachable with no
                           open transaction, writeback, snoop or queued
                           CompAck
=========================  ==================================================

Three covers show that the cases of the CompAck rule are reached: a CompAck
waiting behind a snoop answer of its L1, a line installed in S whose Upgrade
waits for the CompAck although an MSHR and a Get credit are free, and a Get
open beside a queued CompAck. The second run (``lgh_msg_lost``) keeps only the
second cover, because the other two need a second line.

1.3 Left Out
------------

The model leaves out the following, to keep the run within five minutes.

- A third L1. Inv is therefore sent to at most one sharer at a time.
- More than two lines. At two lines neither deadlock of section 4.4 can
  form, so both are checked in the reduced configurations of that section.
- The store buffer. A store writes a line in E or M in one step, and the
  install that performs the SB head's store is checked in the pipeline
  model.
- PutM data as a separate writeback-class message. The PutM carries its
  data, which is equivalent because the home pairs them by writeback entry.
- Credit return latency. A credit returns in the step that accepts the
  message, and the response-in channel has no credits because an L1 always
  sinks a response into its MSHR or writeback entry.
- Beats on response out and the depth of the CompAck queue. A message leaves
  in one step, and at one CompAck credit an L1 holds at most one queued
  CompAck. WbData, which shares the wires, travels inside its PutM.
- Index values. Indices are only compared, so after every step that changes
  them the names of each L1 are brought into one order (the queued CompAck
  takes index 0, and so does a lone index). States that differ only in names
  are merged, which takes the main run from 1,341,234 to 795,349 states. The
  order needs one CompAck credit per L1, which the model asserts.
- Store order. It follows here from atomic stores and the data-value check,
  and it is checked directly in the pipeline model.
- Values that no rule reads again. Memory while an L1 holds the line in M,
  the data of an SI_A entry, the data of a writeback entry after the home has
  processed its Put, the data of a PutM after a snoop has taken the line, and
  the kind of a transaction after its grant are undefined, so states that
  differ only in them are merged. A read of any of them stops the check with
  an error.
- A store of the value that a line in M already holds, because it changes no
  state.
- An install that needs a victim. At two lines and two ways an install always
  finds a free way, so the install with eviction is reached only in the
  one-way configuration of section 4.5.
- Lost ways in the main run. A lost way at two lines takes the search past
  the five-minute limit, so ``make model`` checks it in a second run of the
  same model (``lgh_msg_lost``) with three harts, one line and at most two
  lost ways, and the main run allows none.
- Lost lines in M. Their data is lost by design and reported by the error
  interrupt, so only S and E lines are lost in the model.
- The Get credit that prefetches leave for demand requests. At one Get
  credit per L1 a prefetch would never be sent, so only the MSHR reserve is
  modelled. A prefetch or probe step is otherwise the demand step with a
  stricter guard.

2. Pipeline Model
=================

2.1 Contents
------------

The model steps the update pipe one clock per rule, with registers U0 to U5
and the work of section 5 of the architecture in each stage. The sources are
snoops (first priority), fill installs and SB drains. U0 holds its operation
while an older operation on the same set is in U1 to U4. A drain that finds
its line without write permission at U2 cancels every younger drain behind
it and rewinds the SB to its entry. An install with an M grant performs the
SB head's store in the same operation. U4 writes the array and broadcasts an
invalidated or evicted line to the load queue, and U5 answers the snoop or
sends CompAck.

A scrub of set 1 may start below the SB drains while B is held in S, the SB
waits for ownership of B with no request for B outstanding, and no other
scrub is in the pipe. When it finds its line in S or E at U2 with no
request outstanding, it names the line as a writeback in flight, so no
request for the line starts, and finds an uncorrectable word in it. The line
stays named after U3, and U4 invalidates it, sends its Put and broadcasts the
invalidation.

Two lines share each set and each set has one way. The modeled hart holds a
store buffer of two committed stores (A then B) and a load queue of two
loads (D then C), which read the array in LT and are squashed by the
broadcast under rules 1 and 2 of the Ordering section. The other hart stores
C then D and loads B then A through the home, which sends Inv, FwdGetS and
FwdGetM and grants the modeled hart's GetS and GetM. A dirty victim reaches
memory at U4, and the home holds a granted line until CompAck.

The lines are placed as shown in the following table.

=====  ===  ===========================================
Line   Set  Use
=====  ===  ===========================================
A      0    Stored by this hart, loaded by the other
B      1    Stored by this hart, loaded by the other
C      0    Stored by the other hart, loaded by this one
D      1    Stored by the other hart, loaded by this one
=====  ===  ===========================================

When both programs finish, the model returns to reset, so a state that
cannot finish shows as a deadlock or a failed liveness check.

2.2 Properties
--------------

The checks are listed below.

=======================  ====================================================
Check                    Form
=======================  ====================================================
Single writer            A line in E or M at this hart is recorded as owned
Data value               A present line not owned here equals memory
Store order              A drain or install performs only the SB head, and
                         the other hart never loads B=1 and then A=0
Scrub drop               A scrub drops only a line held in S or E with no
                         request outstanding
Load order               This hart never commits D=1 and then C=0
Row conflict             A load never commits a value read from a tag row
                         that U4 wrote in the same cycle
Deadlock and progress    rumur stuttering detection, and every run finishes
=======================  ====================================================

2.3 Left Out
------------

The model leaves out the following.

- AMO, LR and SC, the starvation counter, and prefetches other than a GetS
  of B. Holds are checked in the message model.
- Scrubs other than those of B in S while the SB waits for ownership of B,
  and the writeback entry a scrub reserves. With scrubs allowed at any time
  the search did not finish within the five-minute limit. A scrub of a line
  in M poisons the line and keeps it, and a scrub that finds every word
  correctable gives its entry back in U3. Neither changes a state that the
  model holds.
- The writeback buffer. A victim's data reaches memory at U4.
- More than one way per set and more than two SB entries.
- Forwarding from the SQ and SB, because the loads read lines that this
  hart does not store.
- Load-pipe stages after LT. The broadcast is applied to loads in the same
  cycle they read, which is the case the architecture calls out.
- Commit delay. The oldest load commits before the next cycle once it has its
  value. A later commit would only keep the next load squashable for longer.
- Prefetches after the last store. The prefetch of B is issued only while a
  store is still in the SB.
- Values that no later step reads. The hit flag and data of a snoop are kept
  only for a FwdGetM, and the load values are undefined once both loads
  commit.

3. Results
==========

The runs of ``make model`` are given in the following table. Each ran on one
thread of a machine shared with other builds, so the wall-clock time is given
with the processor time of the run. The message runs were measured with
their own targets at a load average of about 9 on eight cores, generation
and compilation of the checker included, and the pipeline run at a load
average of 30 to 40. The time includes the liveness pass that follows the
search.

======================  ===========================  =======  ===========  ========  =========  ====================
Model                   Size                         States   Rules fired  Wall      Processor  Result
======================  ===========================  =======  ===========  ========  =========  ====================
lgh_msg                 2 harts, 2 lines, 2 ways     795,349  4,460,387    138 s     137 s      No error found,
                                                                                                every cover hit
lgh_msg_lost            3 harts, 1 line, 2 ways,     41,944   189,283      18 s      17 s       No error found,
                        at most 2 lost ways                                                     every cover hit
lgh_msg_broken_retire   as lgh_msg                   437      1,331        13 s      12 s       Index check fails
lgh_pipe                4 lines in 2 sets of 1 way,  624,349  2,788,943    618 s     501 s      No error found
                        2 SB entries, 2 loads,
                        scrubs of B
======================  ===========================  =======  ===========  ========  =========  ====================

The message models need under three minutes of processor time, and the
checker of the main run took 128 s of it. The pipeline model with scrubs ran
at a load average of about 24 and took 501 s of processor time, which is past
the five-minute limit, and more than half of its wall-clock time went to the
liveness pass. Without scrubs it explored
493,721 states in 207 s of processor time. The update pipe keeps its stages
U0 to U5 and its interlock window.

4. Findings and Decisions
=========================

4.1 Load Reads a Tag Row Written at U4
--------------------------------------

The tag RAMs return an undefined row when a row is read and written in the
same cycle. A load in LT that reads the set that an install writes at U4 in
the same cycle is not caught by the squash broadcast, because the install
broadcasts only its victim, so the load could complete with an undefined
hit. The pipeline model found it on the first run. U4 therefore drives the
set of every tag write to the load pipes, and a load in LT on that set
replays. The broadcast of section 6 remains for invalidations and
evictions, which change state flops only.

4.2 Install Performs a Store That a Drain Also Carries
------------------------------------------------------

After the SB head's drain fails and the head waits for ownership, the grant
clears the wait and the SB may issue the next drain before a pending
install of the younger entry's line has reached U4. That install then
performs the younger entry as the new head, and the drain of the same entry
behind it writes it a second time. An install that performs the SB head's
store therefore cancels any drain of that entry still in U0 to U3.

4.3 Requests Against a Victim in Flight
---------------------------------------

An install chooses its victim at U2 and evicts it at U4. A request for the
victim line (an SB ownership request from S, a load miss) issued between
the two would give the line a Put and a Get at once. The following rules
were needed.

- A line chosen as victim at U2 counts as a writeback in flight from that
  cycle, so no request for it starts until the writeback entry retires.
- Victim choice at U2 skips a line with an MSHR outstanding. When no way is
  evictable the install is dropped at U2 and reissued from U0 later, like a
  failed drain.

4.4 Drain Cancel and Rewind
---------------------------

With the cancel of younger drains removed, the pipeline model fails in 12
steps: B is owned after a prefetch, drain A fails at U2 because A is
absent, and drain B one cycle behind writes B while A is still the SB head.
With the cancel in place the model passes.

4.5 Deadlocks of the Lead Rules
-------------------------------

With one way per set and the evictable-way rule removed, the message model
deadlocks in 30 steps: each hart holds its one way in SM_A with its Upgrade
queued at the home behind the other hart's GetS, and each hart's GetS grant
waits for a victim. With the rule an Upgrade is issued only while another
way stays evictable. At the model's two ways this allows one Upgrade per
set, and no deadlock or progress failure is found.

The writeback-buffer deadlock needs three lines at one way and was not run
within the time of this check. The model implements the lead rule (a Put
waits only for messages its own L1 owes for the line), and at its size no
deadlock is found.

4.6 Decisions Written Down
--------------------------

The decisions below were made while writing the models and bind the designs
of lgh_coh, lgh_mshr and lgh_update_pipe.

- A FwdGetS or FwdGetM answered from a writeback entry in MI_A or EI_A moves
  it to II_A. The home keeps the hart as a sharer after FwdGetS, treats its
  later PutM as stale, and may later send it an Inv, which is answered with
  InvAck.
- The home records a grant in the directory when it sends the grant, and
  removes a sharer when its InvAck arrives.
- A Put that the home has processed leaves the writeback entry holding data
  that is no longer current until PutAck arrives. The entry must not be used
  as a data source for anything but a snoop answered before the PutAck.
- A SnoopAck from the recorded owner is answered from memory. The owner
  holds the line in the array or in the writeback buffer unless the way was
  lost to an uncorrectable tag, and such a line was clean.
- The response-in channel needs no credit checks at the L1 because a
  response always has its MSHR or writeback entry.
- After a failed drain of the SB head, no drain is issued until the head's
  line is held in E or M or its install has performed the store.
- An MSHR, with its line and its index, is free from the cycle after its
  CompAck has left on the response-out wires. The model orders every two
  messages, and the specification does not say which of a CompAck and a
  request in the same cycle the home takes first, so a Get or Upgrade never
  leaves in the cycle of the CompAck it waits for.
- Stores, AMOs and LR reservations on the installed line do not wait for its
  CompAck, and neither does an eviction of the line, whose Put waits at the
  home for the CompAck (specification section 6.5, item 2). A victim choice
  that also skips such a line only removes cases from the model.

4.7 Scrub Drops a Line With an Upgrade Outstanding
--------------------------------------------------

With the scrub drop allowed on any clean line, the message model fails the
one-transaction check in 15 steps: a hart holds a line in S with its Upgrade
queued at the home, a scrub finds an uncorrectable word and drops the line
with PutS, and the MSHR entry and the writeback entry of one line are open
together. The scrub therefore never drops a line that is barred by an
Upgrade or GetM entry. It leaves the line to the install, whose data
replaces the word, since the home serves every Upgrade with data.

4.8 Way Lost Under an Upgrade
-----------------------------

A way lost to an uncorrectable tag while its Upgrade is outstanding leaves
the MSHR entry in SM_A with no copy of the line. The home records the block
as a sharer, and with UpgradeAck for a sharer the second run fails in 23
steps on an UpgradeAck for a line that is not in S. The home therefore answers every Upgrade with data, and the L1 accepts Data
granting M in SM_A. With both rules the second run finds no error.

4.9 Scrub Names Its Line Late
-----------------------------

A scrub decides whether to drop a clean line from its data check, which the
update pipe registers in U2. With the line named as a writeback in flight
only from U4, the pipeline model fails in 28 steps: B is held in S, the SB
waits for ownership of B, the scrub of set 1 finds no request at U2, the
ownership request for B starts in the next cycle, and U4 drops B with its
GetM outstanding. The scrub therefore names a line in S or E that no
request bars in U2, before the check is known, and gives the entry back in
U3 when it keeps the line. With this rule the model finds no error.

4.10 MSHR Retired Before Its CompAck Leaves
-------------------------------------------

With the MSHR retired when its install queues the CompAck, the message model
(``lgh_msg_broken_retire``) fails in eight steps: an L1's GetS for X is
granted E and installed, and while its CompAck waits in the response-out
queue a GetS for Y takes the same index, which the home still holds open for
X. With the index check removed by hand, the run fails in 17 steps on the
line instead: an L1 is granted X in S after a FwdGetS to the other L1, and its
Upgrade of X reaches the home before the CompAck of that grant. With the MSHR
busy until its CompAck has left, the model finds no error.

5. Directed Tests
=================

Each counterexample is restated below as a directed test for the RTL
testbench. The cycle offsets are those of the update pipe.

.. list-table:: Directed tests from the models
   :header-rows: 1

   * - Test
     - Initial state
     - Sequence
     - Expected outcome
   * - Tag row written under a load
     - Set s empty, load X (set s) missing, GetS X granted
     - Issue load X so that its LT coincides with the install of X at U4
     - The load replays and then completes with the installed data
   * - Install and drain of one entry
     - SB holds A then B, both lines absent, the head's drain has failed
     - GetM A and GetM B granted in order, install A, then install B while
       the drain of B is issued
     - B is written exactly once, and the SB head advances past B once
   * - Request against a victim
     - B in S, SB holds a store to B, install of D (same set) past U2
     - Ownership request for B in the cycle after the U2 victim decision
     - The request waits until the writeback of B retires, and B is never
       owned while the home records it as I
   * - Drain behind a failed drain
     - B held in E after a prefetch, A absent, SB holds A then B
     - Drain A and drain B issued on consecutive cycles
     - Drain B is cancelled at U2 of drain A, the SB rewinds to A, B is
       written only after A, and a second hart never reads B=1 then A=0
   * - All ways in SM_A
     - One way per set (or every way of a set in SM_A), two harts, each
       holding the other's line in S
     - Each hart issues GetS for the other hart's line, then upgrades its
       own line
     - The second Upgrade is held back by the evictable-way rule and both
       GetS installs complete
   * - Scrub beside an ownership request
     - B in S with an uncorrectable word, the SB waits for ownership of B
     - Scrub of B's set passes U2 with no request for B, then the ownership
       request for B is made in the next cycle
     - The request waits until the scrub drops B and its writeback retires,
       and no GetM for B is sent while its PutS is open
   * - CompAck behind snoop answers
     - X in S at the other hart, a committed store to X waits at the SB
       head, and the other MSHRs are held by misses that the home answers
       late. This hart holds line Y in M and line Z in S
     - A load misses X and is granted S. In the cycles of the install, the
       home sends FwdGetM for Y and Inv for Z, so SnoopData and InvAck hold
       the response-out wires when the CompAck of X is queued
     - The Upgrade of X and the next Get on X's MSHR index leave only after
       the CompAck of X, and the home sees one transaction per line and per
       index

6. RVWMO Squash Model
=====================

6.1 Contents
------------

The squash model (``lgh_wmo.m``) checks the squash decision of the RVWMO Mode
section of the Lagginhorn-LSU Interface Specification, and rules 1 and 2 of
its Ordering Rules section for TSO mode, before the load queue RTL is
written. It holds one reader hart and one writer hart on two lines, X and Y.
The writer stores X=1, Y=1 and X=2 in that order through its store buffer,
and each store first invalidates the reader's copy of its line when the
reader holds it. A line therefore holds a version number (0 to 2 for X, 0
and 1 for Y) in place of data.

The reader runs three loads in program order. The program is chosen in the
start state from the items below, so one run covers every combination.

- The mode, TSO or RVWMO.
- For each load, a load of X, a load of Y, or a load split across both lines
  with its first half on X or on Y. A program holds at most one split load.
- For each of the two gaps between the loads, nothing, a FENCE r,r, or an
  acquire, for which the older load of the gap is an LR.aq.

Each load, and each half of a split load, moves through the LQ states
given in the following table.

===========  ==============================================  ======  =========
State        Meaning                                         Armed   Has value
===========  ==============================================  ======  =========
Idle         Physical address not known                      No      No
Known        Translated, not yet read (new or replaying)     No      No
Parked       Missed, waiting on the MSHR of its line         No      No
Filled       Line installed and read as installed (rule 3)   Yes     No
Read         Bytes in hand                                   Yes     Yes
===========  ==============================================  ======  =========

A load has its value when every half is in Read, and a split load starts its
second half only when its first half is in Read. A Known half that finds its
line reads it at once, and one that does not allocates the MSHR of the line
or merges on the one in flight. An install moves every Parked half of its
line to Filled, and a Filled half either completes or gives up its fill and
returns to Known, so it reads the cache again when it replays. Loads commit
in order once they have their value. A FENCE r,r completes after every older
load has committed, and no younger load commits before it. An LR.aq
performs, reads memory and commits in one step when every older load has
committed.

The reader's copy of a line is lost by the writer's invalidation or by an
eviction, which may happen at any time. Both compute the TSO decision and
the RVWMO decision for every load, apply the one of the current mode, and
restart every load from the oldest squashed one. When all three loads have
committed and the writer has finished, the model returns to its start
state.

6.2 Properties
--------------

The checks are listed below.

=========================  ==================================================
Check                      Form
=========================  ==================================================
RVWMO outcome              In RVWMO mode the values of the three committed
                           loads are allowed by RVWMO for the program
TSO outcome                In TSO mode they are allowed by TSO
Squash subset              At every invalidation and eviction, a load that
                           the RVWMO rule squashes is also squashed by rules
                           1 and 2
Split order                A committed split load never returns a first
                           half newer than its second half, in both modes
Relaxation live            A cover: RVWMO mode reaches MP (ld Y, then ld X
                           with no fence) with r1=1 and r2=0
Squash of committed load   Never, by assertion
Deadlock                   rumur stuttering detection
=========================  ==================================================

The allowed outcomes are computed from the memory model alone, with no use
of the squash rule. Since the writer's stores are ordered, a read of a
version can take its place in the global memory order only between the
store that wrote the version and the next store to its line. An outcome is
allowed when every read can be placed in such a slot no earlier than every
read ordered before it, and placing each read at its earliest slot in
program order decides this. RVWMO orders two reads of one line (CoRR), reads
on either side of a FENCE r,r, and every read after an LR.aq. TSO orders
every two reads, including the two halves of a split load (section 13.4 of
the Interface Specification).

6.3 Left Out
------------

The model leaves out the following.

- Stores of the reader, and with them forwarding and rule 5. The
  specification leaves rule 5 unchanged in RVWMO mode.
- AMO, SC, FENCE.TSO and FENCE sets other than r,r. FENCE.TSO behaves as
  FENCE r,r for the reader's loads, and an AMO.aq as the LR.aq modeled.
- Faults, lost ways and their named sets, and flushes.
- The cycle of a decision. A hit reads and writes back in one step, so the
  ``inv_hit`` case, which is decided as in TSO mode, is not reached. The
  older operations are read in the step of the invalidation, although the
  RTL may sample them a cycle earlier, which only adds squashes. A commit
  never meets a squash in the same step (rule 4).
- An Inv for a line the reader does not hold. It only adds squashes.
- Prefetches. A line arrives only by a load's miss, which also covers an
  install with no load waiting after a squash.
- A second split load in one program, a second writer, and more than three
  loads.

6.4 Decisions
-------------

The decisions below were taken while writing the model, and the RTL of the
load queue should follow them or be checked against them.

- Rule 3 applies to every load half that waited for a fill, merged or not.
  A half that gives up its fill is no longer armed and has no version.
- The second half of a split load counts as having a known address only
  from its own translation in the second pass. Until then the split load
  blocks an invalidation of either line. Once known, it still blocks both
  of its lines until it has its value, including the line whose half is
  already in hand.
- A squash restarts the squashed load and every younger load from Idle.
  MSHRs stay outstanding and their installs complete with no load waiting.
- All accesses to a line touch the same bytes, so any two reads of one line
  are ordered by CoRR under RVWMO.
- The halves of a split load are unordered in the RVWMO check, as RVWMO
  allows for a misaligned access, and the split order check covers
  item 2 of section 13.4 separately.

6.5 Results
-----------

The main run and the three runs of the broken rules are given in the
following table. Every run is part of ``make model``. A broken run passes
only when the checker stops with the expected error, which ``make`` looks for
in its log. Wall-clock times were measured on the shared machine at a load
average of about 20 on eight cores.

==================  ===========  ===========  ======  ===========================
Run                 States       Rules fired  Wall    Result
==================  ===========  ===========  ======  ===========================
lgh_wmo             1,271,500    5,496,319    75 s    No error found, MP cover
                                                      hit 76 times
lgh_wmo_broken_w1   1,249,086    5,401,524    115 s   MP cover not hit
lgh_wmo_broken_w2   680,177      2,585,208    69 s    RVWMO outcome fails
lgh_wmo_broken_w3   1,021,689    4,230,910    98 s    RVWMO outcome fails
==================  ===========  ===========  ======  ===========================

Each broken run is made from the model by one ``sed`` substitution in
``model.mk``. The broken rules are the following.

- W1: every older load without its value blocks, whatever its address.
- W2: a load counts as having its value once every half is armed, so a load
  read at its install has its value although it can still give up its fill.
- W3: a split load counts as having its value once its first half is in
  hand.

The main run alone took 75 s of wall-clock time and 72 s of processor time,
generation and compilation included. The broken runs were timed while three
runs shared the machine. The correct rule of the specification finds no
counterexample in either mode.

The TSO outcome check and the squash subset check were also made to fail
once by hand, outside ``make model``. With TSO mode applying the RVWMO
decision, the TSO outcome check fails after 638,685 states, and with the
RVWMO rule squashing every armed load, the subset check fails after 14,722
states.

6.6 Counterexamples
-------------------

Each case below is the shortest trace found by the run, restated as a
litmus test. The writer runs ``st X=1; st Y=1; st X=2`` with its stores
performed in order, and the reader runs in RVWMO mode with no fences. In the
W2 and W3 traces the reader's first load is an LR.aq of X that performs
first and reads X=0. It plays no part in the case and is left out of a test.

.. list-table:: Counterexamples of the squash model
   :header-rows: 1

   * - Case
     - Reader program
     - Event order
     - Outcome
   * - MP relaxed (reached by the correct rule, never under W1)
     - a: ld Y, b: ld X
     - a misses on Y. b misses on X, X is installed and b reads X=0 and
       completes. The store X=1 invalidates X. b is kept, because a has no
       value and its line is Y. The store Y=1 is performed. Y is installed
       and a reads Y=1. Both commit
     - a=1, b=0. Allowed by RVWMO. Under W1, a blocks and b is squashed,
       so the outcome is never reached
   * - W2, merged load gives up its fill
     - a: ld X, b: ld X
     - a misses on X. X is installed and a reads X=0 without completing.
       b hits and reads X=0. The store X=1 invalidates X. a, the oldest
       load, is kept. W2 counts a as having its value and keeps b. a gives
       up its fill, misses again and reads X=1 from the new install. Both
       commit
     - a=1, b=0. Breaks CoRR. With the correct rule, a blocks on X, b is
       squashed and reads X=1
   * - W3, split load between its passes
     - a: split load, first half on Y and second half on X, b: ld X
     - a's first half and b miss. X is installed, b reads X=0 and
       completes. Y is installed and a's first half reads Y=0. a's second
       half is translated. The store X=1 invalidates X. W3 counts a as
       having its value and keeps b. a's second half misses and reads X=1
       from the new install. Both commit
     - a=(Y=0, X=1), b=0. Breaks CoRR on X. With the correct rule, a has a
       half on X without its value, so b is squashed and reads X=1

7. AMOCAS Group Model
=====================

7.1 Contents
------------

The AMOCAS model (``lgh_cas.m``) checks the group rules of the Zacas and
Zabha section of the Lagginhorn-LSU Interface Specification before the SQ
and atomics RTL is written. It holds one hart with its SQ, SB, atomics unit,
one copy of line X and one MSHR, against a home and a second hart that
reads X once and writes X once, in either order. A line holds a version
number in place of data, and every write makes a new version.

The hart's program is chosen in the start state from the items below, so one
run covers every combination.

- An older store to the load's bytes of X, or none.
- An AMOCAS to X of size B to D, with one operand entry, or of size Q, with
  three.
- The doubleword that the younger load reads, the low one or, for Q, the
  high one.
- The compare value, which matches version 0, 1 or 2 of X.

The load and two younger stores to another line follow the AMOCAS in
program order. The SQ holds exactly the older store and the group, so the
first younger store takes the entry of the older store, or of the AMOCAS
when there is no older store, and the second takes the entry after it. The
states of the operations are given in the following table.

=============  ===================================================================
Operation      States
=============  ===================================================================
Older store    In the SQ, in the SB, performed
AMOCAS group   Entries in the SQ each with or without data, address known,
               committed. Atomics unit idle, taking operands, entering the
               update pipe, waiting for ownership, performed, completed
Younger load   Idle (not issued or replaying), parked on the MSHR, executed,
               committed
Line X         I, S or M at this hart. One MSHR with no request, a GetS or a
               GetM
Other hart     Write not started, snoop waiting, write done. Read done
=============  ===================================================================

Store data for each entry comes once, in any order and at any time after
dispatch, before or after the commit. The store pipe writes the AMOCAS's
address at any time, and the group commits after it. The SQ hands the
AMOCAS over when it is committed at the head, the older store has been
performed and every entry of the group holds its data. The operand port then
passes one operand entry per step, and the atomics unit enters the update
pipe, where it performs on a line in M or asks for a GetM. The install of a
GetM performs the atomic or the SB head's store that it serves. A completed
AMOCAS frees its whole group at once.

The load searches the SQ for the AMOCAS first and then for the older store.
It replays behind the AMOCAS entry once the AMOCAS's address is known,
forwards from the older store in the SQ or SB, or reads line X, and it parks
on a miss. A parked load reads the line as installed, or gives it up behind
an older entry (rule 3). The AMOCAS's address squashes an executed load of
its bytes (rule 5), and a lost line squashes an executed load while the
AMOCAS is incomplete (rules 1 and 2). A GetS may be granted S or E, and line
X may be evicted whenever no request is outstanding. The other hart's write
sends a snoop while this hart holds X, and no AMO enters the update pipe
while that snoop waits. When the program has finished, the model returns to
its start state.

7.2 Properties
--------------

The checks are listed below.

=========================  ==================================================
Check                      Form
=========================  ==================================================
Load value (Z1, Z2)        The committed younger load returns the version
                           that the AMOCAS left (the written one, or the one
                           read by a failed compare) or a later one, and
                           never the value of the older store
Data placement (Z3)        Store data always reaches an entry that holds its
                           own operation, so no data reaches a freed or
                           reused entry and none is lost
Whole group (Z3)           The operand port passes only entries of the group
                           that hold their data
Ownership                  The AMOCAS performs only on a line held in M
Deadlock                   rumur stuttering detection
Progress                   From every state, a state is reachable in which
                           the program has finished
=========================  ==================================================

Five covers show that the cases under test are reached: a failed AMOCAS,
group data that comes after the commit, the load replaying behind the
handed AMOCAS, an Inv meeting the AMOCAS's Upgrade from S, and a younger
store in the entry of an operand.

7.3 Left Out
------------

The model leaves out the following.

- Cycles. Each step is one event, and the update-pipe operation of the
  AMOCAS is one step, so a snoop can only meet it before or after the
  operation, as the hold rule of the specification makes it.
- Reports on the completion ports, faults, flushes and reset. A flush never
  splits a group, so it only ends a run early.
- RVWMO mode. Rule 5 and the replay behind an AMO entry are the same in both
  modes, and the load is younger than the AMOCAS in program order.
- A second younger load, the store-set predictor, ECC and the snoop budget.
  A failed AMOCAS that writes back a corrected word makes no new version.
- Positions in the SQ beyond the labels of its entries. The wrap bit of a
  position changes no state that the model holds.
- Data values. The swap value is a new version, and the compare value is a
  version number.

7.4 Decisions
-------------

The decisions below were taken while writing the model, and the RTL of the
SQ and the atomics unit should follow them or be checked against them.

- A parked load that reads the install of a line gives it up while the
  AMOCAS entry that overlaps it is still in the SQ, as behind an older SC,
  also when the install performs the AMOCAS itself.
- The AMOCAS entry blocks loads from the cycle its address is written until
  the group is freed. Before its address is written, a load that reads its
  bytes is caught by rule 5.
- The operand port needs no data check of its own, because the hand-off
  waits for the data of every entry.

7.5 Results
-----------

The main run and the three runs of the broken rules are given in the
following table. Every run is part of ``make model``, and the figures were
measured with its targets (``make MODEL_BUILD=<folder> <folder>/lgh_cas.log``
and ``<folder>/lgh_cas_broken_z1.cex`` to ``_z3.cex``), one at a time, on the
shared machine at a load average of about 25 on eight cores. The processor
time is that of the checker alone. Each target took 9 to 26 s of wall-clock
time, most of it in generating and compiling the checker.

==================  ===========  ===========  ==========  ========================
Run                 States       Rules fired  Processor   Result
==================  ===========  ===========  ==========  ========================
lgh_cas             63,882       305,544      1.4 s       No error found, every
                                                          cover hit
lgh_cas_broken_z1   39,940       180,166      0.3 s       Load value fails
lgh_cas_broken_z2   61,378       314,328      0.6 s       Load value fails
lgh_cas_broken_z3   3,982        11,128       < 0.1 s     Whole group fails
==================  ===========  ===========  ==========  ========================

Each broken run is made from the model by one ``sed`` substitution in
``model.mk``. The broken rules are the following.

- Z1: an entry of the group leaves the SQ as it passes the head, the AMOCAS
  at the hand-off and each operand entry at the operand port.
- Z2: a Q entry is matched on its low doubleword only.
- Z3: the SQ hands the AMOCAS over once the AMOCAS entry alone holds its
  data, as for a plain AMO.

7.6 Counterexamples
-------------------

Each case below is the shortest trace found by the run, restated as a
directed test. No older store is present, the compare value matches the
initial value of X, and line X starts in I.

.. list-table:: Counterexamples of the AMOCAS model
   :header-rows: 1

   * - Case
     - Program
     - Event order
     - Outcome
   * - Z1, head moves on at the hand-off
     - AMOCAS.D of X, then ld X
     - Both entries get their data, the address is written and the group
       commits. The SQ hands the AMOCAS over and it leaves the SQ. The
       load finds no older entry, misses and parks. The operand port
       passes the compare value. The GetS is granted E and the load reads
       X=0. The AMOCAS performs on the line in E and writes X=1. It
       completes and the load commits
     - The load returns 0 after the AMOCAS wrote 1. With the group held
       until completion, the load gives the install up and reads X=1
   * - Z2, Q matched on its low doubleword
     - AMOCAS.Q of X, then ld X+8
     - Every entry gets its data, the address is written and the group
       commits. The load does not match the Q entry, misses and parks. The
       SQ hands the AMOCAS over and the operand port passes its three
       entries. The GetS is granted E, the load reads the old high
       doubleword, and the AMOCAS then writes. It completes and the load
       commits
     - The load returns the old value of X+8. With the 16-byte match, the
       load waits for the AMOCAS
   * - Z3, hand-off on the AMOCAS's data alone
     - AMOCAS.D of X
     - The AMOCAS entry gets its data, the address is written, the group
       commits and the SQ hands the AMOCAS over. The operand port reads
       the operand entry, whose compare value has not come
     - The atomic would compare with a value it never received. With the
       fix, the hand-off waits for the compare value

8. Paired Departure Model
=========================

8.1 Contents
------------

The pair model (``lgh_pair.m``) checks the paired departures of the Second
Store-Address Pipe section of the Lagginhorn-LSU Interface Specification
before the SQ and SB RTL is changed. It holds one hart with four stores, each
to one of two words of one of two lines, so one run covers all 256 programs.
The store buffer has two entries, and a word holds the number of the store
that wrote it last.

The model runs cycle by cycle. In each cycle the inputs choose the store that
receives its data, whether the next store commits, whether the oldest SB
entry starts to drain, and whether a drain in flight writes, is cancelled or
waits. Every decision of the cycle reads the state at its start, as the
registered head state and the registered SB state do in the RTL. The SQ head
leaves alone, or with the store behind it when both are committed, both hold
their data and both are in one line. A store or pair coalesces into the
youngest SB entry when that entry holds the line, has not started to drain
and does not start to drain in the same cycle, and otherwise takes a new
entry. A drain carries a copy of the oldest entry as it was at the start of
its cycle, and a cancelled drain reopens its entry. When every store is
performed, the model returns to its start state.

8.2 Properties
--------------

The checks are listed below.

=========================  ==================================================
Check                      Form
=========================  ==================================================
Order (rule 6)             A drain writes the stores that follow the last
                           performed one, and the array always holds the
                           stores of a prefix of program order
Nothing lost               Every store that left the SQ is performed or in
                           exactly one SB entry, and the entries hold
                           consecutive stores
Drained copy               The entry freed by a drain's write holds exactly
                           the stores that the drain carried
Forwarding                 For every word, the youngest SB entry holding it,
                           or the array when none does, has the youngest
                           store that left the SQ
Deadlock                   rumur stuttering detection
Progress                   From every state, a state is reachable in which
                           every store is performed
=========================  ==================================================

Four covers show that the cases under test are reached: a pair leaving the
SQ, a pair coalescing into the youngest entry, a pair taking a new entry, and
a store meeting the youngest entry as it starts to drain.

8.3 Left Out
------------

The model leaves out split stores, atomics, FENCE and SFENCE.VMA, which
never pair, and loads, other harts and snoops. A load's view is checked
through the value that it would find in the SB or the array, and the SQ keeps
departing entries readable until loads that matched them have passed LM, as
with one store a cycle. Physical and virtual lines are one line here.

8.4 Results
-----------

The main run and the two broken runs are given in the following table, each
measured with its ``make model`` target on the shared machine at a load
average of about 25. The broken runs are made by one ``sed`` substitution
each in ``model.mk``. In the first, a store coalesces into the youngest
entry in the cycle that entry starts to drain. In the second, the older
store of a pair is written over the younger one.

=======================  ===========  ===========  ==========  ====================
Run                      States       Rules fired  Processor   Result
=======================  ===========  ===========  ==========  ====================
lgh_pair                 107,552      689,888      about 10 s  No error found,
                                                               every cover hit
lgh_pair_broken_drain    30,071       87,025       about 1 s   Drained copy fails
lgh_pair_broken_order    10,564       21,711       below 1 s   Forwarding fails
=======================  ===========  ===========  ==========  ====================

The first counterexample is the same-cycle race of the SB that the top-level
tests of paired departures around a draining entry cover. The model confirms
the rule that the RTL follows: the coalescing decision and the drain start
read the same registered state, and an entry that starts to drain takes no
store in that cycle.

9. Fast-Path Commit Model
=========================

9.1 Contents
------------

The fast-path model (``dv/model/lgh_fast.m``) checks the commit window of a
load that returns its result in cycle 3 (specification section 19.2). One
load L is issued in cycle 0 and reads the array in LT. Its result leaves in
cycle 3 on the fast path or in cycle 4 on the slow path, chosen freely in
LM, and its writeback reaches the LQ in LE (cycle 4). An older store of the
same hart to L's bytes has its address in SM in any cycle from 0 (known
before L's LT) to 10, and a broadcast of L's line comes in any cycle from 1
to 10 or never. The core commits the store no earlier than the second cycle
after its SM, commits L only after the store, no earlier than the commit
wait after L's result and never in a cycle of L's squash report, and may
flush L in any cycle of the report.

The marks follow the LQ rules of the internal interfaces (section 3.5). A
store address or broadcast that meets L in LM, LW or LE travels with the
writeback and is reported from the cycle after LE. One that finds L in the
LQ is reported two cycles later. A store in SM or a broadcast in L's LT cycle
replays L, through the SM bypass and the same-row rule.

9.2 Properties
--------------

Two invariants are checked in every state, listed below.

=================================  =================================================
Rule                               Invariant
=================================  =================================================
Rule 5 of the ordering rules       A load never commits past an older store whose
                                   address came after its read
Rules 1 and 4                      A load commits no later than the cycle after a
                                   broadcast of its line, when the answer to the
                                   broadcast leaves U5
=================================  =================================================

Three covers show that a fast result commits, a slow result commits and a
fast result is squashed.

9.3 Left Out
------------

Data values, other harts and the exempt oldest load are left out, because
both rules depend only on the cycles of the events. The model has one load
and one store, and a second load would only add commits that are ordered
behind the first.

9.4 Results
-----------

The runs are given in the following table, each measured with its ``make
model`` target. The broken run sets the commit wait to one cycle and lets a
load marked in LT or LM take the fast path.

========================  ======  ===========  =========  ======================
Run                       States  Rules fired  Processor  Result
========================  ======  ===========  =========  ======================
lgh_fast                  6,583   39,009       below 1 s  No error found, every
                                                          cover hit
lgh_fast_broken_window    834     5,621        below 1 s  Broadcast rule fails
========================  ======  ===========  =========  ======================

The counterexample is a broadcast of L's line while L is in LM. L leaves on
the fast path in cycle 3, the core commits it in cycle 4, and the squash
carried by its writeback is reported only in cycle 5, two cycles after the
answer to the broadcast has left. Either measure of the block closes the
window on its own: with a commit wait of two cycles and marked loads on the
fast path, or with a wait of one cycle and marked loads kept on the slow
path, the model finds no error. The block has both, and the commit wait also
keeps a commit from meeting the LE writeback of the same load in the LQ, a
case that the LQ was not built for.
