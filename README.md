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
- 16-line committed store buffer draining in program order.
- 48-entry DTLB with 4 KiB, 2 MiB and 1 GiB pages and eight walks in flight.
- 32 KiB, 8-way, VIPT L1 with 8 banks and pseudo-LRU.
- 16 MSHRs, MESI with transient states, 8-entry writeback buffer.
- AMOs and LR/SC of the RV A extension.

The specification is `doc/interface.rst`. The internal interfaces are in
`doc/internals.rst`, the protocol models in `doc/protocol_model.rst`, and the
review of the architecture in `doc/design_review.rst`. The register header is
`rtl/lgh_regs.h`.

## Use

The test command, which CI runs through `.ci/run`, is

```
make lint test elab formal mutants
```

| Target | Contents |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the default and minimal builds |
| `test` | Reference-model self-test, the unit tests (`unit-dtlb`, `unit-up`, `unit-sq`, `unit-lq`, `unit-coh`) and the top-level tests (`test-top`) on both builds |
| `elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `formal` | SymbiYosys proofs of store-buffer order and the coherence credit counters |
| `mutants` | The enabled rows of the mutant table `dv/mutants/mutants.tsv` |
| `model` | The Murphi models, checked with rumur (outside CI) |
| `synth`, `pnr` | Synthesis and timing, and layout of one unit (`DESIGN=<unit>`), outside CI |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices, eqy, rumur, g++ and OpenROAD-flow-scripts with the ASAP7 platform.

## Results

Measured results are listed below with the make target that measured them.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 hit load-to-use | 4 cycles | 4 cycles, also with SQ forwarding | `make test-top` (measure_load_to_use) |
| Sustained loads per cycle | 1.6 | 1.81 | `make test-top` (measure_throughput) |
| Snoop arrival to first answer beat | 48 cycles at most | 21 cycles worst in the top-level tests, 38 in the unit LR-hold test | `make test-top`, `make unit-coh` |
| Top-level tests | all pass | 32 of 32 on each build | `make test-top` |
| Line and branch coverage | 90% | 98.5% lines, 96.5% branches (top-level tests, default build and part of the minimal build) | `make coverage` |
| Mutants | every enabled row killed, at most two waived | 26 enabled rows: 23 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Protocol models | under 5 minutes each | message model 152 s, pipeline model 293 s, no error found | `make model` |
| Clock | 425 MHz at the ASAP7 slow corner | Units timed alone before placement; see known issues | `make synth DESIGN=<unit>` |

`make synth` synthesizes and times the whole block or one unit
(`DESIGN=<unit>`), and `make pnr` takes one unit through the stock OpenROAD
flow to routing. The whole block is past the size that routes in a session, so
layout runs unit by unit from the same configuration and SDC in `syn/`.
`make pnr DESIGN=lgh_store_pipe` routed an earlier revision of that unit with
no DRC violation and positive setup and hold slack at both corners. The
current revision has not been laid out.

## Known issues

Every failing test, missed target and feature not yet built is listed below.

| Item | Reason |
|---|---|
| Store-set predictor, stride prefetcher, ECC and misaligned split not built | The optional units come after the base path. Both builds behave as the minimal build, FEATURE reads 0 in bits 3:0, and every misaligned access faults |
| Store-buffer ownership prefetch not built | Younger SB entries send no non-binding GetM. The SB does not see the array state and asked for lines it already owned, so the request needs a probe through the update pipe first |
| An LR reservation may start holding a line on which a snoop already waits | The coherence controller reports a waiting snoop only for a line already held. The snoop still answers within the 48-cycle bound |
| No evictable way in a set | The update pipe then evicts the pseudo-LRU way and an assertion fires, instead of dropping and reissuing the install. The MSHR file's evictable-way refusal prevents the case |
| Poison is not stored in the array | Without ECC a poisoned fill is installed as clean data |
| Message model leaves out evictions at its size and the full-writeback-buffer deadlock | Two lines in a two-way set never need a victim (`doc/protocol_model.rst`) |
| Unit timing before placement: `lgh_update_pipe` -169 ps, `lgh_lq` -17 ps | Both are port-to-port paths with 706 ps port budgets on each end. The block-level paths are estimated to pass but have not been timed |
| Whole-block synthesis not completed | `make synth` on the whole block did not finish technology mapping within 90 minutes |
| Coverage not in CI | One run takes about 40 minutes. In the coverage build litmus_mp and litmus_2p2w on seed 1 reached the 900 s test time-out, which 16 other reset seeds of the normal build do not reproduce. The cover points c_hold_expires, c_wb_data_split_by_snoop and c_takeover were not hit by the top-level tests |
| Formal proofs cover the store buffer and the coherence credits only | The MSHR file, the load queue and the update pipe have no proof yet |
| Mutant rows of the load pipe, store pipe, AGU and registers not enabled | Their only tests are the top-level tests, whose full rebuild per mutant does not fit the CI time |
| Store-buffer coalescing is not checked by any test | Mutant m020, which stops coalescing, survives and is waived. The unit test checks the order and values of performed stores but not the occupancy of the buffer |
| CI time above the ten-minute aim | Two full Verilator builds of the block and the mutant rebuilds dominate |
