// ----------------------------------------------------------------------------
// lgh_tb_tests_wp_hazard.cpp
// Way prediction hazard tests
// ----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr uint8_t  kRegWpSlow = 0x88;
constexpr unsigned kFast      = 3;  // result cycle of a predicted hit
constexpr unsigned kSlow      = 4;  // result cycle of any other hit
constexpr int      kGap       = 6;  // issue spacing of timed loads
constexpr unsigned kLater     = 0;  // a replay or a miss, after cycle 4
constexpr unsigned kNotFast   = 1;  // cycle 4 or later

// Lines one set apart whose virtual tags fold to the same hash
constexpr uint64_t kAliasFlips[] = {0, 1ull << 12 | 1ull << 20, 1ull << 13 | 1ull << 21,
                                    1ull << 14 | 1ull << 30};

uint8_t Hash(uint64_t va) {
  const uint64_t tag = va >> 12;
  return static_cast<uint8_t>(tag ^ tag >> 8 ^ tag >> 16 ^ tag >> 24 ^ (tag >> 32 & 0xf));
}

uint64_t SetOf(uint64_t pa) { return (pa >> 6) % kSets; }

// ----------------------------------------------------------------------------
// µtag model
// ----------------------------------------------------------------------------

// The µtag of the way of every resident line, kept by line. It is exact as
// long as no line of a tracked set is evicted or invalidated.
class UtagModel {
 public:
  bool Predicted(uint64_t pa, uint64_t va) const {
    const auto found = hashes_.find(pa >> 6);
    return found != hashes_.end() && found->second == Hash(va);
  }

  // Install or correction, clearing equal hashes elsewhere in the set
  void Write(uint64_t pa, uint64_t va) {
    const uint64_t line = pa >> 6;
    const uint8_t  hash = Hash(va);
    for (auto entry = hashes_.begin(); entry != hashes_.end();) {
      if (entry->first != line && entry->first % kSets == line % kSets && entry->second == hash)
        entry = hashes_.erase(entry);
      else
        ++entry;
    }
    hashes_[line] = hash;
  }

  // A hit, corrected when slow
  unsigned Hit(uint64_t pa, uint64_t va) {
    if (Predicted(pa, va)) return kFast;
    Write(pa, va);
    return kSlow;
  }

  bool SetHolds(uint64_t pa, uint8_t hash) const {
    for (const auto& [line, held] : hashes_)
      if (line % kSets == SetOf(pa) && held == hash) return true;
    return false;
  }

 private:
  std::map<uint64_t, uint8_t> hashes_;
};

// ----------------------------------------------------------------------------
// Programs and timing checks
// ----------------------------------------------------------------------------

// Expected issue-to-result cycles of one load, exactly or as kLater or kNotFast
struct Timed {
  size_t      phase;
  size_t      index;
  unsigned    cycles;
  std::string what;
};

TestConfig TimedConfig(TestRun* run) {
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  return config;
}

// Loads issued one at a time, so that no result waits behind another
std::vector<ProgOp> Spaced(std::vector<ProgOp> loads) {
  for (size_t i = 0; i < loads.size(); i++) loads[i].issue_delay = static_cast<int>(1 + kGap * i);
  loads.push_back(FenceOp());
  return loads;
}

class Plan {
 public:
  explicit Plan(Harness* harness) : harness_(harness) {}

  size_t Add(Phase phase) {
    phases_.push_back(std::move(phase));
    return phases_.size() - 1;
  }

  // One phase per load, for misses that must not meet
  void Warm(const Ctx& ctx, const std::vector<uint64_t>& vas) {
    for (uint64_t va : vas) Add(MakePhase(ctx, {LoadOp(va, 8), FenceOp()}, harness_->Tables()));
  }

  // Spaced hits whose latencies the model gives, counted as slow hits
  size_t Hits(const Ctx& ctx, const std::vector<ProgOp>& loads, UtagModel* model,
              const std::string& what) {
    Phase phase = MakePhase(ctx, Spaced(loads), harness_->Tables());
    for (size_t i = 0; i < loads.size(); i++) {
      const ProgOp&  op     = phase.ops[i];
      const unsigned cycles = model->Hit(op.pa, op.va);
      slow_ += cycles == kSlow;
      timed_.push_back({phases_.size(), i, cycles, what + " " + Hex(op.va)});
    }
    return Add(std::move(phase));
  }

  void Expect(size_t phase, size_t index, unsigned cycles, const std::string& what) {
    timed_.push_back({phase, index, cycles, what});
  }

  void ClearSlow() {
    Add(Registers(harness_, {Write(kRegWpSlow, ~0ull), Read(kRegWpSlow, 0)}));
    slow_ = 0;
  }
  void CheckSlow() { Add(Registers(harness_, {Read(kRegWpSlow, slow_)})); }
  void CountSlow(unsigned count) { slow_ += count; }

  std::vector<Phase>& Phases() { return phases_; }

  void Check(Report* report) const {
    const auto& timings = harness_->CoreOf(0).LoadTimings();
    for (const Timed& timed : timed_) {
      const auto found = timings.find({timed.phase, timed.index});
      if (found == timings.end() || found->second.result == 0) {
        report->Fail(harness_->Cycle(), timed.what + ": no result");
        continue;
      }
      const uint64_t cycles = found->second.result - found->second.issue;
      const bool right = timed.cycles == kLater     ? cycles > kSlow
                         : timed.cycles == kNotFast ? cycles >= kSlow
                                                    : cycles == timed.cycles;
      const std::string expected = timed.cycles == kLater     ? "more than 4"
                                   : timed.cycles == kNotFast ? "at least 4"
                                                              : std::to_string(timed.cycles);
      if (!right)
        report->Fail(found->second.result, timed.what + ": result " + std::to_string(cycles) +
                                               " cycles after issue, expected " + expected);
    }
  }

 private:
  Harness*           harness_;
  std::vector<Phase> phases_;
  std::vector<Timed> timed_;
  uint64_t           slow_ = 0;
};

