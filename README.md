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

- Two load pipes and two store-address pipes (one in the minimal build), with
  a load-to-use of 3 cycles on a hit in the predicted way and 4 cycles on any
  other hit, forwarding included.
- 64-entry load queue with snoop and eviction squash of early loads and the
  store-to-load ordering check.
- 48-entry store queue with byte-granular forwarding, two address and two data
  writes a cycle, and paired departures, in which two adjacent committed
  stores of one line leave for the store buffer as one two-word write.
- 16-line committed store buffer that drains in program order and probes for
  ownership for up to eight entries behind a waiting head.
- 48-entry DTLB with 4 KiB, 2 MiB and 1 GiB pages, a lookup port for each load
  and store pipe, and eight walks in flight, shared by the misses of one cycle
  to one page.
- 32 KiB, 8-way, VIPT L1 with 8 banks, pseudo-LRU and a poison flag per line.
- 16 MSHRs, MESI with transient states and an 8-entry writeback buffer.
- AMOs and LR/SC of the A extension. An LR reservation holds off a snoop for at
  most 32 cycles from the snoop's arrival.
- Zabha and Zacas in every build: the nine AMOs on bytes and halfwords, and
  AMOCAS on 1, 2, 4, 8 and 16 bytes, dispatched as a group of SQ entries that
  carry the compare and swap values.
- Way prediction in every build. A µtag of each set and way (a valid bit and
  an 8-bit hash of the virtual tag) names the predicted way in LT, and LM
  checks the predicted word, merges forwarded bytes and aligns it, so the
  result leaves in cycle 3. A result port carries one result a cycle, so an
  issue slot is skipped after a slow result to return to 3-cycle mode.
  CONTROL bit 4 turns the fast path off, and WP_SLOW counts the hits that took
  the slow path.
- A per-hart RVWMO mode, chosen with the translation context, in which a load
  keeps its value past an invalidation of its line wherever RVWMO allows it.
  TSO is the default, and the mode is present in every build.
- Options, all in the default build and removed by parameter:
  - SECDED ECC on every data word and all three tag copies, with a tag compare
    that tolerates one flipped bit, scrubbing, poison, error injection, and a
    way lost to an uncorrectable tag invalidated and broadcast by its set
    (`ECC_EN`).
  - Hardware misaligned loads and stores, free within an 8-byte word and split
    into two halves across words, lines and pages (`MISALIGN_EN`).
  - Store-set memory-dependence predictor with a 1,024-entry SSIT in RAM
    macros and a 64-entry LFST, which holds loads and the stores of a set
    behind the set's older store until its address is known (`STORE_SET_EN`).
  - 16-stream stride prefetcher trained by the loads and the stores of both
    store-address pipes, issuing non-binding GetS and GetM (`PREFETCH_EN`).
  - Second store-address pipe with its own store data and completion ports,
    and paired departures from the store queue (`STORE_PIPE2_EN`).

The specification is `doc/interface.rst`. The internal interfaces and the
timing of every signal between units are in `doc/internals.rst`, the protocol
models in `doc/protocol_model.rst`, the reference model and its checkers in
`doc/reference_model.rst`, the test plan in `doc/test_plan.rst`, the review of
the architecture in `doc/design_review.rst`, and the per-unit synthesis and
layout figures in `doc/results.rst`. The register header is `rtl/lgh_regs.h`.

## Use

The test command is given below. CI runs it through `.ci/run`, with the number
of cores for `N`.

```
make -j N --output-sync=target lint test elab formal mutants
```

The make targets are listed in the following table.

