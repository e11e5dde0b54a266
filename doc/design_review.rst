===================================
Lagginhorn-LSU Design Review Record
===================================

1. Scope
========

The architecture was reviewed before design work by readers who had no part
in it and who were given only the requirements and the plan. They worked
concrete cases through the plan and reported faults that they could show. A
second reading of the plan produced the cases S1 to S6. Every finding below
changed the plan, unless the fix column says otherwise, and the last column
names the test or run that covers it. "No test yet" means what it says.

2. Findings
===========

The findings are listed below with their severity, the fix, and the covering
test or run.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - R1
     - A store in SM and a younger load to the same address in LT miss each
       other, and the load keeps a stale value.
     - High
     - SM searches the load pipes as well as the LQ, and a load in LT sees a
       store in SM through a bypass.
     - ``test-top`` forward
   * - R2
     - A committed store leaves the SQ in the cycle a younger load to its
       address is in LT. The load finds it in neither the SQ nor the SB.
     - High
     - A departed SQ entry stays readable for one more cycle.
     - ``test-top`` commit_race; ``unit-sq`` (departed entry still readable)
   * - R3
     - Drains k (line A) and k+1 (line B) follow each other. A fill evicts A,
       k fails and k+1 writes B. Another hart sees B new and A old.
     - High
     - A drain that fails at U2 cancels every younger drain, and the SB
       rewinds.
     - ``make model`` (pipeline model); ``unit-up`` and ``unit-lq`` (drain fail, cancel and rewind); ``test-top`` tso_random_2 and tso_random_4
   * - R4
     - LM held the PPN select, the tag compare and a 48-entry per-byte
       search, about 2.95 ns against 2.353 ns.
     - High
     - The per-byte search moved to LT on virtual addresses, and LM only
       confirms on PA.
     - ``make synth DESIGN=lgh_load_pipe`` and ``DESIGN=lgh_sq`` (unit timing, positive slack); ``make synth`` of the whole block, met before placement
   * - R5
     - An AMO's hold had no bound, and a snoop could take the line between
       the AMO's install and its operation.
     - High
     - AMO, LR and SC rank just below snoops, and an install performs the
       atomic it serves.
     - ``unit-up`` (atomics performed by installs, hold bound); ``unit-coh`` and ``test-top`` tso_atomics and litmus_amo, LR hold-off and snoop bound measured on every snoop
   * - R6
     - Snoop-response credits came back on their own, so a slow home could
       leave an answer waiting 60 cycles.
     - Medium
     - A snoop-buffer entry is released only when its answer's credit has
       come back.
     - ``make model`` (message model); ``unit-coh`` slow_credit; ``test-top`` slow_home
   * - R7
     - A fill buffer in RAM could not take a 256-bit beat per cycle.
     - High
     - The fill buffer is built from flops.
     - ``unit-coh`` (a beat a cycle into the fill buffer at full response rate)
   * - R8
     - The SSIT needs two macros per copy.
     - Medium
     - Eight macros for four copies.
     - Yosys ``stat`` of ``lgh_ssp`` (eight ``fakeregfile_64x64``); ``unit-ssp``
   * - R9
     - With ECC, a byte store's check bits depend on the other bytes.
     - Medium
     - Partial-word drains read the word in U2, and U3 merges and encodes.
     - ``unit-up`` random drains and atomics on the ECC build, data_single_drain
   * - R10
     - A page fault is not cached, so a parked load walks forever.
     - High
     - The walker answer is written into every waiting entry, and the store
       pipe has a replay source.
     - ``unit-dtlb`` (faults never installed, one answer to every waiter); ``test-top`` faults
   * - R11
     - With a full SQ a load records tail 0 with head 0 and sees no older
       store.
     - High
     - Every recorded position carries a wrap bit.
     - ``unit-lq`` and ``unit-sq`` (full-queue positions); ``test-top`` sq_full and lq_full
   * - R12
     - A snoop overtakes an arrived fill, then the fill installs E, and two
       harts hold write permission.
     - High
     - CompAck leaves from U5 of the install, and the home holds the line
       until CompAck.
     - ``make model`` (message model); ``unit-coh`` fwdgetm_grant
   * - R13
     - A fill with a dirty victim stalls the pipe while the writeback buffer
       is full, and a snoop waits behind it.
     - High
     - U0 reserves every resource, and the credit classes are separate.
     - ``unit-coh`` slow_putack; ``test-top`` slow_home; stall-free assertion in ``lgh_update_pipe_chk``
   * - R14
     - Two transactions for one line from one hart.
     - High
     - Every requester searches the MSHRs and the writeback buffer first.
     - ``unit-coh`` get_after_put, upgrade_inv and victim_request; one-transaction assertions in ``lgh_mshr_chk`` and ``lgh_coh_chk``
   * - R15
     - A load split across two lines is tracked at one line address.
     - High
     - Split accesses hold two lines and masks.
     - ``test-top`` misalign_inv_first, misalign_inv_second, misalign_forward and misalign_tso; ``unit-lq`` and ``unit-sq`` split cases
   * - R16
     - A hold armed during an AMO's Upgrade deadlocks against an Inv.
     - High
     - A hold is armed only in M and when non-speculative.
     - ``make model`` (message model); ``unit-coh`` upgrade_inv
   * - R17
     - A correctable tag error makes a snoop replay forever.
     - High
     - Update-pipe operations correct in line.
     - ``unit-up`` data_single_snoop, data_double_m, data_double_e, tag_double_lost, tag_lp_copy
   * - R18
     - No privilege, SUM, MXR or satp inputs, and a walk joined across an
       ASID change.
     - High
     - Context inputs, bare mode, and walker slots keyed by VPN and ASID.
     - ``unit-dtlb`` (slots keyed by VPN and ASID); ``test-top`` permissions
   * - R19
     - A flush leaves stale LQ indices in waiter lists.
     - Medium
     - Waiters are held by the LQ entries, and MSHR reader masks are cleared
       when an entry is freed.
     - ``unit-lq`` (flushes free MSHR reader bits); ``unit-coh`` random
   * - R20
     - SFENCE.VMA before a PTE store has drained lets the walker read the old
       PTE.
     - Medium
     - SFENCE.VMA waits for older stores.
     - ``test-top`` sfence
   * - R21
     - Reset races with credits, walker answers and registered readies.
     - Medium
     - Credits start at zero, the walker is reset with the block, and ready
       flops reset to 1.
     - ``unit-coh`` reset_mid; ``test-top`` reset_mid
   * - R22
     - The SB head gets M and loses it before its drain is admitted.
     - Medium
     - The install that serves the head performs its store.
     - ``make model`` (pipeline model); ``unit-lq`` (head installs); ``test-top`` fence_full_sb and fence_full_sb_4
   * - R23
     - A prefetch takes the MSHR that the SB head needs.
     - Low
     - Prefetches and probes open an MSHR only while four are free and keep
       one Get credit back.
     - ``unit-coh`` pf_reserve, pf_one_credit and pf_random; ``test-top`` pf_streams
   * - R24
     - Two DTLB entries of different sizes overlap and a lookup hits both.
     - Low
     - An install invalidates every overlapping entry.
     - ``unit-dtlb`` (overlapping installs of every size pair); at-most-one-hit assertion in ``lgh_dtlb_chk``
   * - S1
     - A load merged on an MSHR reads the fill buffer after the install,
       missing its own hart's store written by the install, and a younger
       load reads an old value after an Inv.
     - High
     - Only loads merged before the install read the fill buffer, and every
       store written into the line updates the fill buffer.
     - ``unit-coh`` (fill-buffer reads checked against the line plus later stores); ``unit-lq`` (fill replays)
   * - S2
     - Two harts deadlock when each writeback buffer is full of lines
       granted to the other and each Put waits for the other's CompAck.
     - High
     - The home answers a Put once the same block has answered its
       outstanding snoop, without waiting for another hart's CompAck.
     - Home rule in the specification and the home models; ``unit-coh`` slow_putack. The message model cannot form this case at its size
   * - S3
     - Loads younger than an SFENCE.VMA commit with the old translation.
     - High
     - SFENCE.VMA completes with ``refetch``, and the core fetches every
       younger instruction again.
     - ``test-top`` sfence
   * - S4
     - A correctable tag error makes a snoop miss a dirty line.
     - High
     - The update pipe and the load pipes compare the encoded request tag
       with each stored codeword and accept a distance of one bit.
     - ``unit-up`` tag_near_fwdgetm and tag_near_fwdgets; ``test-top``
       ecc_tag_update and ecc_tag_load
   * - S5
     - A load reads a RAM row in the cycle U4 writes it and returns
       undefined data.
     - High
     - A load whose LT read addresses a row that U4 writes is replayed, the
       oldest load included.
     - ``make model`` (pipeline model); ``unit-up`` (collide flag); ``test-top`` inv_race
   * - S6
     - Upgrades bar every way of a set and two harts deadlock.
     - High
     - An Upgrade or hold that would bar the last evictable way of a set is
       delayed.
     - ``make model`` (message model at two ways); ``unit-coh`` all_ways_sm_a