// Dispatched in one cycle, so that equal issue delays issue together
Phase Together(Phase phase) {
  phase.dispatch_at_start = true;
  return phase;
}

// A FwdGetS that leaves the line in S, once its grant has closed at the home
void AddDowngrade(Plan* plan, Harness* harness, Report* report, uint64_t line) {
  ProgOp pause       = FenceOp();
  pause.commit_delay = 30;
  plan->Add(MakePhase(Bare(), {pause}, harness->Tables()));
  plan->Add(Downgrade(harness, line, [report, harness](bool granted) {
    if (!granted) report->Fail(harness->Cycle(), "the home refused a FwdGetS");
  }));
}

uint64_t Latency(Harness& harness, size_t phase, size_t index) {
  const auto& timings = harness.CoreOf(0).LoadTimings();
  const auto  found   = timings.find({phase, index});
  if (found == timings.end() || found->second.result == 0) return 0;
  return found->second.result - found->second.issue;
}

unsigned CountRequests(Harness& harness, uint64_t line, uint8_t msg) {
  unsigned count = 0;
  for (const auto& record : harness.HomeNode().Requests())
    if (record.hart == 0 && record.line == line && record.msg == msg) count++;
  return count;
}

bool Unbuilt(TestRun* run, Harness* harness, Report* report, const std::string& option) {
  report->Fail(harness->Cycle(), "this test needs " + option + ", which the build lacks");
  return Finish(run, harness, report, false);
}

// ----------------------------------------------------------------------------
// Aliases and synonyms
// ----------------------------------------------------------------------------

// Two virtual pages of one physical page, accessed alternately
bool TestSynonym(TestRun* run) {
  Report     report;
  TestConfig config = TimedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kMappedPa, 64);

  const uint64_t first  = kMapped;
  const uint64_t second = 0x0000'2345'6000'0000ull + random.Range(0, 255) * 0x1000;
  if (Hash(first) == Hash(second))
    report.Fail(0, "the synonym pages " + Hex(first) + " and " + Hex(second) + " share a hash");
  harness.Tables().Map(1, first, kMappedPa, 0, kPermRw);
  harness.Tables().Map(1, second, kMappedPa, 0, kPermRw);
  const Ctx ctx = Supervisor(1);

  const std::vector<uint64_t> offsets = {0x0c0, 0x440, 0x800, 0xfc0};
  UtagModel                   model;
  Plan                        plan(&harness);
  plan.Add(Quiet(&harness));

  // Fill through the first page, walk the second, then settle on the first
  std::vector<uint64_t> firsts, seconds;
  for (uint64_t offset : offsets) {
    firsts.push_back(first + offset);
    seconds.push_back(second + offset);
  }
  plan.Warm(ctx, firsts);
  plan.Warm(ctx, seconds);
  std::vector<ProgOp> settle;
  for (uint64_t va : firsts) settle.push_back(LoadOp(va, 8));
  Phase settled = MakePhase(ctx, Spaced(settle), harness.Tables());
  for (const ProgOp& op : settle) model.Write(op.va - first + kMappedPa, op.va);
  plan.Add(settled);

  plan.ClearSlow();
  std::map<uint64_t, bool> on_second;
  for (unsigned round = 0; round < 4; round++) {
    std::vector<ProgOp> loads;
    for (unsigned i = 0; i < 24; i++) {
      const uint64_t offset = random.Pick(offsets);
      if (random.Chance(0.7)) on_second[offset] = !on_second[offset];
      const unsigned size = RandomSize(&random);
      const uint64_t va   = (on_second[offset] ? second : first) + offset +
                          random.Range(0, 64 / size - 1) * size;
      loads.push_back(LoadOp(va, size, random.Chance(0.5)));
    }
    plan.Hits(ctx, loads, &model, "synonym load");
  }
  plan.CheckSlow();

  // Stores through either page, with loads through the other
  std::vector<ProgOp> mixed;
  for (unsigned i = 0; i < 60; i++) {
    const uint64_t page   = random.Chance(0.5) ? first : second;
    const uint64_t offset = random.Pick(offsets) + 8 * random.Range(0, 7);
    if (random.Chance(0.4)) mixed.push_back(StoreOp(page + offset, 8, random.Next()));
    else mixed.push_back(LoadOp(page + offset, 8));
  }
  mixed.push_back(FenceOp());
  plan.Add(MakePhase(ctx, mixed, harness.Tables()));

  harness.CoreOf(0).SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);
  return Finish(run, &harness, &report, ok);
}

// Lines of one set whose virtual tags fold to one hash
bool TestHashAlias(TestRun* run) {
  Report     report;
  TestConfig config = TimedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  const uint64_t base = kData + 64 * random.Range(0, kSets - 1);
  std::vector<uint64_t> lines;
  for (uint64_t flips : kAliasFlips) lines.push_back(base ^ flips);
  lines.push_back(base ^ 1ull << 15);
  for (uint64_t line : lines) FillLines(&harness, &random, line, 1);
  for (size_t i = 1; i < 4; i++)
    if (Hash(lines[i]) != Hash(base) || SetOf(lines[i]) != SetOf(base))
      report.Fail(0, Hex(lines[i]) + " is no alias of " + Hex(base));
  if (Hash(lines[4]) == Hash(base)) report.Fail(0, Hex(lines[4]) + " shares the alias hash");

  UtagModel model;
  Plan      plan(&harness);
  plan.Add(Quiet(&harness));
  plan.Warm(Bare(), lines);
  for (uint64_t line : lines) model.Write(line, line);

  plan.ClearSlow();
  for (unsigned round = 0; round < 4; round++) {
    std::vector<ProgOp> loads;
    size_t              last = 0;
    for (unsigned i = 0; i < 24; i++) {
      // Mostly alternate between aliases, with repeats and the other line
      size_t pick = random.Range(0, lines.size() - 1);
      if (random.Chance(0.5)) pick = (last + 1 + random.Range(0, 2)) % 4;
      last                = pick;
      const unsigned size = RandomSize(&random);
      loads.push_back(LoadOp(lines[pick] + random.Range(0, 64 / size - 1) * size, size,
                             random.Chance(0.5)));
    }
    plan.Hits(Bare(), loads, &model, "alias load");
  }
  plan.CheckSlow();

  harness.CoreOf(0).SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);
  return Finish(run, &harness, &report, ok);
}