| Target | Contents |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both builds, at the full and the reduced sizes |
| `test` | Reference-model self-test, unit tests (`unit-dtlb`, `unit-up`, `unit-sq`, `unit-lq`, `unit-coh`, `unit-wmo`, `unit-ssp`, `unit-prefetch`) and top-level tests (`test-top`) on both builds |
| `elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop or an undriven or multiply driven net |
| `formal` | SymbiYosys proofs, each with a cover task |
| `mutants` | The enabled rows of `dv/mutants/mutants.tsv` |
| `regress` | Every random top-level test on both builds over 200 seeds (outside CI) |
| `coverage` | Line, branch and cover-point coverage on both builds (outside CI) |
| `gate`, `gate-reset` | Top-level tests on the netlist, and the reset check of the netlist from X in Icarus, for the whole block at the reduced sizes (`SIZES=reduced GATE_WHOLE=1`) or for unit netlists inside the RTL top (outside CI) |
| `model` | Murphi protocol models, checked with rumur (outside CI) |
| `synth` | Synthesis of the whole block, or of one unit with `DESIGN=<unit>`, and timing before and after buffering (outside CI) |
| `pnr` | Layout of one unit (`DESIGN=<unit>`) through the stock OpenROAD flow, at the reduced sizes with `SIZES=reduced` (outside CI) |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and Bitwuzla, eqy, Icarus Verilog, rumur, g++, ccache and
OpenROAD-flow-scripts with the ASAP7 platform. `.ci/run` installs ccache from
Debian.

## Results

Each figure was measured on the revision in its row, in the default build
unless the row names the minimal build. The RTL of this release is that of
af532c0, which later commits leave unchanged, and a row with a revision
older than af532c0 was not measured on it.

| Target | Required | Measured | Revision | Make target |
|---|---|---|---|---|
| L1 hit load-to-use | 4 cycles, 3 on a hit in the predicted way (specification section 19) | 3 cycles on a predicted hit, on a load forwarded entirely from the SQ or the SB, on a mix of forwarded and cache bytes and after a correction. 4 cycles on a hit in another way or with no prediction. Both builds | af532c0 | `make test-top` (measure_load_to_use) |
| 3-cycle share of the sustained-load hits | 95% at least of the hits returned in cycle 3 or 4 (specification section 19.5) | 100% on both builds | af532c0 | `make test-top` (measure_throughput) |
| Split load hitting in both lines | 10 cycles (specification section 13.6) | 10 cycles | af532c0 | `make test-top` (measure_load_to_use) |
| Sustained loads | 1.6 per cycle | 1.76 per cycle (1.78 in the minimal build) | af532c0 | `make test-top` (measure_throughput) |
| Sustained stores | 1.8 per cycle in the default build, also measured in the minimal build (specification section 12) | 1.975 per cycle (0.972 in the minimal build) | af532c0 | `make test-top` (measure_store_throughput) |
| Snoop arrival to first answer beat | 48 cycles at most, also during the paired store stream (review row S2) | 39 cycles worst in the top-level tests (43 in the minimal build), and 43 (35 in the minimal build) in the seed sweep | af532c0 (sweep 7ff5cd2) | `make test-top`, `make regress` |
| LR hold-off of a snoop | 32 cycles at most from the snoop's arrival | 32 cycles, after which the SC fails, on both builds | af532c0 | `make test-top` (lr_hold_limit) |
| Inv during an AMO's Upgrade from S | answered within 48 cycles | 7 cycles | af532c0 | `make test-top` (amo_upgrade_inv) |
| Inv during an AMOCAS.Q's Upgrade from S, and a snoop to its line | answered within 48 cycles | 7 cycles for an Inv and 12 cycles worst for FwdGetM and FwdGetS, on both builds | af532c0 | `make test-top` (zacas_upgrade_inv, zacas_snoop) |
| RVWMO relaxation in message passing | r2=0 appears in RVWMO mode, never with FENCE r,r and FENCE w,w | Appears, and never with fences or with an acquire, on both builds | af532c0 | `make test-top` (wmo_mp, wmo_mp_fences, wmo_mp_acquire) |
| Trained store-set loop | at most 2 squashes in 32 iterations (specification section 14.6) | 1 squash with one iteration in flight, and 1 with four in flight and store addresses out of order | af532c0 | `make test-top` (ssp_loop, ssp_loop_deep) |
| Prefetcher on strided streams | fewer demand misses | 424 demand misses in 7,752 cycles, against 640 in 7,961 with the prefetcher off | af532c0 | `make test-top` (pf_streams) |
| FENCE behind 16 store-buffer misses | misses overlap | 226 cycles mean and 234 worst, with up to 8 GetM outstanding | af532c0 | `make test-top` (pf_fence_probes) |
| Top-level tests | all pass | 173 of 173 in the default build and 158 of 158 in the minimal build, none listed as a known failure | a14b2ba | `make test-top` |
| Seed sweep of the random top-level tests | 200 seeds of each, on both builds | Seeds 1 to 20 of all 18 random tests on both builds, 720 runs, every run passed | 7ff5cd2 | `make regress REGRESS_SEEDS=20` |
| Line and branch coverage | 90% lines and 90% branches on each build | 98.7% lines and 99.0% branches (97.8% and 98.5% in the minimal build), with no line or branch excluded | 7ff5cd2 | `make coverage` |
| Cover points of the test plan | every point hit | 86 of 86 (83 of 83 in the minimal build) | 7ff5cd2 | `make coverage` |
| Formal proofs | every proof passes | 8 of 8, each with its cover task | a14b2ba | `make formal` |
| Mutants | every enabled row killed, at most two waived | 98 rows: 94 killed, 2 waived (m018, m074) and 2 proved equivalent (m026, m088) | a14b2ba | `make mutants`, `make mutants-prove` |
| Protocol models | under 5 minutes each | Every model passes and every broken variant fails with its own error, among them the message model's CompAck rule and its broken run. The message model took 145 s and the pipeline model 262 s at a load average of 13 to 16 | 05c9c7e | `make model` |
| Clock | 425 MHz at the ASAP7 slow corner | +35.5 ps worst setup after buffering, flop to flop into the update pipe's scrub queue, whole block with ideal clocks, no wire delay and the margins of `syn/margins.sdc` | af532c0 | `make synth` |
| Hold | no negative hold slack at the fast corner | +4.8 ps after buffering, whole block with ideal clocks and the margins | af532c0 | `make synth` |
| Netlist run | one top-level test on the synthesized netlist | basic and tso_random_2 (seed 1) pass on the whole-block netlist at the reduced sizes, with the cycle counts of the RTL | 726757f | `make gate SIZES=reduced GATE_WHOLE=1` |
| Reset from X | every control output known after reset | No reset flop and no control output unknown, over the 29,489 flops of the netlist at the reduced sizes | 726757f | `make gate-reset SIZES=reduced GATE_WHOLE=1` |
| Top-level tests at the reduced sizes | all pass except those that measure a full-size target | 164 of 171 (152 of 156 in the minimal build). The failing tests measure rates or queue depths of the full sizes and pass there (known issues) | 726757f | `make test-top SIZES=reduced` |
| Layout | routed, no DRC violation, no negative setup or hold at WC and BC | With the margins of `syn/margins.sdc`: met by 18 units or stage modules, among them the LQ (8 entries), SQ (6), MSHR file (4), coherence controller, load pipe, SB (4) and DTLB (16), and missed by the update pipe's `lgh_update_pipe_exec` (-11.5 ps WC setup) and `lgh_update_pipe_resp` (hold repair stopped at -70.9 ps in clock tree synthesis). The data cache reaches global routing with -69.0 ps WC setup. The store-set predictor has no layout with the margins (`doc/results.rst` section 4) | 726757f and 38fdf93 (same RTL as af532c0), data cache 8d3c42b | `make pnr DESIGN=<unit>`, `make pnr-grt DESIGN=lgh_dcache` |
| Clean CI run | 30 minutes on the machine's cores | 29.4 minutes on eight cores, every stage passing, beside one unit layout | a14b2ba | `.ci/run` (the test command) |

The per-unit synthesis and layout figures, the whole-block timing, the details
of each row and the revisions are given in `doc/results.rst`.

## Known issues

Every failing test, missed target and open weakness is listed below.

| Item | Reason |
|---|---|
| Whole-block timing is known from synthesis alone | The whole-block synthesis meets the clock by +35.5 ps after buffering with ideal clocks, no wire delay and the margins. The block is too large to place and route on these machines, so wire delay and the clock tree may take more than that margin |
| Thirteen signals between units are not yet registered | `doc/internals.rst` section 10 lists them, among them the reads of the SB line storage by pointer and the MSHR file's first-entry picks. In the whole-block synthesis of 86a4508 every path between units meets the clock after buffering, with ideal clocks and no wire delay |
| The data cache misses 425 MHz after global routing and has no finished layout | With every port at its arrival in the block and the margins, global routing ends with -69.0 ps WC setup from `up_dc_wr_u3_i` into the registered bank write, -4.5 ps on the chain from `lp_dc_req_la_i` through the bank grant, and +0.2 ps BC hold (-19.6 ps with parasitics from placement). Detailed routing needs more than the 23 GB of the machine (`make pnr-grt DESIGN=lgh_dcache`) |
| Two update pipe modules miss the margins in layout, and the store-set predictor was not laid out with them | `lgh_update_pipe_exec` routes with -11.5 ps WC setup on the U3 write from `u3_check_i` to `up_dc_wr_u3_o`, the crossing that also fails in the data cache. `lgh_update_pipe_resp` stops in clock tree synthesis, where hold repair reaches its buffer limit after 3,072 buffers at -70.9 ps (from -126.7 ps): about 2,100 input bits go straight into flops that the clock tree reaches 216 ps after the port, against a 50 ps minimum input delay. `lgh_ssp` has only its layout of 285c225 without the margins (`doc/results.rst` section 4.4) |
| A synonym pair, or two lines of one set whose virtual tags fold to one hash, take the slow path alternately | Each correction moves the one valid µtag of the shared hash, so loads that alternate between the two addresses hit in 4 cycles every time (specification section 19.3, `wp_synonym`, `wp_hash_alias`). In the seed sweep WP_SLOW counted 8.4% of the load results as slow hits, and up to about a third in the tests that run through synonyms (tso_random_2 seed 1: 4,768 of 16,042) |
| A replay that the LQ presents in a skipped slot is turned away | The LQ picks its replays a cycle ahead of the slot, so the replay is parked as a load denied its bank and presented again about four cycles later |
| The way predictor's read crossing has no whole-block figure | By the unit figures about 700 ps remain (the set index leaves the load pipe at about 1,045 ps, the read takes 545 ps and the pipe accepts the µtags up to about 2,296 ps, figures without the margins). The whole-block script follows only near-critical paths, and none crosses the way predictor |
| The RAM macro timing is typical at both corners | The platform models `fakeregfile_64x64` at the typical corner alone, so its delay, transition, setup and hold tables are derated by 1.47 at the slow corner and 0.71 at the fast corner, the ratios that a flop-to-flop stage of the platform's standard cells shows against typical |
| An install of an invalid µtag is not reached by any test | Every fill request of the block carries a virtual address in practice, so only the proof of the way predictor writes invalid µtags, from its free inputs |
| A CI run on two cores was not measured | The clean run of 50c59cc used 272 minutes of processor time (230 user and 42 system), so a run on two cores could pass the 120-minute limit. The processor time of the run of a14b2ba was not recorded |
| SSP_VIOL counts each violation found | With two pipes it can rise by two in a cycle, although the predictor trains on one of them |
| The update pipe's logic between its stage modules is not laid out | The update pipe keeps 67,257 cells at the reduced sizes, so its five stage modules are laid out one by one, and its own 7,448 cells of stage registers and selects are in no layout |
| The seed sweep reached 20 of its 200 seeds on this RTL | Seeds 21 to 200 were not run. They need about 10 hours of a machine with two free cores (`make regress REGRESS_START=21 REGRESS_SEEDS=180`) |
| A test that stops on an assertion cannot be listed as a known failure | A known failure counts only when its log ends in the test's own FAIL line, which a stop on an assertion never prints, so such a test fails CI even when listed. No test is listed as a known failure |
| The LQ proof is close to its time limit under load | With both search ports it took 491 s of its 1,800 s limit in the clean CI run of a14b2ba, beside a unit layout. Before the second port it took 255 s in CI but 1,125 s beside other work, and once reached the limit beside a whole-block synthesis and mutant runs |
| The pipeline model comes close to five minutes under load | Its checker took 262 s at a load average of 13 to 16 on 05c9c7e, and 207 s on an idle machine on c75a893. Its scrub run checks the invariants and deadlock but not liveness, because both together took 501 s |
| The protocol models check lost ways at one line | Two lines with a lost way take the message model past five minutes, so `lgh_msg_lost` runs at three harts and one line. Lost lines in M, whose data is lost by design, are not modelled |
| The message model leaves out evictions at its size and the full-writeback-buffer deadlock | Two lines in a two-way set never need a victim (`doc/protocol_model.rst`) |
| An injection register write in the cycle that an armed injection is decided can be lost | The arrays decide an injection one cycle before the array write, and the clear of the armed flag in the next cycle also removes an arming written in the deciding cycle, so the following write is not injected (review finding L8) |
| A load that finds an uncorrectable word in a line whose Upgrade is outstanding asks for a scrub about every ten cycles until the install | Each scrub leaves the line to the install and logs the error again, so ECC_UCOUNT counts one error many times. Progress holds because installs rank above scrubs (review finding L9) |
| A store-set lookup of an SSIT row that is being written may find no set | The RAM gives no read-during-write data, so only the written entry is forwarded and the other entries of the row read as empty for that lookup |
| The trained-loop figure holds once the predictor is trained | A first group of iterations in flight that runs before any training showed up to 4 squashes (specification section 14.6) |
| Write-stream prefetches rarely help store bursts | Probes and the SB head's own request claim those lines first |
| No evictable way in a set | The update pipe then evicts the pseudo-LRU way and an assertion fires, instead of dropping and reissuing the install. The MSHR file's evictable-way refusal prevents the case |
| The full flag of the MSHR file's load response is not read by the load pipe | The load pipe parks every refusal alike. The coherence bench checks the flag, so mutant m055 on it is killed by `unit-coh` |
| The update pipe reads every way of the banks it claims | Taking the way out of the U1 read closed the update pipe's timing, so an update-pipe read reads up to 64 data macros instead of 8 |
| Seven top-level tests fail at the reduced sizes (four in the minimal build) | Besides measure_throughput, pf_streams and pf_fence_probes, these are measure_store_throughput (1.487 stores per cycle), measure_throughput_wp_off (1.22 loads per cycle, 1.23 minimal), pf_store_pipes (4 lines requested ahead), sp2_replay_beside_pipe1 (0 of 9 walker answers inside the pipe 1 stream) and pf_taken_lines (minimal, no probed line taken). Each passes at the full sizes. They were not analysed further than that |
| A testbench build does not follow a change of `SIZES` | The model is generated again, but testbench objects compiled at the earlier sizes are kept, and the mixed build reports false errors (SQ positions of the other size). Remove `build/tb` between sizes |
| One arm of a store pipe fault cause is not covered | The access-fault cause of a walked load on a store pipe (`lgh_store_pipe.sv`, the `CAUSE_LD_ACCESS` arm) is taken by no test, and in the minimal build also the page-fault arm |
