==========================================
TSO and RVWMO Reference Model and Checkers
==========================================

1. Model
--------

``TsoMemory`` is a transaction-level TSO memory system. It holds one memory
and, per hart, a FIFO store buffer. A load takes each byte from the youngest
buffered store of its own hart that covers it, or else from memory. FENCE,
AMO, LR and SC perform only on an empty buffer and act directly on memory.
Accesses are 1, 2, 4 or 8 bytes, and atomics are naturally aligned. AMOs take
1, 2, 4 or 8 bytes, AMOCAS also 16, and LR and SC 4 or 8. Anything else throws
``std::invalid_argument``.

An LR reserves the 64-byte granule around its address. The reservation is
cleared by a write of another hart into the granule and by any SC of its own
hart. Stores of the reserving hart leave it intact. SC returns 0 on success
and 1 on failure. The results of LR.W and of every AMO narrower than 8 bytes
are sign-extended, also for the unsigned opcodes, and plain loads are
extended as the ``sign_extend`` field of the instruction asks.

An AMOCAS (``MakeCas``, an AMO with opcode ``Cas``) compares the loaded value
with ``compare`` on the low bytes of the access size, so the bits above a
narrow compare value are ignored. When they are equal it writes ``value``,
and otherwise it writes nothing. A 16-byte AMOCAS compares and writes both
doublewords, the high ones in ``compare_hi`` and ``value_hi``, as one step of
the model. ``Perform`` and ``Execute`` return the low doubleword and pass the
high one through their optional ``high`` argument. ``CasEqual`` gives the
outcome of the compare for a loaded value.

``Execute`` is the single-hart executor. It drains the buffer when the
instruction needs it and returns the value that the destination register
must receive, so a directed test compares every load in program order.
``RunSingleHart`` does the same for a whole instruction list.

``EnumerateOutcomes`` explores every interleaving of instruction steps and
buffer drains of a small program and returns the set of final outcomes (the
registers of each hart and the final value of each watched location). An SC
with a valid reservation is explored both ways, because the ISA lets an SC
fail at any time. More than 2,000,000 distinct states throws
``std::runtime_error``.

An instruction (``Instr``) also carries the FENCE sets, the fence mode and
aq and rl, with the same names and defaults as the checker input of section
2. ``MakeFence`` with four flags, ``MakeFenceTso`` and ``WithOrdering`` set
them. The model ignores them, because TSO mode treats every FENCE as rw,rw
and every AMO, LR and SC as ordering everything around it (section 16.4 of
the Lagginhorn-LSU Interface Specification).

2. Checker Input
----------------

``CheckExecution`` takes one ``Execution``: per hart the committed memory
operations in program order, and per address the coherence order. The fields
of one operation are listed below.

================== ============================================================
Field              Content
================== ============================================================
``kind``           Load, Store, Fence, Amo, Lr or Sc
``address``        Physical byte address (ignored for Fence)
``size``           1, 2, 4 or 8, or 16 for an AMOCAS.Q
``read_value``     Value returned by a Load, Amo or Lr
``write_value``    Value written by a Store, an Amo or a successful Sc
``sc_success``     Result of an Sc
``cas``            The Amo is an AMOCAS
``cas_success``    The compare of an AMOCAS was equal, so it wrote
``read_value_hi``  High doubleword returned by an AMOCAS.Q
``write_value_hi`` High doubleword written by an AMOCAS.Q
``sequence``       ROB order, unwrapped so that it strictly increases on a hart
``second_address`` Physical address of the second half of a split access, 0
                   for the next word
``pred_read``      FENCE predecessor set holds r (default set)
``pred_write``     FENCE predecessor set holds w (default set)
``succ_read``      FENCE successor set holds r (default set)
``succ_write``     FENCE successor set holds w (default set)
``fence_tso``      FENCE.TSO (``fm`` 1000). The four sets are then ignored
``acquire``        aq of an Amo, Lr or Sc
``release``        rl of an Amo, Lr or Sc
================== ============================================================

Every address is physical. The harness gives each operation the address that
its own page tables translate it to, so accesses through synonyms (several
virtual pages of one physical page) and through one virtual page mapped to
different physical pages under several ASIDs reach the checker as the
physical locations they touched. The random runs that use such mappings
therefore obey the rules below without any change to the model or the
checker.

