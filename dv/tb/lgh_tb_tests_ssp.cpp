// ----------------------------------------------------------------------------
// lgh_tb_tests_ssp.cpp
// Top-level tests of the store-set predictor
// ----------------------------------------------------------------------------

#include <cstdio>
#include <map>

#include "lgh_tb_testlib.h"
#include "verilated.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Registers and programs
// ----------------------------------------------------------------------------

constexpr uint8_t kRegControl     = 0x08;
constexpr uint8_t kRegSspInterval = 0x48;
constexpr uint8_t kRegSspWaits    = 0x50;
constexpr uint8_t kRegSspViol     = 0x58;

// Instruction addresses of the trained pair, with SSIT indexes 0x004 and 0x086
constexpr int64_t kStorePc = 0x2000;
constexpr int64_t kLoadPc  = 0x2104;

constexpr unsigned kSweepCycles = 64;

bool PredictorBuilt() { return (kFeatureBits & 1) != 0; }

uint64_t ControlWithPredictor(bool on) { return on ? ControlReset() | 2 : ControlReset() & ~2ull; }

// A store whose address comes late and a load of the same 8 bytes issued
// early, with the pcs every iteration shares
void AddPair(std::vector<ProgOp>* ops, uint64_t va, uint64_t data, int store_delay,
             int load_delay) {
  ProgOp store      = StoreOp(va, 8, data);
  store.pc          = kStorePc;
  store.issue_delay = store_delay;
  store.data_delay  = store_delay;
  ProgOp load       = LoadOp(va, 8);
  load.pc           = kLoadPc;
  load.issue_delay  = load_delay;
  ops->push_back(store);
  ops->push_back(load);
}

// Loads of every line, long enough for the sweep after reset to end
std::vector<ProgOp> WarmOps(unsigned lines) {
  std::vector<ProgOp> ops;
  for (unsigned line = 0; line < lines; line++) ops.push_back(LoadOp(kData + 64 * line, 8));
  ops.push_back(FenceOp());
  return ops;
}

// Counters and squashes sampled when a phase starts
struct Sample {
  uint64_t squashes = 0;
  uint64_t viol     = ~0ull;
  uint64_t waits    = ~0ull;
};

// The reads must land before the first load of the phase can park, so every
// test that samples presents register accesses without delay
void TakeSample(Harness* harness, Phase* phase, Sample* sample) {
  phase->before = [harness, sample]() {
    sample->squashes = harness->CoreOf(0).Stats().squashes;
    harness->QueueRegister(Capture(kRegSspWaits, [sample](uint64_t data) { sample->waits = data; }));
    harness->QueueRegister(Capture(kRegSspViol, [sample](uint64_t data) { sample->viol = data; }));
  };
}

struct Delta {
  uint64_t squashes;
  uint64_t viol;
  uint64_t waits;
};

Delta Between(const Sample& before, const Sample& after) {
  return {after.squashes - before.squashes, after.viol - before.viol, after.waits - before.waits};
}

void Expect(Report* report, Harness* harness, bool condition, const std::string& text) {
  if (!condition) report->Fail(harness->Cycle(), text);
}

// ----------------------------------------------------------------------------
// Trained loop
// ----------------------------------------------------------------------------

// The loop of the specification, once with the predictor disabled and once
// enabled, each on a fresh block. Every iteration is a phase of its own, so
// that it is dispatched only after the previous one has committed.
struct LoopResult {
  Delta    total;
  uint64_t first_squashes;  // in the first phase
};

