# Lagginhorn-LSU

Lagginhorn-LSU is the load-store unit and coherent 32 KiB L1 data cache of an
out-of-order RV64 hart that runs under Ztso. It is written in SystemVerilog and
verified with a C++ Verilator testbench.

```
            dispatch / issue / commit / flush               results, squash
 core  ───────────────┬───────────────────────────────────────────▲────────
                      │                                           │
        ┌─────────────▼──────────┐   ┌──────────────┐   ┌─────────┴────────┐
        │ LQ 64    SQ 48         │◄─►│ load pipes x2│◄─►│ DTLB 48, walker  │◄─► PTW
        │ squash, ordering check │   │ LA LT LM LW  │   │ slots 8, 4 ports │
        └───────┬────────────────┘   └──────┬───────┘   └────────▲─────────┘
                │ 1 or 2 stores a cycle     │ bank reads         │
        ┌───────▼────────┐  drains  ┌───────▼───────────────┐    │
        │ SB 16 lines    ├─────────►│ L1 arrays 32 KiB 8-way│  ┌─┴───────────┐
        └───────┬────────┘          │ 8 banks, 3 tag copies │  │store pipes x2│
                │ ownership         └───────▲───────────────┘  │ SA ST SM SW  │
        ┌───────▼────────┐ installs ┌───────┴───────────────┐  └──────────────┘
        │ MSHR 16        ├─────────►│ update pipe U0..U5    │◄── atomics, LR/SC
        └───────┬────────┘          └───────▲───────────────┘
                │ Gets                      │ snoops, evictions
        ┌───────▼───────────────────────────┴───────────────┐
        │ coherence controller: snoop buffer 4, WB buffer 8 │◄─► L2 home node
        └───────────────────────────────────────────────────┘
```

## Features

- Two load pipes and two store-address pipes (one in the minimal build),
  3-cycle load-to-use on a hit in the predicted way and 4 cycles on any other
  hit, forwarding included.
- 64-entry load queue with snoop and eviction squash of early loads and the
  store-to-load ordering check.
- 48-entry store queue with byte-granular forwarding, two address and two
  data writes a cycle, and paired departures: two adjacent committed stores
  of one line leave for the store buffer together as one two-word write.
- 16-line committed store buffer draining in program order, with ownership
  probes for up to eight entries behind a waiting head.
- 48-entry DTLB with 4 KiB, 2 MiB and 1 GiB pages, a lookup port for each
  load and store pipe, and eight walks in flight, which misses of one cycle
  to one page share.
- 32 KiB, 8-way, VIPT L1 with 8 banks and pseudo-LRU, and a poison flag per
  line.
- 16 MSHRs, MESI with transient states, 8-entry writeback buffer.
- AMOs and LR/SC of the RV A extension. An LR reservation holds off a snoop
  for at most 32 cycles from the snoop's arrival.
- Zabha and Zacas in every build: the nine AMOs on bytes and halfwords, and
  AMOCAS on 1, 2, 4, 8 and 16 bytes, dispatched as a group of SQ entries that
  carry the compare and swap values.
- Way prediction in every build. A micro-tag of each set and way (a valid
  bit and an 8-bit hash of the virtual tag) names the predicted way in LT,
  and the predicted word is checked, merged with forwarded bytes and aligned
  in LM, so its result leaves in cycle 3. Every other hit takes the 4-cycle
  path. A result port carries one result a cycle, and an issue slot is
  skipped after a slow result to return to 3-cycle mode. CONTROL bit 4 turns
  the fast path off, and WP_SLOW counts the hits that took the slow path.
- A per-hart RVWMO mode, chosen with the translation context, in which a load
  keeps its value past an invalidation of its line wherever RVWMO allows it.
  TSO is the default, and the mode is present in every build.
- Options, all built in the default build and removed by parameter:
  - SECDED ECC on every data word and all three tag copies, with a tag
    compare that tolerates one flipped bit, scrubbing, poison, error
    injection, and a way lost to an uncorrectable tag invalidated and
    broadcast by its set (`ECC_EN`).
  - Hardware misaligned loads and stores, free within an 8-byte word and
    split into two halves across words, lines and pages (`MISALIGN_EN`).
  - Store-set memory-dependence predictor with a 1,024-entry SSIT in RAM
    macros and a 64-entry LFST, which holds loads and the stores of a set
    behind the set's older store until its address is known
    (`STORE_SET_EN`).
  - 16-stream stride prefetcher issuing non-binding GetS and GetM
    (`PREFETCH_EN`).
  - Second store-address pipe with its own store data and completion ports,
    and paired departures from the store queue (`STORE_PIPE2_EN`).

The specification is `doc/interface.rst`. The internal interfaces, with the
timing of every signal between units, are in `doc/internals.rst`, the
protocol models in `doc/protocol_model.rst`, the reference model and its
checkers in `doc/reference_model.rst`, the test plan in `doc/test_plan.rst`,
and the review of the architecture in `doc/design_review.rst`. The register header is `rtl/lgh_regs.h`.

## Use

The test command, which CI runs through `.ci/run` with the number of cores
for `N`, is

```
make -j N --output-sync=target lint test elab formal mutants
```