The defaults make a plain FENCE rw,rw. ``Execution.rvwmo`` holds one flag
per hart, set for a hart in RVWMO mode. A hart beyond the end of the vector,
or with its flag clear, is checked under TSO. The last seven fields of the
table are read only for harts in RVWMO mode.

The input must follow these rules, and a breach gives the verdict
``BadInput``:

* Every write to an address stores a nonzero value that no other write to
  that address stores, so that reads-from is recovered from the value. A read
  of 0 reads the initial memory.
* Every address is accessed at one size, and no two locations overlap.
  Mixed-size traffic belongs in single-hart directed tests. The one exception
  is a 16-byte location, which only AMOCAS.Q accesses whole and which plain
  8-byte loads of either half may read. Other accesses to its bytes are
  refused.
* Each half of every write to a 16-byte location is nonzero and differs from
  the same half of every other write to it, so that a half read names its
  write.
* Values are compared on their low ``size`` bytes, so sign-extended load
  results can be passed unchanged.
* FENCE and failed SC operations are recorded. In TSO mode both order every
  pair around them, and leaving them out turns a forbidden outcome into an
  allowed one.
* ``coherence[address]`` lists every value written to the address exactly
  once, oldest first, without the initial 0. For a 16-byte location it lists
  the low doublewords.

3. Checker Verdicts
-------------------

The checker builds rf from values, co from the given order and fr from both.
The global graph holds the preserved program order (ppo) of every hart under
its own mode, rf between harts (rfe), co and fr. The per-location graph holds
po-loc, rf, co and fr and is the same in both modes. The verdicts are listed
below, in the order in which they are tested.

================= ============================================================
Verdict           Reason
================= ============================================================
``BadInput``      The input breaks a rule of section 2
``UnknownValue``  A read returned a value that no write to its address stored
``Uniproc``       po-loc | rf | co | fr has a cycle (CoRR, CoWR, CoWW, CoRW)
``Atomicity``     Another hart's write lies in co between an LR's source and
                  its successful SC, or a 16-byte read takes its two halves
                  from two writes (one of them may be the initial value)
``Tso``           ppo | rfe | co | fr has a cycle, and every hart is in TSO
                  mode
``Rvwmo``         ppo | rfe | co | fr has a cycle, and at least one hart is in
                  RVWMO mode
``Pass``          None of the above
================= ============================================================

For a cycle, ``CheckResult`` names its events in edge order as hart and
program-order index, with the relation of each edge, and ``report`` prints
them one per line. The cycle is the shortest found from up to 64 events of
the first cyclic strongly connected component. The events of a hart in RVWMO
mode are printed with their FENCE sets and annotations (``fence r,rw``,
``fence.tso``, ``lr.aq``, ``amo.aqrl``). The relation names are listed below.

================= ============================================================
Relation          Edge
================= ============================================================
``po-loc``        Program order on one location (per-location graph)
``rf``, ``rfe``   Reads-from, and reads-from between harts
``co``, ``fr``    Coherence order and from-reads
``ppo``           Preserved program order of a TSO hart
``ppo-sameaddr``  RVWMO rules 1 to 3 (overlapping-address orderings)
``ppo-fence``     RVWMO rule 4 (FENCE and FENCE.TSO)
``ppo-acq``       RVWMO rule 5 (acquire)
``ppo-rl``        RVWMO rule 6 (release)
``ppo-rcsc``      RVWMO rule 7 (two RCsc annotations)
``ppo-pair``      RVWMO rule 8 (an LR and its paired SC)
================= ============================================================

A failed AMOCAS is a read with no place in co, and a successful one is an
AMO. A 16-byte location is one location of rf, co and fr, so an AMOCAS.Q
reads and writes it as one single-copy atomic event. A plain load of one
half is an event of its own that reads from the 16-byte write holding its
value, and two loads of the two halves may read from different writes. For
po-loc and the same-address rules of RVWMO each half is a location of its
own, because the halves do not overlap, and the whole access belongs to
both.

3.1 TSO harts
~~~~~~~~~~~~~

Preserved program order contains every program-order pair except a plain
store followed by a plain load. FENCE, AMO, LR and SC keep every order around
them, and an AMO counts as both a load and a store. An AMOCAS does so whether
or not its compare was equal, because the block performs it as an ordering
operation either way. The FENCE sets, the fence mode and aq and rl are
ignored, as TSO mode of the block ignores them. A FENCE w,w or a FENCE.TSO of
a TSO hart therefore orders a store before a younger load, which Ztso alone
would not require.

