// ----------------------------------------------------------------------------
// lgh_tb_tests_wp.cpp
// Way prediction result timing and registers
// ----------------------------------------------------------------------------

#include "lgh_tb_tests_wp.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>

namespace lgh {

// ----------------------------------------------------------------------------
// Registers and µtags
// ----------------------------------------------------------------------------

uint64_t FastControl(bool fast_off) { return ControlReset() | (fast_off ? kControlFastOff : 0); }

uint64_t QuietFastControl(bool fast_off) {
  return FastControl(fast_off) & ~(kControlPrefetch | kControlScrub);
}

unsigned MicroTag(uint64_t va) {
  return static_cast<unsigned>((va >> 12 ^ va >> 20 ^ va >> 28 ^ va >> 36) & 0xff) ^
         static_cast<unsigned>(va >> 44 & 0xf);
}

// VA bits 12 and 20 fold onto the same hash bit and lie above the set index
uint64_t SameMicroTag(uint64_t va) { return va ^ 0x1000 ^ 0x10'0000; }

// ----------------------------------------------------------------------------
// Result timing of one load pipe
// ----------------------------------------------------------------------------

// A slow result leaves in cycle 4. A fast result leaves in cycle 3 unless the
// load ahead took that cycle, and is then held to cycle 4. The slot after a
// slow load leaves LM is skipped when the load then in LT has a prediction.
void PipeSchedule(std::vector<PipeLoad>* loads, bool fast_off) {
  std::set<uint64_t> skipped;
  for (size_t i = 0; i < loads->size(); i++) {
    PipeLoad& load = (*loads)[i];
    uint64_t  cycle = load.present;
    if (i > 0) cycle = std::max(cycle, (*loads)[i - 1].issue + 1);
    while (skipped.count(cycle)) cycle++;
    load.issue = cycle;

    const bool slow = fast_off || load.path != Path::Fast;
    load.result     = load.issue + (slow ? 4 : 3);
    if (!slow && i > 0 && (*loads)[i - 1].result == load.result) load.result++;

    if (fast_off || load.path == Path::SlowUnpredicted) continue;
    for (size_t ahead = 0; ahead < i; ahead++) {
      const PipeLoad& other = (*loads)[ahead];
      if (other.issue + 1 == load.issue && other.path != Path::Fast) skipped.insert(load.issue + 2);
    }
  }
}

namespace {

// ----------------------------------------------------------------------------
// Directed loads on one pipe
// ----------------------------------------------------------------------------

// Mapped page and its synonym, whose hashes differ in bit 0
constexpr uint64_t kPageA   = kMapped;
constexpr uint64_t kPageB   = kMapped + 0x1000;
constexpr uint64_t kLine    = 64;
constexpr uint64_t kTlbLine = 63 * kLine;  // enters the DTLB, never timed
constexpr unsigned kRepeats = 4;

// Loads of one phase, in presentation order, with the presentation cycle
// relative to the first dispatch of the phase
struct TimedLoad {
  uint64_t va;
  Path     path;
  unsigned offset;
};

struct Group {
  size_t                 phase;
  std::vector<TimedLoad> loads;
  bool                   fast_off;
};

TestConfig TimingConfig(TestRun* run) {
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.commit_chance   = 1.0;
  config.core.greedy          = true;
  config.register_chance      = 1.0;
  return config;
}

// Register accesses in a phase of the given context, so that a translated
// program keeps its context and its DTLB entries
Phase RegisterPhase(Harness* harness, const Ctx& ctx, std::vector<RegAccess> accesses) {
  Phase phase = Registers(harness, std::move(accesses));
  phase.ctx   = ctx;
  return phase;
}

Phase WarmPhase(const Ctx& ctx, const std::vector<uint64_t>& addresses, const PageTables& tables) {
  std::vector<ProgOp> ops;
  for (uint64_t va : addresses) ops.push_back(LoadOp(va, 8));
  ops.push_back(FenceOp());
  return MakePhase(ctx, ops, tables);
}

// Every dispatch is four slots wide, so load i leaves dispatch i / 4 cycles
// after the first and a load is presented one cycle after dispatch at the
// earliest. A load with no other ready beside it goes to pipe 0.
Phase TimedPhase(const Ctx& ctx, const std::vector<TimedLoad>& loads, const PageTables& tables) {
  std::vector<ProgOp> ops;
  for (size_t i = 0; i < loads.size(); i++) {
    ProgOp load      = LoadOp(loads[i].va, 8);
    load.issue_delay = 1 + static_cast<int>(loads[i].offset) - static_cast<int>(i / kDispSlots);
    ops.push_back(load);
  }
  ops.push_back(FenceOp());
  Phase phase             = MakePhase(ctx, ops, tables);
  phase.dispatch_at_start = true;
  return phase;
}

bool CheckGroup(Harness& harness, Report* report, const Group& group) {
  const Core&           core    = harness.CoreOf(0);
  const auto&           timings = core.LoadTimings();
  std::vector<PipeLoad> loads;
  for (size_t i = 0; i < group.loads.size(); i++) {
    const auto found = timings.find({group.phase, i});
    if (found == timings.end() || found->second.result == 0) {
      report->Fail(harness.Cycle(), "phase " + std::to_string(group.phase) + " load #" +
                                        std::to_string(i) + " has no result");
      return false;
    }
    const ProgOp& op = core.Phases()[group.phase].ops[i];
    const uint64_t present = found->second.dispatch + static_cast<uint64_t>(op.issue_delay);
    loads.push_back({present, group.loads[i].path});
  }

  // Presentation as planned
  for (size_t i = 1; i < loads.size(); i++) {
    const uint64_t seen    = loads[i].present - loads[0].present;
    const uint64_t planned = group.loads[i].offset - group.loads[0].offset;
    if (seen != planned) {
      report->Fail(harness.Cycle(), "phase " + std::to_string(group.phase) + " load #" +
                                        std::to_string(i) + " presented " + std::to_string(seen) +
                                        " cycles after the first, planned " +
                                        std::to_string(planned));
      return false;
    }
  }

  PipeSchedule(&loads, group.fast_off);
  bool ok = true;
  for (size_t i = 0; i < loads.size(); i++) {
    const auto&       seen = timings.at({group.phase, i});
    const std::string name =
        "phase " + std::to_string(group.phase) + " load #" + std::to_string(i);
    if (seen.issue != loads[i].issue) {
      report->Fail(seen.issue, name + " presented in cycle " + std::to_string(loads[i].present) +
                                   " was accepted in cycle " + std::to_string(seen.issue) +
                                   ", expected " + std::to_string(loads[i].issue));
      ok = false;
      continue;
    }
    if (seen.result - seen.issue != loads[i].result - loads[i].issue) {
      report->Fail(seen.result, name + " issued in cycle " + std::to_string(seen.issue) +
                                    " returned in cycle " +
                                    std::to_string(seen.result - seen.issue) + ", expected cycle " +
                                    std::to_string(loads[i].result - loads[i].issue));
      ok = false;
    }
  }
  return ok;
}

bool CheckGroups(Harness& harness, Report* report, const std::vector<Group>& groups) {
  bool ok = true;
  for (const Group& group : groups) ok = CheckGroup(harness, report, group) && ok;
  return ok;
}

unsigned SlowLoads(const std::vector<Group>& groups) {
  unsigned count = 0;
  for (const Group& group : groups)
    for (const TimedLoad& load : group.loads) count += group.fast_off || load.path != Path::Fast;
  return count;
}

RegAccess ClearSlow() { return Write(kRegWpSlow, kCounterMask); }

// ----------------------------------------------------------------------------
// A slow hit and two predicted hits behind it
// ----------------------------------------------------------------------------

// Load A hits the way that the µtag of the other line of its pair does not
// name. B and C follow in the next two cycles with correct predictions, so
// their results are held, and D, presented in the cycle after A leaves LM,
// meets the skipped slot.
bool TestSlowThenFast(TestRun* run) {
  Report     report;
  TestConfig config = TimingConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  const uint64_t pair  = kData + 8 * kLine;
  const uint64_t other = SameMicroTag(pair);
  FillLines(&harness, &random, kData, 32);
  FillLines(&harness, &random, other, 1);

  std::vector<Phase> phases = {Registers(&harness, {Write(kRegControl, QuietFastControl(false))}),
                               WarmPhase(Bare(), {pair}, harness.Tables()),
                               WarmPhase(Bare(), {other}, harness.Tables())};
  std::vector<uint64_t> predicted;
  for (unsigned line = 16; line < 28; line++) predicted.push_back(kData + line * kLine);
  phases.push_back(WarmPhase(Bare(), predicted, harness.Tables()));
  phases.push_back(Registers(&harness, {ClearSlow(), Read(kRegWpSlow, 0, kCounterMask)}));

  std::vector<Group> groups;
  for (unsigned repeat = 0; repeat < kRepeats; repeat++) {
    const uint64_t word = 8 * random.Range(0, 7);
    const uint64_t slow = (repeat % 2 ? other : pair) + word;
    Group group;
    group.phase    = phases.size();
    group.fast_off = false;
    group.loads    = {{slow, Path::SlowPredicted, 0},
                      {predicted[3 * repeat] + word, Path::Fast, 1},
                      {predicted[3 * repeat + 1] + word, Path::Fast, 2},
                      {predicted[3 * repeat + 2] + word, Path::Fast, 3}};
    phases.push_back(TimedPhase(Bare(), group.loads, harness.Tables()));
    groups.push_back(group);
  }
  // A held fast result is not a slow-path result
  phases.push_back(Registers(&harness, {Read(kRegWpSlow, kRepeats, kCounterMask)}));

  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  ok      = CheckGroups(harness, &report, groups) && ok;
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// A run of slow hits
// ----------------------------------------------------------------------------

// Lines installed through page A and loaded through page B have no
// prediction, and each load moves the µtag to the page it used. Four such
// loads issue back to back, then two predicted loads through page A.
bool TestSlowRun(TestRun* run) {
  Report     report;
  TestConfig config = TimingConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  harness.Tables().Map(1, kPageA, kMappedPa, 0, kPermRw);
  harness.Tables().Map(1, kPageB, kMappedPa, 0, kPermRw);
  FillLines(&harness, &random, kMappedPa, 64);
  if (MicroTag(kPageA) == MicroTag(kPageB)) report.Fail(0, "synonym pages share a hash");

  const Ctx          ctx    = Supervisor(1);
  std::vector<Phase> phases = {Registers(&harness, {Write(kRegControl, QuietFastControl(false))})};
  std::vector<uint64_t> warm;
  for (unsigned line = 0; line < 16; line++) warm.push_back(kPageA + line * kLine);
  warm.push_back(kPageB + kTlbLine);
  phases.push_back(WarmPhase(ctx, warm, harness.Tables()));
  phases.push_back(RegisterPhase(&harness, ctx, {ClearSlow(), Read(kRegWpSlow, 0, kCounterMask)}));

  constexpr unsigned kRun = 4;
  std::vector<Group> groups;
  for (unsigned repeat = 0; repeat < kRepeats; repeat++) {
    const uint64_t page = repeat % 2 ? kPageA : kPageB;
    Group group;
    group.phase    = phases.size();
    group.fast_off = false;
    for (unsigned i = 0; i < kRun; i++)
      group.loads.push_back({page + i * kLine + 8 * random.Range(0, 7), Path::SlowUnpredicted, i});
    for (unsigned i = 0; i < 2; i++)
      group.loads.push_back(
          {kPageA + (8 + 2 * repeat + i) * kLine + 8 * random.Range(0, 7), Path::Fast, kRun + i});
    phases.push_back(TimedPhase(ctx, group.loads, harness.Tables()));
    groups.push_back(group);
  }
  phases.push_back(RegisterPhase(&harness, ctx, {Read(kRegWpSlow, kRepeats * kRun, kCounterMask)}));

  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  ok      = CheckGroups(harness, &report, groups) && ok;
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Fast path switched between loads
// ----------------------------------------------------------------------------

// Each toggle phase writes CONTROL in its first cycle and presents its first
// load four cycles later, the first that must follow the new value. Four
// predicted loads issue back to back, then a hit in another way and a
// predicted load, each alone in the pipe.
bool TestCtrlToggle(TestRun* run) {
  Report     report;
  TestConfig config = TimingConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  const uint64_t pair  = kData + 8 * kLine;
  const uint64_t other = SameMicroTag(pair);
  FillLines(&harness, &random, kData, 32);
  FillLines(&harness, &random, other, 1);

  std::vector<Phase> phases = {Registers(&harness, {Write(kRegControl, QuietFastControl(false))}),
                               WarmPhase(Bare(), {pair}, harness.Tables()),
                               WarmPhase(Bare(), {other}, harness.Tables())};
  std::vector<uint64_t> predicted;
  for (unsigned line = 16; line < 24; line++) predicted.push_back(kData + line * kLine);
  phases.push_back(WarmPhase(Bare(), predicted, harness.Tables()));
  phases.push_back(Registers(&harness, {ClearSlow()}));

  constexpr unsigned kToggles = 6;
  std::vector<Group>    groups;
  std::vector<uint64_t> written(kToggles, 0);
  for (unsigned toggle = 0; toggle < kToggles; toggle++) {
    const bool fast_off = toggle % 2 == 0;
    Group      group;
    group.phase    = phases.size();
    group.fast_off = fast_off;
    for (unsigned i = 0; i < 4; i++)
      group.loads.push_back({predicted[(toggle + i) % predicted.size()] + 8 * random.Range(0, 7),
                             Path::Fast, 3 + i});
    const uint64_t other_way = (toggle % 2 ? other : pair) + 8 * random.Range(0, 7);
    const uint64_t last      = predicted[toggle % predicted.size()] + 8 * random.Range(0, 7);
    group.loads.push_back({other_way, Path::SlowPredicted, 12});
    group.loads.push_back({last, Path::Fast, 18});

    Phase     phase = TimedPhase(Bare(), group.loads, harness.Tables());
    RegAccess write = Write(kRegControl, QuietFastControl(fast_off));
    uint64_t* when  = &written[toggle];
    write.on_data   = [&harness, when](uint64_t) { *when = harness.Cycle() - 1; };
    phase.before    = [&harness, write, fast_off]() {
      harness.QueueRegister(write);
      harness.QueueRegister(Read(kRegControl, QuietFastControl(fast_off)));
    };
    phases.push_back(phase);
    groups.push_back(group);

    const unsigned counted = SlowLoads({group});
    phases.push_back(Registers(&harness, {Read(kRegWpSlow, counted, kCounterMask), ClearSlow()}));
  }

  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  // The first load issued exactly four cycles after the write
  for (unsigned toggle = 0; toggle < kToggles; toggle++) {
    const auto& timings = harness.CoreOf(0).LoadTimings();
    const auto  first   = timings.find({groups[toggle].phase, 0});
    if (written[toggle] == 0 || first == timings.end()) {
      report.Fail(harness.Cycle(), "toggle " + std::to_string(toggle) + " did not run");
      ok = false;
    } else if (first->second.issue != written[toggle] + 4) {
      report.Fail(first->second.issue, "toggle " + std::to_string(toggle) +
                                           ": first load issued " +
                                           std::to_string(first->second.issue - written[toggle]) +
                                           " cycles after the CONTROL write, planned 4");
      ok = false;
    }
  }
  ok = CheckGroups(harness, &report, groups) && ok;
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

// FEATURE bit 8, CONTROL bit 4 and WP_SLOW, counted on slow hits with the
// fast path off and cleared by writes of ones
bool TestRegistersWp(TestRun* run) {
  Report     report;
  TestConfig config = TimingConfig(run);
  config.shadow     = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 8);

  const uint64_t control = ControlReset();
  std::vector<Phase> phases = {Registers(
      &harness,
      {Read(kRegFeature, FeatureReset() | kFeatureWayPred), Read(kRegControl, control),
       Read(kRegWpSlow, 0), Write(kRegControl, ~0ull), Read(kRegControl, control | kControlFastOff),
       Write(kRegControl, 0), Read(kRegControl, 0), Write(kRegWpSlow, ~0ull), Read(kRegWpSlow, 0),
       Write(kRegControl, QuietFastControl(true)), Read(kRegControl, QuietFastControl(true))})};

  std::vector<uint64_t> lines;
  for (unsigned line = 0; line < 4; line++) lines.push_back(kData + line * kLine);
  phases.push_back(WarmPhase(Bare(), lines, harness.Tables()));
  phases.push_back(Registers(&harness, {ClearSlow(), Read(kRegWpSlow, 0)}));

  // Five slow hits with the fast path off, then three predicted hits
  constexpr unsigned kSlow = 5;
  std::vector<Group> groups;
  Group              off{phases.size(), {}, true};
  for (unsigned i = 0; i < kSlow; i++)
    off.loads.push_back({lines[i % lines.size()] + 8 * random.Range(0, 7), Path::Fast, 6 * i});
  phases.push_back(TimedPhase(Bare(), off.loads, harness.Tables()));
  groups.push_back(off);
  phases.push_back(Registers(
      &harness, {Read(kRegWpSlow, kSlow), Write(kRegWpSlow, 0), Read(kRegWpSlow, kSlow),
                 Write(kRegWpSlow, 1), Read(kRegWpSlow, kSlow & ~1ull), Write(kRegWpSlow, ~0ull),
                 Read(kRegWpSlow, 0), Write(kRegControl, QuietFastControl(false)),
                 Read(kRegControl, QuietFastControl(false))}));

  Group on{phases.size(), {}, false};
  for (unsigned i = 0; i < 3; i++)
    on.loads.push_back({lines[i] + 8 * random.Range(0, 7), Path::Fast, 6 * i});
  phases.push_back(TimedPhase(Bare(), on.loads, harness.Tables()));
  groups.push_back(on);
  phases.push_back(Registers(&harness, {Read(kRegWpSlow, 0), Write(kRegControl, control),
                                        Read(kRegControl, control)}));

  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  ok      = CheckGroups(harness, &report, groups) && ok;
  return Finish(run, &harness, &report, ok);
}

TestTable tests({
    {"measure_throughput_wp_off", [](TestRun* run) { return RunThroughput(run, true); }},
    {"wp_slow_then_fast", TestSlowThenFast},
    {"wp_slow_run", TestSlowRun},
    {"wp_ctrl_toggle", TestCtrlToggle},
    {"wp_registers", TestRegistersWp},
});

}  // namespace

// ----------------------------------------------------------------------------
// Sustained loads
// ----------------------------------------------------------------------------

// Random 8-byte loads to 64 resident lines, one store in four. WP_SLOW is
// cleared ahead of the measured phase and read after it, and the results of
// that phase are counted from the core's statistics, so that a load squashed
// and issued again counts once per result as the counter does.
bool RunThroughput(TestRun* run, bool fast_off) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.commit_chance   = 1.0;
  config.core.issue_delay_max = 2;
  config.core.data_delay_max  = 2;
  config.core.rob_limit       = 128;
  config.core.greedy          = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  const unsigned lines = 64;  // 4 KiB, resident
  FillLines(&harness, &random, kData, lines);

  std::vector<ProgOp> warm;
  for (unsigned line = 0; line < lines; line++)
    warm.push_back(StoreOp(kData + line * 64, 8, random.Next()));
  warm.push_back(FenceOp());
  std::vector<ProgOp> loads;
  for (unsigned i = 0; i < static_cast<unsigned>(4000 * run->scale); i++) {
    const uint64_t va = kData + 8 * random.Range(0, lines * 8 - 1);
    loads.push_back(i % 4 == 3 ? StoreOp(va, 8, random.Next()) : LoadOp(va, 8));
  }
  loads.push_back(FenceOp());

  enum : size_t { kControlPhase, kWarmPhase, kClearPhase, kLoadPhase, kReadPhase };
  const Core& core      = harness.CoreOf(0);
  uint64_t    slow      = ~0ull;
  CoreStats   before;
  CoreStats   after;
  Phase       measured  = MakePhase(Bare(), loads, harness.Tables());
  measured.before       = [&core, &before]() { before = core.Stats(); };
  Phase       read      = Registers(&harness, {Capture(kRegWpSlow, &slow)},
                                    [&core, &after]() { after = core.Stats(); });
  harness.CoreOf(0).SetProgram(
      {Registers(&harness, {Write(kRegControl, FastControl(fast_off)),
                            Read(kRegControl, FastControl(fast_off))}),
       MakePhase(Bare(), warm, harness.Tables()),
       Registers(&harness, {ClearSlow(), Read(kRegWpSlow, 0, kCounterMask)}), measured, read});
  bool ok = harness.Run();

  // Rate and latency histogram
  uint64_t                   first = ~0ull, last = 0, count = 0;
  std::map<unsigned, uint64_t> latency;
  for (const auto& [key, timing] : core.LoadTimings()) {
    if (key.first != kLoadPhase || timing.result == 0) continue;
    if (core.Phases()[kLoadPhase].ops[key.second].kind != Kind::Load) continue;
    first = std::min(first, timing.issue);
    last  = std::max(last, timing.result);
    count++;
    latency[std::min<uint64_t>(timing.result - timing.issue, 5)]++;
  }
  const double   rate = count && last > first ? static_cast<double>(count) / (last - first) : 0.0;
  const uint64_t results = after.results - before.results;
  const uint64_t flushes = after.flushes - before.flushes;
  slow &= kCounterMask;
  const double slow_rate = results ? static_cast<double>(slow) / results : 1.0;
  const double fast      = std::max(0.0, 1.0 - slow_rate);

  const std::string suffix = fast_off ? "_wp_off" : "";
  char              text[96];
  std::snprintf(text, sizeof text, "loads_per_cycle%s %.2f", suffix.c_str(), rate);
  run->measures.push_back(text);
  if (rate < 1.6) report.Fail(harness.Cycle(), std::string(text) + ", target 1.6");
  std::snprintf(text, sizeof text, "load_3cycle_fraction%s %.3f", suffix.c_str(), fast);
  run->measures.push_back(text);
  std::snprintf(text, sizeof text, "slow_hit_rate%s %.3f", suffix.c_str(), slow_rate);
  run->measures.push_back(text);
  run->measures.push_back("load_latency_3" + suffix + " " + std::to_string(latency[3]));
  run->measures.push_back("load_latency_4" + suffix + " " + std::to_string(latency[4]));
  run->measures.push_back("load_latency_more" + suffix + " " + std::to_string(latency[5]));
  std::printf("  results %llu, WP_SLOW %llu, flushes %llu\n",
              static_cast<unsigned long long>(results), static_cast<unsigned long long>(slow),
              static_cast<unsigned long long>(flushes));

  // A result presented in a flush cycle may be counted without reaching the
  // core, at most one a port
  const uint64_t slack = kLoadPipes * flushes;
  if (slow == kCounterMask || results == 0) {
    report.Fail(harness.Cycle(), "no WP_SLOW reading or no results");
  } else if (fast_off) {
    if (slow < results || slow > results + slack)
      report.Fail(harness.Cycle(), "WP_SLOW " + std::to_string(slow) + " with the fast path off, " +
                                       std::to_string(results) + " hits");
    if (latency[3] > 0)
      report.Fail(harness.Cycle(),
                  std::to_string(latency[3]) + " results in cycle 3 with the fast path off");
  } else {
    if (fast < 0.95)
      report.Fail(harness.Cycle(), "3-cycle fraction " + std::to_string(fast) + ", target 0.95");
    // A result in cycle 3 never comes from the slow path
    if (latency[3] + slow > results + slack)
      report.Fail(harness.Cycle(), std::to_string(latency[3]) + " results in cycle 3 and WP_SLOW " +
                                       std::to_string(slow) + " exceed " + std::to_string(results) +
                                       " results");
  }
  return Finish(run, &harness, &report, ok);
}

}  // namespace lgh
