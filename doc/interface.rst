==========================================
Lagginhorn-LSU Interface Specification
==========================================

1. Overview
===========

Lagginhorn-LSU (``lgh_lsu``) is the load-store unit and the 32 KiB coherent L1
data cache of one RV64 hart that runs under Ztso. The core dispatches loads,
stores, atomics and fences into a 64-entry load queue (LQ) and a 48-entry store
queue (SQ), issues up to two loads and two store addresses per cycle (one in a
build without the second store-address pipe), and sends commit and flush. The block translates addresses through its own DTLB and an
external page-table walker, executes loads speculatively and out of order,
writes committed stores into the cache in program order through a 16-line
store buffer (SB), and keeps the cache coherent with an L2 home node through a
MESI protocol with transient states.

Every load that executed early is squashed when its line loses read permission
before the load commits, and stores become visible only when they are written
into a line held in M. Other harts can therefore observe only behavior that
total store order (TSO) allows.

The block has one clock, ``clk_i``, at 425 MHz, and one active-low asynchronous
reset, ``rst_ni``, which the SoC deasserts synchronously to the clock.

1.1 Sizes
---------

The sizes of the default build are listed below. They are parameters of
``lgh_pkg``.

=========================  ====================================================
Item                       Value
=========================  ====================================================
Virtual address            Sv48; bits 63:48 must equal bit 47
Physical address           56 bits; line address PA[55:6]
L1 data cache              32 KiB, 8 ways, 64 sets, 64-byte lines, 8 banks
Load queue                 64 entries
Store queue                48 entries
Store buffer               16 line entries
MSHRs                      16, each with up to 8 merged loads
Writeback buffer           8 lines
DTLB                       48 entries, 4 KiB, 2 MiB and 1 GiB pages
Walker slots               8
Snoop buffer               4 entries
ROB ID                     8 bits
=========================  ====================================================

Layout and netlist runs of the large units may build smaller queues from the
same sources by defining the sizes below. These builds are not products, and
the performance targets apply only at the full sizes. Index and position
widths follow the sizes, so the LQ and SQ positions at the ports narrow with
them.

The defines are listed below.

============  ==========  ==============  ==================================
Define        Full size   Reduced build   Other change in the reduced build
============  ==========  ==============  ==================================
LGH_LQ_N      64          16
LGH_SQ_N      48          12
LGH_SB_N      16          4               Probes reach 3 entries past the
                                          head instead of 8
LGH_MSHR_N    16          4               A prefetch or probe needs 3 free
                                          MSHRs instead of 4
LGH_WB_N      8           2
LGH_TLB_N     48          16
============  ==========  ==============  ==================================

The LQ and SQ alone are laid out at 8 and 6 entries (``LGH_LQ_N=8`` and
``LGH_SQ_N=6`` with the other reduced sizes), because at 16 and 12 entries
they keep about 58,000 cells.

2. Ports
========

All ports are synchronous to the rising edge of ``clk_i``. A struct port uses
the packed type of the same name in ``lgh_pkg``. Every output is driven from a
flop unless the table says *comb*. "Cycle 0" of an interface is the cycle in
which its valid is sampled high.

2.1 Clock, reset and context
----------------------------

The clock, reset and translation-context ports are listed below.

==================  ===  =====  ===============================================
Name                Dir  Type   Meaning
==================  ===  =====  ===============================================
clk_i               in   1      Clock
rst_ni              in   1      Asynchronous reset, active low
core_lsu_ctx_i      in   ctx_t  Memory model (``rvwmo`` set for RVWMO, clear
                                for TSO, section 16), effective privilege of
                                data accesses (U, S or M), SUM, MXR, satp mode
                                (``sv48`` set for Sv48, clear for bare) and
                                ASID
==================  ===  =====  ===============================================

The core changes ``core_lsu_ctx_i`` only in a cycle in which the block holds no
uncommitted memory operation and no operation is being dispatched.

2.2 Dispatch
------------

The dispatch ports are listed below.

=====================  ===  ==================  ===============================
Name                   Dir  Type                Meaning
=====================  ===  ==================  ===============================
core_lsu_disp_valid_i  in   4 x 1               Slot valid
core_lsu_disp_i        in   4 x disp_t          Operation, AMO opcode, FENCE
                                                sets and mode, aq and rl,
                                                SFENCE flags, ROB ID,
                                                instruction address bits
lsu_core_disp_ready_o  out  1                   At least four LQ and four SQ
                                                entries are free
lsu_core_disp_lq_o     out  4 x lq_pos_t        *comb*; LQ position of a load
                                                in that slot
lsu_core_disp_sq_o     out  4 x sq_pos_t        *comb*; SQ position of an SQ
                                                operation in that slot
=====================  ===  ==================  ===============================

Slots are in program order, slot 0 oldest, and any subset may be valid. A
dispatch is accepted in every cycle in which ``lsu_core_disp_ready_o`` is high,
no flush is presented, and at least one slot is valid. The core must not
present a valid slot while ready is low or in a flush cycle, and the block
ignores it if it does.

A load (``MOP_LOAD``) takes one LQ entry. A store, AMO, LR, SC, FENCE or
SFENCE.VMA takes one SQ entry. The positions on ``lsu_core_disp_lq_o`` and
``lsu_core_disp_sq_o`` are the queue tails plus the number of earlier slots in
the same cycle that take that queue. A position carries a wrap bit, and the
core hands it back unchanged at issue, store data and flush.

An AMOCAS (section 17) is dispatched as a group of SQ operations in
consecutive slots of one dispatch cycle. The AMOCAS itself (``MOP_AMO`` with
``AMO_CAS``) comes first, followed by one operand entry (``MOP_CASOP``) for
the sizes B, H, W and D, or by three for Q. A group never spans two dispatch
cycles. A Q group takes all four slots, and ready already requires four free
SQ entries, so a group always fits in the cycle that accepts it. Each slot
carries its own ROB ID, which the block returns unchanged in that entry's
reports. The core gives the operand entries the ROB ID of the AMOCAS. The
``aq`` and ``rl`` bits are taken from the AMOCAS slot, and the other fields
of an operand slot are ignored. Byte and halfword AMOs (Zabha) are ordinary
``MOP_AMO`` entries.

The SFENCE.VMA flags are ``sfence_va`` (rs1 is not x0, so only the page of the
address is flushed) and ``sfence_asid`` (rs2 is not x0, so only the ASID in
store data is flushed, and global entries are kept). The ``pc`` field carries
bits 16:1 of the instruction's address. Only the store-set predictor reads it,
and it has no effect on any value.

2.3 Load issue
--------------

The load issue ports, one per load pipe, are listed below.

=====================  ===  ===============  ==================================
Name                   Dir  Type             Meaning
=====================  ===  ===============  ==================================
core_lsu_ld_valid_i    in   2 x 1            Issue valid
core_lsu_ld_i          in   2 x ld_issue_t   LQ position, base, 12-bit signed
                                             offset, size, sign extension
lsu_core_ld_ready_o    out  2 x 1            Issue accepted when valid
=====================  ===  ===============  ==================================

A load is issued exactly once, after its dispatch, and to either pipe. The
effective address is ``base + sign_extend(imm)``. The size field is 3 bits
wide. A size of B, H, W or D reads 1, 2, 4 or 8 bytes, and ``sign`` selects
sign extension of the result. Q is never a load size, and the core must not
issue a load with it. Ready is low in a cycle that the pipe has reserved for
a replay from the LQ, and in the slot that the pipe skips after a slow result
(section 19.2).

2.4 Store address and store data
--------------------------------

The store ports are listed below. Each port is present once per
store-address pipe, so ``S`` is 2 with ``STORE_PIPE2_EN`` set and 1 with it
clear (section 18). Index ``i`` of a port array belongs to pipe ``i``.

=====================  ===  ===============  ==================================
Name                   Dir  Type             Meaning
=====================  ===  ===============  ==================================
core_lsu_st_valid_i    in   S x 1            Store address issue valid
core_lsu_st_i          in   S x st_issue_t   SQ position, base, offset, size
lsu_core_st_ready_o    out  S x 1            Issue accepted when valid
core_lsu_std_valid_i   in   S x 1            Store data valid
core_lsu_std_i         in   S x st_data_t    SQ position and 64-bit data
=====================  ===  ===============  ==================================

Every SQ operation except FENCE and the operand entries of an AMOCAS group
is issued exactly once on one of the store address ports. Either port takes
every kind of operation, and two operations issued in one cycle may be in
either age order. Port 0 lowers its ready in a cycle that it has reserved for
an SQ replay (a store woken by the walker, or the second half of a store that
crosses a page), and port 1 takes no replays. The size field is 3 bits
wide. For an AMO, LR or SC the offset is zero. An AMO has the size B, H, W or
D, an AMOCAS B, H, W, D or Q, and LR and SC W or D. Q (16 bytes) is used by
AMOCAS alone. For SFENCE.VMA the base is rs1 and the size is D.

Store data is sent exactly once for every store, AMO and SC, for every entry
of an AMOCAS group, and for SFENCE.VMA (the ASID in rs2). It is never sent for
LR or FENCE. Store data and the store address may arrive in either order and
in the same cycle. Store data is always accepted, on either data port and
independently of the port that carried the address. The core must never
send the data of one SQ entry on both data ports in one cycle. The data of a
store narrower than 8 bytes is in the low bytes of ``data``.

The data that each entry of an AMOCAS group carries is listed below. A value
narrower than 8 bytes is in the low bytes.

==================  ========================  ================================
Entry               Size B, H, W or D         Size Q
==================  ========================  ================================
AMOCAS              Swap value                Swap value, low doubleword
First operand       Compare value             Swap value, high doubleword
Second operand      No entry                  Compare value, low doubleword
Third operand       No entry                  Compare value, high doubleword
==================  ========================  ================================

The entries of a group receive their data in any order and at any time
before the group performs, before or after its commit. The group performs
only once every entry holds its data (section 17.2), so the core may send
each value at any time after dispatch.

2.5 Commit and flush
--------------------

The commit and flush ports are listed below.

======================  ===  ========  ========================================
Name                    Dir  Type      Meaning
======================  ===  ========  ========================================
core_lsu_commit_i       in   commit_t  Loads and SQ operations committed this
                                       cycle, 0 to 4 each
core_lsu_flush_valid_i  in   1         Flush valid
core_lsu_flush_i        in   flush_t   First flushed LQ and SQ positions
======================  ===  ========  ========================================

``ld_count`` commits that many loads at the LQ head. The core commits a load
only after its result has been returned without a fault, no earlier than the
second cycle after the cycle in which the result port carried it, and it must
never commit a load for which a squash is being reported with a ROB ID the
same or older. The wait covers a result returned in cycle 3 (section 19.2). ``st_count`` commits that many SQ operations, oldest first. A committed
store becomes senior and is written to the cache in program order. A committed
FENCE, SFENCE.VMA, AMO, LR or SC is marked non-speculative, performs when every
older store has been written, and reports on the ordering completion port.
The core commits a store only after its address has been reported on the store
completion port without a fault, and commits an ordering operation when it is
the oldest instruction in the ROB and commits nothing younger until that
operation has reported on the ordering completion port.

An AMOCAS group is committed as one instruction. All of its entries are
committed in one cycle and counted in ``st_count``, and the core commits the
group only after the AMOCAS has been reported on the store completion port
without a fault. A flush never splits a group, so ``flush.sq`` never points
at an operand entry.

A flush removes every LQ entry at or after ``flush.lq`` and every SQ entry at
or after ``flush.sq``, which become the new tails. The flushed positions must
not be older than any committed entry. Commit and flush may come in the same
cycle, and the commit is applied to older entries first. A flushed operation
never reports on any port after the flush cycle. A result or completion for a
flushed operation that is presented in the flush cycle itself may appear and
must be ignored by the core.

2.6 Results and completions
---------------------------

The result, completion and squash ports are listed below.

==========================  ===  ===============  =============================
Name                        Dir  Type             Meaning
==========================  ===  ===============  =============================
lsu_core_ld_result_valid_o  out  2 x 1            Load result valid
lsu_core_ld_result_o        out  2 x ld_result_t  ROB ID, LQ position, data,
                                                  exception
lsu_core_st_done_valid_o    out  S x 1            Store address done valid
lsu_core_st_done_o          out  S x st_done_t    ROB ID, SQ position,
                                                  exception
lsu_core_ord_done_valid_o   out  1                Ordering operation done
lsu_core_ord_done_o         out  ord_done_t       ROB ID, SQ position, data,
                                                  exception, refetch
lsu_core_squash_valid_o     out  1                Squash and replay request
lsu_core_squash_o           out  squash_t         ROB ID and LQ position of
                                                  the oldest squashed load
==========================  ===  ===============  =============================

There is no ready on these ports. Every issued load reports exactly one result
on one of the two result ports, unless it is flushed first. A load that is
replayed inside the block may return on the other pipe's port, because the
load queue sends replays of even LQ positions to pipe 0 and of odd positions
to pipe 1. The result may come after any number of replays. A result
with ``exc.valid`` set is a fault, and ``data`` is then undefined.

