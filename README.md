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
        │ squash, ordering check │   │ LA LT LM LW  │   │ slots 8          │
        └───────┬────────────────┘   └──────┬───────┘   └────────▲─────────┘
                │ committed stores          │ bank reads         │
        ┌───────▼────────┐  drains  ┌───────▼───────────────┐    │
        │ SB 16 lines    ├─────────►│ L1 arrays 32 KiB 8-way│  ┌─┴──────────┐
        └───────┬────────┘          │ 8 banks, 3 tag copies │  │ store pipe │
                │ ownership         └───────▲───────────────┘  │ SA ST SM SW│
        ┌───────▼────────┐ installs ┌───────┴───────────────┐  └────────────┘
        │ MSHR 16        ├─────────►│ update pipe U0..U5    │◄── atomics, LR/SC
        └───────┬────────┘          └───────▲───────────────┘
                │ Gets                      │ snoops, evictions
        ┌───────▼───────────────────────────┴───────────────┐
        │ coherence controller: snoop buffer 4, WB buffer 8 │◄─► L2 home node
        └───────────────────────────────────────────────────┘
```

## Features

- Two load pipes and one store-address pipe, 4-cycle load-to-use on a hit.
- 64-entry load queue with snoop and eviction squash of early loads and the
  store-to-load ordering check.
- 48-entry store queue with byte-granular forwarding.
- 16-line committed store buffer draining in program order, with ownership
  probes for up to eight entries behind a waiting head.
- 48-entry DTLB with 4 KiB, 2 MiB and 1 GiB pages and eight walks in flight.
- 32 KiB, 8-way, VIPT L1 with 8 banks and pseudo-LRU, and a poison flag per
  line.
- 16 MSHRs, MESI with transient states, 8-entry writeback buffer.
- AMOs and LR/SC of the RV A extension. An LR reservation holds off a snoop
  for at most 32 cycles from the snoop's arrival.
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

The specification is `doc/interface.rst`. The internal interfaces, with the
timing of every signal between units, are in `doc/internals.rst`, the protocol models in `doc/protocol_model.rst`, the test
plan in `doc/test_plan.rst`, and the review of the architecture in
`doc/design_review.rst`. The register header is `rtl/lgh_regs.h`.

## Use

The test command, which CI runs through `.ci/run` with the number of cores
for `N`, is

```
make -j N --output-sync=target lint test elab formal mutants
```

| Target | Contents |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the default and minimal builds |
| `test` | Reference-model self-test, the unit tests (`unit-dtlb`, `unit-up`, `unit-sq`, `unit-lq`, `unit-coh`, `unit-wmo`, `unit-ssp`, `unit-prefetch`) and the top-level tests (`test-top`) on both builds, every test a make job of its own |
| `elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `formal` | SymbiYosys proofs of store-buffer order, the coherence credit counters, the MSHR file, the load queue's squash marks and the update pipe's set interlock and snoop wait |
| `mutants` | The enabled rows of the mutant table `dv/mutants/mutants.tsv` |
| `regress` | Every random top-level test on both builds over 200 seeds, one make job per run (outside CI) |
| `coverage` | Line, branch and cover-point coverage of the top-level and unit tests on both builds (outside CI) |
| `gate`, `gate-reset` | Top-level tests with unit netlists inside the RTL top, and the reset check of the netlist from X in Icarus (outside CI) |
| `model` | The Murphi models, checked with rumur (outside CI) |
| `synth` | Synthesis of the whole block, each unit mapped on its own, or of one unit (`DESIGN=<unit>`), then timing before and after buffering (outside CI) |
| `pnr` | Layout of one unit through the stock OpenROAD flow (outside CI) |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and Bitwuzla, eqy, Icarus Verilog, rumur, g++, ccache and
OpenROAD-flow-scripts with the ASAP7 platform. `.ci/run` installs ccache from Debian.

## Results

