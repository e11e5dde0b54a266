// ----------------------------------------------------------------------------
// lgh_tb_tests_stream.cpp
// Paired store streams, throughput and snoops
// ----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>

#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Stream program
// ----------------------------------------------------------------------------

constexpr unsigned kStreamLines  = 64;  // 4 KiB, one way of every set
constexpr unsigned kStreamPasses = 4;
constexpr uint64_t kOtherLines   = kData + kSetStride;  // same sets, other tags

// Sustained stores per cycle that the default build must reach
constexpr double kStoreTarget = 1.8;
// Snoops to each kind of line that a stream must have met
constexpr unsigned kMinSnoops = 8;

// Lines behind the line being issued that a recall may pick
constexpr unsigned kRecallReach = 8;

// Reservations in the stream, see StreamProgram
constexpr unsigned kReservePeriod = 192;
constexpr unsigned kReserveOpen   = 32;
constexpr unsigned kReserveSpan   = 64;

enum StreamPhase : size_t { kWarmPhase, kStreamPhase, kReadPhase };

TestConfig StreamConfig(TestRun* run) {
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.commit_chance   = 1.0;
  config.core.greedy          = true;
  config.core.rob_limit       = 128;
  config.core.store_port1     = true;
  config.core.dual_store_rate = 1.0;
  StorePortArgs(run, &config.core);
  return config;
}

// Every stream line and every other line is written once, so both sets of
// lines are held in M before the stream starts. The stream then writes
// consecutive doublewords, each store ready for address and data one cycle
// after dispatch, and the read-back loads every doubleword for the reference.
// With reservations, an LR to the other line of the set four lines ahead of
// the stream opens every kReservePeriod stores, and its SC follows
// kReserveSpan stores later, so the stream drains into the reserved set.
std::vector<Phase> StreamProgram(Harness* harness, Random* random, unsigned stores,
                                 bool reserve = false) {
  std::vector<ProgOp> warm;
  for (unsigned line = 0; line < kStreamLines; line++) {
    warm.push_back(StoreOp(kData + line * 64, 8, random->Next()));
    warm.push_back(StoreOp(kOtherLines + line * 64, 8, random->Next()));
  }
  warm.push_back(FenceOp());

  std::vector<ProgOp> stream;
  uint64_t            reserved = 0;
  for (unsigned i = 0; i < stores; i++) {
    if (reserve && i % kReservePeriod == kReserveOpen) {
      reserved = kOtherLines + (i / 8 + 4) % kStreamLines * 64;
      stream.push_back(AtomicOp(Kind::Lr, reserved, 8, 0));
    }
    ProgOp store      = StoreOp(kData + 8 * (i % (kStreamLines * 8)), 8, random->Next());
    store.issue_delay = 1;
    store.data_delay  = 1;
    stream.push_back(store);
    if (reserve && i % kReservePeriod == kReserveOpen + kReserveSpan)
      stream.push_back(AtomicOp(Kind::Sc, reserved, 8, random->Next()));
  }
  stream.push_back(FenceOp());

  std::vector<ProgOp> read;
  for (unsigned word = 0; word < kStreamLines * 8; word++) {
    read.push_back(LoadOp(kData + 8 * word, 8));
    read.push_back(LoadOp(kOtherLines + 8 * word, 8));
  }
  read.push_back(FenceOp());

  return {MakePhase(Bare(), warm, harness->Tables()), MakePhase(Bare(), stream, harness->Tables()),
          MakePhase(Bare(), read, harness->Tables())};
}

unsigned StreamStores(TestRun* run) {
  return static_cast<unsigned>(kStreamPasses * kStreamLines * 8 * run->scale);
}

// The stream runs from the first store address issue to the completion of
// the FENCE behind it, which completes only once every store has drained
// from the SB into the array
struct StreamTiming {
  uint64_t first_issue = 0;
  uint64_t last_commit = 0;
  uint64_t drained     = 0;
  unsigned stores      = 0;
};

StreamTiming Timing(Harness& harness) {
  StreamTiming timing;
  Core&        core  = harness.CoreOf(0);
  const Phase& phase = core.Phases()[kStreamPhase];
  timing.first_issue = ~0ull;
  for (const auto& [key, times] : core.LoadTimings())
    if (key.first == kStreamPhase && phase.ops[key.second].kind == Kind::Store)
      timing.first_issue = std::min(timing.first_issue, times.issue);
  for (const auto& [key, cycle] : core.CommitCycles()) {
    if (key.first != kStreamPhase) continue;
    const Kind kind = phase.ops[key.second].kind;
    if (kind == Kind::Store) {
      timing.last_commit = std::max(timing.last_commit, cycle);
      timing.stores++;
    } else if (kind == Kind::Fence) {
      timing.drained = cycle;
    }
  }
  return timing;
}

double Rate(unsigned count, uint64_t first, uint64_t last) {
  return last > first ? static_cast<double>(count) / static_cast<double>(last - first) : 0.0;
}