Every store address issue reports exactly once, with or without a fault,
unless flushed first, on the store completion port of the pipe that completes
it. That is the pipe that took the issue, or pipe 0 when the operation
replayed (a DTLB miss, the second half of a store that crosses a page, or a
store held by the store-set predictor), so an operation issued on port 1 may
report on port 0. The reports of the two ports have no order between them. A FENCE and an operand entry
of an AMOCAS group never report there.

Every committed ordering operation reports exactly once on the ordering
completion port. ``data`` is the old memory value for an AMO, the loaded
value for LR, and 0 (success) or 1 (failure) for SC. The B, H and W values of
AMOs are sign-extended to 64 bits, also for the unsigned opcodes. ``refetch``
is set for SFENCE.VMA, and the core must then flush every younger instruction
and fetch again, because a younger load or store may have translated with the
old mapping.

An AMOCAS group reports on the ordering completion port as the table below
gives. The AMOCAS reports first, with the old memory value whether or not
its compare succeeded. Each operand entry then reports once, in SQ order and
at most one a cycle, in cycles after the AMOCAS's report. Each report carries
the entry's own ROB ID and SQ position, and an operand entry never reports a
fault. Every committed SQ operation therefore still reports exactly once.

==================  ========================  ================================
Entry               Size B, H, W or D         Size Q
==================  ========================  ================================
AMOCAS              Loaded value, B, H and W  Loaded value, low doubleword
                    sign-extended
First operand       0                         Loaded value, high doubleword
Second operand      No entry                  0
Third operand       No entry                  0
==================  ========================  ================================

When the AMOCAS reports a fault (sections 10.5 and 10.6), its operand entries
still report, and the high doubleword carried by the first operand entry of
a Q is undefined.

The SQ entry of an ordering operation can be dispatched again from the cycle
of its report on, and those of an AMOCAS group from the AMOCAS's report on,
so a report can name an index that a younger operation holds with the other
wrap bit.

``lsu_core_squash_valid_o`` is high while an executed load that has not
committed must be squashed. A load has executed once it has returned its
result, or once the line of the miss it waited for has been installed (rule
3), so a squash can name a load whose result has not come yet.
``lsu_core_squash_o`` names the oldest such load. The core must flush from
that load, including it, and fetch again. The request stays high, possibly
naming the same load, until the flush removes it.

2.7 Page-table walker
---------------------

The walker ports are listed below.

====================  ===  =========  =========================================
Name                  Dir  Type       Meaning
====================  ===  =========  =========================================
lsu_ptw_req_valid_o   out  1          Walk request valid
ptw_lsu_req_ready_i   in   1          Walk request accepted
lsu_ptw_req_o         out  ptw_req_t  Slot (0 to 7), VPN, ASID
ptw_lsu_rsp_valid_i   in   1          Walk response valid, always accepted
ptw_lsu_rsp_i         in   ptw_rsp_t  Slot, result, page size, PPN, PTE
                                      permission bits D, A, G, U, X, W, R
====================  ===  =========  =========================================

A request holds its value while valid and not ready. The walker answers every
accepted request exactly once, with the slot of the request, in any order and
after any delay. ``result`` is ``PTW_OK`` with a leaf, ``PTW_PAGE_FAULT`` or
``PTW_ACCESS_FAULT``. A leaf of a terapage is returned as a 1 GiB page. The
walker walks with the satp root of the current context and must be reset
together with the block. It may answer a request in the cycle after it is
accepted.

2.8 Registers and error interrupt
---------------------------------

The register ports are listed below.

====================  ===  =========  =========================================
Name                  Dir  Type       Meaning
====================  ===  =========  =========================================
reg_lsu_req_valid_i   in   1          Register access valid
reg_lsu_req_i         in   reg_req_t  Write flag, byte address, write data
lsu_reg_req_ready_o   out  1          Access accepted when valid
lsu_reg_rsp_valid_o   out  1          Response valid, one cycle after accept
lsu_reg_rsp_o         out  reg_rsp_t  Read data, error
lsu_irq_error_o       out  1          Error interrupt, level
====================  ===  =========  =========================================

Every accepted access gets one response in the next cycle. An address that is
not 8-byte aligned or not in the register map returns ``error`` set and read
data 0, and a write to it has no effect. The registers are given in section 8.

2.9 Home node
-------------

The coherence ports are listed below. Message encodings are given in section
6.

=======================  ===  ===========  ====================================
Name                     Dir  Type         Meaning
=======================  ===  ===========  ====================================
lsu_home_req_valid_o     out  1            Request valid
lsu_home_req_o           out  home_req_t   Message, line address, transaction
home_lsu_req_credit_i    in   2 x 1        One credit returned per bit, per
                                           class (bit 0 Get, bit 1 Put)
home_lsu_snp_valid_i     in   1            Snoop valid
home_lsu_snp_i           in   home_snp_t   Message, line address, home tag
lsu_home_snp_credit_o    out  1            One snoop credit returned
home_lsu_rspi_valid_i    in   1            Response-in beat valid
home_lsu_rspi_i          in   home_rspi_t  Message, transaction, grant, beat,
                                           poison, 256-bit data
lsu_home_rspi_credit_o   out  1            One response-in credit returned
lsu_home_rspo_valid_o    out  1            Response-out beat valid
lsu_home_rspo_o          out  home_rspo_t  Message, line, tag, beat, dirty,
                                           poison, 256-bit data
home_lsu_rspo_credit_i   in   3 x 1        One credit returned per bit, per
                                           class (bit 0 snoop response, bit 1
                                           CompAck, bit 2 writeback)
=======================  ===  ===========  ====================================

2.10 Port timing
----------------

Every port except ``clk_i`` is timed against the rising edge of ``clk_i`` at
425 MHz (2,353 ps). The block is timed against the budgets and margins below
at the ASAP7 slow corner for setup and the fast corner for hold.

==================  ==========================================================
Item                Value
==================  ==========================================================
Input delay         706 ps maximum, 50 ps minimum
Output delay        706 ps maximum, -20 ps minimum (every output holds for
                    20 ps after the edge)
Output load         4 fF on every output
Input drive         ``BUFx2_ASAP7_75t_R`` on every input
Clock uncertainty   30 ps for setup, 10 ps for hold
Derate              1.05 late and 0.95 early, on every cell and net delay of
                    data and clock paths
==================  ==========================================================

3. Memory Operations
====================

3.1 Loads
---------

A load presented at the issue port in cycle 0 that hits in the cache, or that
is forwarded entirely from the SQ and SB, returns its result in cycle 3 when
the way predictor names its way, and otherwise in cycle 4, when no bank
conflict, DTLB miss or replay condition occurs (section 19). Forwarding is per byte.
Each byte comes from the youngest older store in the SQ or SB that writes it,
and otherwise from the cache. A load is replayed inside the block, with no
effect at the ports except a later result, when a bank conflict, a DTLB miss, a
cache miss, an older store whose data has not arrived, an older uncompleted
AMO, LR or SC to an overlapping address, or a synonym (two virtual addresses of
one physical address) prevents a correct value.

A load waits for an older store whose address is unknown only when the
store-set predictor names that store (section 14). Otherwise it goes ahead,
and when the store's address turns out to overlap the load after the load has
returned its result, the load is squashed (section 5, rule 5).

3.2 Stores
----------

A store is performed when the block writes it into a line held in M. Committed
stores are performed in program order. Stores to one 64-byte line that are
adjacent in program order are merged in the store buffer and performed
together, which TSO allows. A store's result is visible to the same hart's
younger loads through forwarding from the moment its data and address are both
in the SQ. A store held by the store-set predictor (section 14.2) has no
address in the SQ until its replay. With the second store-address pipe, two
adjacent committed stores of one line can leave the SQ together and are
performed in one line write (section 18.3).

3.3 Ordering operations
-----------------------

FENCE, SFENCE.VMA, AMO, LR and SC perform only after the core commits them and
after every older store has been performed. FENCE then completes. SFENCE.VMA
invalidates the matching DTLB entries, makes every walk in flight stale, and
completes with ``refetch``. An AMO acquires its line in M and reads, computes
and writes it in one operation. LR acquires its line in M, returns its value
and opens a reservation. SC succeeds when the reservation is still valid, and
a successful SC is performed as a store. Any SC clears the reservation. The
AMO opcodes are those of the RV A extension, on 8, 16, 32 and 64 bits
(Zabha), and AMOCAS compares and swaps 8, 16, 32, 64 or 128 bits (Zacas,
section 17). LR and SC are on 32 and 64 bits. The aq and rl
bits have no further effect in TSO mode. Section 16 gives the effect of the
FENCE sets and of aq in RVWMO mode.

4. Translation
==============

With ``ctx.sv48`` set and privilege U or S, every access is translated by the
DTLB. On a miss, the block sends the VPN and ASID to the walker and translates
again with the answer. Up to eight walks are in flight, and a miss on a VPN and
ASID already being walked joins that walk. A miss in the cycle after the answer
may send a walk of its own. The DTLB takes a lookup from each
load pipe and each store-address pipe in every cycle, and misses to one VPN and
ASID in the same cycle share one walk. Machine mode and bare mode are not
translated. The physical address is then the low 56 bits of the effective
address.

Permissions follow the privileged specification. A load or LR needs R, or X
with MXR set. A store, AMO or SC needs R and W. A U page is refused in S-mode
unless SUM is set, and an S page is refused in U-mode. A leaf with A clear, and
a store, AMO or SC to a leaf with D clear, take a page fault, because the block
never sets A or D. Fault answers of the walker are never cached, and every
operation waiting on a walk takes its fault from the one answer.

SFENCE.VMA with neither flag flushes every entry. With ``sfence_va`` it
flushes entries that map the page of the address. With ``sfence_asid`` it
flushes entries of that ASID that are not global. An answer from a walk that
was in flight when the SFENCE.VMA performed, including one arriving in the
same cycle, is not installed, and its waiters translate again.

5. Ordering Rules
=================

The memory order is the order in which loads read their value and stores are
performed. The rules below make it TSO. They are cited as rule 1 to rule 8.
In RVWMO mode section 16.3 replaces rules 1 and 2.

1. A load that has executed but has not committed is squashed when its line
   is invalidated (Inv, FwdGetM, a recall by the home) or evicted. An Inv or
   FwdGetM counts as an invalidation also when the line is answered from the
   writeback buffer or is not held. A way lost to an uncorrectable tag error
   counts as an eviction of every line of its set (section 10.7).
   The check compares line addresses only and never compares data, so a line
   written back with its old value (ABA) still squashes.
2. The oldest uncommitted load is exempt from rule 1 when no FENCE, AMO, LR or
   SC older than it is incomplete, because no older load can still perform
   after it.
3. A load that waited for a miss counts as executed from the moment the line
   is installed. Rule 1 applies to it from then on, and it reads the line as
   installed plus every store of this hart written to the line since. If it
   cannot complete when it reads that line (for example behind an older SC
   to the same bytes), it gives the installed line up, is no longer executed,
   and reads the cache when it replays.
4. A squash and a commit of the same load in the same cycle resolve in favor of
   the commit. No squash is reported for a committed load. A snoop answer
   leaves only after the squash check for its line.
5. A store address that overlaps a younger load that has executed squashes
   the oldest such load. This rule has no exemption.
6. Committed stores are performed in program order, one store-buffer line at a
   time. A pair of stores that left the SQ together (section 18.3) is
   adjacent in program order and performed in one line write.
7. FENCE, SFENCE.VMA, AMO, LR and SC perform only when committed and when every
   older store has been performed. A committed operation is never flushed.
   Younger loads may execute earlier, and rules 1 and 2 keep them correct.
8. Prefetches and ownership probes (section 15) are non-binding. They change
   only which lines the cache holds and in which state. They never perform a
   store, never give a load its value, and never hold a line against a snoop,
   so they have no effect on the memory order.

5.1 Requests that meet
----------------------

The outcome is fixed wherever two requests meet on one address or resource, as
the table gives.

==========================================  ==================================
Case                                        Outcome
==========================================  ==================================
Load and older store, same bytes, store     The load waits for the data and
data not yet arrived                        then forwards it
Load and older store in the SQ or SB, any   The load takes the store's bytes
issue offset                                (no stale value), or is squashed
                                            by rule 5 when the store's
                                            address came later
Load and a committed store moving from the  The load forwards from the SQ or
SQ to the SB in the same cycle              the SB, never neither
Load reading the array in the cycle an      The load is replayed
update writes that row
Load with a value and an invalidation or    Rule 1 and rule 2
eviction of its line
Load committing in the cycle its squash is  The commit wins (rule 4)
detected
Two loads to the same bank and different    The younger load is replayed
sets in one cycle
Snoop and the block's own request on one    The snoop is never queued behind
line                                        the request
Snoop during an outstanding Put             Answered from the writeback
                                            buffer (section 6.4)
Snoop and an arrived grant not yet          The snoop cannot arrive: the home
installed                                   holds the line until CompAck
Snoop and an AMO performing on the line     The snoop waits for the AMO's
                                            write