3. Later Changes
================

The changes that closed timing and the correctness findings of the options
were read in the same way before release. The reading covered the lost-way
broadcast, the scrub rule for barred lines, the update pipe's read of every
way, the write registers held per bank in the arrays, the LQ and MSHR
restructuring and the store waits of the predictor. The protocol models and
the new top-level tests found further cases. The findings are listed below in
the form of section 2.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - L1
     - A load that executed on a way lost to an uncorrectable tag is not
       squashed before it commits, because the line address of the way is
       unknown and nothing is broadcast.
     - High
     - The loss is broadcast by its set, and every executed, uncommitted load
       of that set is squashed under rule 1. A reservation in the set is
       cleared.
     - ``unit-lq`` (lost-set marks); ``test-top`` lost_tag_set,
       lost_tag_set_scrub
   * - L2
     - A way whose update-pipe tag is uncorrectable is answered as not held
       by an Inv, while the load pipes, whose tag copies are clean, still hit
       it. The hart reads a flag set after the remote store and then the old
       data.
     - High
     - The update-pipe operation that first finds such a way invalidates it
       in its own U4, broadcasts the set and logs the loss, before its snoop
       answer leaves.
     - ``unit-up`` lost_inv and lost_fwdgetm; ``test-top`` lost_tag_inv,
       lost_tag_fwdgetm
   * - L3
     - After a drain misses on such a way, the install of the GetM places the
       line in a second way, and a load sees both ways near.
     - High
     - As L2. The checker asserts that a load pipe never sees two near valid
       ways outside a collide.
     - ``unit-up`` lost_drain_install; ``test-top`` lost_tag_store
   * - L4
     - A scrub drops a clean line with PutS while its Upgrade is outstanding,
       so an MSHR entry and a writeback entry of one line are open together.
     - Medium
     - A scrub leaves a line barred by an Upgrade or GetM entry to its
       install, whose data replaces the word.
     - ``make model`` (message model, the counterexample of the protocol
       models section 4.7); ``unit-up`` scrub_barred_kept
   * - L5
     - A way lost while its Upgrade is outstanding leaves the entry in SM_A
       with no copy of the line, and an UpgradeAck cannot be installed.
     - High
     - Under ECC the home answers every Upgrade with data, and the MSHR file
       installs Data granting M in SM_A over the copy when it is still
       valid.
     - ``make model`` (lgh_msg_lost); ``unit-coh`` upgrade_tag_lost
   * - L6
     - A store, a FENCE, an LR, an SC held at commit and a load of one line:
       the load merges on the line's miss, parks behind the SC and keeps the
       MSHR entry, so the SB head's ownership request, the FENCE and the SC
       wait on one another for ever.
     - High
     - A load that parks after reading its fill gives the fill up and
       releases the entry, and reads the cache when it replays (rule 3).
     - ``test-top`` cover_sc_younger_load; ``unit-lq``
   * - L7
     - An injection register write in the cycle before an array write: the
       specification and the RTL disagreed on which write takes it.
     - Low
     - The specification gives the cycle (section 10.9), and the arrays
       decide the injection one cycle before the write.
     - No test yet
   * - L8
     - ECC_INJECT written again in the cycle that an armed injection is
       decided: the next cycle's clear of the armed flag removes the new
       arming, so the following write is not injected.
     - Low
     - Not fixed. Listed in the known issues.
     - No test yet
   * - L9
     - A load that finds an uncorrectable word in a line whose Upgrade is
       outstanding asks for a scrub every ten cycles until the install, and
       each scrub logs the error again.
     - Low
     - Not fixed. Progress holds because the install has priority over
       scrubs. Listed in the known issues.
     - No test yet