| Target | Contents |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the default and minimal builds, at the full and the reduced sizes |
| `test` | Reference-model self-test, the unit tests (`unit-dtlb`, `unit-up`, `unit-sq`, `unit-lq`, `unit-coh`, `unit-wmo`, `unit-ssp`, `unit-prefetch`) and the top-level tests (`test-top`) on both builds, every test a make job of its own |
| `elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `formal` | SymbiYosys proofs of store-buffer order, the coherence credit counters, the MSHR file, the load queue's squash marks, the update pipe's set interlock and snoop wait, the LQ's RVWMO decision and the uniqueness of the way predictor's micro-tags |
| `mutants` | The enabled rows of the mutant table `dv/mutants/mutants.tsv` |
| `regress` | Every random top-level test on both builds over 200 seeds, one make job per run (outside CI) |
| `coverage` | Line, branch and cover-point coverage of the top-level and unit tests on both builds (outside CI) |
| `gate`, `gate-reset` | Top-level tests on the netlist, and the reset check of the netlist from X in Icarus: the whole block at the reduced sizes with `SIZES=reduced GATE_WHOLE=1`, or unit netlists inside the RTL top (outside CI) |
| `model` | The Murphi models, checked with rumur (outside CI) |
| `synth` | Synthesis of the whole block, each unit mapped on its own, or of one unit (`DESIGN=<unit>`), then timing before and after buffering (outside CI) |
| `pnr` | Layout of one unit through the stock OpenROAD flow, at the reduced sizes with `SIZES=reduced` (outside CI) |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and Bitwuzla, eqy, Icarus Verilog, rumur, g++, ccache and
OpenROAD-flow-scripts with the ASAP7 platform. `.ci/run` installs ccache from Debian.

## Results

Measured results are listed below with the make target that measured them.
Top-level figures are from the default build unless the row says otherwise.
This release adds way prediction. Its figures were measured on the RTL of
86a4508, whose checkers later changed only in their cover points. The RTL of
this release differs from it in three commits with the same logic: the load
pipe reads the fast result's valid instead of a second copy of the fast flag
(5b8c18e), the LW stage folds the VA hash once (16eecff), and the update pipe
carries the µtag in its operation record instead of a register chain beside
it (a58a30a). On that RTL lint and elaboration pass, `make test-top` passes
166 of 166 and 153 of 153, `unit-up`, `unit-coh` and `unit-lq` and the update
pipe's proof pass, mutants m010, m056, m092 and m099 are killed and m026 is
proved equivalent again, and the logs of tso_random_2, misalign_tso,
wp_install_and_fix, wp_two_fixes and pf_streams (seed 1, both builds) are the
same as on 86a4508. The syntheses, coverage, seed sweep and clean CI run were
not repeated on it. A row that
names 62c330f or an earlier revision gives a figure of a release before,
which was not measured again. Every target of the requirements is listed,
and the misses are repeated in the known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 hit load-to-use | 4 cycles, and 3 cycles on a hit in the predicted way (specification section 19) | 3 cycles on a predicted hit, on a load forwarded entirely from the SQ or from the SB, on a mix of forwarded and cache bytes and after a correction; 4 cycles on a hit in another way and on a hit with no prediction; on both builds | `make test-top` (measure_load_to_use) |
| 3-cycle share of the L1 hits of the sustained loads | 95 % at least | 100 % on both builds: 2,812 loads returned in 3 cycles, 1 in 4 and 187 later, after replays, and WP_SLOW read 0 (2,810, 0, 190 and 0 in the minimal build) | `make test-top` (measure_throughput) |
| Split load hitting in both lines | 10 cycles (specification section 13.6) | 10 cycles. It was 9 before the LQ took a load's outcome from the LW register: the second half is now picked from its LQ entry one cycle later | `make test-top` (measure_load_to_use) |
| Sustained loads per cycle | 1.6 | 1.77 (1.78 in the minimal build). With the fast path off (CONTROL bit 4, review row V3) 1.78 (1.74), every hit in 4 cycles and counted in WP_SLOW | `make test-top` (measure_throughput, measure_throughput_wp_off) |
| Sustained stores per cycle (specification section 12) | 1.8 in the default build, measured in the minimal build | 1.975 on 2,048 stores from the first issue to the last drain, with 1,058 cycles of two issues. 0.972 in the minimal build, whose SQ hands one store a cycle to the SB | `make test-top` (measure_store_throughput) |
| Snoops during the paired store stream (review row S2) | 48 cycles at most | 11 cycles worst for snoops to the stream's lines and to other lines, and 40 cycles (43 in the minimal build) with an LR reservation holding a line | `make test-top` (stream_snoops, stream_snoops_lr) |
| Snoop arrival to first answer beat | 48 cycles at most | 40 cycles worst in the top-level tests of the default build and 43 in the minimal build (stream_snoops_lr), and 41 cycles worst on each build in the 1,440 runs of the seed sweep (tso_atomics) | `make test-top`, `make regress` |
| LR hold-off of a snoop from its arrival | 32 cycles at most | 32 cycles in lr_hold_limit, where the hold ends at the limit and the SC fails, on both builds | `make test-top` (lr_hold_limit) |
| Inv during an AMO's Upgrade from S | answered within 48 cycles | 7 cycles | `make test-top` (amo_upgrade_inv) |
| Inv during an AMOCAS.Q's Upgrade from S, and a snoop to its line | answered within 48 cycles | 7 cycles for the Inv, 12 cycles worst for FwdGetM and FwdGetS, on both builds | `make test-top` (zacas_upgrade_inv, zacas_snoop) |
| AMOCAS latency, commit to the last completion of its group | measured | On a line in M: 11 cycles for B to D and 15 for Q (an AMO of any size 9). On a miss with the home answering in 10 cycles: 42 to 43 cycles for B to D and 46 for Q (an AMO 40). Both builds, seed 1 | `make test-top` (measure_amocas) |
| Top-level tests | all pass | 166 of 166 in the default build and 153 of 153 in the minimal build on 86a4508, none marked as a known failure. 22 tests are new, for way prediction (`measure_throughput_wp_off` and `wp_*`), and `measure_load_to_use` and `measure_throughput` measure the 3-cycle results. The core model now commits a load no earlier than the second cycle after its result (specification section 2.5), and the random tests `tso_random_2`, `tso_random_4`, `wmo_random_4` and `misalign_tso` run through synonyms and reused ASIDs | `make test-top` |
| Seed sweep of the random top-level tests | 200 seeds of each, on both builds | On the tree of d10a263 (the RTL of 86a4508): seeds 1 to 40 of all 18 random tests on both builds, 1,440 runs, every run passed, worst snoop latency 41 cycles on each build (tso_atomics seeds 29 and 31). Of the loads whose last issue returned in 3 or 4 cycles, 89.6% returned in 3 in the default build and 79.7% in the minimal build (215,308 and 208,448 loads), and WP_SLOW counted slow hits for 8.4% and 8.1% of the load results; the random tests run through synonyms, reused ASIDs and contended lines by design. It took 128 minutes with three jobs beside CI, coverage, mutant and synthesis runs | `make regress REGRESS_SEEDS=40` |
| Trained store-set loop (section 14.6) | at most 2 squashes in 32 iterations | 1 squash with one iteration in flight (32 with the predictor off), 1 with four iterations in flight and store addresses out of order (47 off) | `make test-top` (ssp_loop, ssp_loop_deep) |
| Prefetcher on strided streams | fewer demand misses | 640 demand misses and 7,679 cycles off, 448 and 7,621 on (390 before the MSHR file answered from registered offers) | `make test-top` (pf_streams) |
| FENCE behind 16 store-buffer misses | misses overlap | 220 cycles mean, 225 worst, up to 8 GetM outstanding | `make test-top` (pf_fence_probes) |
| Line and branch coverage | 90% lines and 90% branches on each build | 98.7% lines and 99.0% branches in the default build, 97.8% and 98.4% in the minimal build, with no exclusion of a line or branch, on ee91960 (the RTL of 86a4508 with its final checkers). The new way predictor and fast-path files are at 100%. The run took 47 minutes with two jobs beside the seed sweep and other runs | `make coverage` |
| Cover points of the test plan | every point hit | 83 of 83 in the default build and 80 of 80 in the minimal build on ee91960, 19 of them new for way prediction: a fast result from each of the eight ways, every byte forwarded, a held result, the return to 3-cycle mode, the skipped slot and a replay turned away in it, a dropped correction, a cleared duplicate, corrections of both pipes, an install beside a correction and a read of a set written in the same cycle. The three points of two store pipes are marked unbuilt for the minimal build in `dv/cov/exclusions.txt` | `make coverage` |
| RVWMO relaxation in message passing | r2=0 appears with the reader in RVWMO mode, never with FENCE r,r and FENCE w,w | Appears (wmo_mp); never with fences or with an acquire (wmo_mp_fences, wmo_mp_acquire), on both builds | `make test-top` |
| Squashes of a contended 4-hart run in each mode | reported | 4,996 in TSO mode and 4,802 in RVWMO mode in the default build, 6,126 and 5,616 in the minimal build (seed 1) | `make test-top` (wmo_squash_count) |
| Formal proofs | every proof passes | 8 of 8 in the clean CI run of 5599034: store-buffer order with pairs of stores written as one entry, snoop and response credits, MSHR file, LQ squash marks with both store pipes' search ports and the RVWMO marks (551 s of clock time beside the seed sweep), update-pipe interlock and snoop wait, the RVWMO decision at 8 LQ and 6 SQ entries, and the uniqueness of the way predictor's µtags at 4 sets with free installs and corrections (10 s), seven by k-induction and the snoop-buffer credits by PDR. Each job also has a cover task that must reach every cover statement of its harness (the activity the proof is about), so that an assumption that rules the activity out fails the job. With the clearing of equal hashes removed from a copy of the way predictor, its proof fails | `make formal` |
| Mutants | every enabled row killed, at most two waived | 97 rows: 93 killed, m018 and m074 waived with their reasons in the table, m026 and m088 proved equivalent by eqy. Twelve rows (m092 to m103) were drawn from the lines added or changed for way prediction (`make mutants-draw MUTANT_COUNT=12 MUTANT_SINCE=5384d84`), five in the load pipe, four in the way predictor and one each in the registers, the SB and the update pipe, and every one is killed. m095 (the fast path's sign bit) survived `measure_load_to_use`, whose loads are 8 bytes wide, and is killed by `basic`. m026 follows its moved line in the update pipe, and the way predictor's rows run in CI | `make mutants`, `make mutants-prove` |
| Protocol models | under 5 minutes each | `make model` passed on the tree of 86a4508 in 6.9 minutes with two jobs beside other runs: every model without error and every broken variant with its own error. Message model 703,244 states in 109 s, its lost-way run 52,330 states in 6 s, pipeline model 493,721 states in 317 s (past five minutes at a load average of about 12, see the known issues), its scrub run 624,349 states in 106 s, squash model of RVWMO mode 1,271,500 states in 60 s, AMOCAS group model 63,882 states in 1 s, paired departure model 107,552 states in 12 s. The new fast-path model (`lgh_fast`, the commit window of a 3-cycle result) has 6,583 states, below 1 s, no error and every cover hit, and its broken variant (a commit one cycle after the result and a marked load on the fast path) fails on the broadcast rule in 834 states | `make model` |
| Clock | 425 MHz at the ASAP7 slow corner | Met before placement. Whole block on the RTL of 86a4508, each unit mapped on its own: worst setup -775.4 ps as synthesized and +56.1 ps after buffering (1,264,687 and 1,419,025 cells, 101 macros), from `core_lsu_flush_i` into the LQ squash request. Ideal clocks and no wire delay, so placement and routing may still lose it. The release before (62c330f) had +57.3 ps after buffering | `make synth` |
| Hold | no negative hold slack at the fast corner | +18.5 ps as synthesized and +2.9 ps after buffering, whole block on 86a4508, ideal clocks | `make synth` |
| Top-level tests at the reduced sizes | all pass except those that measure a full-size target | 111 of 114 in the default build and 103 of 105 in the minimal build, before wmo_lost_set was added (not run at these sizes). measure_throughput (1.30 loads per cycle), pf_streams and pf_fence_probes measure targets of the full sizes | `make test-top SIZES=reduced` |
| Netlist runs | one top-level test on the synthesized netlist | basic and tso_random_2 (seed 1) pass on the whole block synthesized as one netlist at the reduced sizes (466,503 cells and 101 macros) on the RTL of 285c225, each unit verilated on its own, with the same cycle counts as the RTL at those sizes. The checkers bind to RTL internals and do not run on the netlist, so the verdict is the testbench's own, with the reference model | `make gate SIZES=reduced GATE_WHOLE=1` |
| Reset from X | every control output known after reset | The same netlist in Icarus: all 26,953 reset flops and every output known while reset is held, and no control output of `lgh_lsu` unknown in the 16 cycles after it. After reset about 199 payload flops load unknown data from RAM rows or flops without reset, while their valid bits stay known | `make gate-reset SIZES=reduced GATE_WHOLE=1` |
| Layout | routed, no DRC violation, no negative setup at WC or hold at BC | Met by 20 layouts of the RTL of 285c225, the release before: `lgh_agu`, `lgh_amo`, `lgh_regs`, `lgh_lq_wmo`, `lgh_store_pipe`, `lgh_dtlb_walk`, `lgh_prefetch` and `lgh_load_pipe` at the full sizes, `lgh_sb`, `lgh_dtlb`, `lgh_mshr`, `lgh_coh` and `lgh_ssp` at the reduced sizes, `lgh_lq` and `lgh_sq` at 8 and 6 entries, and the update pipe's five stage modules. The SQ, LQ, SB, DTLB, predictor and load pipe changed for the second store-address pipe and were not laid out again, and neither was the second store pipe instance, which is the same module. Way prediction changed the load pipe, the MSHR file, the SB, the SQ head, the prefetcher, the atomics unit, the registers and the update pipe and added the way predictor, and none of them was laid out again. Missed by the data cache, whose third run reached global routing without overflow and met timing there (+10.3 ps WC setup, +0.06 ps BC hold) but ran out of memory in detailed routing, and the update pipe's logic between its modules (7,448 cells) was not laid out | `make pnr DESIGN=<unit>` |
| Clean CI run | 30 minutes on the machine's cores | 37.7 minutes on eight cores for a clean clone of 5599034 with an empty HOME and an empty compiler cache, beside the seed sweep on three cores, all stages passing: lint, elaboration, the reference-model self-test, every unit test, 8 proofs with their cover tasks, 319 top-level test jobs (166 and 153), the m026 and m088 equivalence proofs and 97 mutant rows (93 killed, 2 waived, 2 equivalent). It used 232 minutes of processor time. Later commits change the RTL only as the paragraph above the table says. The release before took 19.8 minutes beside a coverage run | `.ci/run` (`make -j N --output-sync=target lint test elab formal mutants`) |

### Synthesis by unit

Each unit was synthesized alone with `make synth DESIGN=<unit>`, with every
port at the budget of `syn/constraints.sdc` (706 ps outside the block). The
timing after buffering is that of the netlist after `repair_design` for a
fanout of 16 and the library's slew and capacitance limits, with ideal clocks,
no wire delay and no path excluded. Slacks are in ps and areas in um2. Units
whose RTL changed in this release were synthesized again on the revision
named in the last column.

The units are listed in the following table.

| Unit | Cells | Cells buffered | Macros | Area buffered | Setup (WC) | Setup buffered (WC) | Hold buffered (BC) | Revision |
|---|---|---|---|---|---|---|---|---|
| `lgh_agu` | 1,761 | 1,815 | 0 | 178.8 | +213.0 | +74.8 | +39.0 | df50bd9 |
| `lgh_dtlb` | 65,466 | 76,460 | 0 | 10,042.3 | +110.0 | +129.5 | +18.5 | 62c330f |
| `lgh_dtlb_walk` | 8,426 | 9,378 | 0 | 1,112.4 | +165.2 | +46.4 | +23.6 | 443a906 |
| `lgh_load_pipe` | 31,823 | 33,989 | 0 | 4,377.8 | +208.1 | +168.3 | +18.5 | 86a4508 |
| `lgh_store_pipe` | 6,243 | 6,764 | 0 | 808.9 | +518.0 | +460.4 | +20.3 | df50bd9 |
| `lgh_lq` | 247,078 | 277,611 | 0 | 34,899.2 | -1,284.4 | +22.0 | +18.5 | 62c330f |
| `lgh_lq_wmo` | 4,996 | 5,264 | 0 | 534.0 | +434.4 | +384.8 | +43.4 | 039c1ca |
| `lgh_sq` | 300,228 | 329,749 | 0 | 38,836.7 | +75.1 | +25.2 | +18.5 | 86a4508 |
| `lgh_sb` | 116,420 | 132,129 | 0 | 16,046.2 | +382.0 | +406.4 | +33.3 | b17baf6 |
| `lgh_ssp` | 54,665 | 62,478 | 8 | 9,379.1 | +138.4 | +308.1 | +18.5 | 62c330f |
| `lgh_dcache` | 58,274 | 70,746 | 93 | 29,165.1 | +593.9 | +555.2 | 0.0 | 8d13c2d |
| `lgh_update_pipe` | 87,193 | 92,317 | 0 | 11,439.9 | +362.6 | +294.6 | +18.5 | b17baf6 |
| `lgh_mshr` | 123,882 | 143,812 | 0 | 17,230.7 | +287.6 | +256.4 | +32.3 | b17baf6 |
| `lgh_coh` | 54,113 | 59,064 | 0 | 7,778.2 | +415.8 | +360.0 | +18.5 | 435446b |
| `lgh_amo` | 3,502 | 3,749 | 0 | 487.5 | +616.5 | +597.4 | +19.4 | b17baf6 |
| `lgh_prefetch` | 22,885 | 25,821 | 0 | 3,324.8 | +682.8 | +763.6 | +18.5 | b17baf6 |
| `lgh_regs` | 4,997 | 5,318 | 0 | 665.6 | +919.6 | +919.6 | +18.5 | 86a4508 |
| `lgh_way_pred` | 49,649 | 56,772 | 0 | 6,630.0 | +453.6 | +395.5 | +45.9 | bc0665c |

Every unit meets the clock alone after buffering. With way prediction the
load pipe has +168.3 ps (+152.9 before). Its fast path adds the µtag compare
in LT and the check, merge, rotate and sign extension of the predicted word in
LM, and at the port budget the forwarding answers reach the fast result flops
with +1,219.0 ps (SQ) and +1,216.8 ps (SB), the fast valid with +1,390.6 and
+1,352.1 ps, and the µtags the LT register with +1,590.6 ps. The way
predictor's worst path is its read from the set index to the µtag outputs,
545 ps through the unit. `lgh_sq` keeps its worst path in the LM PA confirm.
`lgh_lq` keeps +22.0 ps from 62c330f, and its worst path is the flush test of
the replay pick. `lgh_update_pipe` keeps its worst path in U1. `lgh_lq_wmo`
is the RVWMO decision alone, with the ports at the LQ's budget.

### Whole block

`make synth` maps every unit instance with the stock flow in its own make
job (`SYN_CORES` jobs at once), synthesizes the top with the units as black
boxes, joins the netlists and times the whole block with `syn/sta.tcl`. On
86a4508, with way prediction, the run took about 40 minutes with three jobs
beside test runs, and the block has 1,264,687 cells as synthesized
and 1,419,025 after buffering, with 101 macros. Worst setup is -775.4 ps as
synthesized and +56.1 ps after buffering, and hold +18.5 and +2.9 ps. The
release before (62c330f) had +57.3 ps after buffering on the same path. The
ten worst endpoints after buffering are listed below, in ps.

| Slack (ps) | Startpoint | Endpoint |
|---|---|---|
| +56.1 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[6]$_DFFE_PN0P_/D` |
| +56.3 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[10]$_DFFE_PN0P_/D` |
| +56.3 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[9]$_DFFE_PN0P_/D` |
| +56.3 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[11]$_DFFE_PN0P_/D` |
| +56.3 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[12]$_DFFE_PN0P_/D` |
| +56.3 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[13]$_DFFE_PN0P_/D` |
| +56.3 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[7]$_DFFE_PN0P_/D` |
| +56.3 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[8]$_DFFE_PN0P_/D` |
| +57.9 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[1]$_DFFE_PN0P_/D` |
| +65.5 | `core_lsu_flush_i[10]` | `u_lq/u_squash/lq_core_squash_o[5]$_DFFE_PN0P_/D` |