Snoop and an AMOCAS on its line             The snoop waits for the AMOCAS's
                                            update-pipe operation, as for any
                                            AMO, whether its compare succeeds
                                            or fails
AMOCAS and a younger load of overlapping    The load replays until the AMOCAS
bytes                                       completes, and then reads the
                                            value that the AMOCAS left or a
                                            later one. A load that read the
                                            bytes before the AMOCAS's address
                                            was known is squashed by rule 5
AMOCAS and an LR reservation of the same    The AMOCAS acts on the reservation
hart                                        as any other AMO does, also when
                                            its compare fails
Flush of an AMOCAS group before its         The whole group is removed, and
commit                                      none of its entries reports
Store-buffer drain and an AMOCAS            Cannot meet. The AMOCAS performs
                                            after every older store (rule 7),
                                            and younger stores leave the SQ
                                            only after the group is freed
Snoop and an LR reservation                 The snoop waits at most 32 cycles
                                            from its arrival, then the
                                            reservation is cleared and a later
                                            SC fails
Inv during an Upgrade (AMO or store)        InvAck at once, the Upgrade is
                                            answered with data
Two snoops to different lines               Neither waits for the other
Store-buffer drain and a snoop on one line  Served in update-pipe order; a
                                            drain that finds its line gone
                                            cancels the younger drains, which
                                            retry in order
Fill install and a snoop on one line        Cannot meet (CompAck rule)
Flush and a load miss in flight             The load is dropped and the miss
                                            completes as a prefetch
Prefetch or probe and a demand request on   Section 15.6
one line
Flush and a walk in flight                  The walk completes and fills the
                                            DTLB
Flush and a DTLB miss in the same cycle     The miss can still send a walk,
                                            which completes and fills the
                                            DTLB
SFENCE.VMA and a walk in flight             The answer is not installed
Two misses to one line                      Merged into one MSHR; the order of
                                            their results is free
Commit and flush in one cycle               The commit applies to older
                                            entries first
Two stores in SM in one cycle that overlap  The load takes, per byte, the
a load in LT, either age order              younger of the two that is older
                                            than the load, or is squashed by
                                            rule 5. The two stores need
                                            nothing between them
Store-to-load violations found by both      The oldest violating load is
store pipes in one cycle                    squashed. The predictor trains
                                            on the violation whose load is
                                            older and drops the other
Two store data writes in one cycle          Both are taken, in any order
                                            (never one entry on both ports)
Load parked on an older store's data, and   The load wakes on data from
the data arriving on either data port       either port, also when it arrives
                                            in the cycle the load parks
Pair departing while a load forwards from   The load takes the bytes from the
either store                                SQ or the SB, never neither
Two DTLB misses to one VPN and ASID in one  One walk serves both
cycle
Store-set hold and the held store's older   Released by the address write of
store written by the other pipe             either pipe
SQ replay on pipe 0 while pipe 1 issues     Both proceed in the same cycle
Walker answer in the cycle a new miss       The joining miss takes the answer
joins its walk                              or is woken by it
A store or pair and the youngest SB entry   The store or pair coalesces into
starting to drain in one cycle              the entry only if the entry has
                                            not started to drain, and
                                            otherwise takes a new entry
==========================================  ==================================

6. Coherence Port
=================

6.1 Channels and credits
------------------------

The port has four channels. Every channel is credited, and a sender may send a
message only while it holds a credit of that message's class. A credit
counter resets to zero. After reset, each receiver returns its buffer depth as
credits, one per cycle per class, and then returns one credit for each
message it has taken out of its buffer. A data message of two beats uses one
credit, taken with its first beat. The classes are listed below.

=============  =============  ==========  =====================================
Channel        Direction      Class       Messages
=============  =============  ==========  =====================================
Request        block to home  Get         GetS, GetM, Upgrade
Request        block to home  Put         PutM, PutE, PutS
Snoop          home to block  Snoop       Inv, FwdGetS, FwdGetM
Response in    home to block  Response    Data, UpgradeAck, PutAck
Response out   block to home  Snoop rsp   InvAck, SnoopAck, SnoopData
Response out   block to home  CompAck     CompAck
Response out   block to home  Writeback   WbData (the data of a PutM)
=============  =============  ==========  =====================================

The block returns 4 snoop credits (its snoop buffer) and 8 response-in credits
after reset. The home must return exactly 4 snoop-response credits, all of
them before it sends its first snoop, so that a snoop answer never waits for a
credit. A snoop-buffer entry, and the snoop credit it stands for, is released
only when the snoop-response credit that its answer used has come back. The
block tells that credit from the reset grant by counting, which is why the
grant must be complete before the first snoop.

6.2 Encodings
-------------

The message encodings are listed below.

===========  =======  ===========  ====================================================
Field        Value    Name         Meaning
===========  =======  ===========  ====================================================
req msg      0        GetS         Read permission
req msg      1        GetM         Write permission with data
req msg      2        Upgrade      Write permission for a line held in S
req msg      4        PutM         Evict a dirty line, with WbData following
req msg      5        PutE         Evict a clean exclusive line
req msg      6        PutS         Evict a shared line
snp msg      0        Inv          Invalidate
snp msg      1        FwdGetS      Send data and keep S
snp msg      2        FwdGetM      Send data and invalidate
rspi msg     0        Data         Grant with data, two beats (``grant`` is S, E or M)
rspi msg     1        UpgradeAck   Upgrade granted, one beat
rspi msg     2        PutAck       Put done, one beat
rspo msg     0        InvAck       Invalidated
rspo msg     1        SnoopAck     Snooped line not held
rspo msg     2        SnoopData    Line data, two beats (``dirty`` set if it was M)
rspo msg     3        CompAck      Grant installed
rspo msg     4        WbData       PutM data, two beats (``dirty`` set)
coh state    0 to 3   I, S, E, M   Coherence state
===========  =======  ===========  ====================================================

The transaction field of a request is the MSHR index for a Get and the
writeback-buffer index for a Put, which run from 0 to 15 and from 0 to 7 at
the full sizes (section 1.1). Data, UpgradeAck and PutAck carry the
transaction of the request they answer. A snoop answer carries the ``tag``
and the line of its snoop. CompAck carries the MSHR index in ``tag`` and the
line. WbData carries the writeback-buffer index in ``tag`` and the line. The
line address is PA[55:6].

A Get's transaction lasts until its CompAck has been sent. An MSHR index is
given to a new Get only after the CompAck of its previous grant has been sent,
and no Get or Upgrade is sent for the line of a grant before that CompAck.

6.3 Beats
---------

A line moves as two 256-bit beats, ``beat`` 0 first with bytes 0 to 31 of the
line. Every data beat carries a poison bit. A single-beat message has
``beat`` 0 and its data is undefined. The two beats of one message come in
order on one channel, not necessarily in consecutive cycles. On response out,
beats of different classes may interleave at beat boundaries, and a snoop
answer wins the wires at every beat boundary. On response in, the home may
interleave beats of different transactions.

6.4 Protocol
------------

The L1 states are M, E, S and I. The home node is the ordering point. It
serializes Gets per line and holds a line from a grant until the requester's
CompAck. The block sends CompAck after it has installed the grant (or written
S to M for UpgradeAck), so a snoop never meets a granted line that is not yet
in the cache. An Upgrade from a hart that lost its copy is served as a GetM
with Data. E upgrades to M silently on a store. Every eviction of a valid line
sends a Put (PutM with its data for M, PutE for E, PutS for S). The block keeps
at most one transaction per line.

The block answers snoops as the table gives.

===========  =====================  ===========================================
Snoop        Block state            Answer and new state
===========  =====================  ===========================================
Inv          S, E or M              InvAck, I
Inv          I                      InvAck
FwdGetS      M                      SnoopData dirty, S
FwdGetS      E                      SnoopData clean, S
FwdGetS      S or I                 SnoopAck
FwdGetM      M or E                 SnoopData (dirty for M), I
FwdGetM      S or I                 SnoopAck, I
===========  =====================  ===========================================

The victim of a fill is chosen by pseudo-LRU among the ways that may be
evicted. A way whose line has an Upgrade outstanding, the line of the SB head
and a line held by an AMO or an LR reservation are skipped. At least one way
of every set is always evictable, so an Upgrade, an LR reservation or the SB
head's protection that would bar the last evictable way of a set waits until
another way of that set can be evicted. Without this rule two harts that each
hold one set full of lines with Upgrades outstanding, and that each miss to
the other's lines in the same set, would wait for each other forever.

A snoop that meets a line with an Upgrade outstanding is answered for the S
copy, and the Upgrade is then answered with Data. A snoop that meets a line
whose Put is outstanding is answered from the writeback buffer as if the line
were still held, and the buffer keeps the entry until PutAck.

6.5 Home obligations
--------------------

The block relies on the home node for the following.

1. Gets to one line are serialized, and a line is held from a grant until the
   requester's CompAck.
2. A Put is answered with PutAck, also when it is stale. A Put waits only for
   the messages that the same block still owes on that line (a snoop answer, a
   CompAck), and never for another hart's CompAck.
3. An Upgrade from a hart that is not a sharer is answered with Data granting
   M.
4. Snoops are sent only with a snoop credit, and exactly 4 snoop-response
   credits are returned after reset, before the first snoop.
5. Credits are returned after reset, and the home is reset with the block.

6.6 Snoop latency
-----------------

Every snoop is answered by the first beat of its answer at most 48 cycles after
it arrives, under any mix of AMOs, LR reservations, fills and writebacks. The
budget is 1 cycle of buffering, at most 32 cycles of LR hold, at most 4 cycles
of same-set interlock, 5 cycles from U1 to U5 and 1 cycle to the first beat.

A snoop arrives in the cycle in which ``home_lsu_snp_valid_i`` is high and
waits in the snoop buffer from the next cycle until it enters U0. While it
waits, an LR reservation on its line holds it off. The hold-off is bounded as
follows:

1. The reservation may hold the snoop off in cycles 1 to 32 after its arrival
   and no later. The reservation is cleared at the end of cycle 32, and an SC
   that has not entered the update pipe by then fails.
2. An AMO or an LR does not enter the update pipe while a snoop to its line
   waits, and an LR performed while such a snoop waits opens no reservation.
   A reservation therefore starts only on a line that no snoop waits for.
3. An AMO holds its line only while its own update-pipe operation is in
   flight. An SC holds its line only through its reservation.

7. Faults
=========

Faults are reported precisely. A load reports on its result port, and a store,
AMO, LR, SC or SFENCE.VMA address on the store completion port. ``tval`` is the
effective address. The codes are those of the privileged specification.

==========  ==========================================  =======================
Code        Cause                                       Operations
==========  ==========================================  =======================
4           Load address misaligned                     Load, LR
5           Load access fault                           Load, LR
6           Store/AMO address misaligned                Store, AMO, SC
7           Store/AMO access fault                      Store, AMO, SC
13          Load page fault                             Load, LR
15          Store/AMO page fault                        Store, AMO, SC
==========  ==========================================  =======================

The checks are applied in this order, and the first one that fails is
reported: misalignment (an access not naturally aligned), then the address
range (with translation, bits 63:48 not all equal to bit 47 is a page fault;
without translation, any of bits 63:56 set is an access fault), then the
walker's fault answer, then permission (section 4).

Codes 4 and 6 are raised for every misaligned AMO, LR and SC, and for
misaligned loads and stores only in a build without ``MISALIGN_EN``. With the
option, a misaligned load or store skips the misalignment check, and a split
access is checked half by half with the ``tval`` given in section 13.5.
An AMO or AMOCAS of size H, W, D or Q that is not naturally aligned (on 2,
4, 8 or 16 bytes) therefore takes code 6 in every build, also with
``MISALIGN_EN``.

An AMOCAS is checked for permission as a store, before and apart from its
compare. An AMOCAS to a page without write permission, or with D clear,
takes a store/AMO page fault (code 15) on the store completion port, even
when its compare would have failed.

8. Registers
============

The registers are 64 bits wide at the byte addresses listed below. Reserved
bits read 0 and ignore writes.

======  ============  ======  =================================================
Offset  Name          Access  Contents
======  ============  ======  =================================================
0x00    FEATURE       RO      Bits 3:0 built options (bit 0 store-set
                              predictor, bit 1 prefetcher, bit 2 ECC, bit 3
                              misaligned split); bit 4 RVWMO mode, bit 5
                              Zabha and bit 6 Zacas, each set in every
                              build; bit 7 second store-address pipe;
                              bit 8 way prediction, set in every build;
                              bits 63:32 ``0x4c474831``
0x08    CONTROL       RW      Bit 0 prefetcher enable, bit 1 predictor enable,
                              bit 2 scrub enable, bit 3 error interrupt
                              enable, bit 4 fast path off (section 19.4)
0x10    ECC_STATUS    RW1C    Bit 0 corrected error, bit 1 uncorrectable
                              error, bit 2 tag error, bit 3 poisoned data