4. RVWMO Mode
=============

The RVWMO mode of the architecture was reviewed before its RTL by a reader who
had no part in it, with the requirements, the plan and the unit-boundary
timing rule. The reader worked litmus and same-line cases through the squash
rule. Three faults were confirmed and the plan was changed, and three more
reports were already covered by the plan. The rows are listed below in the
form of section 2. The squash model of the protocol models checks the final
rule and fails on each broken first rule (``make model``, ``lgh_wmo`` and
``lgh_wmo_broken_w1`` to ``_w3``). W2 and W3 give a counterexample, and W1
never reaches the relaxed outcome of message passing.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - W1
     - Every older load without its value counted as a predecessor. In
       message passing the writer's in-order store buffer means the reader's
       load of y cannot yet have its value when x is invalidated, so the load
       of x is always squashed and the mode relaxes nothing.
     - High
     - An older load without its value counts only when its address is
       unknown or lies in the invalidated line (specification section 16.3).
     - ``test-top`` wmo_mp (r2=0 must appear), wmo_mp_fences,
       wmo_mp_acquire; ``make model`` lgh_wmo and lgh_wmo_broken_w1
   * - W2
     - Two loads of x merged on one MSHR counted as having their values at
       the install. After an Inv of x both were kept, then the older gave its
       fill up, replayed and read the new x, which breaks CoRR.
     - High
     - A load has its value only once it has finished and can no longer
       replay. It is armed from the install as before.
     - ``test-top`` wmo_corr_merged; ``make model`` lgh_wmo_broken_w2
   * - W3
     - A split load counted as having its value after its first half, so a
       younger load of the second line kept a stale value while the split
       load read the new one.
     - High
     - Each half is armed on its own, and the value counts only once both
       halves are in.
     - ``test-top`` wmo_corr_split (default build); ``make model``
       lgh_wmo_broken_w3
   * - W4
     - A load whose array read meets a U4 write of the same row reads X from
       the RAM model, and the mode keeps more such loads.
     - None
     - Already covered. The load replays on the same-row collision, which
       the mode does not change.
     - ``test-top`` commit_race_wmo, inv_race_wmo
   * - W5
     - A load younger than an SFENCE.VMA keeps a stale translation.
     - None
     - Already covered. SFENCE.VMA completes with refetch and the core
       flushes every younger instruction.
     - ``test-top`` sfence_wmo
   * - W6
     - A FENCE has no SQ position to compare a load against.
     - None
     - Already covered. A FENCE takes an SQ entry.
     - ``test-top`` wmo_sb_fences (never (0,0) with FENCE w,r on both harts)