Measured results are listed below with the make target that measured them.
Top-level figures are from the default build unless the row says otherwise.
The figures are those of the revision with the unit-boundary timing changes
and RVWMO mode, except where a row names an earlier revision. Every target of
the requirements is listed, and the misses are repeated in the known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 hit load-to-use | 4 cycles | 4 cycles, also with SQ forwarding, on both builds | `make test-top` (measure_load_to_use) |
| Split load hitting in both lines | 10 cycles (specification section 13.6) | 10 cycles. It was 9 before the LQ took a load's outcome from the LW register: the second half is now picked from its LQ entry one cycle later | `make test-top` (measure_load_to_use) |
| Sustained loads per cycle | 1.6 | 1.77 (1.78 in the minimal build) | `make test-top` (measure_throughput) |
| Snoop arrival to first answer beat | 48 cycles at most | 39 cycles worst in the top-level tests on each build (lr_hold_limit). The seed sweep was not run on this revision | `make test-top` |
| LR hold-off of a snoop from its arrival | 32 cycles at most | 32 cycles in lr_hold_limit, where the hold ends at the limit and the SC fails, on both builds | `make test-top` (lr_hold_limit) |
| Inv during an AMO's Upgrade from S | answered within 48 cycles | 7 cycles | `make test-top` (amo_upgrade_inv) |
| Top-level tests | all pass | 96 of 96 in the default build, 88 of 88 in the minimal build, none marked as a known failure | `make test-top` |
| Seed sweep of the random top-level tests | 200 seeds of each, on both builds | Not run on this revision. The release before it passed 1,138 runs (seeds 1 to 60 or more of every test and build) on c75a893 | `make regress` |
| Trained store-set loop (section 14.6) | at most 2 squashes in 32 iterations | 1 squash with one iteration in flight (32 with the predictor off), 1 with four iterations in flight and store addresses out of order (47 off) | `make test-top` (ssp_loop, ssp_loop_deep) |
| Prefetcher on strided streams | fewer demand misses | 640 demand misses and 7,679 cycles off, 448 and 7,621 on (390 before the MSHR file answered from registered offers) | `make test-top` (pf_streams) |
| FENCE behind 16 store-buffer misses | misses overlap | 220 cycles mean, 225 worst, up to 8 GetM outstanding | `make test-top` (pf_fence_probes) |
| Line and branch coverage | 90% lines and 90% branches on each build | Not measured on this revision. On c75a893: 99.0% lines and 98.8% branches in the default build, 98.5% and 98.0% in the minimal build, with no exclusion | `make coverage` |
| Cover points of the test plan | every point hit | Not measured on this revision, which adds the RVWMO cover points. On c75a893: 27 of 27 on each build | `make coverage` |
| RVWMO relaxation in message passing | r2=0 appears with the reader in RVWMO mode, never with FENCE r,r and FENCE w,w | Appears (wmo_mp); never with fences or with an acquire (wmo_mp_fences, wmo_mp_acquire), on both builds | `make test-top` |
| Squashes of a contended 4-hart run in each mode | reported | 4,996 in TSO mode and 4,802 in RVWMO mode in the default build, 6,126 and 5,616 in the minimal build (seed 1) | `make test-top` (wmo_squash_count) |
| Formal proofs | every proof passes | 7 of 7: store-buffer order, snoop and response credits, MSHR file, LQ squash marks with the RVWMO marks (650 s of wall time), update-pipe interlock and snoop wait, and the RVWMO decision at 8 LQ and 6 SQ entries, all by k-induction | `make formal` |
| Mutants | every enabled row killed, at most two waived | 66 rows: 63 killed, 1 proved equivalent on c75a893, 2 waived | `make mutants` |
| Protocol models | under 5 minutes each | Squash model of RVWMO mode 1,271,500 states, 72 s of processor time, no error, and a counterexample from each of the broken first rules W2 and W3 (W1 shows no relaxation). Pipeline model 493,721 states, 357 s of processor time at a load average of about 14 (207 s on an idle machine on c75a893), and its scrub run 624,349 states, 141 s, no error. Message model 703,244 states, 106 s, and lost-way run 52,330 states, 6 s, on c75a893, where the message model is unchanged | `make model` |
| Clock | 425 MHz at the ASAP7 slow corner | Missed. Whole block on the RTL of 9175059, each unit mapped on its own: worst setup -400.3 ps as synthesized and -800.0 ps after buffering (1,016,168 and 1,141,181 cells, 101 macros). Every unit pair in the report of paths between units has positive slack (worst +200.6 ps, from `lgh_amo` into the update pipe). The misses start at the flush port: into the SQ head copy (-800.0 ps, since restructured, `lgh_sq` alone +113.0 ps on the final RTL) and into the LQ squash request (-125.1 ps there, -365.6 ps in `lgh_lq` alone on the final RTL). The release before had -615.7 ps | `make synth` |
| Hold | no negative hold slack at the fast corner | +18.5 ps as synthesized and +2.9 ps after buffering, whole block on 9175059, ideal clocks | `make synth` |
| Netlist runs | one top-level test on the synthesized netlist | basic and tso_random_2 (seed 1) pass with the lgh_update_pipe and lgh_mshr netlists in the RTL top, on the RTL of c75a893, not run on this revision. The whole netlist and the LQ and SQ netlists exceed the memory of the machine under Verilator | `make gate` |
| Reset from X | every control output known after reset | Every unit instance of the block netlist of 09f5b60 passes in Icarus, 37,550 of 37,891 reset flops. The coherence controller, which synthesis flattened into the top, passes in its own netlist. Not run on this revision | `make gate-reset` |
| Layout | routed, no DRC violation, no negative setup at WC or hold at BC | Met by the three units laid out on earlier revisions (`lgh_agu`, `lgh_store_pipe`, `lgh_amo`). Two more did not finish routing, and eight units are too large to route on these machines | `make pnr DESIGN=<unit>` |
| Clean CI run | 30 minutes on the machine's cores | 28.1 minutes of wall time on eight cores (194 minutes of processor time), from an empty HOME, on a2ded3d, with other builds running beside it. A two-core run was not measured | `.ci/run` (`make -j N --output-sync=target lint test elab formal mutants`) |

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
| `lgh_agu` | 1,831 | 1,862 | 0 | 185.3 | +191.8 | +65.2 | +34.8 | 443a906 |
| `lgh_dtlb` | 61,923 | 72,477 | 0 | 9,585.3 | +158.0 | +102.6 | +18.5 | 93eb5a3 |
| `lgh_dtlb_walk` | 8,426 | 9,378 | 0 | 1,112.4 | +165.2 | +46.4 | +23.6 | 443a906 |
| `lgh_load_pipe` | 22,368 | 23,852 | 0 | 3,173.0 | +186.0 | +173.2 | +18.5 | 443a906 |
| `lgh_store_pipe` | 6,349 | 6,925 | 0 | 829.7 | +520.2 | +518.3 | +20.3 | 8d13c2d |
| `lgh_lq` | 207,498 | 235,111 | 0 | 29,682.7 | -301.2 | -365.6 | +18.5 | 72e8fa5 |
| `lgh_lq_wmo` | 4,996 | 5,264 | 0 | 534.0 | +434.4 | +384.8 | +43.4 | 039c1ca |
| `lgh_sq` | 174,626 | 192,255 | 0 | 24,695.0 | +109.8 | +113.0 | +13.9 | 72e8fa5 |
| `lgh_sb` | 107,993 | 125,959 | 0 | 15,646.6 | +386.7 | +405.5 | +33.3 | 443a906 |
| `lgh_ssp` | 48,526 | 55,441 | 8 | 8,439.9 | +138.4 | +314.4 | +18.5 | 46cf7b1 |
| `lgh_dcache` | 58,274 | 70,746 | 93 | 29,165.1 | +593.9 | +555.2 | 0.0 | 8d13c2d |
| `lgh_update_pipe` | 81,839 | 86,582 | 0 | 10,677.7 | +360.9 | +281.7 | +18.5 | b86e67e |
| `lgh_mshr` | 120,674 | 136,750 | 0 | 16,431.8 | +208.7 | +173.8 | +31.2 | b9f2917 |
| `lgh_coh` | 54,113 | 59,064 | 0 | 7,778.2 | +415.8 | +360.0 | +18.5 | 435446b |
| `lgh_amo` | 2,164 | 2,322 | 0 | 293.0 | +610.7 | +594.4 | +20.0 | 443a906 |
| `lgh_prefetch` | 21,668 | 24,410 | 0 | 3,133.2 | +691.4 | +751.0 | +18.5 | 443a906 |
| `lgh_regs` | 4,658 | 4,953 | 0 | 622.0 | +919.6 | +919.6 | +18.5 | 443a906 |