// With several iterations to a phase, the first iteration still runs alone
// and trains the predictor. The iterations of every later phase are in flight
// together and share one 8-byte word, so an older store of the set overlaps
// every younger load. Their store addresses come 20 to 40 cycles after
// dispatch and so are issued out of order.
bool RunLoop(TestRun* run, bool predictor, unsigned iterations, unsigned in_flight,
             Report* report, LoopResult* result) {
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.register_chance      = 1.0;

  // Verilator accepts a new model only at time 0
  run->context->time(0);
  Harness harness(config, run->context, report);
  Random  random(run->seed);
  FillLines(&harness, &random, kData, 64);

  std::vector<Phase> phases = {MakePhase(Bare(), WarmOps(64), harness.Tables())};
  for (unsigned i = 0, group = 0; i < iterations; group++) {
    std::vector<ProgOp> body;
    if (in_flight == 1) {
      AddPair(&body, kData + 64 * i + 8 * random.Range(0, 7), random.Next() | 1,
              20 + static_cast<int>(random.Range(0, 8)), 2 + static_cast<int>(random.Range(0, 2)));
      i++;
    } else {
      const unsigned count = i == 0 ? 1 : in_flight;
      const uint64_t word  = kData + 64 * group + 8 * random.Range(0, 7);
      for (unsigned j = 0; j < count; j++) {
        const int store_delay = 20 + static_cast<int>(random.Range(0, 20));
        const int load_delay  = 2 + static_cast<int>(random.Range(0, 2));
        AddPair(&body, word, random.Next() | 1, store_delay, load_delay);
      }
      i += count;
    }
    phases.push_back(MakePhase(Bare(), body, harness.Tables()));
  }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  Sample start, second, end;
  TakeSample(&harness, &phases[1], &start);
  TakeSample(&harness, &phases[2], &second);
  TakeSample(&harness, &phases.back(), &end);

  harness.QueueRegister(Write(kRegControl, ControlWithPredictor(predictor)));
  harness.QueueRegister(Read(kRegSspViol, 0));
  harness.QueueRegister(Read(kRegSspWaits, 0));
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  // The loop must start after the sweep
  const auto& timing     = harness.CoreOf(0).LoadTimings();
  const auto  first      = timing.find({0, 0});
  const auto  loop_start = timing.find({1, 1});
  if (first != timing.end() && loop_start != timing.end() &&
      loop_start->second.dispatch < first->second.dispatch + kSweepCycles)
    report->Fail(harness.Cycle(), "the loop started within the sweep");

  result->total          = Between(start, end);
  result->first_squashes = second.squashes - start.squashes;
  std::printf("  predictor %s: %llu squashes (%llu in the first phase), SSP_VIOL +%llu, "
              "SSP_WAITS +%llu in %u iterations, %u in flight\n",
              predictor ? "on" : "off", static_cast<unsigned long long>(result->total.squashes),
              static_cast<unsigned long long>(result->first_squashes),
              static_cast<unsigned long long>(result->total.viol),
              static_cast<unsigned long long>(result->total.waits), iterations, in_flight);
  Finish(run, &harness, report, ok);
  return ok;
}

bool TestSspLoop(TestRun* run) {
  Report         report;
  const unsigned iterations = 32;
  LoopResult     off{}, on{};
  bool           ok = RunLoop(run, false, iterations, 1, &report, &off);
  ok                = RunLoop(run, true, iterations, 1, &report, &on) && ok;

  Report checks;
  auto   fail = [&checks](const std::string& text) { checks.Fail(0, text); };
  if (off.total.squashes * 2 < iterations)
    fail("predictor off: " + std::to_string(off.total.squashes) +
         " squashes, expected one in at least half of the iterations");
  if (PredictorBuilt()) {
    if (on.total.squashes > 1 || on.total.squashes != on.first_squashes)
      fail("predictor on: " + std::to_string(on.total.squashes) + " squashes, " +
           std::to_string(on.first_squashes) + " of them in the first iteration, expected at "
           "most one, in the first iteration");
    if (off.total.viol != off.total.squashes || on.total.viol != on.total.squashes)
      fail("SSP_VIOL does not rise by the number of squashes");
    if (off.total.waits != 0) fail("SSP_WAITS rose with the predictor disabled");
    if (on.total.waits + 1 < iterations)
      fail("predictor on: SSP_WAITS rose by only " + std::to_string(on.total.waits));
  } else {
    if (on.total.squashes * 2 < iterations)
      fail("predictor not built: " + std::to_string(on.total.squashes) +
           " squashes with CONTROL bit 1 written, expected one in at least half of the "
           "iterations");
    if (off.total.viol != 0 || on.total.viol != 0 || off.total.waits != 0 ||
        on.total.waits != 0)
      fail("predictor not built: SSP_VIOL or SSP_WAITS is not 0");
  }
  for (const auto& line : checks.Messages()) std::printf("  %s\n", line.c_str());
  return ok && report.Ok() && checks.Ok();
}