5. Zacas and Zabha
==================

Zacas and Zabha were reviewed before their RTL by a reader who had no part
in the plan, with the requirements and the plan. The reader worked AMOCAS
groups through the SQ, the load pipes, the update pipe and the reference
model's checker. Five faults were confirmed and the plan was changed. The
rows are listed below in the form of section 2. The AMOCAS model of the
protocol models checks the final rules and shows a counterexample for each
of Z1 to Z3 when its fault is put back (``make model``, ``lgh_cas`` and
``lgh_cas_broken_z1`` to ``_z3``).

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - Z1
     - The SQ handed the AMOCAS to the atomics unit and moved its head on to
       pass the operand entries. A younger load of the same bytes, waiting
       on the AMO entry, replayed, found no older entry and an empty SB,
       read the array before the AMOCAS wrote it, and committed the old
       value.
     - High
     - The whole group stays in the SQ until the AMOCAS completes and is
       freed together, and the operands reach the atomics unit through one
       registered read port (specification section 17.2).
     - ``test-top`` zacas_z1_sweep; ``make model`` lgh_cas and
       lgh_cas_broken_z1
   * - Z2
     - LT matched SQ entries on VA[47:3], so a load of x+8 never matched an
       older AMOCAS.Q at x and returned the old high doubleword. The
       minimal build has no second SQ address.
     - High
     - A Q entry is matched on VA[47:4] and PA[55:4], with the load's mask
       tested against the half that its address bit 3 selects, in every
       build (specification section 17.4).
     - ``test-top`` zacas_q_forward on both builds; ``make model``
       lgh_cas_broken_z2
   * - Z3
     - Compare data came after its operand entry had been handed over and
       freed. It overwrote the data of a younger store that took the entry,
       or it was dropped and the atomic waited for ever.
     - Medium
     - The group performs only when every entry holds its data, and no
       entry is freed before the AMOCAS completes.
     - ``test-top`` zacas_late_data; ``make model`` lgh_cas and
       lgh_cas_broken_z3
   * - Z4
     - A failed AMOCAS in the ECC build wrote nothing, so a corrected
       single-bit error stayed in an M line and a failing CAS loop met it
       again and again.
     - Low
     - A failed AMOCAS writes back a word that U3 corrected, as every
       update-pipe operation does (specification section 17.3).
     - ``test-top`` zacas_ecc_fail (default build)
   * - Z5
     - The plan said that a reader never sees the halves of two different
       AMOCAS.Q writes, but two plain loads of the two halves may legally
       see the low half of one and the high half of the other.
     - Low
     - Every Q read and Q write is one 16-byte event in rf, co and fr, and
       the cycle check decides (specification section 17.5).
     - ``make test-ref``, cases "torn pair seen by two plain loads"
       (accepted) and "torn read by one amocas.q" (rejected)