3.2 RVWMO harts
~~~~~~~~~~~~~~~

Preserved program order follows rules 1 to 8 of the RVWMO memory model of the
RISC-V unprivileged specification (chapter "RVWMO Memory Consistency Model").
A failed SC is no memory operation and orders nothing. A read is a Load, an
Lr or an Amo, and a write is a Store, a successful Sc or an Amo other than a
failed AMOCAS. A failed AMOCAS keeps its aq and rl, which act as for any
AMO. The rules are applied as follows.

1. An access is ordered before a younger write to its location.
2. A load is ordered after an older load of its location when no write to the
   location lies between them and the two read different writes.
3. A load is ordered after the AMO or SC of its own hart that it reads.
4. A FENCE orders the older accesses of its predecessor set before the younger
   accesses of its successor set. FENCE.TSO orders older loads before every
   younger access and older stores before younger stores.
5. An Amo or Lr with aq, or an Sc with aq and rl, is ordered before every
   younger access.
6. An Amo or Sc with rl, or an Lr with aq and rl, is ordered after every
   older access.
7. Two accesses that both carry an annotation are ordered.
8. An Lr is ordered before its paired successful Sc (no other Lr or Sc
   between them).

The testbench creates no register dependencies between memory operations,
so rules 9 to 13 (syntactic and pipeline dependencies) have nothing to add.
The checker leaves them out. A split load or store is two accesses, as
section 2 gives, and under RVWMO the two halves are not ordered with each
other. Each half is ordered with the other accesses of the hart by the rules
above.

Once the per-location graph is acyclic, the edges of rules 1, 2 and 8 are
also implied by co and fr, so they never change a verdict and only name the
cycle. Rule 3 does add order, because rf inside a hart is not part of the
global graph.

The graph stays linear in the number of events because each rule is reduced
to a few edges per event. Rule 1 links an access to the next write of its
location only, and rules 2 and 3 link a load to the previous access of its
location and to the AMO or SC it reads. For rules 4 to 6 every access joins a
chain of extra nodes per access type (read or write), which a FENCE or
release drains, and takes an edge from a second chain, which a FENCE or
acquire feeds. Rule 7 links each annotated access to the next one. The
extra nodes never appear in a report, and each reported edge carries the
relation of the rule it stands for.

3.3 What the checker leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checker does not model I/O regions, the i and o FENCE bits, mixed-size
accesses to overlapping bytes other than the halves of a 16-byte location
(section 2) or the progress axiom. It takes the coherence order from the
harness and does not search for one.

4. Coherence Order from Ownership Epochs
----------------------------------------

``DeriveCoherence`` builds the coherence order from what the home node sees.
The harness passes one ``LineHistory`` per line that any hart wrote. Its
fields are listed below.

================ ==============================================================
Field            Content
================ ==============================================================
``line_address`` Byte address of the line, aligned to 64
``epochs``       Ownership epochs in the order in which the home granted them
``epoch.hart``   Hart that held write permission (E or M) during the epoch
``epoch.data``   The 64 bytes of the line as the home holds them after the
                 epoch
================ ==============================================================

An epoch begins with a grant of E or M (Data or UpgradeAck) and ends when the
home takes the line back (SnoopData on FwdGetS or FwdGetM, PutM data, or the
final flush at the end of the test). When a clean line comes back without
data, ``data`` repeats the data the epoch began with. The last epoch of every
written line must carry the line's final data, so the harness reads or
flushes every line still held in E or M when the run ends.

A block that lost the line's way to an uncorrectable tag error is still
recorded as its owner (section 10.7 of the specification). In tests that
enable this, its epoch ends when it answers a forward with SnoopAck or asks
for the line again, and ``data`` is then the data the home holds. These
tests inject only on a hart that never stores, so a lost line is always
clean. A store lost with a dirty line would be left in no epoch and would
fail the derivation.

Within an epoch the owner's writes to an address are performed in program
order. For every location, a value at the epoch end that differs from the
value at its start must be one of the owner's writes that is not yet placed,
and the owner's writes up to and including it follow in co. A write left in
no epoch, or an end value that no unplaced write of the owner stored, makes
the function return false with the reason. A 16-byte location is compared on
all 16 bytes, so an epoch that ends with the halves of two writes fails, and
its co holds the low doublewords.

5. Litmus Tests
---------------