// The same loop with four iterations in flight after the first one. Without
// ordering among the stores of a set, a load released by its own store could
// still be squashed by an older store of the set.
bool TestSspLoopDeep(TestRun* run) {
  Report         report;
  const unsigned iterations = 33;
  const unsigned in_flight  = 4;
  const uint64_t limit      = 2;
  LoopResult     off{}, on{};
  bool           ok = RunLoop(run, false, iterations, in_flight, &report, &off);
  ok                = RunLoop(run, true, iterations, in_flight, &report, &on) && ok;

  Report checks;
  auto   fail = [&checks](const std::string& text) { checks.Fail(0, text); };
  if (off.total.squashes * 2 < iterations)
    fail("predictor off: " + std::to_string(off.total.squashes) +
         " squashes, expected one in at least half of the iterations");
  if (PredictorBuilt()) {
    if (on.total.squashes > limit)
      fail("predictor on: " + std::to_string(on.total.squashes) + " squashes, expected at most " +
           std::to_string(limit));
    // Several violations can meet one load, and the older squash then removes
    // it for the others, so SSP_VIOL may exceed the squashes here
    if (off.total.viol < off.total.squashes || on.total.viol < on.total.squashes)
      fail("SSP_VIOL rose by less than the number of squashes");
    if (off.total.waits != 0) fail("SSP_WAITS rose with the predictor disabled");
  } else {
    if (on.total.squashes * 2 < iterations)
      fail("predictor not built: " + std::to_string(on.total.squashes) +
           " squashes with CONTROL bit 1 written, expected one in at least half of the "
           "iterations");
    if (off.total.viol != 0 || on.total.viol != 0 || off.total.waits != 0 ||
        on.total.waits != 0)
      fail("predictor not built: SSP_VIOL or SSP_WAITS is not 0");
  }
  for (const auto& line : checks.Messages()) std::printf("  %s\n", line.c_str());
  return ok && report.Ok() && checks.Ok();
}

// ----------------------------------------------------------------------------
// Release of a waiting load
// ----------------------------------------------------------------------------

// After training, loads wait for their predicted store and are released by
// its address, by a flush that removes it, and never wait for one that has
// committed
bool TestSspRelease(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.register_chance      = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  auto address = [&random](unsigned index) { return kData + 64 * (index % 64) + 8 * random.Range(0, 7); };

  // Training
  std::vector<ProgOp> train;
  for (unsigned i = 0; i < 8; i++) AddPair(&train, address(i), random.Next() | 1, 24, 3);

  // Released by the store address
  const unsigned      waits = 12;
  std::vector<ProgOp> wait;
  for (unsigned i = 0; i < waits; i++) {
    AddPair(&wait, address(i + 8), random.Next() | 1, 20 + static_cast<int>(random.Range(0, 20)),
            3 + static_cast<int>(i % 2));
    wait.push_back(FenceOp());
  }

  // An older load faults and flushes the store and its waiting load
  const unsigned      flushes = 8;
  std::vector<ProgOp> flush;
  for (unsigned i = 0; i < flushes; i++) {
    ProgOp fault      = LoadOp(kData | 1ull << 60, 8);
    fault.issue_delay = 6 + static_cast<int>(i);
    flush.push_back(fault);
    AddPair(&flush, address(i + 20), random.Next() | 1, 30, 3);
    flush.push_back(FenceOp());
  }

  std::vector<Phase> phases = {MakePhase(Bare(), WarmOps(64), harness.Tables()),
                               MakePhase(Bare(), train, harness.Tables()),
                               MakePhase(Bare(), wait, harness.Tables()),
                               MakePhase(Bare(), flush, harness.Tables())};

  // The store commits before its load is dispatched, because a phase starts
  // only on an empty ROB
  const size_t committed = phases.size();
  for (unsigned i = 0; i < 8; i++) {
    const uint64_t va = address(i + 30);
    ProgOp store      = StoreOp(va, 8, random.Next() | 1);
    store.pc          = kStorePc;
    ProgOp load       = LoadOp(va, 8);
    load.pc           = kLoadPc;
    phases.push_back(MakePhase(Bare(), {store}, harness.Tables()));
    phases.push_back(MakePhase(Bare(), {load}, harness.Tables()));
  }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));

  std::vector<Sample> samples(phases.size());
  for (size_t phase : {size_t{2}, size_t{3}, committed, phases.size() - 1})
    TakeSample(&harness, &phases[phase], &samples[phase]);
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  const Delta waited  = Between(samples[2], samples[3]);
  const Delta flushed = Between(samples[3], samples[committed]);
  const Delta after   = Between(samples[committed], samples.back());
  std::printf("  released by address: %llu squashes, %llu waits\n",
              static_cast<unsigned long long>(waited.squashes),
              static_cast<unsigned long long>(waited.waits));
  std::printf("  flushed store: %llu squashes, %llu waits\n",
              static_cast<unsigned long long>(flushed.squashes),
              static_cast<unsigned long long>(flushed.waits));
  std::printf("  committed store: %llu waits\n", static_cast<unsigned long long>(after.waits));

  // Every load of the wait phase returns after its store address
  const auto& timing = harness.CoreOf(0).LoadTimings();
  unsigned    early  = 0;
  for (size_t index = 0; index + 1 < phases[2].ops.size(); index += 3) {
    const auto store = timing.find({2, index});
    const auto load  = timing.find({2, index + 1});
    if (store != timing.end() && load != timing.end() && load->second.result != 0 &&
        load->second.result <= store->second.issue)
      early++;
  }

  if (PredictorBuilt()) {
    Expect(&report, &harness, waited.squashes == 0 && waited.viol == 0,
           "loads predicted to wait were still squashed or counted as violations");
    Expect(&report, &harness, waited.waits == waits,
           "SSP_WAITS rose by " + std::to_string(waited.waits) + ", expected " +
               std::to_string(waits));
    Expect(&report, &harness, early == 0, std::to_string(early) +
                                              " waiting loads returned before their store address");
    Expect(&report, &harness, flushed.squashes == 0, "a flushed store left a squash behind");
    Expect(&report, &harness, flushed.waits >= flushes,
           "loads of the flush phase did not wait for their store");
    Expect(&report, &harness, after.waits == 0, "a load waited for a committed store");
  } else {
    Expect(&report, &harness, waited.squashes >= waits,
           "predictor not built: " + std::to_string(waited.squashes) +
               " squashes in the wait phase, expected at least one per pair");
    Expect(&report, &harness, waited.waits == 0 && waited.viol == 0,
           "predictor not built: SSP_WAITS or SSP_VIOL is not 0");
  }
  Expect(&report, &harness, harness.CoreOf(0).Stats().exceptions == flushes,
         std::to_string(harness.CoreOf(0).Stats().exceptions) + " faults, expected " +
             std::to_string(flushes));
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Sweep after reset
// ----------------------------------------------------------------------------

