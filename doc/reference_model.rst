================================
TSO Reference Model and Checkers
================================

1. Model
--------

``TsoMemory`` is a transaction-level TSO memory system. It holds one memory
and, per hart, a FIFO store buffer. A load takes each byte from the youngest
buffered store of its own hart that covers it, or else from memory. FENCE,
AMO, LR and SC perform only on an empty buffer and act directly on memory.
Accesses are 1, 2, 4 or 8 bytes and naturally aligned, atomics are 4 or 8
bytes, and anything else throws ``std::invalid_argument``.

An LR reserves the 64-byte granule around its address. The reservation is
cleared by a write of another hart into the granule and by any SC of its own
hart. Stores of the reserving hart leave it intact. SC returns 0 on success
and 1 on failure. The results of LR.W and every 4-byte AMO are sign-extended,
and plain loads are extended as the ``sign_extend`` field of the instruction
asks.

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

2. Checker Input
----------------

``CheckExecution`` takes one ``Execution``: per hart the committed memory
operations in program order, and per address the coherence order. The fields
of one operation are listed below.

=============== ===============================================================
Field           Content
=============== ===============================================================
``kind``        Load, Store, Fence, Amo, Lr or Sc
``address``     Physical byte address (ignored for Fence)
``size``        1, 2, 4 or 8
``read_value``  Value returned by a Load, Amo or Lr
``write_value`` Value written by a Store, an Amo or a successful Sc
``sc_success``  Result of an Sc
``sequence``    ROB order, unwrapped so that it strictly increases on a hart
=============== ===============================================================

The input must follow these rules, and a breach gives the verdict
``BadInput``:

* Every write to an address stores a nonzero value that no other write to
  that address stores, so that reads-from is recovered from the value. A read
  of 0 reads the initial memory.
* Every address is accessed at one size, and no two locations overlap.
  Mixed-size traffic belongs in single-hart directed tests.
* Values are compared on their low ``size`` bytes, so sign-extended load
  results can be passed unchanged.
* FENCE and failed SC operations are recorded. Both order every pair around
  them, and leaving them out turns a forbidden outcome into an allowed one.
* ``coherence[address]`` lists every value written to the address exactly
  once, oldest first, without the initial 0.

3. Checker Verdicts
-------------------

The checker builds rf from values, co from the given order and fr from both.
Preserved program order contains every program-order pair except a plain
store followed by a plain load. FENCE, AMO, LR and SC keep every order around
them, and an AMO counts as both a load and a store. The verdicts are listed
below, in the order in which they are tested.

================= ============================================================
Verdict           Reason
================= ============================================================
``BadInput``      The input breaks a rule of section 2
``UnknownValue``  A read returned a value that no write to its address stored
``Uniproc``       po-loc | rf | co | fr has a cycle (CoRR, CoWR, CoWW, CoRW)
``Atomicity``     Another hart's write lies in co between an LR's source and
                  its successful SC
``Tso``           ppo | rfe | co | fr has a cycle
``Pass``          None of the above
================= ============================================================

For a cycle, ``CheckResult`` names its events in edge order as hart and
program-order index, with the relation of each edge, and ``report`` prints
them one per line. The cycle is the shortest found from up to 64 events of
the first cyclic strongly connected component.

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
the function return false with the reason.

5. Litmus Tests
---------------

``LitmusTests`` returns the table below. Instructions name symbolic
locations (an index into ``locations``), and ``ToProgram`` maps them to the
physical addresses that the harness chooses. ``AllowedOutcomes`` is computed
by the enumerator, with each location on its own line. ``TsoAllows`` tells
whether an observed outcome is in that set, optionally on the registers
alone. The verdict column is the textbook verdict of the condition, kept
apart from the enumerator and compared with it by the self-test.

=========== ================================================== =========
Test        Condition                                          Verdict
=========== ================================================== =========
MP          1:r0=1 /\\ 1:r1=0                                  Forbidden
SB          0:r0=0 /\\ 1:r0=0, must be observed in random runs Allowed
SB+fences   0:r0=0 /\\ 1:r0=0                                  Forbidden
SB+amos     0:r0=0 /\\ 1:r0=0                                  Forbidden
IRIW        2:r0=1 /\\ 2:r1=0 /\\ 3:r0=1 /\\ 3:r1=0            Forbidden
2+2W        x=1 /\\ y=1                                        Forbidden
CoRR        1:r0=1 /\\ 1:r1=0                                  Forbidden
LB          0:r0=1 /\\ 1:r0=1                                  Forbidden
WRC         1:r0=1 /\\ 2:r0=1 /\\ 2:r1=0                       Forbidden
S           1:r0=1 /\\ x=2                                     Forbidden
R           1:r0=0 /\\ y=2                                     Allowed
AMO-add     x=1                                                Forbidden
LR-SC       0:r0=0 /\\ 0:r1=0 /\\ x=1                          Forbidden
=========== ================================================== =========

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
  epochs and compared with the recorded one.