std::string Measure(const char* name, double value) {
  char text[96];
  std::snprintf(text, sizeof text, "%s %.3f", name, value);
  return text;
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

bool TestStoreThroughput(TestRun* run) {
  Report     report;
  TestConfig config = StreamConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  FillLines(&harness, &random, kData, kStreamLines);
  FillLines(&harness, &random, kOtherLines, kStreamLines);
  const unsigned stores = StreamStores(run);
  harness.CoreOf(0).SetProgram(StreamProgram(&harness, &random, stores));
  bool ok = harness.Run();

  const StreamTiming timing = Timing(harness);
  if (timing.stores != stores || timing.drained == 0 || timing.first_issue == ~0ull) {
    report.Fail(harness.Cycle(), "stream incomplete: " + std::to_string(timing.stores) + " of " +
                                     std::to_string(stores) + " stores committed");
    return Finish(run, &harness, &report, false);
  }
  const double rate = Rate(stores, timing.first_issue, timing.drained);
  run->measures.push_back(Measure("stores_per_cycle", rate));
  run->measures.push_back(Measure("stores_per_cycle_to_commit",
                                  Rate(stores, timing.first_issue, timing.last_commit)));
  run->measures.push_back("store_dual_issue_cycles " + std::to_string(StorePorts(&harness).dual));
  std::printf("  %u stores from cycle %llu to the drain at cycle %llu\n", stores,
              static_cast<unsigned long long>(timing.first_issue),
              static_cast<unsigned long long>(timing.drained));

  if (kStorePipes > 1 && rate < kStoreTarget) {
    char text[96];
    std::snprintf(text, sizeof text, "%.3f stores per cycle, target %.1f", rate, kStoreTarget);
    report.Fail(harness.Cycle(), text);
  }
  return Finish(run, &harness, &report, ok);
}

// Recalls of the stream's active line and of the line of another tag in its
// set, while the paired stream drains. The home fails any snoop answered
// later than the bound, and the test checks the worst case again over the
// snoops of the stream. With reservations the line of each LR is recalled
// as soon as the LR has completed, so that the snoop waits for the
// reservation as well.
bool RunStreamSnoops(TestRun* run, bool reserve) {
  Report     report;
  TestConfig config = StreamConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, kStreamLines);
  FillLines(&harness, &random, kOtherLines, kStreamLines);
  const unsigned stores = StreamStores(run);
  harness.CoreOf(0).SetProgram(StreamProgram(&harness, &random, stores, reserve));

  // Positions of every LR and its SC
  struct Reservation {
    size_t   lr;
    size_t   sc;
    uint64_t line;
    bool     recalled;
  };
  std::vector<Reservation> reservations;
  const std::vector<ProgOp>& ops = harness.CoreOf(0).Phases()[kStreamPhase].ops;
  for (size_t index = 0; index < ops.size(); index++) {
    if (ops[index].kind == Kind::Lr)
      reservations.push_back({index, index, ops[index].pa >> 6, false});
    if (ops[index].kind == Kind::Sc) reservations.back().sc = index;
  }

  Home&    home   = harness.HomeNode();
  Core&    core   = harness.CoreOf(0);
  uint64_t next   = 0;
  uint64_t before = ~0ull;  // stores issued ahead of the stream
  bool     stream = true;
  harness.SetCycleHook([&](uint64_t cycle) {
    if (core.PhaseIndex() != kStreamPhase || core.PhaseIdle()) return;
    const auto& done = core.CommitCycles();
    for (Reservation& reservation : reservations) {
      if (reservation.recalled || !done.count({kStreamPhase, reservation.lr}) ||
          done.count({kStreamPhase, reservation.sc}))
        continue;
      reservation.recalled = home.Recall(reservation.line, RecallKind::FwdGetM, cycle);
    }

    uint64_t issued = 0;
    for (uint64_t count : core.Stats().stores_issued) issued += count;
    if (before == ~0ull) before = issued;
    if (cycle < next) return;

    // A line from those still in the SQ or the SB to the one being issued
    const uint64_t written = (issued - before) / 8 + kStreamLines;
    const uint64_t line    = (written - random.Range(0, kRecallReach)) % kStreamLines;
    const uint64_t address = (stream ? kData : kOtherLines) + line * 64;
    const RecallKind kind  = random.Chance(0.5) ? RecallKind::FwdGetS : RecallKind::FwdGetM;
    if (!home.Recall(address >> 6, kind, cycle) &&
        !home.Recall(address >> 6, RecallKind::InvSharers, cycle))
      return;
    stream = !stream;
    next   = cycle + random.Range(8, 40);
  });
  bool ok = harness.Run();

  const StreamTiming timing = Timing(harness);
  unsigned worst = 0, on_stream = 0, on_other = 0;
  for (const auto& record : home.SnoopRecords()) {
    if (record.arrived < timing.first_issue || record.arrived > timing.drained) continue;
    const uint64_t address = record.line << 6;
    (address >= kData && address < kData + kStreamLines * 64 ? on_stream : on_other)++;
    if (record.answered < record.arrived) {
      report.Fail(harness.Cycle(), "snoop of line " + Hex(address) + " arrived at cycle " +
                                       std::to_string(record.arrived) + " and has no answer");
      continue;
    }
    worst = std::max(worst, static_cast<unsigned>(record.answered - record.arrived));
  }
  const std::string name = reserve ? "snoop_latency_max_stream_lr " : "snoop_latency_max_stream ";
  run->measures.push_back(name + std::to_string(worst));
  if (reserve) run->measures.push_back("lr_hold_max " + std::to_string(home.MaxLrHold()));
  run->measures.push_back(Measure("stores_per_cycle_snooped",
                                  Rate(timing.stores, timing.first_issue, timing.drained)));
  std::printf("  %u snoops to stream lines and %u to other lines during the stream, worst %u "
              "cycles\n", on_stream, on_other, worst);
  if (worst > kSnoopBound)
    report.Fail(harness.Cycle(), "a snoop was answered " + std::to_string(worst) +
                                     " cycles after it arrived, bound " + std::to_string(kSnoopBound));
  if (on_stream < kMinSnoops || on_other < kMinSnoops)
    report.Fail(harness.Cycle(), "too few snoops during the stream: " + std::to_string(on_stream) +
                                     " to stream lines, " + std::to_string(on_other) +
                                     " to other lines");
  return Finish(run, &harness, &report, ok);
}