0x18    ECC_ADDR      RO      Physical address of the first error logged
                              while ECC_STATUS read 0
0x20    ECC_INJECT    RW      Bit 0 armed, bits 2:1 target array, bits 15:8
                              check-bit flip mask
0x28    ECC_COUNT     RW1C    Corrected errors in bits 31:0
0x30    ECC_UCOUNT    RW1C    Uncorrectable errors in bits 31:0
0x38    ECC_INFO      RO      First error: bits 1:0 array, bits 6:4 way, bits
                              15:8 syndrome
0x40    ECC_FLIP      RW      Flip mask of the data bits (data array) or of
                              tag bits 43:0 (tag arrays) for the injection
0x48    SSP_INTERVAL  RW      Cycles between clears of the store-set tables
                              in bits 31:0, 0 for never; resets to 0x100000
0x50    SSP_WAITS     RW1C    Loads held by a prediction, bits 31:0
0x58    SSP_VIOL      RW1C    Store-to-load ordering violations, bits 31:0
0x60    PF_CONFIG     RW      Bits 3:0 distance in strides, bits 10:8 degree;
                              resets to distance 4, degree 2
0x68    PF_ISSUED     RW1C    Prefetch requests sent to the home, bits 31:0
0x70    PF_DROPPED    RW1C    Prefetch requests dropped, bits 31:0
0x78    PF_USEFUL     RW1C    Prefetched lines later hit by a demand access,
                              bits 31:0
0x80    MODEL         RO      Bit 0 memory model of the context, 1 for
                              RVWMO, as ``core_lsu_ctx_i.rvwmo`` was in the
                              cycle before the one in which the read is
                              accepted
0x88    WP_SLOW       RW1C    L1 hits returned by the slow path, bits 31:0
                              (section 19.4)
======  ============  ======  =================================================

A FEATURE bit of bits 3:0 is set only for an option that is both selected by its build
parameter and built. A CONTROL bit of an option that is not built reads 0 and
ignores writes. CONTROL bit 3 is present in every build. CONTROL bit 4 resets
to 0, and the other CONTROL bits reset to 1. The registers of an
option that is not built (ECC_STATUS to ECC_FLIP for ECC, SSP_INTERVAL to
SSP_VIOL for the predictor, PF_CONFIG to PF_USEFUL for the prefetcher) read 0
and ignore writes. ``lsu_irq_error_o`` is high while ECC_STATUS bit 1 or bit 2
is set and CONTROL bit 3 is set.

The counters saturate at 2^32-1. A write to a counter clears the bits that are
set in its data, and an event in the same cycle is counted after the clear.
Counters add up to four events a cycle.

The ECC target arrays are 0 for data, 1 for the update pipe's tag copy, 2 and
3 for the tag copies of load pipes 0 and 1. A write to ECC_INJECT with bit 0
set arms one injection, and ECC_FLIP holds its data or tag flip mask. The
injection is described in section 10.

9. Reset
========

Reset clears all control state. The cache, the DTLB, the queues, the MSHRs and
every hold are empty or clear after reset, and dirty data is lost. The block
has one reset, and the core, the walker and the home node must be reset with
it, because the home would otherwise still record lines that the block no
longer holds.

While ``rst_ni`` is low every valid and ready output is low and no credit is
returned. In the first cycle after reset the block accepts a dispatch, a load
issue, a store address and a register access. The ready flops reset to 1 and
their outputs are forced low while ``rst_ni`` is low. The block returns its
snoop and response-in credits one per cycle from the first cycle after reset.

10. Error Correction
====================

With ``ECC_EN`` set, every aligned 64-bit data word carries 8 check bits and
every tag entry of each of the three tag copies (the update pipe's and one per
load pipe) carries 7. Both codes are SECDED, and the check bits are held in
RAMs next to the data they cover. Check bits are examined only on valid ways.
Poison (section 10.6) is kept in both builds. Every other rule of this section
applies only with ``ECC_EN`` set.

10.1 Codes
----------

Both codes are extended Hamming codes. The codeword bits are numbered from
position 1. The Hamming check bit ``c[i]`` is placed at position 2^i, and the
data bits fill the remaining positions in ascending order, data bit 0 at
position 3. ``c[i]`` is the XOR of every data bit whose position has bit i
set. The last check bit is the XOR of every data bit and every Hamming check
bit. The two codes are listed below.

=========  ==========  =============  ===============  ========================
Code       Data bits   Hamming bits   Positions used   Overall parity bit
=========  ==========  =============  ===============  ========================
Data       64          ``c[6:0]``     1 to 71          ``c[7]``
Tag        44          ``c[5:0]``     1 to 50          ``c[6]``
=========  ==========  =============  ===============  ========================

The syndrome is 8 bits. Its low bits (6:0 for data, 5:0 for tag) are the XOR
of the stored Hamming check bits with those computed from the stored data,
which is the position of a single flipped bit. Bit 7 is set when the overall
parity of the stored codeword fails. The syndrome classifies a read as listed
below.

==================================  ===========================================
Syndrome                            Class
==================================  ===========================================
0                                   Clean
Bit 7 set, low bits 0               Correctable, the parity bit flipped
Bit 7 set, low bits a used          Correctable, the bit at that position
position                            flipped
Bit 7 set, low bits beyond the      Uncorrectable
used positions
Bit 7 clear, low bits not 0         Uncorrectable
==================================  ===========================================

10.2 Normal operation
---------------------

The update pipe encodes every tag and word that it writes. An operation that
stores only part of a word reads the whole word in U2, merges the store into
the corrected word and writes the whole word with new check bits.

A load checks the tags of its own copy in LM and the word it reads in LW, and
a hit still returns its result 4 cycles after issue. A load checks the word
only when it takes at least one byte from the array. An operation of the
update pipe checks the tags of the update pipe's copy in U1 and the words it
reads in U2, and corrects them in U3.

Every tag compare tolerates one flipped bit. The looked-up tag is encoded, and
a valid way whose stored 51-bit codeword differs from it in at most one bit is
a hit. Two valid ways can never both be near. The tags of two different lines
differ in at least four codeword bits, and a line is never held in two ways,
because a way whose tag the update pipe cannot read is invalidated by the first
operation that finds it, at the latest in the cycle of that operation's own
write (section 10.7). A snoop, drain, atomic or
install therefore never misses a line it holds because of a single-bit tag
error, and a load never sends a Get for a line already held for that reason.

10.3 Errors found by loads
--------------------------

A load never corrects data and never logs an error. It asks for a scrub of the
set and way (section 10.4), and unless it completes as listed below it is
parked and replayed after a scrub completes. Its result is delayed and not
otherwise affected.

====================================  =========================================
Found in LM or LW                     Load
====================================  =========================================
Tag at distance one in the hit way    Completes as a hit and asks for a scrub
Correctable word                      Parked, asks for a scrub
Uncorrectable word                    Parked, asks for a scrub
Tag error in another valid way, and   Completes as a hit and asks for a scrub
a hit
Tag error in a valid way, and no hit  Parked, asks for a scrub, sends no Get
====================================  =========================================

After the scrub, the replay finds the word corrected, the line refetched or the
line poisoned, and completes, misses or faults accordingly. A load that takes
bytes from a poisoned line faults (section 10.6) whatever the check finds.

10.4 Scrubs
-----------

A scrub repairs one way of one set. Requests come from the load pipes and from
update-pipe operations that leave an error behind. They wait in a scrub queue
of 4 entries. A request for a set and way that is already queued is merged
into that entry, so repeated errors in one line cost one scrub. A request for
the set and way of a scrub that has left the queue is merged into that scrub
until the cycle after its U4, because the load read the way before the scrub
wrote it. A request that finds the queue full is dropped. Its load is still woken by the next scrub to
complete, replays and asks again.

The update pipe takes scrubs below SB drains and above prefetch requests. A
scrub reserves a writeback entry and a Put credit in U0 like an install, and
it reads the update pipe's tag copy and all eight words of the way. It then
does what the table gives, in U4.

====================================  =========================================
Found by the scrub                    Action
====================================  =========================================
Way invalid                           Nothing
Tag of the update pipe's copy clean   The tag is written again to all three
or correctable                        copies with new check bits
Tag of the update pipe's copy         The way is invalidated in every copy,
uncorrectable                         with no Put (section 10.7)
Correctable word                      The corrected word is written back
Uncorrectable word, line in S or E    The line is evicted with PutS or PutE,
                                      and the invalidation is broadcast for
                                      the ordering rules. A line with an
                                      Upgrade or GetM outstanding is left as
                                      it is, because its install replaces the
                                      data (section 10.7)
Uncorrectable word, line in M         The line is poisoned and stays in M
====================================  =========================================

A scrub of a line in S or E with no Upgrade or GetM outstanding lists the
line in the writeback buffer from its U2, before its words are checked, and
gives the entry back in U3 when it keeps the line. A request for the line made in those cycles waits and then retries,
as it does behind a writeback that retires.

A scrub completes in U4 in every case, including a dropped line. Completion
wakes every load parked for a scrub, in either load pipe. While CONTROL bit 2
(scrub enable) is clear, no scrub is started, requests are still queued, and a
load parked for a scrub waits until the bit is set again.

10.5 Errors found by update-pipe operations
-------------------------------------------

Snoops, atomics, installs and drains correct in line. A correctable word is
used corrected, and when the line stays valid in its way the corrected word is
written back in the same U4 write. A correctable tag in the update pipe's copy
is used corrected and a scrub is asked for, which rewrites all three copies.
The outcome of an uncorrectable error depends on the operation, as the table
gives.

====================================  =========================================
Uncorrectable error found by          Outcome
====================================  =========================================
FwdGetS or FwdGetM with data          SnoopData carries poison on both beats.
                                      A line left in S is poisoned, and a
                                      scrub is asked for
AMO or LR reading the word            Not performed, nothing is written, and
                                      the operation faults with a store/AMO
                                      access fault (AMO) or a load access
                                      fault (LR). A scrub is asked for
Drain or SC merging into the word     The store is performed, and the line is
                                      poisoned and becomes M
Eviction of a dirty victim            WbData carries poison on both beats
Tag of a valid way, update pipe's     The way counts as not matching and is
copy                                  not chosen as a victim. It is
                                      invalidated in the operation's own U4
                                      as a lost way (section 10.7)
====================================  =========================================

An uncorrectable word elsewhere in a line that an atomic or a store writes
poisons the line as well.

Every update-pipe operation checks the tags of all eight ways of its set in
U1. This includes prefetches, probes, scrubs and a drain that fails in U2.
Each valid way whose tag in the update pipe's copy is uncorrectable is set to
I in the U4 of that operation, in the same cycle as the operation's own write.
The set is broadcast as lost in that cycle, and one event is logged for the
operation with the lowest-numbered lost way, the stored tag bits and its
syndrome. The operation is not delayed, and a snoop still answers in U5 after
the squash check of rule 4. An install that chooses such a way as its free way
writes its own line there instead, and the loss is logged in the same way.

10.6 Poison
-----------

Poison is kept per line in flops next to the coherence state, in both builds.
A line is poisoned when it is installed from a Data response with the poison
bit set on either beat, and, with ``ECC_EN``, when an uncorrectable error in
it is handled as in sections 10.4 and 10.5. The flag is cleared only when the
way is installed again. Its effects are listed below.

====================================  =========================================
Operation on a poisoned line          Effect
====================================  =========================================
Load taking a byte from the array     Load access fault (code 5), ``tval`` the
                                      effective address
Load reading the fill buffer of a     Load access fault (code 5)
poisoned fill
Load served entirely by forwarding    No effect
Store                                 Performed, and the line stays poisoned
AMO, LR or SC                         Not performed, nothing is written, and
                                      it faults with a load access fault (LR)
                                      or a store/AMO access fault (AMO, SC).
                                      An SC without a valid reservation
                                      fails, with no fault
SnoopData or WbData                   Poison set on both beats
====================================  =========================================

A poisoned fill is never installed as clean data, so this holds for the
minimal build as well.

10.7 Ways lost to tag errors
----------------------------

A way is lost when an update-pipe operation or a scrub finds it valid with an
uncorrectable tag in the update pipe's copy (sections 10.4 and 10.5). The way
is invalidated in the U4 of that operation, in the state flops that all three
tag copies share, so a load never hits it afterwards even though the load
pipes' own copies of its tag may still be clean. A load that reads the set in
the cycle of that write sees a write collision and replays.

A lost way sends no Put, because its line address is unknown. For the same
reason the loss is treated as an eviction of every line of the set. Every
executed, uncommitted load whose line lies in the set is squashed under rule
1, and an LR reservation on a line of the set is cleared. The home still
records the block as holding that line. A later snoop to it is answered as for
a line not held, with InvAck for Inv and SnoopAck for FwdGetS and FwdGetM. A
later miss to it sends a Get. With ``ECC_EN`` the home must serve a Get from a
block that it records as holding the line as if the block held nothing, and it
must take data from memory when the recorded owner answers SnoopAck. An
Upgrade is therefore answered with Data granting M, and the block installs
that data over its copy of the line when the copy is still valid. Data of a
line that was in M is lost, and the error interrupt reports it.