// One virtual address mapped to another line under each of two ASIDs
bool TestAsidSwitch(TestRun* run) {
  Report     report;
  TestConfig config = TimedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  const uint64_t x_page = kMappedPa;
  const uint64_t y_page = kMappedPa + 0x5000;
  FillLines(&harness, &random, x_page, 64);
  FillLines(&harness, &random, y_page, 64);
  harness.Tables().Map(1, kMapped, x_page, 0, kPermRw);
  harness.Tables().Map(2, kMapped, y_page, 0, kPermRw);
  const Ctx first  = Supervisor(1);
  const Ctx second = Supervisor(2);

  const std::vector<uint64_t> offsets = {64 * random.Range(0, 31), 64 * random.Range(32, 63)};
  UtagModel model;
  Plan      plan(&harness);
  plan.Add(Quiet(&harness));

  // Y first, then X, which clears Y's equal µtag
  for (uint64_t offset : offsets) {
    plan.Warm(second, {kMapped + offset});
    model.Write(y_page + offset, kMapped + offset);
    plan.Warm(first, {kMapped + offset});
    model.Write(x_page + offset, kMapped + offset);
  }

  plan.ClearSlow();
  for (unsigned round = 0; round < 6; round++) {
    const Ctx&          ctx = round % 2 == 0 ? second : first;
    std::vector<ProgOp> loads;
    for (unsigned i = 0; i < 6; i++)
      loads.push_back(LoadOp(kMapped + random.Pick(offsets) + 8 * random.Range(0, 7), 8));
    plan.Hits(ctx, loads, &model, std::string("ASID ") + (round % 2 == 0 ? "2" : "1") + " load");
  }
  plan.CheckSlow();

  harness.CoreOf(0).SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Snoops and evictions under a predicted load
// ----------------------------------------------------------------------------

struct SnoopRound {
  size_t   race        = 0;
  bool     invalidate  = false;  // Inv of an S line, else FwdGetM
  bool     older_miss  = false;
  size_t   older       = 0;
  size_t   trigger     = 0;
  size_t   target      = 0;
  uint64_t line        = 0;
  bool     tried       = false;
  uint64_t recalled    = 0;
  uint64_t issue       = 0;  // first issue and result of the target
  uint64_t result      = 0;
  uint64_t older_result = 0;
};

// Inv or FwdGetM of a predicted load's line, its arrival swept across the
// load's stages. An older miss keeps the load from being the oldest, so that
// a load that returned the old value must be squashed.
bool TestSnoopBetween(TestRun* run) {
  Report     report;
  TestConfig config       = TimedConfig(run);
  config.home.latency_min = 24;
  config.home.latency_max = 24;
  config.max_cycles       = 1'000'000;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Home&      home = harness.HomeNode();
  Core&      core = harness.CoreOf(0);

  const uint64_t target  = kData + 64 * random.Range(8, 23);
  const uint64_t trigger = kData + 64 * random.Range(24, 39);
  FillLines(&harness, &random, target, 1);
  FillLines(&harness, &random, trigger, 1);

  Plan                    plan(&harness);
  std::vector<SnoopRound> rounds;
  plan.Add(Quiet(&harness));
  plan.Warm(Bare(), {trigger});
  unsigned fresh = 0;
  for (int spacing = 0; spacing <= 26; spacing++)
    for (unsigned variant = 0; variant < 4; variant++) {
      SnoopRound round;
      round.invalidate = variant & 1;
      round.older_miss = variant & 2;
      round.line       = target >> 6;

      std::vector<ProgOp> warm;
      if (!round.invalidate && random.Chance(0.5)) {
        warm.push_back(StoreOp(target + 8 * random.Range(0, 7), 8, random.Next()));
        warm.push_back(FenceOp());
      }
      warm.push_back(LoadOp(target, 8));
      warm.push_back(FenceOp());
      plan.Add(MakePhase(Bare(), warm, harness.Tables()));
      if (round.invalidate) {
        AddDowngrade(&plan, &harness, &report, round.line);
      } else {
        ProgOp pause       = FenceOp();
        pause.commit_delay = 30;
        plan.Add(MakePhase(Bare(), {pause}, harness.Tables()));
      }

      std::vector<ProgOp> race;
      if (round.older_miss) {
        const uint64_t older = kData + 0x40'0000 + 64 * (40 + fresh % 24) + 0x1000 * (fresh / 24);
        fresh++;
        race.push_back(LoadOp(older, 8));
        race.back().issue_delay = 1;
        round.older             = race.size() - 1;
      }
      race.push_back(LoadOp(trigger + 8 * random.Range(1, 3), 8));
      race.back().issue_delay = 1;
      round.trigger           = race.size() - 1;
      race.push_back(LoadOp(target + 8 * random.Range(4, 7), 8));
      race.back().issue_delay = 1 + spacing;
      round.target            = race.size() - 1;

      // The next round starts only once the snoop has been answered
      race.push_back(FenceOp());
      race.back().commit_delay = 60;
      round.race = plan.Add(Together(MakePhase(Bare(), race, harness.Tables())));
      rounds.push_back(round);
    }

  std::map<size_t, size_t> by_phase;
  for (size_t i = 0; i < rounds.size(); i++) by_phase[rounds[i].race] = i;
  harness.SetCycleHook([&](uint64_t cycle) {
    const auto found = by_phase.find(core.PhaseIndex());
    if (found == by_phase.end()) return;
    SnoopRound& round   = rounds[found->second];
    const auto& timings = core.LoadTimings();
    const auto  target_timing = timings.find({round.race, round.target});
    if (target_timing != timings.end()) {
      if (!round.issue) round.issue = target_timing->second.issue;
      if (!round.result && target_timing->second.issue == round.issue)
        round.result = target_timing->second.result;
    }
    const auto older_timing = timings.find({round.race, round.older});
    if (round.older_miss && older_timing != timings.end() && !round.older_result)
      round.older_result = older_timing->second.result;
    const auto trigger_timing = timings.find({round.race, round.trigger});
    if (round.tried || trigger_timing == timings.end() || trigger_timing->second.issue == 0) return;
    round.tried = true;
    if (home.Recall(round.line, round.invalidate ? RecallKind::InvSharers : RecallKind::FwdGetM,
                    cycle))
      round.recalled = cycle;
    else
      report.Fail(cycle, "the home refused the snoop of " + Hex(round.line << 6));
  });

  core.SetProgram(plan.Phases());
  bool ok = harness.Run();

  std::set<long> offsets;
  unsigned       squashed = 0;
  for (const SnoopRound& round : rounds) {
    if (!round.recalled || !round.issue) {
      report.Fail(harness.Cycle(), "race phase " + std::to_string(round.race) + " did not run");
      continue;
    }
    const SnoopRecord* snoop = FindSnoop(harness, &report, round.line, round.recalled);
    if (!snoop) continue;
    const long     offset  = static_cast<long>(snoop->arrived) - static_cast<long>(round.issue);
    const uint64_t latency = round.result ? round.result - round.issue : 0;
    const std::string what = "load issued at " + std::to_string(round.issue) + " with the " +
                             (round.invalidate ? "Inv" : "FwdGetM") + " arriving at " +
                             std::to_string(snoop->arrived);
    offsets.insert(offset);

    // Answered before the issue, so the line is gone
    if (snoop->answered < round.issue && round.result && latency <= kSlow)
      report.Fail(round.result, what + " and answered at " + std::to_string(snoop->answered) +
                                    " hit in " + std::to_string(latency) + " cycles");
    // Arrived after the result, so a predicted hit that an older miss keeps
    // from committing
    const bool resulted = round.result && snoop->arrived > round.result;
    if (resulted && !round.older_miss && latency != kFast)
      report.Fail(round.result, what + " took " + std::to_string(latency) + " cycles, expected 3");
    const bool must_squash = resulted && round.older_miss && round.older_result &&
                             snoop->answered < round.older_result;
    const bool was_squashed = core.SquashCycles().count({round.race, round.target}) > 0;
    squashed += was_squashed;
    if (must_squash && !was_squashed)
      report.Fail(snoop->answered, what + " was not squashed, though an older miss was pending");
  }

  // The sweep must straddle every stage of the load
  for (long offset = -4; offset <= 6; offset++)
    if (!offsets.count(offset))
      report.Fail(harness.Cycle(), "no snoop arrived " + std::to_string(offset) +
                                       " cycles after the load's issue");
  std::string text = "  snoop arrival offsets";
  for (long offset : offsets) text += " " + std::to_string(offset);
  std::printf("%s\n  targets squashed %u of %zu\n", text.c_str(), squashed, rounds.size());
  run->measures.push_back("wp_snoop_squashed " + std::to_string(squashed));
  return Finish(run, &harness, &report, ok);
}

// Eight fills into a full set, swept against a predicted load of one of its
// lines, behind the older misses
bool TestEvictRefill(TestRun* run) {
  Report     report;
  TestConfig config       = TimedConfig(run);
  config.home.latency_min = 6;
  config.home.latency_max = 6;
  config.max_cycles       = 1'000'000;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Core&      core = harness.CoreOf(0);

  const uint64_t set    = random.Range(0, kSets - 1);
  const uint64_t target = kData + 64 * set;
  std::vector<uint64_t> residents = {target};
  for (unsigned way = 1; way < 8; way++) residents.push_back(target + way * kSetStride);
  for (uint64_t line : residents) FillLines(&harness, &random, line, 1);

  struct Round {
    size_t race;
    size_t target;
  };
  Plan               plan(&harness);
  std::vector<Round> rounds;
  plan.Add(Quiet(&harness));
  unsigned fresh = 8;
  for (int spacing = 0; spacing <= 40; spacing += 1) {
    // Set full again, the target last so that its µtag is current
    std::vector<uint64_t> warm(residents.begin() + 1, residents.end());
    warm.push_back(target);
    std::vector<ProgOp> loads;
    for (uint64_t line : warm) loads.push_back(LoadOp(line + 8 * random.Range(0, 7), 8));
    plan.Add(MakePhase(Bare(), Spaced(loads), harness.Tables()));

    std::vector<ProgOp> race;
    const unsigned      fills = 8;
    for (unsigned i = 0; i < fills; i++) {
      const uint64_t line = target + (fresh++) * kSetStride;
      FillLines(&harness, &random, line, 1);
      race.push_back(LoadOp(line + 8 * random.Range(0, 7), 8));
      race.back().issue_delay = 1;
    }
    race.push_back(LoadOp(target + 8 * random.Range(0, 7), 8));
    race.back().issue_delay = 1 + spacing;
    race.push_back(FenceOp());
    rounds.push_back({plan.Add(Together(MakePhase(Bare(), race, harness.Tables()))), fills});
  }

  core.SetProgram(plan.Phases());
  bool ok = harness.Run();

  unsigned fast = 0, missed = 0, squashed = 0;
  for (const Round& round : rounds) {
    const uint64_t latency = Latency(harness, round.race, round.target);
    fast += latency == kFast;
    missed += latency > kSlow;
    squashed += core.SquashCycles().count({round.race, round.target}) > 0;
  }
  const unsigned puts = CountRequests(harness, target >> 6, kPutE) +
                        CountRequests(harness, target >> 6, kPutS) +
                        CountRequests(harness, target >> 6, kPutM);
  std::printf("  target loads: %u fast, %u missed, %u squashed, of %zu; target evicted %u times\n",
              fast, missed, squashed, rounds.size(), puts);
  run->measures.push_back("wp_evict_target_squashed " + std::to_string(squashed));
  if (puts == 0) report.Fail(harness.Cycle(), "the target line was never evicted");
  if (missed == 0) report.Fail(harness.Cycle(), "no target load found its line evicted");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// µtag write port
// ----------------------------------------------------------------------------

// A slow hit reaching LW across the cycles of a fill's install into its own
// set. The dropped correction shows as one more slow hit of the same address.
bool TestInstallAndFix(TestRun* run) {
  Report     report;
  TestConfig config       = TimedConfig(run);
  config.home.latency_min = 8;
  config.home.latency_max = 8;
  config.max_cycles       = 1'000'000;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Core&      core = harness.CoreOf(0);

  const uint64_t set       = random.Range(0, kSets - 1);
  const uint64_t word      = random.Range(1, 7);
  const uint64_t fixed     = kData + 64 * set + 8 * word;
  const uint64_t alias     = fixed ^ kAliasFlips[1];
  const uint64_t companion = kData + 64 * ((set + 5) % kSets) + 8 * ((word + 1) % 8);
  for (uint64_t va : {fixed, alias, companion}) FillLines(&harness, &random, va & ~63ull, 1);

  struct Round {
    size_t   race;
    size_t   check;
    uint64_t miss_line;
  };
  UtagModel          model;
  Plan               plan(&harness);
  std::vector<Round> rounds;
  plan.Add(Quiet(&harness));
  plan.Warm(Bare(), {fixed, alias, companion});
  model.Write(fixed, fixed);
  model.Write(alias, alias);
  model.Write(companion, companion);

  unsigned fresh = 0;
  for (int spacing = 0; spacing <= 44; spacing++)
    for (bool paired : {false, true}) {
      plan.Hits(Bare(), {LoadOp(alias, 8)}, &model, "alias load");

      // A fresh line of the same set misses and the slow hit follows it. An
      // install reads its victim's banks in U1, and a load of another set is
      // denied those banks, so only a load of the installed set can reach LW
      // in the install's U4.
      // Its µtag must not clear that of the slow hit's way or of the alias
      uint64_t miss = kData + 0x80'0000 + 64 * set + 0x1000 * fresh++ + 8 * word;
      while (Hash(miss) == Hash(fixed) || Hash(miss) == Hash(alias))
        miss = kData + 0x80'0000 + 64 * set + 0x1000 * fresh++ + 8 * word;
      FillLines(&harness, &random, miss & ~63ull, 1);
      std::vector<ProgOp> race = {LoadOp(miss, 8), LoadOp(fixed, 8)};
      race[0].issue_delay      = 1;
      race[1].issue_delay      = 1 + spacing;
      if (paired) {
        race.push_back(LoadOp(companion, 8));
        race.back().issue_delay = race[1].issue_delay;
      }
      race.push_back(FenceOp());
      const size_t race_phase = plan.Add(Together(MakePhase(Bare(), race, harness.Tables())));
      plan.Expect(race_phase, 1, kNotFast, "slow hit of " + Hex(fixed) + " beside a fill");

      // Taken or dropped, the check leaves the µtag corrected
      const size_t check = plan.Add(MakePhase(Bare(), Spaced({LoadOp(fixed, 8)}), harness.Tables()));
      model.Write(fixed, fixed);
      rounds.push_back({race_phase, check, miss >> 6});
    }

  core.SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);

  std::set<long> dropped_at;
  unsigned       dropped = 0;
  for (const Round& round : rounds) {
    const uint64_t checked = Latency(harness, round.check, 0);
    if (checked != kFast && checked != kSlow) {
      report.Fail(harness.Cycle(), "check load of " + Hex(fixed) + " took " +
                                       std::to_string(checked) + " cycles, expected a hit");
      continue;
    }
    if (checked == kFast) continue;
    dropped++;
    const auto&          timings = core.LoadTimings();
    const auto           slow    = timings.find({round.race, 1});
    const RequestRecord* get     = FirstRequest(harness, 0, round.miss_line, {kGetS, kGetM});
    if (slow != timings.end() && get)
      dropped_at.insert(static_cast<long>(slow->second.issue + 3) - static_cast<long>(get->cycle));
  }
  std::string text = "  corrections dropped " + std::to_string(dropped) + " of " +
                     std::to_string(rounds.size()) + ", LW cycle after the Get:";
  for (long offset : dropped_at) text += " " + std::to_string(offset);
  std::printf("%s\n", text.c_str());
  run->measures.push_back("wp_install_fix_dropped " + std::to_string(dropped));
  if (dropped == 0)
    report.Fail(harness.Cycle(), "no correction was dropped, so no slow hit met an install");
  return Finish(run, &harness, &report, ok);
}

// Slow hits of both pipes in one cycle, where the older load's correction is taken
bool TestTwoFixes(TestRun* run) {
  Report     report;
  TestConfig config = TimedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Core&      core = harness.CoreOf(0);

  const uint64_t set   = random.Range(0, kSets - 1);
  const uint64_t first = kData + 64 * set + 8 * random.Range(0, 3);
  const uint64_t other = kData + 64 * ((set + 9) % kSets) + 8 * random.Range(4, 7);
  const uint64_t first_alias = first ^ kAliasFlips[1];
  const uint64_t other_alias = other ^ kAliasFlips[2];
  for (uint64_t va : {first, other, first_alias, other_alias})
    FillLines(&harness, &random, va & ~63ull, 1);

  struct Round {
    size_t   race;
    size_t   check;
    int      offset;
    uint64_t older;
  };
  UtagModel          model;
  Plan               plan(&harness);
  std::vector<Round> rounds;
  plan.Add(Quiet(&harness));
  plan.Warm(Bare(), {first, other, first_alias, other_alias});
  for (uint64_t va : {first, other, first_alias, other_alias}) model.Write(va, va);

  plan.ClearSlow();
  for (unsigned round = 0; round < 32; round++) {
    const int      offset = round % 4 == 3 ? 1 + static_cast<int>(random.Range(0, 2)) : 0;
    const bool     swap   = random.Chance(0.5);
    const uint64_t older  = swap ? other : first;
    const uint64_t younger = swap ? first : other;
    plan.Hits(Bare(), {LoadOp(first_alias, 8), LoadOp(other_alias, 8)}, &model, "alias load");

    std::vector<ProgOp> race = {LoadOp(older, 8), LoadOp(younger, 8), FenceOp()};
    race[0].issue_delay      = 1;
    race[1].issue_delay      = 1 + offset;
    const size_t race_phase  = plan.Add(Together(MakePhase(Bare(), race, harness.Tables())));
    plan.Expect(race_phase, 0, kSlow, "older slow hit of " + Hex(older));
    plan.Expect(race_phase, 1, kSlow, "younger slow hit of " + Hex(younger));
    plan.CountSlow(2);
    model.Write(older, older);
    if (offset != 0) model.Write(younger, younger);

    // The younger load's correction is lost only when both met in LW
    const size_t check = plan.Hits(Bare(), {LoadOp(older, 8), LoadOp(younger, 8)}, &model,
                                   std::string("after ") + (offset ? "apart" : "together") +
                                       " slow hits, load");
    rounds.push_back({race_phase, check, offset, older});
  }
  plan.CheckSlow();

  core.SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);

  for (const Round& round : rounds) {
    const auto& timings = core.LoadTimings();
    const auto  older   = timings.find({round.race, 0});
    const auto  younger = timings.find({round.race, 1});
    if (older == timings.end() || younger == timings.end()) continue;
    const long apart =
        static_cast<long>(younger->second.issue) - static_cast<long>(older->second.issue);
    if (apart != round.offset)
      report.Fail(younger->second.issue, "slow hits issued " + std::to_string(apart) +
                                             " cycles apart, the program asked for " +
                                             std::to_string(round.offset));
  }
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Forwarding under a wrong prediction (review row V4)
// ----------------------------------------------------------------------------

// Loads whose every byte comes from the SQ, the SB or both, with a wrong
// prediction or none. The home is slow, so committed stores wait in the SB.
bool TestForwardWrongPred(TestRun* run) {
  Report     report;
  TestConfig config       = TimedConfig(run);
  config.home.latency_min = 70;
  config.home.latency_max = 70;
  config.max_cycles       = 1'000'000;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  constexpr int kStoreCommit = 60;  // holds a store in the SQ
  constexpr int kLoadIssue   = 24;  // a committed store has reached the SB
  UtagModel     model;
  Plan          plan(&harness);
  plan.Add(Quiet(&harness));

  unsigned fresh = 0;
  auto fresh_line = [&](bool predicted) {
    for (;;) {
      const uint64_t line = kData + 0x100'0000 + 64 * (fresh % kSets) + 0x1000 * (fresh / kSets);
      fresh++;
      if (predicted || !model.SetHolds(line, Hash(line))) {
        FillLines(&harness, &random, line, 1);
        return line;
      }
    }
  };

  for (unsigned round = 0; round < 48; round++) {
    const bool     resident = round % 2 == 0;  // wrong prediction, else none on a miss
    const unsigned source   = round / 2 % 4;   // SQ, SB, SB and SQ, byte stores
    const uint64_t line     = fresh_line(resident);
    const uint64_t alias    = line ^ kAliasFlips[1 + round % 3];
    if (resident) {
      FillLines(&harness, &random, alias, 1);
      plan.Warm(Bare(), {line, alias});
      model.Write(line, line);
      model.Write(alias, alias);
      if (source != 0) AddDowngrade(&plan, &harness, &report, line >> 6);
    }

    const unsigned      size = 1u << random.Range(source == 3 ? 1 : 0, 3);
    const uint64_t      va   = line + 8 * random.Range(0, 7) + random.Range(0, 8 / size - 1) * size;
    const uint64_t      word = va & ~7ull;
    std::vector<ProgOp> ops;
    auto store = [&](uint64_t address, unsigned bytes, bool held) {
      ProgOp op      = StoreOp(address, bytes, RandomValue(&random));
      op.issue_delay = 1;
      op.data_delay  = 1 + static_cast<int>(random.Range(0, 3));
      if (held) op.commit_delay = kStoreCommit;
      ops.push_back(op);
    };
    switch (source) {
      case 0: store(word, 8, true); break;
      case 1: store(word, 8, false); break;
      case 2:
        store(word, 4, false);
        store(word + 4, 4, true);
        break;
      default:
        for (unsigned byte = 0; byte < 8; byte++) store(word + byte, 1, byte % 2 == 1);
        break;
    }
    ProgOp load      = LoadOp(va, size, random.Chance(0.5));
    load.issue_delay = kLoadIssue;
    ops.push_back(load);
    ops.push_back(FenceOp());
    const size_t phase = plan.Add(MakePhase(Bare(), ops, harness.Tables()));
    static const char* const kSources[] = {"SQ", "SB", "SB and SQ", "byte stores"};
    plan.Expect(phase, ops.size() - 2, kFast,
                std::string("load of ") + Hex(va) + " forwarded from the " + kSources[source] +
                    (resident ? " with a wrong prediction" : " on a miss without prediction"));
    if (!resident) model.Write(line, line);
  }

  harness.CoreOf(0).SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Split load with a faulting second page (review row V1)
// ----------------------------------------------------------------------------

bool TestSplitFault(TestRun* run) {
  Report     report;
  TestConfig config = TimedConfig(run);
  Harness    harness(config, run->context, &report);
  if (!kMisalignSplit) return Unbuilt(run, &harness, &report, "MISALIGN_EN");
  Random      random(run->seed);
  Core&       core   = harness.CoreOf(0);
  PageTables& tables = harness.Tables();
  FillLines(&harness, &random, kMappedPa, 0x2000 / 64);

  // A readable page followed by an unmapped one, and a readable pair
  const uint64_t page   = kMapped;
  const uint64_t paired = kMapped + 0x10'0000;
  tables.Map(1, page, kMappedPa, 0, kPermRw);
  tables.Unmap(1, page + 0x1000, 0);
  tables.Map(1, paired, kMappedPa + 0x1000, 0, kPermRw);
  tables.Map(1, paired + 0x1000, kMappedPa, 0, kPermRw);
  const Ctx ctx = Supervisor(1);

  UtagModel model;
  Plan      plan(&harness);
  plan.Add(Quiet(&harness));
  plan.Warm(ctx, {page + 0xfc0, paired + 0xfc0, paired + 0x1000});
  model.Write(kMappedPa + 0xfc0, page + 0xfc0);
  model.Write(kMappedPa + 0x1fc0, paired + 0xfc0);
  model.Write(kMappedPa, paired + 0x1000);

  // The first halves hit their predicted way exactly
  plan.Hits(ctx, {LoadOp(page + 0xff8, 8), LoadOp(page + 0xff0, 4)}, &model, "first page load");

  plan.ClearSlow();
  const std::vector<std::pair<uint64_t, unsigned>> shapes = {
      {0xffc, 8}, {0xff9, 8}, {0xffd, 8}, {0xfff, 8}, {0xffd, 4}, {0xfff, 2}, {0xffc, 8}};
  std::vector<ProgOp> faulting;
  for (const auto& [offset, size] : shapes) faulting.push_back(LoadOp(page + offset, size, random.Chance(0.5)));
  Phase split = MakePhase(ctx, Spaced(faulting), tables);
  for (size_t i = 0; i < faulting.size(); i++) {
    const ProgOp& op = split.ops[i];
    if (!op.expect.valid || op.expect.cause != kCauseLdPage || op.expect.tval != page + 0x1000)
      report.Fail(0, "expected outcome of " + Hex(op.va) + " is not a load page fault at " +
                         Hex(page + 0x1000));
  }
  const size_t split_phase = plan.Add(split);
  for (size_t i = 0; i < faulting.size(); i++)
    plan.Expect(split_phase, i, kLater, "faulting split load of " + Hex(split.ops[i].va));
  plan.CheckSlow();

  // The split passes corrected nothing, and a split that completes counts once
  plan.Hits(ctx, {LoadOp(page + 0xff8, 8)}, &model, "first page load after the faults");
  plan.ClearSlow();
  Phase whole = MakePhase(ctx, Spaced({LoadOp(paired + 0xffc, 8), LoadOp(paired + 0xffa, 8)}),
                          tables);
  const size_t whole_phase = plan.Add(whole);
  plan.Expect(whole_phase, 0, kLater, "split load of " + Hex(paired + 0xffc));
  plan.Expect(whole_phase, 1, kLater, "split load of " + Hex(paired + 0xffa));
  plan.CountSlow(2);
  plan.CheckSlow();

  core.SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);
  if (core.Stats().exceptions != faulting.size())
    report.Fail(harness.Cycle(), std::to_string(core.Stats().exceptions) +
                                     " faults taken, expected " + std::to_string(faulting.size()));
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Errors in the predicted way
// ----------------------------------------------------------------------------

bool TestEccPred(TestRun* run) {
  Report     report;
  TestConfig config = TimedConfig(run);
  Harness    harness(config, run->context, &report);
  if (!EccBuilt()) return Unbuilt(run, &harness, &report, "ECC_EN");
  Random     random(run->seed);
  Home&      home = harness.HomeNode();
  FillLines(&harness, &random, kData, 64);

  const uint64_t corrected = kData + 0x140 + 8 * random.Range(0, 7);
  const uint64_t clean     = kData + 0x400;  // error lands in word 0 of the install
  const uint64_t dirty     = kData + 0x580 + 8 * random.Range(0, 7);
  const uint64_t tagged[2] = {kData + 0x6c0, kData + 0x900};
  const unsigned bit       = static_cast<unsigned>(random.Range(0, 62));
  home.AllowPoison(dirty >> 6);

  const std::vector<RegAccess> clear = {Write(kRegEccStatus, 0xf), Write(kRegEccCount, ~0ull),
                                        Write(kRegEccUcount, ~0ull)};
  UtagModel model;
  Plan      plan(&harness);
  plan.Add(Quiet(&harness));

  // Correctable word, parked for the scrub, then a predicted hit
  plan.Add(MakePhase(Bare(), {StoreOp(corrected, 8, random.Next()), FenceOp()}, harness.Tables()));
  model.Write(corrected, corrected);
  plan.Add(After(&harness, {Write(kRegEccFlip, 1ull << bit), Arm(kArrayData, 0)},
                 {StoreOp(corrected, 8, random.Next()), FenceOp()}));
  size_t phase = plan.Add(MakePhase(Bare(), Spaced({LoadOp(corrected, 8)}), harness.Tables()));
  plan.Expect(phase, 0, kLater, "load of a correctable word");
  plan.Hits(Bare(), {LoadOp(corrected, 8), LoadOp(corrected, 4, true)}, &model, "load after the scrub");
  plan.Add(Registers(&harness, {Read(kRegEccStatus, kStatusFixed, 0xf), Read(kRegEccCount, 1),
                                Read(kRegEccUcount, 0)}));
  plan.Add(Registers(&harness, clear));

  // Uncorrectable word of an E line, dropped, refetched, then predicted
  plan.Add(After(&harness, {Write(kRegEccFlip, 3ull << bit), Arm(kArrayData, 0)},
                 {LoadOp(clean + 8, 8), FenceOp()}));
  model.Write(clean, clean);
  phase = plan.Add(MakePhase(Bare(), Spaced({LoadOp(clean, 8)}), harness.Tables()));
  plan.Expect(phase, 0, kLater, "load of an uncorrectable word in E");
  plan.Hits(Bare(), {LoadOp(clean, 8)}, &model, "load after the refetch");
  plan.Add(Registers(&harness, {Read(kRegEccStatus, kStatusUnfix, kStatusUnfix | kStatusFixed),
                                Read(kRegEccUcount, 1)}));
  plan.Add(Registers(&harness, clear));

  // Uncorrectable word of an M line, poisoned, so every load faults
  plan.Add(MakePhase(Bare(), {StoreOp(dirty, 8, random.Next()), FenceOp()}, harness.Tables()));
  plan.Add(After(&harness, {Write(kRegEccFlip, 3ull << bit), Arm(kArrayData, 0)},
                 {StoreOp(dirty, 8, random.Next()), FenceOp()}));
  for (uint64_t va : {dirty, dirty ^ 8}) {
    Phase poisoned = MakePhase(Bare(), Spaced({LoadOp(va, 8)}), harness.Tables());
    poisoned.ops[0].expect = {true, kCauseLdAccess, va};
    phase = plan.Add(poisoned);
    plan.Expect(phase, 0, va == dirty ? kLater : kNotFast, "load of a poisoned line at " + Hex(va));
  }
  plan.Add(Registers(&harness, {Read(kRegEccStatus, kStatusUnfix | kStatusPoison, 0xf),
                                Read(kRegEccUcount, 1)}));
  plan.Add(Registers(&harness, clear));

  // A whole-word store replaces the bad word, so that the line's data is
  // right again while it stays poisoned
  plan.Add(MakePhase(Bare(), {StoreOp(dirty, 8, random.Next()), FenceOp()}, harness.Tables()));

  // One flipped tag bit in one load pipe's copy, with scrubs held off. Loads
  // of that pipe hit slow, those of the other pipe fast.
  std::vector<std::pair<size_t, unsigned>> pairs;  // phase and tag copy
  for (unsigned copy = 0; copy < 2; copy++) {
    const uint64_t line = tagged[copy];
    const unsigned flip = static_cast<unsigned>(random.Range(0, kTagBits - 1));
    plan.Add(Registers(&harness, {Write(kRegControl, QuietControl() & ~kControlScrub)}));
    plan.Add(After(&harness, {Write(kRegEccFlip, 1ull << flip), Arm(kArrayTagLoad0 + copy, 0)},
                   {LoadOp(line + 8, 8), FenceOp()}));
    model.Write(line, line);
    plan.ClearSlow();
    std::vector<ProgOp> lone;
    for (unsigned i = 0; i < 4; i++) lone.push_back(LoadOp(line + 8 * random.Range(0, 7), 8));
    phase = plan.Add(MakePhase(Bare(), Spaced(lone), harness.Tables()));
    for (size_t i = 0; i < lone.size(); i++)
      plan.Expect(phase, i, copy == 0 ? kSlow : kFast,
                  "pipe 0 load of " + Hex(lone[i].va) + " with a tag error in copy " +
                      std::to_string(copy));
    plan.CountSlow(copy == 0 ? 4 : 0);
    for (unsigned i = 0; i < 3; i++) {
      std::vector<ProgOp> both = {LoadOp(line + 8 * (2 * i), 8), LoadOp(line + 8 * (2 * i + 1), 8),
                                  FenceOp()};
      both[0].issue_delay      = 1;
      both[1].issue_delay      = 1;
      pairs.push_back({plan.Add(Together(MakePhase(Bare(), both, harness.Tables()))), copy});
      plan.CountSlow(1);
    }
    plan.CheckSlow();
    plan.Add(Registers(&harness, {Write(kRegControl, QuietControl())}));
    plan.Hits(Bare(), {LoadOp(line, 8), LoadOp(line + 56, 8)}, &model, "load after the tag scrub");
    plan.Add(Registers(&harness, {Read(kRegEccStatus, kStatusFixed, 0xf), Read(kRegEccCount, 1)}));
    plan.Add(Registers(&harness, clear));
  }

  harness.CoreOf(0).SetProgram(plan.Phases());
  bool ok = harness.Run();
  plan.Check(&report);

  for (const auto& [pair, copy] : pairs) {
    const uint64_t first  = Latency(harness, pair, 0);
    const uint64_t second = Latency(harness, pair, 1);
    const auto&    timings = harness.CoreOf(0).LoadTimings();
    if (timings.at({pair, 0}).issue != timings.at({pair, 1}).issue)
      report.Fail(harness.Cycle(), "paired loads of phase " + std::to_string(pair) +
                                       " were not issued together");
    else if (std::min(first, second) != kFast || std::max(first, second) != kSlow)
      report.Fail(harness.Cycle(), "paired loads with a tag error in copy " + std::to_string(copy) +
                                       " took " + std::to_string(first) + " and " +
                                       std::to_string(second) + " cycles, expected 3 and 4");
  }
  const unsigned puts = CountRequests(harness, clean >> 6, kPutE);
  const unsigned gets = CountRequests(harness, clean >> 6, kGetS);
  if (puts != 1 || gets != 2)
    report.Fail(harness.Cycle(), "E line with an uncorrectable word was not dropped and fetched "
                                 "again (" + std::to_string(gets) + " GetS, " +
                                 std::to_string(puts) + " PutE)");
  return Finish(run, &harness, &report, ok);
}

const TestTable kWpHazardTests({
    {"wp_synonym", TestSynonym},
    {"wp_hash_alias", TestHashAlias},
    {"wp_asid_switch", TestAsidSwitch},
    {"wp_snoop_between", TestSnoopBetween},
    {"wp_evict_refill", TestEvictRefill},
    {"wp_install_and_fix", TestInstallAndFix},
    {"wp_two_fixes", TestTwoFixes},
    {"wp_forward_wrong_pred", TestForwardWrongPred},
    {"wp_split_fault", TestSplitFault},
    {"wp_ecc_pred", TestEccPred},
});

}  // namespace

}  // namespace lgh