The reader also checked the cases below against the plan and found that
they hold. Each has the test or run listed.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Test or run
   * - Snoop bound with an AMOCAS holding its line
     - Snoop latency checked on every snoop of every top-level test;
       ``test-top`` zacas_upgrade_inv
   * - AMOCAS upgrading from S while an Inv arrives
     - ``test-top`` zacas_upgrade_inv; ``make model`` lgh_cas
   * - Q group wrapping the end of the SQ
     - ``test-top`` zacas_late_data
   * - Flush in the middle of a group
     - ``test-top`` zacas_flush
   * - Page fault of an AMOCAS whose compare would fail
     - ``test-top`` zacas_fault_ro
   * - Sign extension of B, H and W results
     - ``test-top`` zabha_ops
   * - Depth of the 128-bit compare in U3
     - ``make synth DESIGN=lgh_update_pipe``

6. Second Store-Address Pipe
============================

The second store-address pipe was reviewed before its RTL by a reader who had
no part in it, with the requirements and the plan. The reader worked
same-cycle cases of the two pipes, the paired departures, the DTLB ports, the
store-set holds, AMOCAS groups and RVWMO mode through the plan, and computed
the store, load and snoop budgets again. One fault was confirmed and the plan
was changed, and one budget margin was recorded. The IDs S1 and S2 of this
section are those of that review and are not the S1 and S2 of section 2. The
paired departures are also checked by the pair model of the protocol models
(``make model``, ``lgh_pair`` and its two broken variants).

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - S1
     - A load parks on an older store that has its address but no data. The
       data comes on data port 1, which the load's one data wake-up compare
       does not watch, so the load is never woken and the core hangs once
       the store has drained.
     - Medium
     - Everything that waits for store data watches both data ports
       (specification section 18.1).
     - ``test-top`` std_wake_port1 and std_wake_both on both builds;
       ``unit-lq``
   * - S2
     - Under the paired store stream a snoop can meet a drain held in U0 and
       a same-set interlock, about 3 cycles more than with one pipe, for 46
       to 47 cycles against the bound of 48.
     - Low
     - None needed. The bound holds with a thin margin (specification
       section 18.5).
     - ``test-top`` stream_snoops, snoops to the stream's lines and to other
       lines during the paired stream, each within 48 cycles; snoop latency
       checked on every snoop of every test