10.8 Logging
------------

Only the update pipe logs, once per operation that finds an error. An error
found by a load is logged by the scrub that repairs it, and an error in a load
pipe's tag copy is logged with the syndrome and array that the load reported.
An operation that matches a tag at distance one and asks for a scrub leaves
the logging of that tag to the scrub, except an install, which rewrites the
tag itself and logs it.
The effect of one operation on the registers of section 8 is listed below.

====================================  =========================================
Operation found                       Registers
====================================  =========================================
At least one correctable error        ECC_STATUS bit 0, ECC_COUNT plus 1
At least one uncorrectable error in   ECC_STATUS bit 1, ECC_UCOUNT plus 1
data or tag
A way invalidated or overwritten for  ECC_STATUS bits 1 and 2
an uncorrectable tag
A line poisoned (fill or error)       ECC_STATUS bit 3
====================================  =========================================

When ECC_STATUS reads 0 before the operation, ECC_ADDR and ECC_INFO record its
first error. The order is the update pipe's tag, then a load pipe's tag, then
the words in address order, then the poisoned fill. ECC_ADDR is the physical
address of the word (bits 2:0 zero) for a data error and the line address
(bits 5:0 zero) for a tag error and a poisoned fill. A tag address is built
from the corrected tag, or from the stored tag bits when uncorrectable.
ECC_INFO holds the array (0 data, 1 to 3 tag copies as in section 8), the way
and the syndrome. A poisoned fill records array 0, the way it fills and
syndrome 0. ECC_STATUS bits 1 and 2 raise
``lsu_irq_error_o`` while CONTROL bit 3 is set, and writing 1 to them clears
it.

10.9 Error injection
--------------------

A write to ECC_INJECT with bit 0 set arms one injection into the array named
by bits 2:1. The next write into that array takes it, and then bit 0 reads 0.
The flips are applied by XOR to the value as written, after encoding, so the
array holds a codeword with exactly the chosen bits inverted. The injection
stays armed until a write of that array occurs. Writing ECC_INJECT with bit 0
clear disarms it. The writes that take an injection are listed below.

======================  =======================================================
Array                   Write and flips
======================  =======================================================
0, data                 Any U4 write of one or more data words (install, drain,
                        AMO, SC, write-back of a corrected word). The lowest
                        addressed word written takes ECC_FLIP on its 64 data
                        bits and ECC_INJECT bits 15:8 on its 8 check bits
1 to 3, tag copies      Any U4 tag write (install, scrub). Only the selected
                        copy takes ECC_FLIP bits 43:0 on the tag and ECC_INJECT
                        bits 14:8 on its 7 check bits. Bit 15 is ignored
======================  =======================================================

When both masks are zero, bit 0 of the data word or of the tag is flipped, so
that arming alone places a correctable error. Otherwise one set bit in the two
masks together gives a correctable error, and two set bits an uncorrectable
one. A
store drain of a single byte writes the whole word, so a test can place an
error in any word by arming an injection and storing to that word.

The injection is decided one cycle before the array write, from the values
that ECC_INJECT and ECC_FLIP hold in that cycle. A register write in the
cycle before a U4 write therefore takes effect from the next array write on,
so arming then lands on the following write, and disarming then leaves that
write still injected.

11. Build Options
=================

Five parameters of ``lgh_lsu`` select options. The default build sets all of
them, and the minimal build clears all of them. Every option is built, so the
default build reads 0xf in FEATURE bits 3:0 and 1 in bit 7, and the minimal
build reads 0 in those bits.
The store-buffer ownership probes and the poison flag of each line are part of
the base design and are present in both builds.

=================  ==========================================
Parameter          Effect when clear
=================  ==========================================
STORE_SET_EN       No memory-dependence predictor
PREFETCH_EN        No stride prefetcher
ECC_EN             No check bits and no ECC registers
MISALIGN_EN        Misaligned accesses fault
STORE_PIPE2_EN     One store-address pipe, one store data port,
                   one store completion port, and one store a
                   cycle from the SQ to the SB (section 18)
=================  ==========================================

12. Performance
===============

The figures that the block is designed to meet are listed below. Measured
figures are in the README, each with the make target that measured it.

==============================  ===============================================
Figure                          Target
==============================  ===============================================
Load-to-use on a hit            4 cycles, including SQ and SB forwarding.
                                3 cycles on a hit whose way is predicted
                                (section 19)
3-cycle hits                    At least 95 % of the L1 hits of the sustained
                                load figure that return in cycle 3 or 4, in
                                both builds (section 19.5)
Snoop arrival to first beat     48 cycles at most
Sustained loads                 1.6 per cycle, random 8-byte loads to an
                                L1-resident footprint, one store committed per
                                four loads, in both builds
Sustained stores                1.8 per cycle with ``STORE_PIPE2_EN``, a
                                stream of 8-byte stores to consecutive
                                addresses in L1-resident lines held in M,
                                issued two a cycle with their data and
                                committed as they complete. Measured and
                                reported in the minimal build
Clock                           425 MHz at the ASAP7 slow corner
==============================  ===============================================

13. Misaligned Accesses
=======================

With ``MISALIGN_EN``, loads and stores that are not naturally aligned are
performed in hardware. A misaligned AMO, LR or SC always raises its misaligned
exception. Without the option, every misaligned load and store faults as
section 7 gives.

13.1 Split rule
---------------

An access whose bytes lie in one aligned 8-byte word (``VA[2:0] + size <= 8``)
is performed as one access, exactly as an aligned access of the same size, and
costs nothing extra. An access that crosses the end of its word is split into
two halves. The first half runs from the effective address to the end of its
word. The second half starts at the next word, whose address is
``(VA[63:3] + 1) * 8``, and holds the remaining bytes. The accesses that split
are listed below.

=====  =========================  ===================================
Size   ``VA[2:0]`` of a split     Bytes in the second half
=====  =========================  ===================================
H      7                          1
W      5, 6, 7                    1 to 3
D      1 to 7                     1 to 7
=====  =========================  ===================================

Each half lies in one word, so in one bank word, one line and one page. The
second half is in another line when ``VA[5:3]`` is 7, and in another page when
``VA[11:3]`` is all ones.

13.2 Split loads
----------------

The load pipe that accepted the load runs the first half as an ordinary
access: bank read, DTLB lookup, forwarding search and miss handling. When
every byte of the first half is available, its bytes are written into the LQ
entry instead of a result, and the LQ replays the load for its second half on
the pipe that serves its LQ position (section 2.6). The second pass translates
its own address, reads its own word, forwards from older stores and may miss,
park and replay like any load. It merges its bytes with those held in the LQ
and returns one result. Each half may take bytes from different older stores,
so a split load can be forwarded from two stores, one covering each half, or
from any mix of stores, store-buffer entries and cache data.

13.3 Split stores
-----------------

The store pipe translates the first half. When the second half is in the same
page, its physical address is the next word of the first half's page, and the
store completes in one pass. When the second half is in another page, the SQ
replays the store through the store pipe, which translates the second half's
page on its own. The completion port reports the store once, after both
halves are translated or when either half faults.

The SQ entry holds the physical word address and byte mask of both halves and
one data word whose bytes are placed in the lanes of their addresses.
Forwarding searches and the store-to-load ordering check compare both halves.
A committed split store leaves the SQ head in two hand-offs to the SB, first
half then second half, with no other store between them.
The halves join one SB entry when they are in one line and the usual
coalescing rule allows it, and take two SB entries otherwise.

13.4 Memory model
-----------------

An access that is not split is single-copy atomic, as an aligned access is.
A split access is performed as two accesses, as RVWMO and Ztso both allow.
The reference model and the TSO checker treat it as follows.

1. A split store is two stores in program order, the first half before the
   second half. Each half is single-copy atomic. Another hart may observe the
   first half without the second, and never the second half without the
   first. When both halves are written by one SB drain, they become visible
   in the same cycle.
2. A split load is two loads in program order, the first half before the
   second half. Each half is single-copy atomic. In TSO mode both halves are
   ordered after every older load and before every younger load of the hart,
   as TSO orders any two loads. In RVWMO mode only the order of the two halves
   holds, and section 16.3 orders them against other loads. A split load may therefore return a first half that is older
   than its second half. It never returns a remote store to its first half
   together with an older value of its second half when the remote hart wrote
   the second half first.
3. A store and a younger split load of the same hart forward per byte, so the
   load always sees every byte of every older store of its own hart.

13.5 Faults
-----------

A split access checks its first half before its second half. The first
fault found is reported, and the order of the checks within a half is that of
section 7 without the misalignment check. The fault address (``tval``) is the
address of the first byte of the access that lies in the faulting page. A
fault of the first half reports the effective address. A fault of a second
half that lies in another page reports the second half's first byte,
``(VA[63:3] + 1) * 8``. A second half that crosses out of the valid range
(bits 63:48 not all equal to bit 47 with translation, any of bits 63:56 set
without translation) takes the page or access fault of section 7 with that
same address.

A faulting access has no effect. A split load that faults in either half
returns only the fault, and the bytes held from its first half are dropped. A
split store that faults in either half is never committed by the core, so
neither half is written and neither is seen by forwarding.

13.6 Cost
---------

The cost of each kind of access is listed below. Cycles are counted from the
issue cycle, with both halves hitting and no other load in the pipes.

===============================  ==============================================
Access                           Cost
===============================  ==============================================
Misaligned within one word       None. Result as for an aligned access
                                 (section 19)
Split load                       One replay of its LQ pipe, which holds off one
                                 issue cycle of that pipe. Result in cycle 10
Split store, one page            None in the store pipe. Two SQ-to-SB hand-off
                                 cycles
Split store across a page        One replay of the store pipe, which holds off
                                 one store issue cycle. Two SQ-to-SB hand-off
                                 cycles
===============================  ==============================================

13.7 Interactions
-----------------

A split load counts as executed on the first half's line from the cycle in
which its first half is written into the LQ, and on both lines once its result
has been returned (or once the second half's fill is installed, by rule 3 of
section 5). The outcomes where a split access meets another event are listed
below.

==========================================  ===================================
Event                                       Outcome
==========================================  ===================================
Inv or eviction of the first half's line    The first pass runs again, with no
while the first pass is in LT, LM or LW     squash
Inv or eviction of the first half's line    Squash by rule 1, which may name
after the first half is held                the load before its result. Rule 2
                                            exempts the oldest load
Inv or eviction of the second half's line   No effect. The second pass reads
before the second pass reads it             the line after the Inv
Inv or eviction of either line after the    Squash by rule 1
result
Older store address that overlaps a held    Squash by rule 5. Both halves of
first half or a returned split load         the store are compared with both
                                            halves of the load
Older store that overlaps a half in flight  The half forwards from it, waits
                                            for its data, or is checked as in
                                            section 5
Flush of the load between its halves        The entry and its held bytes are
                                            dropped, and no result is returned
Squash of the load between its halves       The core flushes from the load and
                                            issues it again, which starts from
                                            the first half
Flush of a split store between its passes   The store is dropped, and no
                                            completion is reported
Snoop between the SB hand-offs of a split   The first half may be written and
store                                       seen before the second half (item
                                            1 of section 13.4)
==========================================  ===================================

14. Store-Set Predictor
=======================

With ``STORE_SET_EN``, the store-set predictor (``lgh_ssp``) holds back a load
that has been caught reading ahead of an older store to the same bytes, until
that store's address is known. The stores of one set are also kept in order,
so that a store's address is written into the SQ only after the address of the
previous store of its set. It contains a store-set ID table (SSIT) and a
last-fetched-store table (LFST). An SSIT entry is a valid bit and a 6-bit
store-set ID. The LFST has one entry per store-set ID, holding a valid bit and
the SQ position of the youngest dispatched store of the set whose address is
not yet known. A prediction only delays a load or a store and never changes a
value.

The figures of the predictor are listed below.