``LitmusTests`` returns the table below. Instructions name symbolic
locations (an index into ``locations``), and ``ToProgram`` maps them to the
physical addresses that the harness chooses. ``AllowedOutcomes`` is computed
by the enumerator, with each location on its own line. ``TsoAllows`` tells
whether an observed outcome is in that set, optionally on the registers
alone. The verdict columns give the textbook verdict of the condition, kept
apart from the enumerator and compared with it by the self-test. The TSO
column is that of TSO mode, where every FENCE is rw,rw and every AMO, LR
and SC orders everything.

``RvwmoAllowedOutcomes`` is the set of outcomes with every hart in RVWMO
mode, and ``RvwmoAllows`` tests an outcome against it as ``TsoAllows`` does.
The set is the TSO set together with the whole outcomes listed in the
test's ``rvwmo_only`` field. That list is written by hand from the litmus
verdicts of the RVWMO memory model, because the library holds no operational
RVWMO model. The self-test checks it against the checker on every
candidate execution (section 6). The field ``rvwmo`` holds the RVWMO verdict
of the condition.

================= ============================================= ========= =========
Test              Condition                                     TSO       RVWMO
================= ============================================= ========= =========
MP                1:r0=1 /\\ 1:r1=0                             Forbidden Allowed
SB                0:r0=0 /\\ 1:r0=0, observed in random runs    Allowed   Allowed
SB+fences         0:r0=0 /\\ 1:r0=0                             Forbidden Forbidden
SB+amos           0:r0=0 /\\ 1:r0=0                             Forbidden Allowed
IRIW              2:r0=1 /\\ 2:r1=0 /\\ 3:r0=1 /\\ 3:r1=0       Forbidden Allowed
2+2W              x=1 /\\ y=1                                   Forbidden Allowed
CoRR              1:r0=1 /\\ 1:r1=0                             Forbidden Forbidden
LB                0:r0=1 /\\ 1:r0=1                             Forbidden Allowed
WRC               1:r0=1 /\\ 2:r0=1 /\\ 2:r1=0                  Forbidden Allowed
S                 1:r0=1 /\\ x=2                                Forbidden Allowed
R                 1:r0=0 /\\ y=2                                Allowed   Allowed
AMO-add           x=1                                           Forbidden Forbidden
LR-SC             0:r0=0 /\\ 0:r1=0 /\\ x=1                     Forbidden Forbidden
MP+fences         1:r0=1 /\\ 1:r1=0                             Forbidden Forbidden
MP+fence+lr.aq    1:r0=1 /\\ 1:r1=0                             Forbidden Forbidden
MP+fence+amo.aq   1:r0=1 /\\ 1:r1=0                             Forbidden Forbidden
MP+fence.tsos     1:r0=1 /\\ 1:r1=0                             Forbidden Forbidden
SB+fence.tsos     0:r0=0 /\\ 1:r0=0                             Forbidden Allowed
SB+rl+aq          0:r0=0 /\\ 1:r0=0                             Forbidden Forbidden
WRC+fences        1:r0=1 /\\ 2:r0=1 /\\ 2:r1=0                  Forbidden Forbidden
ISA2+fences       1:r0=1 /\\ 2:r0=1 /\\ 2:r1=0                  Forbidden Forbidden
================= ============================================= ========= =========

In the fenced variants the writer of MP and ISA2 uses FENCE w,w, the readers
FENCE r,r, and the middle hart of WRC and ISA2 FENCE r,w. SB+rl+aq runs an
AMO with rl followed by an LR with aq on each hart, which rule 7 orders.

6. Self-Test
------------

``make -f dv/tb/ref/ref.mk test-ref`` builds the library
(``build/ref/liblgh_ref.a``) and the self-test, runs it, and writes the full
report to ``build/ref/test_ref.log``. The self-test covers the following:

* Every litmus test's enumerated outcomes against its textbook verdict, and
  the complete outcome sets of MP and SB.
* The single-hart executor on byte-granular forwarding, sign extension, all
  nine AMO operations at both sizes, and LR/SC.
* Two harts stepped by hand (buffer visibility, drain, reservation loss).
* Hand-written executions that TSO allows, which must pass, and known
  violations, each of which must get its expected verdict and a cycle.
* Every candidate execution of every litmus test (each choice of rf, co and
  SC result). The checker must accept a candidate exactly when the
  enumerator allows its outcome.