// Training, then a reset in later traffic. The first dispatch comes in the
// first cycle after reset, and the sweep must leave the SSIT untrained.
bool TestSspSweep(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.shadow               = true;
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.register_chance      = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  std::vector<ProgOp> train;
  for (unsigned i = 0; i < 16; i++)
    AddPair(&train, kData + 64 * i + 8 * random.Range(0, 7), random.Next() | 1, 24, 3);
  std::vector<ProgOp> tail;
  for (unsigned i = 0; i < 4000; i++) tail.push_back(LoadOp(kData + 8 * random.Range(0, 511), 8));
  tail.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), WarmOps(64), harness.Tables()),
                                MakePhase(Bare(), train, harness.Tables()),
                                MakePhase(Bare(), tail, harness.Tables())});

  // The training must be complete when the reset comes
  size_t phase_at_reset = 0;
  harness.SetCycleHook([&](uint64_t) { phase_at_reset = harness.CoreOf(0).PhaseIndex(); });

  // After reset: loads in the sweep, then pairs after it, in a fresh region
  const uint64_t region   = kData + 0x10'0000;
  const unsigned pairs    = 24;
  Sample         middle, end;
  uint64_t       released = 0;
  harness.ScheduleReset(1500, [&]() {
    released = harness.Cycle();
    harness.RestartReference();
    FillLines(&harness, &random, region, 64);
    std::vector<ProgOp> head;
    for (unsigned line = 0; line < 64; line++) head.push_back(LoadOp(region + 64 * line, 8));
    head.push_back(FenceOp());
    std::vector<Phase> phases = {MakePhase(Bare(), head, harness.Tables())};
    for (unsigned i = 0; i < pairs; i++) {
      std::vector<ProgOp> pair;
      AddPair(&pair, region + 64 * i + 8 * random.Range(0, 7), random.Next() | 1, 24, 3);
      phases.push_back(MakePhase(Bare(), pair, harness.Tables()));
    }
    phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
    TakeSample(&harness, &phases[1], &middle);
    TakeSample(&harness, &phases.back(), &end);
    harness.QueueRegister(Read(kRegSspViol, 0));
    harness.QueueRegister(Read(kRegSspWaits, 0));
    harness.CoreOf(0).SetProgram(phases);
  });
  const bool ok = harness.Run();

  const auto& timing = harness.CoreOf(0).LoadTimings();
  const auto  first  = timing.find({0, 0});
  Expect(&report, &harness, released != 0, "the reset was not applied");
  Expect(&report, &harness, phase_at_reset >= 2, "the reset came before the training ended");
  Expect(&report, &harness, first != timing.end() && first->second.dispatch == released,
         "no dispatch in the first cycle after reset (released at " + std::to_string(released) +
             ", dispatched at " +
             std::to_string(first == timing.end() ? 0 : first->second.dispatch) + ")");

  const Delta loop = Between(middle, end);
  std::printf("  after reset: %llu squashes, SSP_VIOL +%llu, SSP_WAITS +%llu\n",
              static_cast<unsigned long long>(loop.squashes),
              static_cast<unsigned long long>(loop.viol),
              static_cast<unsigned long long>(loop.waits));
  if (PredictorBuilt()) {
    Expect(&report, &harness, loop.squashes == 1,
           "after the sweep the loop took " + std::to_string(loop.squashes) +
               " squashes, expected exactly 1 to retrain a cleared SSIT");
    Expect(&report, &harness, loop.viol == loop.squashes,
           "SSP_VIOL does not rise by the number of squashes");
  } else {
    Expect(&report, &harness, loop.squashes * 2 >= pairs,
           "predictor not built: " + std::to_string(loop.squashes) +
               " squashes, expected one in at least half of the pairs");
  }
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Random multi-hart traffic with the predictor on
// ----------------------------------------------------------------------------