==============================  ===============================================
Item                            Value
==============================  ===============================================
SSIT                            1,024 entries, 16 cleared per cycle
LFST                            64 entries
SSIT index                      ``pc[9:0] ^ {4'b0, pc[15:10]}``
Prediction in place             2 cycles after the dispatch cycle
Sweep                           64 cycles
Training write                  Within 4 cycles after the violation
==============================  ===============================================

14.1 Lookup at dispatch
-----------------------

Every load and store of an accepted dispatch looks up the SSIT entry at the
index computed from its ``pc`` field (bits 16:1 of the instruction address).
A load or store whose entry is valid, and whose set has a valid LFST entry, is
predicted to wait for that store. A store whose entry is valid then becomes
the last store of its set, and the LFST entry of that set is loaded with the
store's SQ position. Within one dispatch, a load or store sees the stores of
earlier slots of the same dispatch. AMO, LR, SC, FENCE, SFENCE.VMA and the
operand entries of an AMOCAS group neither look up nor update the tables, so
no operation ever waits for one of them.

Dispatch is never held by the predictor. A prediction is in place from the
second cycle after its dispatch cycle, so a load issued in the cycle after its
dispatch is not held. A store address is checked in ST, one cycle after its
issue, which is never before its prediction is in place. A load or store
dispatched in a flush cycle (which is not accepted) or in the cycle before a
flush gets no prediction, and a store dispatched in the cycle before a flush
does not update the LFST.

14.2 Waiting and release
------------------------

A load that has a prediction and is issued or replayed while its predicted
store's address is unknown neither reads the cache nor returns a result. A
replay that reads the fill buffer of its miss is not held. It
parks in the LQ until the store's address is written into the SQ, and then
replays like any parked load and completes. The address is written when the
store leaves the store pipe without a DTLB miss and without a hold, with or
without a fault. A store address that misses the DTLB or is held releases the
load only at its replay. This
is the one case in which a load waits for an older store whose address is
unknown (section 3.1).

A flush that removes the predicted store also removes every load that waits
for it, because the store is older. A store commits only after its address is
known, so a committed store never holds a load. A load dispatched after its
predicted store has been flushed, has committed or has its address is never
held by that store.

A store that has a prediction is held when its address reaches SM while its
predicted store's address is unknown. A held store is written into the SQ
without a known address, like a store that missed the DTLB. It does not
complete, does not search the LQ, does not forward, and releases no load or
store that waits for it. The SQ replays it through the store pipe once the
wait ends, and the replay translates, writes, searches and completes as any
store address does. A DTLB miss or a fault of the store takes precedence over
the hold. The wait of a store ends when the predicted store's address is
written, as for a load, when a sweep runs, and while CONTROL bit 1 is clear.
A flush that removes the predicted store also removes the held store. A store
held in this way is not counted in SSP_WAITS.

Each store waits only for an older store, so a chain of waits always ends at
a store that does not wait, and held stores cannot deadlock. A load that waits
for the youngest store of its set is released only after every older store of
the set that was dispatched after the training has its address.

While CONTROL bit 1 is clear no load parks on a prediction, no store is held,
and a load already parked is released by its store's address as usual.
Lookups, training and both counters continue.

14.3 Training
-------------

A store-to-load ordering violation (rule 5) trains the predictor. The pair
trained is the store whose address found the violation and one overlapping
younger load that had executed, the oldest one in the LQ when there are
several there. Their SSIT entries, as read at
their dispatch, decide the update, as the table gives.

=====================  =====================  =================================
Load entry             Store entry            Update
=====================  =====================  =================================
Invalid                Invalid                Both get the new ID
                                              ``s[5:0] ^ {2'b0, s[9:6]}``,
                                              where ``s`` is the store's index
Valid                  Invalid                The store gets the load's ID
Invalid                Valid                  The load gets the store's ID
Valid                  Valid, other ID        Both get the smaller ID
Valid                  Valid, same ID         None
=====================  =====================  =================================

A violation found while a previous update is still being written, or during
a sweep, does not train. It is still counted.

14.4 Clearing
-------------

An LFST entry is cleared when its store's address is written into the SQ,
when its store is flushed, and when a sweep starts. A held store does not
clear it. The store's commit needs no separate clear, because its address is
always known first.

A sweep clears the whole LFST in its first cycle and the SSIT in 64 cycles.
While a sweep runs, every lookup finds no set, the LFST stays empty, and
violations do not train. A sweep runs in the cycles 0 to 63 after reset, where
cycle 0 is the first cycle after reset, so a load dispatched in cycle 64 or
later can be predicted. Dispatch is not held during the sweep (section 9).

With SSP_INTERVAL not 0, a sweep starts whenever SSP_INTERVAL cycles have
passed since the end of the previous sweep. A change of SSP_INTERVAL restarts
the count. With SSP_INTERVAL 0 only the sweep after reset runs. The reset
value is ``0x100000``.

14.5 Counters
-------------

SSP_WAITS counts the loads parked on a predicted store, at most once per load
and dispatch. SSP_VIOL counts the store-to-load ordering violations, one for
every store address that finds at least one overlapping younger load that has
executed. It counts with CONTROL bit 1 set or clear. Each violation raises
exactly one squash, unless an older squash or a flush removes its load first.

14.6 Trained loop
-----------------

Consider a loop of at least 16 iterations in which each iteration has one
store and then one load of the same 8 bytes, with the same ``pc`` values in
every iteration and different SSIT indexes for the store and the load. The
store address is issued 20 or more cycles after the store's dispatch and the
load 2 to 4 cycles after its own dispatch, store data comes with the store
address, and the core dispatches an iteration only after the previous one has
committed. Started after the sweep, with CONTROL bit 1 set and the predictor
not yet trained on these ``pc`` values, the loop takes at most one squash, in
its first iteration. With CONTROL bit 1 clear it takes a squash in at least
half of its iterations. In both runs SSP_VIOL rises by the number of squashes
that store addresses cause.

The loop also keeps to this figure with four iterations in flight. Its first
iteration runs alone as above, and the core then dispatches the next 32
iterations four at a time, each group only after the previous one has
committed. The four iterations of a group store and load the same 8 bytes, and
each store address is issued 20 to 40 cycles after its dispatch, so the
addresses of a group are issued out of order. With CONTROL bit 1 set the loop
takes at most 2 squashes in all, and with the bit clear a squash in at least
half of its iterations. SSP_VIOL rises by at least the number of squashes,
because an older squash can remove the load of a later violation.

When a group of four runs before any training, none of its stores is in the
LFST. Each store address that arrives before the addresses of all older stores
of the group can then squash a load, so such a group can take up to four
squashes. The figure above does not cover this case.

15. Prefetcher and Ownership Probes
===================================

Two non-binding requesters share the lowest-priority source of the update
pipe. The stride prefetcher (``PREFETCH_EN``) watches demand loads and store
addresses and asks for the lines that a stream will reach next. The ownership
probes let the store buffer ask for the lines of younger entries while its
head waits for ownership, so that the misses of a full store buffer overlap.
The probes are part of the store buffer and are present in both builds.

A prefetch or probe is looked up in the update pipe like any other operation
and asks the MSHR file for a transaction only when the lookup shows that one
is needed. It never writes the arrays and never performs a store, and a
dropped prefetch is not retried. A line that it brings in is an ordinary
line from its install on.

15.1 Lookup and request
-----------------------

The update pipe takes a prefetch or probe only in a cycle in which no other
source presents a request, and a probe goes ahead of a prefetch. The
operation reads the tag state of its line in U1, and in U2 it asks the MSHR
file for the request given below.

==============  ==================  =========================================
Requester       Line state in U1    Request
==============  ==================  =========================================
Read stream     I                   GetS
Read stream     S, E or M           None
Write stream    I                   GetM
Write stream    S                   Upgrade
Write stream    E or M              None
Probe           I                   GetM
Probe           S                   Upgrade
Probe           E or M              None
==============  ==================  =========================================

The MSHR file refuses the request, and nothing is sent, when an MSHR or a
writeback-buffer entry for the line is busy, when a load pipe opens an MSHR
for the line in the same cycle, when the reserve of section 15.5 would be
broken, or when a GetM or Upgrade would bar the last evictable way of the set
(section 6.4). An accepted request opens an MSHR that behaves as any other,
and its grant is installed with no store performed. A probe's line is written
later by the ordinary drain of its store-buffer entry.

15.2 Stride prefetcher
----------------------

The prefetcher holds 16 streams. A stream is keyed by the 4 KiB physical page
of its accesses and records the last line index in the page, a stride in
lines, a confirmation flag, a write flag and the position of its prefetches.
It is trained by the physical address of every demand load that leaves LW
with a translation and without a fault, and of every store, AMO and SC address
that a store pipe writes into the SQ with a translation and without a fault.
Both store pipes of the default build train it. At most one access a cycle
trains the table. When several are offered, the load pipes and the store
pipes take turns, and the others are not used for training.

An access to a page that no stream holds takes a stream, replacing the streams
in round-robin order, with its stride cleared. An access to the line last
recorded changes nothing. An access to another line of the stream's page
compares the distance from the last line with the stride. An equal distance
confirms the stride, and any other distance becomes the new stride, clears
the confirmation and discards the prefetches the stream had planned. A stream
is trained once a stride has been confirmed, that is after three accesses to
lines of one page at equal, nonzero spacing. A store address sets the write
flag of its stream, and a write stream requests GetM (or Upgrade) in place of
GetS.

A trained stream runs ahead of its demand accesses by up to ``distance``
strides. Each confirming access lowers the stream's lead by one stride. When
the lead reaches zero, the next prefetch restarts one stride beyond the
access. The stream then plans up to ``degree`` prefetches, each one stride
beyond the previous, until the lead equals ``distance``. For example, with
distance 4 and degree 2, a stream trained on lines 0, 1 and 2 prefetches lines
3 and 4, and its access to line 3 adds lines 5 and 6. A prefetch is never made
outside the page of the stream, and a stream stops at the page boundary. The
prefetcher offers one planned prefetch a cycle to the update pipe.

The PF_CONFIG fields are listed below.

=======  =========  ======  ===================================================
Bits     Field      Reset   Meaning
=======  =========  ======  ===================================================
3:0      distance   4       Strides ahead of the last demand access; 0 stops
                            prefetching
10:8     degree     2       Prefetches planned per confirming access; 0 stops
                            prefetching
=======  =========  ======  ===================================================

While CONTROL bit 0 is clear the prefetcher neither trains nor offers
prefetches, and a prefetch already offered to the update pipe still
completes. A new distance applies at once, and a new degree from the next
confirming access.

15.3 Prefetch counters
----------------------

Every prefetch that the prefetcher offers to the update pipe is counted once,
in PF_ISSUED or in PF_DROPPED, when it reaches U2. An event reaches its
counter two cycles after it occurs. Probes are not counted. The counters are
listed below.

===========  ==================================================================
Counter      Event
===========  ==================================================================
PF_ISSUED    The MSHR file accepted the prefetch's GetS, GetM or Upgrade
PF_DROPPED   The lookup found the line held with enough permission, or the
             MSHR file refused the request
PF_USEFUL    A demand access reached a line that is still in the list of
             useful candidates
===========  ==================================================================

The list of useful candidates holds the lines of the last 16 issued
prefetches. Every access that could train a stream (section 15.2) is compared
with the list, also while CONTROL bit 0 is clear. A match removes the line
from the list and is counted once, also when the access is a miss that merges
into the prefetch's MSHR before the grant. Every match is counted, up to four
in one cycle. A line that the update pipe invalidates or evicts leaves the
list uncounted.

15.4 Ownership probes
---------------------

The store buffer waits for ownership from the cycle after a drain fails in
U2 until the failed entry's store is written or the entry is presented for
drain again. While it waits, each of up to eight entries that follow the
head sends one probe. Probes go out oldest first, at most one a cycle. When
the head advances, every entry may send a probe again the next time the
store buffer waits. A probe asks for its line as section 15.1 gives, so a
line already held in M or E is never requested. The head itself never
probes, because it sends its own ownership request.

When a younger entry reaches the head while its probe's GetM is outstanding,
the head's ownership request takes the MSHR over, and the install performs
the head's store as for any head request. When its probe's Upgrade is
outstanding, the head waits for that MSHR to retire and then drains.

15.5 Demand reserve
-------------------

A prefetch or probe must never delay a demand request for a resource. The
reserve kept for demand misses is listed below.

=======================  ======================================================
Resource                 Rule
=======================  ======================================================
MSHRs                    A load miss opens an MSHR only while at least two
                         are free, so the last free MSHR stays for the SB head
                         or an atomic. A load miss is refused for room only
                         when fewer than two are free, counted after the MSHR
                         that pipe 0 opens in the same cycle. The SB head or
                         an atomic opens an MSHR whenever one is free, and a
                         head refused for room asks again as soon as one is.
                         A prefetch or probe opens an MSHR only while at least
                         four are free. Loads alone therefore hold 15 misses,
                         and the miss of the SB head or an atomic takes the
                         16th
Get credits              A non-binding Get is sent only while no demand Get
                         waits and the block holds at least two Get credits,
                         so one credit stays for a demand miss. No credit is
                         kept back until the block has first held two
Evictable ways           A probe's or write stream's GetM or Upgrade bars its
                         line from eviction until its install, and is refused
                         when the set would reach the limit of section 6.4
Snoops                   A prefetch or probe never holds a line, and a snoop
                         is answered as the table of section 6.4 gives
=======================  ======================================================

A Get counts as non-binding while its MSHR was opened by a prefetch or probe
and no load has merged into it and no SB head or atomic has asked for its
line. The install of a prefetched or probed line reserves its CompAck credit,
writeback entry and Put credit in U0 as any install does. A prefetch or probe
in U1 to U4 holds off a later operation on the same set for at most 4 cycles,
which is the same-set interlock of the snoop budget (section 6.6).

15.6 Requests that meet
-----------------------

The outcome where a prefetch or probe meets another request on its line is
given below.

===========================================  ==================================
Case                                         Outcome
===========================================  ==================================
Line held in M or E (or S for a read         No request is sent. A prefetch is
stream) when the lookup reads it             counted as dropped
Demand miss, atomic or SB head request       No request is sent. A prefetch is
already outstanding for the line             counted as dropped
Writeback of the line outstanding            No request is sent. A prefetch is
                                             counted as dropped
Load miss after a prefetch or probe opened   The load merges into the MSHR and
its MSHR                                     is served by its grant
SB head or atomic after a GetM was opened    It takes the MSHR over, and the
                                             install performs its store or
                                             atomic
SB head or atomic after a GetS or Upgrade    It waits for the MSHR to retire
was opened                                   and then asks again
Inv or FwdGetM while a probe's Upgrade is    The S copy is given up at once
outstanding                                  (InvAck or SnoopAck), and the
                                             Upgrade is answered with Data
Snoop while a GetS or GetM of a prefetch or  Answered at once for the state in
probe is outstanding                         the array, never held
Snoop, eviction or demand access after the   The line is an ordinary line
install
Eviction of a prefetched line before a       Allowed. The line leaves the list
demand access reaches it                     of useful candidates
Another hart takes the line (FwdGetM, Inv)   The SB entry's drain fails when
after a probe's install                      it reaches the head, and the head
                                             asks for ownership again
===========================================  ==================================

16. RVWMO Mode
==============

Each hart runs either under TSO or under RVWMO, as ``core_lsu_ctx_i.rvwmo``
selects (set for RVWMO). The mode changes a single rule: in RVWMO mode a load
that has read a line keeps its value past an invalidation or eviction of that
line wherever RVWMO allows it, instead of being squashed by rule 1. Stores
still leave the store buffer in program order, forwarding is the same, and
FENCE, AMO, LR and SC still perform at commit after every older store has been
performed. These are stronger than RVWMO requires and therefore allowed. The
mode is present in every build.

16.1 Mode changes
-----------------

The mode is part of the translation context, so the core changes it only in a
cycle in which the block holds no uncommitted memory operation and no
operation is being dispatched (section 2.1). The core presents TSO after
reset. Every operation dispatched after a change runs under the new mode. A
change at any other time is a protocol error of the core, and the block's
checkers flag it.

16.2 Load states
----------------

Two facts of every load in the LQ decide the rule. A load is armed while
rule 1 watches it. It becomes armed when it reads the cache (its writeback
with a value) or, for a load merged on an MSHR, when the install is performed
(rule 3). Each half of a split load is armed on its own. A load that gives up
its installed line (rule 3) is no longer armed.

A load has its value once it has returned its result with every byte in hand,
both halves for a split load, and can no longer replay. A load that has
returned a fault also counts as having its value, because it never reads
memory. Having a value is lost only by a squash or a flush. A load whose
physical address is known is one whose translation has been written back to
the LQ, for both halves of a split load. The second half of a split load is
translated in its own pass (section 13.2), so a split load has an unknown
address until its second pass, even when both halves lie in one page.

16.3 Squash rule
----------------

In TSO mode rules 1 and 2 of section 5 apply as they are. In RVWMO mode rule 1
is replaced by the rule below, and rule 2 becomes a special case of it.

An armed, uncommitted load with a half on a line that is invalidated or
evicted (the cases of rule 1) is squashed only when, in the cycle of the
invalidation, at least one of the following operations is older than it:

1. A load without its value whose physical address is not known or has a half
   on the invalidated line. An older load without its value to another known
   line does not count.
2. A FENCE whose successor set contains r, or a FENCE.TSO (``fm`` 1000), that
   has not completed. FENCE.TSO is treated as FENCE rw,rw.
3. An AMO, LR or SC with ``aq`` set that has not completed.

Otherwise the load keeps its value, because it can take its place in the
global memory order at any point between its read and the invalidation, after
every operation that must precede it. A way lost to an uncorrectable tag error
(section 10.7) names a set, and the rule then reads "in the named set" in
place of "on the invalidated line" for both the armed load and the older load
in case 1.

Two simplifications only add squashes. A split load without its value
counts as a load whose address is not known, also after its second half has
been translated. When an invalidation and a lost set come in the same cycle,
a second half that meets either counts as meeting both.

The state of the older operations may be sampled in the cycle before the
invalidation. Every condition above can only go from true to false while the
operations stay in the queues, so an older sample can only add squashes. A
load that meets the invalidation while it is still in a load pipe, between
its cache read and its writeback to the LQ (``inv_hit``), is decided by rules 1
and 2 as in TSO mode. A squash in RVWMO mode therefore always names a load
that TSO mode would also have squashed.

Address and data dependencies need no check, because a dependent operation
cannot issue before its source has its value. A load that forwarded past a
store whose address was unknown is still caught by rule 5. Rules 3 to 8 are
unchanged. The squash request, its timing and rule 4 (a commit in the cycle of
the squash wins, and a snoop answer leaves only after the decision for its
line) are as in TSO mode.

16.4 Dispatch fields
--------------------

Dispatch carries the fields of the instruction that RVWMO mode reads, in
``disp_t`` as listed below. Each is ignored for the operations it does not
name, and in TSO mode.

===============  ==================  ==========================================
Field            Operations          Meaning
===============  ==================  ==========================================
``fence.fm``     FENCE               Fence mode; 1000 is FENCE.TSO
``fence.pred``   FENCE               Predecessor set (i, o, r, w)
``fence.succ``   FENCE               Successor set (i, o, r, w)
``aq``           AMO, LR, SC         Acquire
``rl``           AMO, LR, SC         Release
===============  ==================  ==========================================

Only ``fence.succ.r``, ``fence.fm`` and ``aq`` change the block's behavior.
The other fields are accepted for the core's convenience. A FENCE always
completes after every older store has been performed (rule 7), which covers
every predecessor set, and an AMO, LR or SC always performs after every older
load has committed and every older store has been performed, which covers
``rl``. The i and o bits have no further effect, because the block
accesses main memory only.

16.5 Memory model
-----------------

A hart in RVWMO mode shows only executions that the RVWMO memory model of the
RISC-V unprivileged specification allows for its operations, and a hart in
TSO mode only those that TSO allows. In a system of harts in both modes, the
union of every hart's preserved program order (RVWMO rules for a hart in
RVWMO mode, TSO rules for a hart in TSO mode), reads-from between harts,
coherence order and from-reads is acyclic, and every location is read in
coherence order. A load that takes its value from a store of its own hart
(forwarding) adds no edge to the union. In RVWMO mode the two halves of a
split load or store (section 13.4) are ordered by nothing but the rules above,
although the block performs them in program order.

The relaxation is visible in message passing. When one hart writes x and then
y, and a hart in RVWMO mode loads y and then x, the load of x can return the
old value while the load of y returns the new one, provided that the load of
x read its line before the load of y had its value. A FENCE r,r between the
two loads (with the writer's stores ordered by its store buffer, or by FENCE
w,w under RVWMO) forbids that outcome, and so does an acquire load (LR.aq or
AMO.aq) in place of the load of y.

16.6 Requests that meet
-----------------------

The outcomes where RVWMO mode meets other events are given below.

==========================================  ==================================
Case                                        Outcome
==========================================  ==================================
Invalidation of a kept load's line and a    The commit applies, as for rule 4
commit of that load in the same cycle
Second invalidation of a kept load's line   Decided again by section 16.3
Invalidation of an armed load's line and    The load is squashed, because the
an older load to that line that has not     older load can still read the new
returned its value                          value
Invalidation and an older load that gave    The older load is without its
up its installed line (rule 3)              value, and the younger loads of
                                            the line are squashed
Invalidation of the second line of a split  Younger armed loads of that line
load between its two passes                 are squashed, because the split
                                            load is without its value
Store address overlapping a younger kept    Squash by rule 5, as in TSO mode
load
Mode change with operations in flight       Not allowed (section 16.1)
==========================================  ==================================

17. Zacas and Zabha
===================

Zabha adds the nine AMO opcodes of the A extension on bytes and halfwords.
Zacas adds compare-and-swap (AMOCAS) on 4, 8 and 16 bytes, and with Zabha on
1 and 2 bytes. Both are present in every build, and FEATURE bits 5 and 6
report them. LR and SC stay at W and D. Every AMO and AMOCAS acquires its
line in M and reads, computes and writes it in one update-pipe operation,
so the holds, the deferral of snoops and the snoop latency of section 6.6
are unchanged. The faults of these operations are given in section 7, and
their outcomes against other requests in section 5.1.

17.1 Byte and halfword AMOs
---------------------------

A B or H AMO is dispatched, issued, performed and reported as an AMO of W or
D. The ALU works on the bytes of the access size, and the result is merged
into its 64-bit word, so the other bytes of the word are unchanged. With
``ECC_EN`` the word is read and corrected before its check bits are encoded,
as for any partial-word write (section 10.2). The loaded value is
sign-extended as section 2.6 gives.

17.2 AMOCAS group
-----------------

An AMOCAS needs a swap value and a compare value, each of two doublewords for
Q, which is more than the one data word of an SQ entry. It is therefore
dispatched as a group of SQ entries (section 2.2), whose data section 2.4
lists. Operand entries are never issued on the store address port and never
match a load. They take no part in forwarding, in the ordering search of
rule 5 or in the store-set predictor, and they never enter the SB.

The group performs when the AMOCAS is at the SQ head and committed, every
older store has been performed, and every entry of the group holds its data.
The SQ then hands the AMOCAS to the atomics unit as any AMO, and passes the
data of the operand entries to it one entry a cycle. The atomics unit
requests the update pipe only when the whole group is in.

The group stays in the SQ until the AMOCAS completes, and all of its entries
are then freed together. Until then the AMOCAS entry makes every younger
load that overlaps it replay, as an AMO entry does, and no entry of the
group can be taken by a younger operation. Store data therefore never
reaches an entry that has been given to another operation. The reports of
the group are given in section 2.6.

17.3 Compare and write
----------------------

In U3 the loaded value is compared with the compare value at the access
size, 128 bits for Q. The bytes of the compare and swap values above the
access size are ignored. When the two are equal, the swap value is written.
When they differ, no new value is written, but a word that U3 corrected is
written back with its check bits, as after any update-pipe operation
(section 10.5). The line is acquired in M whether or not the compare
succeeds. A Q access claims both banks of its 16 bytes. An uncorrectable
word or a poisoned line faults an AMOCAS as it does an AMO (sections 10.5
and 10.6), and nothing is written.

17.4 Q matching
---------------

A Q access covers 16 naturally aligned bytes of one line. Its SQ entry
carries a 16-byte flag and is matched on VA[47:4] in LT, and on PA[55:4] in
the LM confirm and in the ordering search of rule 5 (the search of younger
executed loads by a store address, and the bypass between a load in LT and
a store in SM). A load's byte mask is tested against the half of the
16-byte mask that the load's address bit 3 selects. The rule holds in every
build, including the minimal build, whose SQ entries hold no second address.
A load of either doubleword of an AMOCAS.Q target therefore waits for the
AMOCAS, or is squashed by rule 5 when the AMOCAS's address comes later.

17.5 Memory model
-----------------

For the memory model a successful AMOCAS is an AMO. A failed AMOCAS is a
read that performs at the same point, and it has no entry in the coherence
order, even when a corrected word is written back. In TSO mode every AMOCAS
is an ordering operation under rule 7, which is stronger than Zacas
requires. In RVWMO mode its ``aq`` and ``rl`` bits act as for the other AMOs
(section 16).

A Q read and a Q write are each one single-copy-atomic event of 16 bytes in
reads-from, coherence order and from-reads. Two plain loads of the two
doublewords are two events, so they may return the halves of two different
AMOCAS.Q writes.

17.6 Latency
------------

The SQ passes the operand entries to the atomics unit one a cycle, so an
AMOCAS takes one cycle more for each operand entry, from its hand-off to its
update-pipe request, than an AMO on a line in the same state. Store data that
comes late delays the hand-off itself. The measured figures are given in the
Lagginhorn-LSU Measured Results, section 5.3.

18. Second Store-Address Pipe
=============================

With ``STORE_PIPE2_EN`` the block has two identical store-address pipes, two
store data ports and two store completion ports (section 2.4), and the SQ can
hand two senior stores a cycle to the SB. Without it the block has the single
pipe and port of each kind, and one store leaves the SQ a cycle. Dispatch,
commit, flush and every other port are the same in both builds.

18.1 Issue and completion
-------------------------

Each pipe has its own address generation and its own DTLB lookup, and
accepts a store, AMO, LR, SC, AMOCAS or SFENCE.VMA. SQ replays enter pipe 0
only, one a cycle, and pipe 0 lowers its ready for the cycle it reserves for
a replay. A store held behind an older store of its set (section 14.2) also
returns through this replay. Pipe 1 is ready in every cycle after reset. The two pipes write the
addresses of two different SQ entries in one cycle, because the core issues
each entry once. Each pipe reports on its own completion port with the
latency of section 2.6. An operation issued on pipe 1 completes, faults and
orders exactly as on pipe 0, and it reports on port 0 when it replays,
because the replay runs in pipe 0.

Each data port writes the data of one SQ entry, and the two ports together
write two different entries in a cycle. The data of an AMOCAS operand entry
may come on either port. Every wait for store data inside the block watches
both ports. A load parked on an older store's data wakes on either port, also
when the data arrives in the cycle the load parks.

18.2 Ordering
-------------

Rule 5 is checked by each pipe as with one pipe. Each store in SM searches
the LQ and the loads in the load pipes, and a load in LT sees the stores in SM
of both pipes. When both pipes find violations in one cycle, the squash
request names the oldest violating load of either search, and the store-set
predictor trains once, on the violation whose load is older. The other
violation is dropped from training, which at most costs a later repeat of
that squash. Two stores in SM in one cycle need nothing between them, because
their order is their SQ order.

Every wait for a store address watches the address writes of both pipes: a
load parked on a store named by the predictor, a store held behind an older
store of its set (section 14.2), and the store-set predictor's last-fetched
store table.

18.3 Paired departures
----------------------

The SQ head and the entry behind it leave for the SB in the same cycle when
all of the following hold, as registered at the start of the cycle:

* both are committed stores, neither being an AMO, LR, SC, AMOCAS group
  entry, FENCE or SFENCE.VMA,
* neither is split across two words (section 13),
* both hold their data,
* both lie in one 64-byte line by physical and by virtual address.

Otherwise one store leaves a cycle. The SB takes a pair as one write of two
words into one entry, in which the younger store's bytes take precedence
where the two overlap. The pair coalesces into the youngest SB entry when
that entry holds the line and has not started to drain, or takes a new entry,
as a single store does. A pair that finds the SB full waits as a single store
does. Both stores of a pair are adjacent in program order, no uncommitted
load lies between them, and they are performed in one line write, so rule 6
holds. Both departing entries stay readable to every load that matched them
in LT until that load has passed LM, so a load forwards each byte from the SQ
or the SB in every cycle around a pair departure.

18.4 Translation
----------------

The DTLB takes four lookups a cycle, one from each load pipe and each store
pipe, and up to four misses. Misses to one VPN and ASID in the same cycle
share one walker slot, and a miss to a VPN and ASID already being walked
joins that walk. A miss that finds no free slot waits and looks up again,
as with one store pipe. The walker's answer is written into every waiting LQ
and SQ entry. A miss that joins a walk in the cycle its answer arrives is
served by that answer.

18.5 Budgets
------------

The store figure of section 12 is met on a stream of 8-byte stores to
consecutive addresses, issued two a cycle with their data, because every
pair of such stores lies in one line and leaves the SQ together, and the SB
writes one line a cycle into the cache. The load figure of section 12 holds
in both builds. A snoop can meet a drain held in U0 and a same-set interlock
during the paired stream, which brings its worst latency to about 47 cycles,
inside the bound of 48.

19. Way Prediction
==================

Every build has a way predictor, which lets a load that hits in the cache
return its result in cycle 3 instead of cycle 4. Each way of each set has a
micro-tag (µtag), a valid bit and an 8-bit hash of the virtual tag VA[47:12]:

``hash = VA[19:12] ^ VA[27:20] ^ VA[35:28] ^ VA[43:36] ^ {4'b0, VA[47:44]}``

A load pass reads the eight µtags of its set in LA and compares them with the
hash of its own virtual address in LT, while the bank read is in flight. The
way whose valid µtag equals the hash is the predicted way, and when none
matches the pass has no prediction. The prediction never decides a value.
Whether the load hits, and in which way, is decided by the physical tag
compare of LM on all eight ways, as in section 3.1. The bank read, the bank
arbitration and the macros are the same as without prediction.

19.1 Result timing
------------------

Each load pipe has two paths to its result port. The fast path selects the
predicted word from the registered bank read in LM, checks it, merges the
forwarded bytes, aligns and sign-extends it, and registers the result at the
end of LM, so the result port carries it in cycle 3. The slow path is the path
of section 3.1, which merges in LW and drives the result port in cycle 4.

The stages of a load presented at the issue port in cycle 0 are listed below.

=====  =====  =================================  =============================
Stage  Cycle  Fast path                          Slow path
=====  =====  =================================  =============================
LA     0      µtags of the set read              Address, bank request
LT     1      Hash compare, prediction           Tag and bank read, DTLB, SQ
                                                 and SB match on the VA
LM     2      Predicted word checked and         Tag compare, SQ and SB
              merged, result registered          confirm on the PA
LW     3      Result port                        Merge, result registered
LE     4                                         Result port
=====  =====  =================================  =============================

A load pass takes the fast path only when every condition below holds, and
otherwise takes the slow path.

* CONTROL bit 4 is clear.
* The load is not split (section 13). Both passes of a split load take the
  slow path, and only the pass that completes the load reports, as before.
* The pass does not read the fill buffer.
* The pass neither faults nor is parked in LA, LT or LM (a denied bank, a
  DTLB miss, a store-set wait, a same-row collision, an older store in SM, a
  tag error with no hit).
* The SQ and the SB confirm on the PA without a replay.
* No update-pipe broadcast of the load's line and no older store address in
  SM that overlaps the load has met the pass in LT or LM (such a load would
  be squashed, and it stays on the slow path, see section 19.2).
* Either every byte of the load is forwarded from the SQ and the SB, or the
  predicted way is the only way whose tag matches the PA, it matches exactly
  (with ECC, the stored tag and check bits equal those of the PA), and its
  word has no ECC error and no poison.

The cases are listed below, for a load that completes in one pass and is not
held behind a slow result.

===============================================  ==========================
Case                                             Result
===============================================  ==========================
Hit in the predicted way with a clean word       Cycle 3
Every byte forwarded from the SQ and SB, with    Cycle 3
any prediction or none, hit or miss
Some bytes forwarded, the rest from the          Cycle 3
predicted way
Hit in another way, or no prediction             Cycle 4
Tag matching the PA within one flipped bit       Cycle 4
ECC error or poison in the word                  Replay or fault as section
                                                 10, on the slow path
Split load                                       Both passes slow, one report
Fast path off (CONTROL bit 4 set)                Cycle 4
===============================================  ==========================

A load that the fast path returns is written back to the LQ in LE exactly as
on the slow path, and it is still seen by the update-pipe broadcasts in LT, LM
and LW. The squash windows of section 5 therefore do not move. A miss, a
replay and a park are as before.

19.2 Result port
----------------

A result port carries one result a cycle and never withdraws one. A slow
result leaves in cycle 4 of its load, which can be cycle 3 of the load behind
it in the same pipe. When a slow result and a fast result are ready for the
same cycle, the slow result is driven first. The fast result is held for one
cycle and driven in cycle 4 of its load. A held result counts as a slow
result for the load behind it, so that load's fast result is held in turn.
A held result whose load is flushed in its cycle 3 is dropped. A fast result
driven in the cycle of a flush that names its load may appear and must be
ignored (section 2.5).

A fast result leaves a cycle before the load's writeback reaches the LQ, and
a squash that the load meets up to its writeback is reported in the cycle
after the writeback. The core therefore commits a load no earlier than the
second cycle after its result (section 2.5), so that a load marked by an
invalidation or a store-to-load violation in LT, LM or LW is squashed before
it can commit, exactly as on the slow path.

To end such a run of held results, the pipe skips one issue slot. In the
cycle after a load leaves LM on the slow path, the pipe accepts neither an
issue nor a replay if CONTROL bit 4 is clear and the load then in LT has a
prediction and can still take the fast path: it is not split, does not read
the fill buffer, and was neither parked nor faulted in LA. A load leaves LM on the slow path when it does not take the fast
path and can report in LW: it faults, it reads the fill buffer, or it is
neither parked in LM nor told to replay by the SQ or SB confirm. The issue
ready of the pipe is low in the skipped slot. The LQ picks its replays a cycle
earlier, so a replay that it presents in the skipped slot is turned away as a
load denied its bank. It reads no bank, is written back as parked with
WAKE_NEXT, and is presented again.

A slow result therefore delays at most the two loads behind it by one cycle
and costs one issue slot. A run of slow loads skips no slot until a load with
a prediction follows it. With CONTROL bit 4 set no slot is skipped, and every
result leaves on the slow path.

The example below shows load A on the slow path, loads B and C behind it
with predictions, the skipped slot and load D. A, B and C are issued in
consecutive cycles.

=====  ==========  ==========  ==========  ==========  ==================
Cycle  LA          LT          LM          LW          Result port
=====  ==========  ==========  ==========  ==========  ==================
t-1    C           B           A (slow)
t      skipped     C           B           A
t+1    D                       C           B           A
t+2                D                       C           B (held)
t+3                            D                       C (held)
t+4                                        D           D
=====  ==========  ==========  ==========  ==========  ==================

19.3 µtag writes
----------------

The µtags are written through one write port, one write a cycle, in the
priority below.

1. The install of a fill in U4 writes the µtag of the way being filled. It
   holds the hash of the virtual address of the request that caused the
   fill, kept in the MSHR from the request that allocated it. That address
   is the load pass's for a load miss, the store's for a store-buffer miss
   and its ownership probe, the operation's for an AMO, LR, SC or AMOCAS, and
   the training access's for a prefetch, which stays in the page of that
   access. A request that has no virtual address writes the µtag invalid.
   An UpgradeAck that turns a present line from S to M writes no µtag.
2. A correction comes from a load pass in LW that hit on the PA (exactly or
   within one flipped bit) with no prediction or with a prediction of another
   way. It writes the µtag of the hit way with the hash of the pass's virtual
   address. When both pipes have a correction in one cycle, the older load's
   is taken. A correction that loses to an install or to the other pipe is
   dropped and not retried, which costs at most a later slow hit.

Every write of a valid µtag also clears the valid bit of every other way of
the same set whose valid µtag holds the written hash, so a set never holds two valid equal
µtags. Evictions, invalidations, scrubs and lost ways leave the µtags alone,
because the physical compare rejects a stale prediction. Reset clears every
valid bit. A read of a set in the cycle of a write to it returns the µtags
before the write. The µtags carry no check bits, because an error in one can
only cause a slow hit.

A synonym (two virtual addresses of one physical line) has two hashes, and
two lines of one set whose virtual tags fold to one hash share one µtag
value. In both cases loads that alternate between the two take the slow path
alternately, because each correction moves the µtag.

19.4 Control and counter
------------------------

CONTROL bit 4 (fast path off) sends every load to the slow path and skips no
slot, as without prediction. The µtags are still written by installs and
corrections. A load issued four or more cycles after the register write that
changes the bit follows the new value.

WP_SLOW counts the loads whose result (without a fault) comes from the slow
path on a hit, that is a final pass whose line matched on the PA and that
read no fill buffer. It counts with the fast path on or off, once for a split
load, and at most one load per pipe a cycle. It saturates and clears as the
other counters (section 8).

19.5 Budgets
------------

A load that hits with a correct prediction, including one that takes bytes
from the SQ or the SB, returns in cycle 3 unless it is held behind a slow
result. Every other hit returns in cycle 4, so the load-to-use figure of
section 12 still bounds every hit. Of the L1 hits of the sustained load
measurement that return in cycle 3 or 4, at least 95 % return in cycle 3, so
a load replayed for a bank conflict is not counted. The sustained load figure
holds in both builds with the fast path on and with it off.

19.6 Requests that meet
-----------------------

The outcome where requests meet on a µtag, a result port or a predicted way
is given below.

==========================================  ==================================
Case                                        Outcome
==========================================  ==================================
Install and correction in one cycle         The install is written and the
                                            correction dropped
Corrections from both pipes in one cycle    The older load's is written, the
                                            other dropped
µtag write and a read of the same set in    The read returns the µtags before
one cycle                                   the write
Write of a hash that another valid way of   The other way's µtag is made
the set holds                               invalid
Slow and fast result ready for one cycle    The slow result first, the fast
on one port                                 result held one cycle
Load in LT with a prediction when the load  Skipped slot: no issue is
ahead leaves LM on the slow path            accepted, a replay is turned away
Predicted way invalidated by a snoop        Before the LT read the load misses
between LA and LM                           or hits elsewhere on the slow
                                            path. In the LT read cycle the
                                            load replays (same-row rule).
                                            After it the load completes and
                                            is marked by rule 1
Predicted way evicted and its set refilled  The physical compare decides, so
into another way between LA and LM          the load takes the slow path or
                                            misses
Two lines of one set whose virtual tags     At most one valid µtag holds the
fold to one hash                            hash, and the other line's hits
                                            are slow
Synonym pair accessed alternately           Alternate slow hits
ASID switch mapping a virtual address to    The physical compare rejects the
another line                                prediction, a slow hit or a miss
Every byte forwarded with a wrong           Fast path, cycle 3
prediction
Split load whose first pass hits its        Both passes slow, and the load
predicted way and whose second pass faults  reports once, with the fault
ECC error, one-bit tag error or poison in   Slow path, with the replay,
the predicted way                           scrub or fault of section 10
CONTROL bit 4 set or cleared between loads  Each load follows the value that
                                            section 19.4 gives it
==========================================  ==================================