* 400 random executions of two to four harts from the operational model,
  which must pass the checker, with co rebuilt from simulated ownership
  epochs and compared with the recorded one. Each also passes again with most
  harts in RVWMO mode and random FENCE sets and annotations, because a TSO
  execution is allowed under any weaker ordering.
* Every litmus test's RVWMO table against its RVWMO verdict and the size of
  its outcome set, and every candidate execution again with every hart in
  RVWMO mode. The checker must accept a candidate exactly when the RVWMO
  table allows its outcome.
* Hand-written RVWMO and mixed-mode executions, each with a variant that is
  allowed and one that is forbidden. They cover MP with FENCE sets, acquire
  and release, SB and LB with FENCE w,r and FENCE.TSO, CoRR, WRC with a
  fenced or TSO middle hart, ISA2, rule 3, failed SC, LR.rl and SC.aq without
  annotations, and split accesses.
* One run of four harts with 4,000 operations each, checked with every hart
  in TSO mode, in RVWMO mode and in mixed modes, with the time printed.
* Every AMO opcode on every byte and halfword lane of a word, against lane
  arithmetic on native 8- and 16-bit types, with the neighboring lanes
  unchanged and the result sign-extended.
* AMOCAS of every size succeeding and failing, a word compare value with
  random upper bits, a 16-byte AMOCAS that differs in one half only, and two
  harts racing with AMOCAS.W for one lock, of which exactly one wins.
* Hand-written executions with AMOCAS. A failed AMOCAS passes as a read and
  is refused in co, and it closes a TSO cycle of MP, and with aq an RVWMO
  one. Of pairs written by AMOCAS.Q, an old low half and then a new high half
  seen by two plain loads pass. A new low half and then an old high half fail
  under TSO and pass under RVWMO. One AMOCAS.Q that reads the halves of two
  writes gets ``Atomicity``. The coherence of 16-byte locations is derived from
  epochs, and an epoch that ends with a torn pair is refused.

7. Home Node Checks
-------------------

The home node of the top-level testbench (``dv/tb/lgh_tb_home.cpp``) keeps
the directory and memory of every run and checks each block against the
coherence port of the specification (section 6). A failed check fails the
run and names the cycle, the hart and the messages involved. The checks are
listed below.

========================  ====================================================
Check                     Rule
========================  ====================================================
Credits                   Every message is sent with a credit of its class.
                          Each block returns exactly 4 snoop and 8
                          response-in credits after reset, and never more
Encodings                 Every request and response-out message is defined
Transactions              One transaction per line and per index, as given
                          below. Transaction indices are in range
Beats                     The second beat of a message matches its first, and
                          a class never starts a message before its last one
                          is complete
Snoop answers             An answer carries the tag and line of an open
                          snoop. Inv is answered with InvAck, a forward never
                          is, and the recorded owner answers a forward with
                          SnoopData. Clean SnoopData equals memory
Snoop latency             The first beat of every answer within 48 cycles of
                          the snoop's arrival, and an LR hold-off only in
                          cycles 1 to 32 after it
CompAck                   A CompAck names a granted Get of its hart by MSHR
                          index and line, and follows the last beat of the
                          grant
Writebacks                WbData carries the dirty flag, once per writeback
                          index, for the line of its PutM. PutS never comes
                          from the owner
Poison                    Both beats of a message carry the same poison bit,
                          and only lines that were poisoned, or that the test
                          allows, carry it
End of run                Every Get and Put has finished, every snoop has been
                          answered and no message is left half sent
========================  ====================================================

A Get holds its line and its MSHR index from the request until its CompAck
arrives, which carries that index in ``tag`` and the line (sections 6.2 and
6.4). From the first beat of the grant (Data or UpgradeAck) to that CompAck,
the home also holds the line for the requester (section 6.5 item 1). In this
window the home fails the run on a GetS, GetM or Upgrade of the same hart for
the same line, and on a GetS, GetM or Upgrade that carries the same index for
any line. A request sent in the cycle of the CompAck fails as well, because
the index may be given again only after the CompAck has been sent. A Put of
the line is refused only before the grant has left, because a Put may wait
at the home for a CompAck that the block still owes (section 6.5 item 2).
The message names the cycle, the line and index of the new request, and the
open Get or grant with its state and the cycle of its first beat.

The home also counts the open Gets of each hart, from the request to its
CompAck, which a test reads as the number of MSHRs in use at the port.