// Pairs of stores ready in one cycle with directed ports in both age
// orders, their data on the crossed ports, and an AMOCAS whose swap and
// operand data come on different ports. In the default build every pair
// must issue in one cycle on the ports asked for.
bool TestDirectedPorts(TestRun* run) {
  Report     report;
  TestConfig config        = BaseConfig(run, 1);
  config.core.issue_chance = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 4);

  constexpr unsigned kPairs = 16;
  std::vector<Phase> phases;
  for (unsigned pair = 0; pair < kPairs; pair++) {
    const int swap    = pair % 2;
    ProgOp    older   = StoreOp(kData + 16 * (pair % 8), 8, random.Next());
    ProgOp    younger = StoreOp(kData + 16 * (pair % 8) + 8 * (pair / 8), 8, random.Next());
    older.issue_delay = younger.issue_delay = 2;
    older.data_delay  = younger.data_delay  = 3;
    older.addr_port   = younger.data_port   = swap;
    younger.addr_port = older.data_port     = 1 - swap;
    phases.push_back(MakePhase(Bare(), {older, younger, FenceOp()}, harness.Tables()));
    phases.back().dispatch_at_start = true;
  }
  ProgOp cas          = CasOp(kData + 128, 8, 0, random.Next(), 1);
  cas.data_delay      = 2;
  cas.data_port       = 0;
  cas.operand_port[0] = 1;
  phases.push_back(MakePhase(Bare(), {cas, LoadOp(kData + 128, 8), FenceOp()}, harness.Tables()));
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  const Core&      core     = harness.CoreOf(0);
  const CoreStats& stats    = core.Stats();
  unsigned         together = 0;
  for (size_t phase = 0; phase < kPairs; phase++) {
    const auto older   = core.LoadTimings().find({phase, 0});
    const auto younger = core.LoadTimings().find({phase, 1});
    if (older == core.LoadTimings().end() || younger == core.LoadTimings().end()) continue;
    together += older->second.issue == younger->second.issue;
  }
  std::printf("  %u of %u pairs issued in one cycle, older on port 0 %llu, on port 1 %llu\n",
              together, kPairs, static_cast<unsigned long long>(stats.dual_older_port0),
              static_cast<unsigned long long>(stats.dual_older_port1));
  if (kStorePipes > 1) {
    if (together != kPairs)
      report.Fail(harness.Cycle(), std::to_string(kPairs - together) +
                                       " directed pairs did not issue in one cycle");
    if (stats.dual_older_port0 != kPairs / 2 || stats.dual_older_port1 != kPairs / 2)
      report.Fail(harness.Cycle(), "dual issues with the older store on port 0 " +
                                       std::to_string(stats.dual_older_port0) + " and on port 1 " +
                                       std::to_string(stats.dual_older_port1) + ", expected " +
                                       std::to_string(kPairs / 2) + " each");
    if (stats.dual_data < kPairs + 1)
      report.Fail(harness.Cycle(), "store data on both ports in " + std::to_string(stats.dual_data) +
                                       " cycles, expected at least " + std::to_string(kPairs + 1));
  }
  return Finish(run, &harness, &report, ok);
}

TestTable tests({
    {"measure_store_throughput", TestStoreThroughput},
    {"stream_snoops", [](TestRun* run) { return RunStreamSnoops(run, false); }},
    {"stream_snoops_lr", [](TestRun* run) { return RunStreamSnoops(run, true); }},
    {"store_ports_directed", TestDirectedPorts},
});

}  // namespace

}  // namespace lgh