The worst path across each unit boundary is listed below, in ps. A row with
(port) starts at an input port or ends at an output port, and (top) names
logic of `lgh_lsu` itself. A dash marks a pair that has no path before
buffering. The way predictor's read crossing (`u_wp` to the load pipes) and
the set index into it are not among the near-critical paths that the script
follows, so they have no row.

| Source | Destination | Synthesized | Buffered | Worst path after buffering |
|---|---|---|---|---|
| (port) | `g_prefetch.u_prefetch` | +538.5 | +457.9 | `core_lsu_flush_i[8]` to `g_prefetch.u_prefetch/useful_valid_q[3]$_DFFE_PN0P_/D` |
| (port) | `g_ssp.u_ssp` | +341.2 | +419.8 | `core_lsu_flush_i[2]` to `g_ssp.u_ssp/wait_sq_q[203]$_DFFE_PP_/D` |
| (port) | `u_amo` | +687.1 | +676.3 | `core_lsu_flush_i[8]` to `u_amo/state_q[3]$_DFF_PN0_/D` |
| (port) | `u_coh` | +1,291.3 | +1,296.2 | `home_lsu_rspo_credit_i[0]` to `u_coh/u_snoop/owed_q[1]$_DFF_PN1_/D` |
| (port) | `u_dc` | +178.2 | +538.2 | `core_lsu_ld_i[104]` to `u_dc/g_bank[5].g_check.u_check/g_macro.g_tile[0].u_macro/raddr_in[1]` |
| (port) | `u_lq` | +816.1 | +451.8 | `core_lsu_flush_i[10]` to `u_lq/u_squash/lq_core_squash_valid_o$_DFF_PN0_/D` |
| (port) | `u_mshr` | +305.5 | +261.0 | `core_lsu_flush_i[8]` to `u_mshr/acked_q[15]$_DFFE_PN0P_/D` |
| (port) | `u_regs` | +1,015.0 | +942.2 | `rst_ni` to `u_regs/count_q[34]$_DFFE_PN0P_/D` |
| (port) | `u_sb` | +696.2 | +674.0 | `core_lsu_flush_i[8]` to `u_sb/own_state_q[0]$_DFFE_PN0P_/D` |
| (port) | `u_sq` | +151.1 | +249.1 | `core_lsu_flush_i[9]` to `u_sq/replay_pend_q[37]$_DFFE_PN0P_/D` |
| (port) | `u_tlb` | +597.3 | +530.5 | `core_lsu_flush_i[9]` to `u_tlb/u_walk/key_q[126]$_DFFE_PP_/D` |
| (port) | `u_up` | +1,079.6 | +1,070.2 | `core_lsu_flush_i[8]` to `u_up/u_arb/lp_scrub_q[21]$_DFF_PN0_/D` |
| (port) | `u_wp` | +367.2 | +311.0 | `core_lsu_flush_i[8]` to `u_wp/valid_q[457]$_DFFE_PN0P_/D` |
| (port) | `g_lp[0].u_lp` | +551.9 | +91.3 | `core_lsu_flush_i[9]` to `u_sq/xlat_q[348]$_DFFE_PN0P_/D` |
| (port) | `g_lp[1].u_lp` | +586.1 | +56.1 | `core_lsu_flush_i[10]` to `u_lq/u_squash/lq_core_squash_o[6]$_DFFE_PN0P_/D` |
| (port) | `g_sp[0].u_sp` | +768.4 | +685.8 | `core_lsu_st_i[14]` to `g_sp[0].u_sp/st_q[135]$_DFFE_PP_/D` |
| (port) | `g_sp[1].u_sp` | +826.1 | +790.6 | `core_lsu_st_i[100]` to `g_sp[1].u_sp/st_q[135]$_DFFE_PP_/D` |
| (top) | `u_coh` | - | +209.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[41]$_DFFE_PN0P_/D` |
| (top) | `u_lq` | - | +56.1 | `core_lsu_flush_i[10]` to `u_lq/u_squash/lq_core_squash_o[6]$_DFFE_PN0P_/D` |
| (top) | `u_mshr` | - | +209.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[41]$_DFFE_PN0P_/D` |
| (top) | `u_up` | - | +209.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[41]$_DFFE_PN0P_/D` |
| `u_amo` | (top) | - | +209.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[41]$_DFFE_PN0P_/D` |
| `u_amo` | `u_coh` | +621.1 | +503.1 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_coh/u_rspo/credit_q[4]$_DFFE_PN0P_/D` |
| `u_amo` | `u_dc` | +737.2 | +750.7 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_dc/g_tag[2].u_tag/g_macro.g_tile[0].u_macro/raddr_in[5]` |
| `u_amo` | `u_mshr` | +314.9 | +246.6 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[15]$_DFFE_PN0P_/D` |
| `u_amo` | `u_sb` | +777.5 | +652.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_sb/send_q[4]$_DFFE_PN0P_/D` |
| `u_amo` | `u_up` | +385.6 | +241.3 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_up/u_arb/g_scrub.u_scrub/entry_q[77]$_DFFE_PN0P_/D` |
| `u_coh` | (port) | +1,550.2 | +1,550.2 | `u_coh/u_rspo/coh_home_rspo_o[259]$_DFFE_PN0P_/QN` to `lsu_home_rspo_o[259]` |
| `u_coh` | `u_mshr` | +1,465.5 | +1,386.3 | `u_coh/u_wb/state_q[23]$_DFFE_PN0P_/QN` to `u_mshr/get_credit_q[4]$_DFFE_PN0P_/D` |
| `u_coh` | `u_up` | - | +209.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[41]$_DFFE_PN0P_/D` |
| `u_dc` | `u_up` | +1,141.7 | +1,102.2 | `u_dc/up_tag_set_q[0]$_DFFE_PN0P_/QN` to `u_up/u2_look_q[175]$_DFFE_PN0P_/D` |
| `u_dc` | `g_lp[0].u_lp` | +1,799.8 | +1,749.8 | `u_dc/lp_set_q[1]$_DFFE_PN0P_/QN` to `g_lp[0].u_lp/u_ecc/lm_poison_q[2]$_DFFE_PN0P_/D` |
| `u_dc` | `g_lp[1].u_lp` | +1,806.3 | +1,752.9 | `u_dc/lp_set_q[7]$_DFFE_PN0P_/QN` to `g_lp[1].u_lp/u_ecc/lm_poison_q[6]$_DFFE_PN0P_/D` |
| `u_lq` | (port) | +1,373.9 | +1,380.2 | `u_lq/tail_q[3]$_DFF_PN0_/QN` to `lsu_core_disp_lq_o[3]` |
| `u_mshr` | `u_coh` | +1,399.6 | +1,420.3 | `u_mshr/get_credit_q[1]$_DFFE_PN0P_/QN` to `u_coh/coh_home_req_o[27]$_DFFE_PN0P_/D` |
| `u_mshr` | `u_lq` | +1,727.6 | +1,701.5 | `u_mshr/state_q[17]$_DFFE_PN0P_/QN` to `u_lq/u_wake/recent_q[35]$_DFF_PN0_/D` |
| `u_mshr` | `g_lp[0].u_lp` | +889.8 | +857.2 | `u_mshr/state_q[2]$_DFFE_PN0P_/QN` to `g_lp[0].u_lp/u_lw/lp_lq_wb_le_o[264]$_DFFE_PN0P_/D` |
| `u_regs` | (port) | +1,502.3 | +1,502.4 | `u_regs/regs_ctrl_o[3]$_DFFE_PN1P_/QN` to `lsu_irq_error_o` |
| `u_sb` | `g_prefetch.u_prefetch` | +266.1 | +329.5 | `u_sb/tail_q[2]$_DFFE_PN0P_/QN` to `g_prefetch.u_prefetch/stream_q[764]$_DFF_PN0_/D` |
| `u_sb` | `u_amo` | +1,319.3 | +1,295.0 | `u_sb/tail_q[1]$_DFFE_PN0P_/QN` to `u_amo/result_q[10]$_DFFE_PN0P_/D` |
| `u_sb` | `u_dc` | +579.1 | +756.9 | `u_sb/tail_q[2]$_DFFE_PN0P_/QN` to `u_dc/up_tag_set_q[1]$_DFFE_PN0P_/D` |
| `u_sb` | `u_lq` | +1,496.8 | +1,499.8 | `u_sb/tail_q[1]$_DFFE_PN0P_/QN` to `u_lq/u_wake/walk_last_xlat_q[55]$_DFFE_PN0P_/D` |
| `u_sb` | `u_sq` | +793.1 | +692.5 | `u_sb/tail_q[1]$_DFFE_PN0P_/QN` to `u_sq/u_head_copy/head_entry_o[255]$_DFFE_PN0P_/D` |
| `u_sb` | `u_tlb` | +1,178.6 | +1,153.3 | `u_sb/tail_q[1]$_DFFE_PN0P_/QN` to `u_tlb/entry_q[2842]$_DFFE_PP_/D` |
| `u_sb` | `u_up` | +527.8 | +452.7 | `u_sb/head_q[1]$_DFFE_PN0P_/QN` to `u_up/u2_look_q[114]$_DFFE_PN0P_/D` |
| `u_sb` | `g_lp[0].u_lp` | +1,710.5 | +1,470.1 | `u_sb/lt_word_q[0]$_DFFE_PP_/Q` to `g_lp[0].u_lp/u_fast/fast_result_o[73]$_DFFE_PN0P_/D` |
| `u_sb` | `g_lp[1].u_lp` | +1,419.1 | +1,299.5 | `u_sb/lt_word_q[3]$_DFFE_PP_/Q` to `g_lp[1].u_lp/u_fast/fast_result_o[128]$_DFFE_PN0P_/D` |
| `u_sq` | (port) | +1,385.7 | +1,423.1 | `u_sq/sq_disp_pos_o[5]$_DFF_PN0_/QN` to `lsu_core_disp_sq_o[5]` |
| `u_sq` | `u_sb` | +1,275.7 | +1,293.4 | `u_sq/u_head_copy/head_entry_o[216]$_DFFE_PN0P_/QN` to `u_sb/data_q[7440]$_DFFE_PP_/D` |
| `u_sq` | `g_lp[0].u_lp` | +1,393.5 | +1,335.1 | `u_sq/g_fwd[0].u_fwd/sel_idx_lm_q[6]$_DFFE_PN0P_/QN` to `g_lp[0].u_lp/u_fast/fast_result_o[128]$_DFFE_PN0P_/D` |
| `u_sq` | `g_lp[1].u_lp` | +1,418.9 | +1,596.2 | `u_sq/g_fwd[1].u_fwd/sel_idx_lm_q[42]$_DFFE_PN0P_/QN` to `g_lp[1].u_lp/lw_sq_q[74]$_DFFE_PN0P_/D` |
| `u_tlb` | (port) | +702.8 | +739.1 | `u_tlb/u_walk/next_q[1]$_DFFE_PN0P_/QN` to `lsu_ptw_req_o[10]` |
| `u_tlb` | `u_lq` | +1,893.2 | +1,853.0 | `u_tlb/u_walk/wake_valid_q$_DFF_PN0_/QN` to `u_lq/u_wake/walk_last_xlat_q[53]$_DFFE_PN0P_/D` |
| `u_tlb` | `g_lp[0].u_lp` | +1,851.9 | +1,768.0 | `u_tlb/ctx_q[20]$_DFF_PN0_/QN` to `g_lp[0].u_lp/lm_ctl[214]$_DFFE_PN0P_/D` |
| `u_tlb` | `g_lp[1].u_lp` | +1,851.9 | +1,768.0 | `u_tlb/ctx_q[20]$_DFF_PN0_/QN` to `g_lp[1].u_lp/lm_ctl[214]$_DFFE_PN0P_/D` |
| `u_tlb` | `g_sp[1].u_sp` | - | +91.3 | `core_lsu_flush_i[9]` to `u_sq/xlat_q[348]$_DFFE_PN0P_/D` |
| `u_up` | (top) | - | +209.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[41]$_DFFE_PN0P_/D` |
| `u_up` | `u_coh` | +1,449.9 | +209.2 | `u_amo/resv_valid_q$_DFFE_PN0P_/QN` to `u_mshr/state_q[41]$_DFFE_PN0P_/D` |
| `u_up` | `u_dc` | +613.1 | +574.4 | `u_up/u_check/u3_o[923]$_DFFE_PN0P_/QN` to `u_dc/bank_wr_q[600]$_DFFE_PN0P_/D` |
| `u_up` | `u_mshr` | +1,524.7 | +1,523.4 | `u_up/u_resp/up_mshr_fill_upd_u4_o[617]$_DFF_PN0_/QN` to `u_mshr/fill_q[1776]$_DFFE_PP_/D` |
| `u_up` | `u_regs` | +1,765.9 | +1,748.3 | `u_up/u_resp/up_regs_event_u4_o[72]$_DFF_PN0_/QN` to `u_regs/err_addr_q[51]$_DFFE_PN0P_/D` |
| `u_up` | `u_sb` | +1,726.0 | +1,693.2 | `u_up/stage_busy[1]$_DFF_PN0_/QN` to `u_sb/upgrade_q$_DFFE_PN0P_/D` |
| `g_lp[0].u_lp` | (port) | +1,357.7 | +1,322.9 | `g_lp[0].u_lp/u_lw/result_valid_q$_DFF_PN0_/QN` to `lsu_core_ld_result_o[64]` |
| `g_lp[0].u_lp` | `u_dc` | +792.2 | +736.9 | `g_lp[0].u_lp/lm_pa_q[32]$_DFFE_PN0P_/QN` to `u_dc/plru_q[130]$_DFFE_PN0P_/D` |
| `g_lp[0].u_lp` | `u_sb` | +1,319.1 | +1,355.5 | `g_lp[0].u_lp/lp_fwd_lt_o[8]$_DFFE_PN0P_/QN` to `u_sb/lt_select_q[37]$_DFFE_PP_/D` |
| `g_lp[0].u_lp` | `u_sq` | +1,012.5 | +965.8 | `g_lp[0].u_lp/lp_fwd_lt_o[23]$_DFFE_PN0P_/QN` to `u_sq/g_fwd[0].u_fwd/sel_idx_lm_q[19]$_DFFE_PN0P_/D` |
| `g_lp[0].u_lp` | `u_tlb` | - | +91.3 | `core_lsu_flush_i[9]` to `u_sq/xlat_q[348]$_DFFE_PN0P_/D` |
| `g_lp[1].u_lp` | (port) | +1,357.7 | +1,322.9 | `g_lp[1].u_lp/u_lw/result_valid_q$_DFF_PN0_/QN` to `lsu_core_ld_result_o[212]` |
| `g_lp[1].u_lp` | (top) | - | +56.1 | `core_lsu_flush_i[10]` to `u_lq/u_squash/lq_core_squash_o[6]$_DFFE_PN0P_/D` |
| `g_lp[1].u_lp` | `u_dc` | +761.3 | +718.6 | `g_lp[1].u_lp/lm_pa_q[32]$_DFFE_PN0P_/QN` to `u_dc/plru_q[220]$_DFFE_PN0P_/D` |
| `g_lp[1].u_lp` | `u_sb` | +1,344.4 | +1,370.4 | `g_lp[1].u_lp/lp_fwd_lt_o[8]$_DFFE_PN0P_/QN` to `u_sb/lt_select_q[244]$_DFFE_PP_/D` |
| `g_lp[1].u_lp` | `u_sq` | +1,005.2 | +989.3 | `g_lp[1].u_lp/lp_fwd_lt_o[8]$_DFFE_PN0P_/QN` to `u_sq/g_fwd[1].u_fwd/sel_idx_lm_q[46]$_DFFE_PN0P_/D` |
| `g_sp[0].u_sp` | (port) | +1,541.2 | +1,544.9 | `g_sp[0].u_sp/sp_core_done_o[69]$_DFFE_PP_/Q` to `lsu_core_st_done_o[69]` |
| `g_sp[1].u_sp` | (port) | +1,541.2 | +1,544.9 | `g_sp[1].u_sp/sp_core_done_o[69]$_DFFE_PP_/Q` to `lsu_core_st_done_o[153]` |
| `g_sp[1].u_sp` | `u_sq` | - | +91.3 | `core_lsu_flush_i[9]` to `u_sq/xlat_q[348]$_DFFE_PN0P_/D` |

### Layout by unit

The whole block is far past the 40,000 cells that route on one of these
machines, so layout runs unit by unit with `make pnr DESIGN=<unit>` from the
configuration and SDC in `syn/`, with the parameters of the unit's first
instance in the default build. A unit past about 40,000 cells whose size
follows the queue sizes is laid out at the reduced sizes of `SIZES=reduced`
(specification section 1.1). The LQ and SQ keep about 58,000 cells there, so
they are laid out at 8 and 6 entries by adding
`SIZE_DEFINES="LGH_LQ_N=8 LGH_SQ_N=6 LGH_SB_N=4 LGH_MSHR_N=4 LGH_WB_N=2 LGH_TLB_N=16"`
to the command. The update pipe keeps 67,257 cells at the reduced sizes, so its
five stage modules are laid out one by one (`DESIGN=lgh_update_pipe_arb` and
so on, with `PNR_PARAMS="ECC_EN 1"` where the module has the parameter). The
figures are read from the routed design by `syn/pnr_check.tcl`, with
extracted parasitics and propagated clocks. Cells are counted after routing
without tap and fill cells, and utilization includes the tap cells.

The routed units are listed in the following table. Each has every net
routed and no DRC violation after routing.

| Unit | Sizes | Cells | Macros | Core area (um2) | Utilization | Setup WC | Hold BC | Revision |
|---|---|---|---|---|---|---|---|---|
| `lgh_agu` | full | 2,041 | 0 | 459.6 | 47.1% | +112.9 ps | +30.0 ps | 75eb053 |
| `lgh_amo` | 3,502 | 3,749 | 0 | 487.5 | +616.5 | +597.4 | +19.4 | b17baf6 |
| `lgh_regs` | 4,997 | 5,318 | 0 | 665.6 | +919.6 | +919.6 | +18.5 | 86a4508 |
| `lgh_way_pred` | 49,649 | 56,772 | 0 | 6,630.0 | +453.6 | +395.5 | +45.9 | bc0665c |
| `lgh_lq_wmo` | full | 6,051 | 0 | 1,243.4 | 48.6% | +248.1 ps | +102.2 ps | 75eb053+ |
| `lgh_store_pipe` | full | 6,585 | 0 | 1,970.3 | 43.6% | +417.0 ps | +30.0 ps | 75eb053+ |
| `lgh_dtlb_walk` | full | 8,751 | 0 | 2,476.2 | 42.8% | +130.5 ps | +29.2 ps | 75eb053+ |
| `lgh_prefetch` | 22,885 | 25,821 | 0 | 3,324.8 | +682.8 | +763.6 | +18.5 | b17baf6 |
| `lgh_load_pipe` | 31,823 | 33,989 | 0 | 4,377.8 | +208.1 | +168.3 | +18.5 | 86a4508 |
| `lgh_sb` | 116,420 | 132,129 | 0 | 16,046.2 | +382.0 | +406.4 | +33.3 | b17baf6 |
| `lgh_dtlb` | TLB 16 | 28,079 | 0 | 8,742.4 | 42.5% | +174.5 ps | +42.1 ps | 285c225 |
| `lgh_lq` | LQ 8 | 32,469 | 0 | 9,265.0 | 44.3% | +150.5 ps | +30.4 ps | 285c225 |
| `lgh_sq` | 300,228 | 329,749 | 0 | 38,836.7 | +75.1 | +25.2 | +18.5 | 86a4508 |
| `lgh_mshr` | 123,882 | 143,812 | 0 | 17,230.7 | +287.6 | +256.4 | +32.3 | b17baf6 |
| `lgh_coh` | WB 2 | 36,204 | 0 | 9,680.2 | 49.1% | +199.2 ps | +30.0 ps | 285c225 |
| `lgh_ssp` | LQ 16, SQ 12 | 22,080 | 8 | 10,560.0 | 42.7% | +315.5 ps | +16.4 ps | 285c225 |
| `lgh_update_pipe_arb` | reduced | 14,825 | 0 | 2,924.7 | 56.5% | +213.4 ps | +22.0 ps | 285c225 |
| `lgh_update_pipe_check` | reduced | 23,686 | 0 | 5,169.7 | 53.7% | +391.0 ps | +27.0 ps | 285c225 |
| `lgh_update_pipe_resp` | reduced | 17,318 | 0 | 3,483.6 | 61.4% | +1,209.4 ps | +27.5 ps | 285c225 |
| `lgh_update_pipe_lookup` | reduced | 19,278 | 0 | 4,490.9 | 47.0% | +110.1 ps | +81.8 ps | 285c225 |
| `lgh_update_pipe_exec` | reduced | 13,807 | 0 | 2,237.7 | 57.1% | +122.7 ps | +30.0 ps | 285c225 |

These layouts were run on the release before the second store-address pipe.
The SQ, LQ, SB, DTLB, predictor and load pipe have changed since and were
not laid out again. A revision marked 75eb053+ is 75eb053 with part of the reduced-size changes
of 285c225. At the full sizes the RTL of all three revisions gives the same
logic, and no RTL file has changed since 285c225. The coherence controller's
layout resumed from the clock tree of a run started earlier on the same RTL. Detailed routing took 10 to
45 minutes a unit with two or three threads, two or three layouts at a time.
The pins of the update pipe's modules are placed one track apart, because
four of them have more port bits than pin slots at the default spacing.

The units without a finished layout are listed in the following table, and
the known issues list them. The update pipe's own logic between its stage
modules (7,448 cells) is laid out in no run.

| Unit | Sizes | Cells synthesized | Furthest step | Best figure |
|---|---|---|---|---|
| `lgh_dcache` | full, 93 macros | 58,367 (74,578 placed) | Detailed routing (third run), stopped when the machine ran out of memory at 21.3 GB | With the macro clock pins in the flop tree in small clusters, a core at 30% utilization, 3 um halos, placement density 0.45, routing up to M9 and port delays referred to the clock at a flop of the unit (`syn/lgh_dcache.sdc`): clock arrival 638 to 757 ps at the flops and 699 to 805 ps at the macros (166 ps skew, against 748 ps before), global routing without overflow, and +10.3 ps WC setup and +0.06 ps BC hold after global routing. With parasitics estimated from the placement, `syn/pnr_check.tcl` gave -81.8 ps WC setup, from `lp_dc_req_la_i` through a hold buffer to a RAM read enable |

## Known issues

Every failing test, missed target and open weakness is listed below.

| Item | Reason |
|---|---|
| Whole-block timing is met only before placement, by +56.1 ps after buffering | Measured on 86a4508 (`make synth`) with ideal clocks and no wire delay. The worst paths run from `core_lsu_flush_i` into the LQ squash request. The whole block is too large to place and route on these machines |
| Thirteen signals between units are not yet registered | `doc/internals.rst` section 10 lists them: reads of the SB line storage by pointer, the MSHR file's first-entry picks with the fill-buffer read, the snoop-buffer searches against the atomic hold, the load pipe's scrub request from the LW ECC decode, the LQ's violation search to the predictor and the atomic request gated by the snoop wait. In the whole-block run on 285c225 every path between two units met the clock, the worst at +179.5 ps, from the atomics unit's reservation flag into the update pipe's scrub entry |
| The data cache has no finished layout | Three runs in this release: the macros were clocked up to 525 ps after the flops because the stock flow builds them a tree of their own that stops after three levels, with leaf nets up to 100 um long. Clustering the macro clock pins into the flop tree brought the skew to 166 ps, and global routing ended without overflow with +10.3 ps WC setup and +0.06 ps BC hold. Detailed routing needed more than the 23 GB of the machine (21.3 GB at 10% of its first pass) and was stopped. Input-to-RAM read-enable paths across the 304 um die keep only a few ps of setup margin (`make pnr DESIGN=lgh_dcache`) |
| Units changed for the second store-address pipe and for way prediction have no layout of this release | The SQ, LQ, SB, DTLB, predictor and load pipe changed for the second pipe, and the load pipe, MSHR file, SB, SQ head, prefetcher, atomics unit, registers and update pipe for way prediction, which also adds the way predictor (56,772 cells after buffering). All were synthesized alone and meet the clock after buffering, but their layouts in the table are of 285c225 or missing. The SQ keeps +25.2 ps after buffering, the thinnest margin of any unit |
| A synonym pair, or two lines of one set whose virtual tags fold to one hash, take the slow path alternately | Each has a µtag of its own hash, and each correction moves the one valid µtag of that hash, so loads that alternate between the two addresses hit in 4 cycles every time (specification section 19.3, `wp_synonym`, `wp_hash_alias`). In the seed sweep WP_SLOW counted slow hits for 8.4% of all load results of the random tests, and up to about a third in those that run through synonyms (tso_random_2 seed 1: 4,768 of 16,042) |
| A replay that the LQ presents in a skipped slot is turned away | The LQ picks its replays a cycle ahead of the slot, so such a replay is parked as a load denied its bank and presented again about four cycles later |
| The way predictor's read crossing has no whole-block figure | The set index leaves the load pipe at about 1,451 ps, the read takes 545 ps through the way predictor alone, and the pipe accepts the µtags up to about 2,296 ps, so about 300 ps remain by the unit figures. The whole-block script follows near-critical paths only, and none of them crosses into or out of the way predictor |
| An install of an invalid µtag is not reached by any test | No fill request of the block lacks a virtual address in practice: a prefetch stream trained by the second pass of a split load takes the µtag of the next access with one before it can issue. The proof of the way predictor writes invalid µtags from its free inputs |
| The clean CI run took 37.7 minutes, past the aim of 30 | It ran beside the seed sweep on three of the eight cores, and used 232 minutes of processor time. Ten of the twelve new mutant rows build a whole top-level model, which took from 49 s to 8.6 minutes each in the mutant runs of this release, depending on the compiler cache. A run on two cores was not measured, and by that processor time it could come near the 120-minute limit |
| Store accesses of pipe 1 do not train the prefetcher | The prefetcher has one store access port, which takes the rule-5 search of store pipe 0. A write stream issued on both pipes is seen through the stores of pipe 0 alone, which still step through the stream's lines |
| SSP_VIOL counts each violation found | With two pipes it can rise by two in a cycle, although the predictor trains on one of them |
| The update pipe's logic between its stage modules is not laid out | The update pipe keeps 67,257 cells at the reduced sizes, so its five stage modules are laid out one by one, and its own 7,448 cells of stage registers and selects are in no layout |
| The seed sweep reached 40 of its 200 seeds on this RTL | Seeds 1 to 40 of every random test passed on both builds on the tree of d10a263 (1,440 runs). Seeds 41 to 200 were not run on it, and the release before reached seed 80 on its own RTL. The remaining seeds need about 8 hours of a machine with three free cores (`make regress REGRESS_START=41 REGRESS_SEEDS=160`) |
| A test that stops on an assertion cannot be listed as a known failure | A known failure counts only when its log ends in the test's own FAIL line, which a stop on an assertion never prints, so such a test fails CI even when listed. No test is listed as a known failure today |
| The LQ proof is close to its time limit under load | With both search ports it took 532 s in a clean CI run beside the seed sweep. Before, it took 255 s in a clean CI run, but 1,125 s of its 1,800 s limit in an earlier run beside other work, and it reached the limit once beside a whole-block synthesis and mutant runs |
| The pipeline model takes past five minutes under load | Without scrubs it took 317 s of processor time at a load average of about 12 on the tree of 86a4508, and 207 s on an idle machine on c75a893. Its scrub run checks the invariants and deadlock but not liveness, because both together took 501 s |
| The protocol models check lost ways at one line | Two lines with a lost way take the message model past five minutes, so `lgh_msg_lost` runs at three harts and one line, and lost lines in M, whose data is lost by design, are not modelled |
| Message model leaves out evictions at its size and the full-writeback-buffer deadlock | Two lines in a two-way set never need a victim (`doc/protocol_model.rst`) |
| An injection register write in the cycle that an armed injection is decided can be lost | The arrays decide an injection one cycle before the array write, and the clear of the armed flag in the next cycle also removes an arming written in the deciding cycle. The following write is then not injected (review finding L8) |
| A load that finds an uncorrectable word in a line whose Upgrade is outstanding asks for a scrub about every ten cycles until the install | Each scrub leaves the line to the install and logs the error again, so ECC_UCOUNT counts one error many times. Progress holds because installs rank above scrubs (review finding L9) |
| A store-set lookup of an SSIT row that is being written may find no set | The RAM gives no read-during-write data, so only the written entry is forwarded and the other entries of the row read as empty for that lookup |
| The trained-loop figure holds once the predictor is trained | If the first group of iterations in flight runs before any training, up to 4 squashes were seen in that group (specification section 14.6) |
| Write-stream prefetches rarely help store bursts | Probes and the SB head's own request claim those lines first |
| No evictable way in a set | The update pipe then evicts the pseudo-LRU way and an assertion fires, instead of dropping and reissuing the install. The MSHR file's evictable-way refusal prevents the case |
| The full flag of the MSHR file's load response is not read by the load pipe | The load pipe parks every refusal alike. The coherence bench checks the flag, so mutant m055 on it is killed by `unit-coh` |
| The update pipe reads every way of the banks it claims | Taking the way out of the U1 read closed the update pipe's timing, and an update-pipe read now reads up to 64 data macros instead of 8 |