Every unit but `lgh_lq` meets the clock alone after buffering. `lgh_lq`
met it at +74.0 ps (a9122d4) until a load marked by its own writeback was
reported a cycle earlier, which puts the flush compare and the writeback
marks in front of the squash pick (-365.6 ps, listed in the known issues).
`lgh_sq` went from -73.0 to +113.0 ps with a registered copy of its head
entry and the RVWMO read-ordering search, and `lgh_dtlb` from -45.7 to +102.6 ps with a registered context and
decoded entry spans and faults. `lgh_lq_wmo` is the RVWMO decision alone,
with the ports at the LQ's budget.

### Layout by unit

The whole block is far past the 40,000 cells that route on one of these
machines, so layout runs unit by unit with `make pnr DESIGN=<unit>` from the
configuration and SDC in `syn/`. The figures are read from the routed design
by `syn/pnr_check.tcl`.

The units laid out are listed in the following table.

| Unit | Cells | Macros | Core area (um2) | Utilization | Setup WC | Hold BC | DRC after routing | Revision |
|---|---|---|---|---|---|---|---|---|
| `lgh_agu` | 2,050 | 0 | 468.9 | 44.8% | +123.3 ps | +30.0 ps | 0 | 443a906 |
| `lgh_store_pipe` | 6,984 | 0 | 1,999.1 | 44.0% | +592.0 ps | +22.6 ps | 0 | 443a906 |
| `lgh_amo` | 3,336 | 0 | 691.6 | 52.9% | +566.1 ps | +26.1 ps | 0 | 0549891 |

