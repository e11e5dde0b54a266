// ----------------------------------------------------------------------------
// lgh_tb_tests_dispatch.cpp
// Dispatch slots presented while ready is low
// ----------------------------------------------------------------------------

#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Dispatch while not ready
// ----------------------------------------------------------------------------

constexpr unsigned kMissLines      = 61;
constexpr unsigned kHeldStores     = 52;
constexpr unsigned kBlockedTimes   = 3;  // presentations per phase
constexpr uint64_t kBlockedSpacing = 7;
constexpr size_t   kLqPhase        = 1;
constexpr size_t   kSqPhase        = 2;

std::string Tails(const Pos& lq, const Pos& sq) {
  return "LQ " + std::to_string(lq.idx) + " wrap " + std::to_string(lq.wrap) + ", SQ " +
         std::to_string(sq.idx) + " wrap " + std::to_string(sq.wrap);
}

// Slots load, store, load, store are presented in cycles with ready low and
// no flush, first with the LQ full of misses, then with the SQ full behind
// a store held at commit. The block must allocate none of them, so the tails
// it reports stay those of the model's own count, and every later dispatch
// gets the positions the model expects.
bool TestDispNotReady(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.core.greedy          = true;
  config.core.dispatch_chance = 1.0;
  config.home.latency_min     = 50;  // both legs of a Get, about 100 cycles
  config.home.latency_max     = 50;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 128);
  Core& core = harness.CoreOf(0);

  // The three stores after the misses share the dispatch cycle of the last
  // miss, so that it leaves exactly three LQ entries free
  std::vector<ProgOp> lq_ops;
  for (unsigned line = 0; line < kMissLines; line++)
    lq_ops.push_back(LoadOp(kData + 64 * line + 8 * random.Range(0, 7), 8));
  for (unsigned i = 0; i < 3; i++)
    lq_ops.push_back(StoreOp(kData + 64 * (64 + i) + 8 * random.Range(0, 7), 8, random.Next()));
  for (unsigned i = 0; i < 8; i++) {
    const uint64_t va = kData + 64 * (72 + i) + 8 * random.Range(0, 7);
    lq_ops.push_back(i % 2 ? StoreOp(va, 8, random.Next()) : LoadOp(va, 8));
  }
  lq_ops.push_back(FenceOp());

  // Stores behind one held at commit, then loads that read some of them
  std::vector<ProgOp>   sq_ops;
  std::vector<uint64_t> stored;
  ProgOp held       = StoreOp(kData + 64 * 96, 8, random.Next());
  held.commit_delay = 400;
  sq_ops.push_back(held);
  for (unsigned i = 0; i < kHeldStores; i++) {
    const uint64_t va = kData + 64 * (97 + i % 24) + 8 * (i / 24);
    sq_ops.push_back(StoreOp(va, 8, random.Next()));
    stored.push_back(va);
  }
  for (unsigned i = 0; i < 6; i++) sq_ops.push_back(LoadOp(random.Pick(stored), 8));
  sq_ops.push_back(FenceOp());

  core.SetProgram({Quiet(&harness), MakePhase(Bare(), lq_ops, harness.Tables()),
                   MakePhase(Bare(), sq_ops, harness.Tables())});

  std::array<unsigned, 3> presented{};
  uint64_t                last  = 0;
  bool                    moved = false;
  core.SetBlockedSlots([&](uint64_t cycle, const CoreView& view, const Pos& lq_tail,
                           const Pos& sq_tail) -> std::vector<uint8_t> {
    // Slot 0 reports the tails themselves
    if (!moved && (view.disp_lq[0] != lq_tail || view.disp_sq[0] != sq_tail)) {
      moved = true;
      report.Fail(cycle, "with ready low the block reports tails " +
                             Tails(view.disp_lq[0], view.disp_sq[0]) + ", expected " +
                             Tails(lq_tail, sq_tail) + " from the dispatches accepted");
    }
    const size_t phase = core.PhaseIndex();
    if (phase != kLqPhase && phase != kSqPhase) return {};
    if (presented[phase] >= kBlockedTimes || (presented[phase] && cycle < last + kBlockedSpacing))
      return {};
    presented[phase]++;
    last = cycle;
    std::printf("  cycle %llu, phase %zu: load, store, load, store presented with ready low, "
                "tails %s\n",
                static_cast<unsigned long long>(cycle), phase, Tails(lq_tail, sq_tail).c_str());
    return {kMopLoad, kMopStore, kMopLoad, kMopStore};
  });
  bool ok = harness.Run();

  if (!presented[kLqPhase])
    report.Fail(harness.Cycle(), "ready never fell while the LQ held the misses");
  if (!presented[kSqPhase])
    report.Fail(harness.Cycle(), "ready never fell while the SQ held the stores");
  return Finish(run, &harness, &report, ok);
}

const TestTable kTable({
    {"disp_not_ready", TestDispNotReady},
});

}  // namespace

}  // namespace lgh