7. Way Prediction
=================

Way prediction was reviewed before its RTL by a reader who had no part in it,
with the requirements and the architecture with its first plan of the fast
path. The reader worked cases through the fast path and the shared result
port. The first plan selected the predicted word at the end of LT, compared
the µtags with the full address sum in LA, sent only the second pass of a
split load to the slow path and made the issue bubble optional. Four faults
were confirmed and the plan was changed. The rows are listed below in the
form of section 2.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - V1
     - A page-crossing 8-byte load at VA 0x0FFC whose first pass hits its
       predicted way exactly takes the fast path and drives a result in
       cycle 3 with four bytes never read, while the second pass later
       faults on the next page. One load reports twice, and a wrong value
       can retire ahead of a precise exception.
     - High
     - Both passes of a split load take the slow path, and only the pass
       that completes the load reports (specification section 19.1).
     - ``test-top`` wp_split_fault on the default build; bound checker of
       one report per split load
   * - V2
     - The µtags were compared with the fold of the full 48-bit AGU sum in
       LA, and the predicted word's syndrome was computed after the bank
       read in LT. Both are same-cycle paths across units from an adder or
       an array read and an ECC decode, and the LM PA confirm into the fast
       valid was not listed.
     - Medium
     - The µtags of the set are registered in LA by the early index and
       compared in LT with the hash of the registered address. The word is
       selected in LM from the registered bank read and checked there. The
       µtag read and the LM confirm into the fast valid are timed crossings
       (internal interfaces, section 10).
     - ``make synth DESIGN=lgh_load_pipe``, ``DESIGN=lgh_way_pred`` and the
       whole-block ``make synth``
   * - V3
     - With an optional bubble one slow hit in a pipe that takes a load every
       cycle holds about 17 hits at 4 cycles before LW is empty once, so the
       95 % figure needs slow hits below 0.3 %. With a bubble after every
       slow result and the control bit set, a pipe takes three loads in six
       cycles and the block falls to 1.0 loads a cycle.
     - Medium
     - The bubble is mandatory and is taken only when a load leaves LM on the
       slow path while the fast path is on and the load in LT has a
       prediction and can still take the fast path (specification section
       19.2).
     - ``test-top`` measure_throughput (3-cycle fraction on both builds),
       measure_throughput_wp_off (1.6 loads a cycle with the fast path off),
       wp_slow_run, and the skipped-slot cover point
   * - V4
     - A load whose every byte is forwarded, with a wrong prediction, may
       take the fast path, but the planned checker (a fast result came from
       a way that hit exactly) fires on it.
     - Low
     - The checker accepts a fast result that hit exactly in its predicted
       way with a clean word, or took every byte from the SQ and SB, with a
       clean PA confirm in both cases.
     - ``test-top`` wp_forward_wrong_pred with the checker on

One more fault was found while the specification was written, and the
specification was changed before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - V5
     - A fast result leaves in cycle 3, a cycle before the load's writeback
       reaches the LQ, and the core could commit the load in cycle 4. A
       broadcast of the load's line in LM, or an older store's address in SM
       during LM, is carried by the writeback and reported only in cycle 5,
       so the load would commit with a stale value or after the answer to
       the broadcast has left.
     - High
     - The core commits a load no earlier than the second cycle after its
       result (specification section 2.5), and a load marked in LT or LM
       takes the slow path (section 19.1).
     - ``make model`` lgh_fast and its broken variant; the core model's
       commit rule in every top-level test