// Short loop bodies make pcs repeat so that the tables train often, and a
// short clear interval starts sweeps in mid-traffic
bool TestSspTso(TestRun* run, unsigned harts, uint64_t interval) {
  Report     report;
  TestConfig config           = BaseConfig(run, harts);
  config.single_reference     = false;
  config.tso_check            = true;
  config.home                 = RecallingHome();
  config.core.flush_rate      = 0.01;
  config.core.issue_delay_max = 24;
  config.max_cycles           = 400000;
  config.slow_hits            = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Footprint  footprint = SameSetFootprint(&random, 10);
  harness.HomeNode().AddRecallLines(footprint.lines);

  // The counters of hart 0 show whether the predictor took part
  std::map<uint64_t, uint64_t> counters;
  Sample                       end;
  for (unsigned hart = 0; hart < harts; hart++) {
    Phase phase = MakePhase(Bare(),
                            TsoOps(&random, static_cast<unsigned>(1000 * run->scale), footprint,
                                   &counters, false),
                            harness.Tables());
    phase.loop_ops = 12 + hart;
    Phase after    = MakePhase(Bare(), {FenceOp()}, harness.Tables());
    if (hart == 0) TakeSample(&harness, &after, &end);
    harness.CoreOf(hart).SetProgram({phase, after});
  }
  harness.QueueRegister(Write(kRegControl, ControlWithPredictor(true)));
  harness.QueueRegister(Write(kRegSspInterval, interval));
  harness.QueueRegister(Read(kRegSspInterval, PredictorBuilt() ? interval : 0));
  bool ok = harness.Run();
  std::printf("  hart 0: SSP_VIOL %llu, SSP_WAITS %llu, squashes %llu\n",
              static_cast<unsigned long long>(end.viol),
              static_cast<unsigned long long>(end.waits),
              static_cast<unsigned long long>(harness.CoreOf(0).Stats().squashes));
  if (PredictorBuilt())
    Expect(&report, &harness, end.waits > 0 && end.waits != ~0ull,
           "no load of hart 0 waited for a predicted store");
  else
    Expect(&report, &harness, end.viol == 0 && end.waits == 0,
           "predictor not built: SSP_VIOL or SSP_WAITS is not 0");
  return Finish(run, &harness, &report, ok);
}

const TestTable kSspTests({
    {"ssp_loop", TestSspLoop},
    {"ssp_loop_deep", TestSspLoopDeep},
    {"ssp_release", TestSspRelease},
    {"ssp_sweep", TestSspSweep},
    {"ssp_tso_2", [](TestRun* run) { return TestSspTso(run, 2, 400); }},
    {"ssp_tso_4", [](TestRun* run) { return TestSspTso(run, 4, 0); }},
});

}  // namespace

}  // namespace lgh