The layouts of `lgh_load_pipe` and `lgh_prefetch` did not finish routing in
the time available. The load pipe first stopped in clock-tree synthesis,
where hold repair reached its buffer limit: its flops take data straight
from input ports 50 ps after the ideal edge, and the platform bars every hold
buffer. Layout now allows the four hold-buffer cells, and the second attempt
closed hold at +0.016 ps before routing. `lgh_dtlb_walk`, `lgh_ssp` and
`lgh_regs` would fit a route but were not run. The other units are too large
to route here and are listed in the known issues.

## Known issues

Every failing test, missed target and open weakness is listed below.

| Item | Reason |
|---|---|
| Whole-block timing misses 425 MHz by 800 ps after buffering | Measured on 9175059 (`make synth`). Every unit pair in the report of paths between units meets the clock, but the paths from the flush port into the SQ head copy (-800.0 ps) and into the LQ squash request (-125.1 ps) fail. The SQ path was restructured afterwards (`lgh_sq` alone +113.0 ps on 72e8fa5). The whole block was not synthesized again on the final RTL, because a run takes more than an hour on this machine. The release before had -615.7 ps. Timed before placement with ideal clocks and no wire delay |
| `lgh_lq` misses 425 MHz alone by 366 ps after buffering | The squash request now takes the marks of a load's own writeback in the cycle they are made, which is needed because the load's result reaches the core in that cycle, and the flush compare and those marks both run into the 64-entry oldest-mark pick (`make synth DESIGN=lgh_lq`, 72e8fa5). The pick can ignore the flush and be masked by it afterwards, because a flush removes a suffix of the queue, but that change was not made or measured |
| Thirteen signals between units are not yet registered | `doc/internals.rst` section 10 lists them: reads of the SB line storage by pointer, the MSHR file's first-entry picks with the fill-buffer read, the snoop-buffer searches against the atomic hold, the load pipe's scrub request from the LW ECC decode, the LQ's violation search to the predictor and the atomic request gated by the snoop wait. In the whole-block run every unit pair met the clock, the worst at +200.6 ps |
| Most units are too large to lay out here | `lgh_lq`, `lgh_sq`, `lgh_mshr`, `lgh_sb`, `lgh_update_pipe`, `lgh_dtlb`, `lgh_dcache` and `lgh_coh` have 59,000 to 224,000 cells after buffering, past the roughly 50,000 cells that route on one of these machines. They need a larger machine, or their large arrays laid out as separate blocks |
| Seed sweep not run on this revision | The last sweep (c75a893) ran 60 to 66 seeds of each random test and build, all passing. The new random tests (wmo_random_2, wmo_random_4, wmo_atomics) are in `make regress` and have run on seed 1 only |
| Coverage not measured on this revision | `make coverage` was last run on c75a893. The RVWMO cover points (a kept load and a squash by each of the three reasons) are reached in `unit-wmo` and asserted in the bound checker, but their counts in the coverage database are not measured |
| The pipeline model takes past five minutes under load | Without scrubs it took 357 s of processor time at a load average of about 14, and 207 s on an idle machine on c75a893. Its scrub run checks the invariants and deadlock but not liveness, because both together took 501 s |
| The equivalence of mutant m026 was not proved again on the split update pipe | `dv/mutants/eqy/m026.eqy` reads the new update-pipe files, but the eqy run did not finish in the time available (`make mutants-prove`) |
| A clean CI run was not measured on two cores | The last two-core run (c75a893) took 41.5 minutes. The run on eight cores of this revision took 28.1 minutes and 194 minutes of processor time, so a two-core run would take about 100 minutes by processor time alone, close to the 120-minute limit |
| Netlist runs cover two units, on netlists of earlier revisions | The whole-block netlist and the `lgh_lq` and `lgh_sq` netlists need more memory under Verilator than these machines have, and Icarus ran out of memory on the whole block, so the reset check runs unit by unit. Neither check was run again on the netlists of this release |
| The protocol models check lost ways at one line | Two lines with a lost way take the message model past five minutes, so `lgh_msg_lost` runs at three harts and one line, and lost lines in M, whose data is lost by design, are not modelled |
| Message model leaves out evictions at its size and the full-writeback-buffer deadlock | Two lines in a two-way set never need a victim (`doc/protocol_model.rst`) |
| An injection register write in the cycle that an armed injection is decided can be lost | The arrays decide an injection one cycle before the array write, and the clear of the armed flag in the next cycle also removes an arming written in the deciding cycle. The following write is then not injected (review finding L8) |
| A load that finds an uncorrectable word in a line whose Upgrade is outstanding asks for a scrub about every ten cycles until the install | Each scrub leaves the line to the install and logs the error again, so ECC_UCOUNT counts one error many times. Progress holds because installs rank above scrubs (review finding L9) |
| A store-set lookup of an SSIT row that is being written may find no set | The RAM gives no read-during-write data, so only the written entry is forwarded and the other entries of the row read as empty for that lookup |
| The trained-loop figure holds once the predictor is trained | If the first group of iterations in flight runs before any training, up to 4 squashes were seen in that group (specification section 14.6) |
| Write-stream prefetches rarely help store bursts | Probes and the SB head's own request claim those lines first |
| No evictable way in a set | The update pipe then evicts the pseudo-LRU way and an assertion fires, instead of dropping and reissuing the install. The MSHR file's evictable-way refusal prevents the case |
| The full flag of the MSHR file's load response is not read | The load pipe parks every refusal alike, so the flag is dead in the block. Mutant m055 on it is waived for that reason |
| The update pipe reads every way of the banks it claims | Taking the way out of the U1 read closed the update pipe's timing, and an update-pipe read now reads up to 64 data macros instead of 8 |
