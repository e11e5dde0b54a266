// ----------------------------------------------------------------------------
// lgh_tb_tests_wmo_lost.cpp
// RVWMO squashes by a set lost to a tag error
// ----------------------------------------------------------------------------

#include <cstdio>
#include <string>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Setup
// ----------------------------------------------------------------------------

constexpr unsigned kRounds      = 6;
constexpr unsigned kHomeLatency = 40;  // each hop of a Get, so a fill takes at least twice this
constexpr uint64_t kRegion      = kData + 0x20'0000;

// One set per round. The older load misses, the younger load hits, and the
// third line takes two flipped bits in the update pipe's tag copy.
struct Round {
  uint64_t older   = 0;
  uint64_t younger = 0;
  LostLine lost    = {};
  size_t   race    = 0;  // phase of the two loads

  // First result of each load, before any squash
  uint64_t older_result   = 0;
  uint64_t younger_result = 0;
};

Round PickRound(Random* random, unsigned set) {
  std::vector<uint64_t> ways;
  while (ways.size() < 3) {
    const uint64_t way = random->Range(0, 15);
    bool           used = false;
    for (uint64_t other : ways) used |= other == way;
    if (!used) ways.push_back(way);
  }
  auto at = [&](uint64_t way) {
    return kRegion + way * kSetStride + set * 64 + 8 * random->Range(0, 7);
  };
  Round round;
  round.older   = at(ways[0]);
  round.younger = at(ways[1]);
  round.lost    = PickLost(random, at(ways[2]));
  return round;
}

void FirstResult(const Core& core, size_t phase, size_t index, uint64_t* cycle) {
  if (*cycle) return;
  const auto timing = core.LoadTimings().find({phase, index});
  if (timing != core.LoadTimings().end()) *cycle = timing->second.result;
}

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

// In RVWMO mode a load that has its value in a lost set is squashed when an
// older load in that set is still without its value. The fill of the older
// load is the first update-pipe operation on the set after the injection, so
// it finds the way and loses the set while the younger load holds its value.
bool TestLostSetOlderLoad(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.home.lost_lines  = 1;
  config.home.latency_min = kHomeLatency;
  config.home.latency_max = kHomeLatency + 20;
  config.tso_check        = true;
  Harness harness(config, run->context, &report);
  if (!EccBuilt()) {
    report.Fail(0, "ECC is not built, so no tag error can be injected");
    return Finish(run, &harness, &report, false);
  }
  Random      random(run->seed);
  Core&       core   = harness.CoreOf(0);
  PageTables& tables = harness.Tables();

  // Distinct sets
  std::vector<unsigned> sets;
  while (sets.size() < kRounds) {
    const unsigned set  = static_cast<unsigned>(random.Range(0, 63));
    bool           used = false;
    for (unsigned other : sets) used |= other == set;
    if (!used) sets.push_back(set);
  }
  std::vector<Round> rounds;
  for (unsigned set : sets) rounds.push_back(PickRound(&random, set));

  // Scrubs off, so that only demand operations on the set can find the tag
  std::vector<Phase> phases;
  phases.push_back(Registers(&harness, {Write(kRegControl, QuietControl() & ~kControlScrub)}));
  for (auto& round : rounds) {
    std::printf("  older %s, younger %s, lost %s, tag flips %s\n", Hex(round.older).c_str(),
                Hex(round.younger).c_str(), Hex(round.lost.pa).c_str(),
                Hex(round.lost.flips).c_str());

    // The younger line is written by a store, because the checker takes every
    // initial value as 0
    phases.push_back(MakePhase(Bare(),
                               {StoreOp(round.younger, 8, random.Next() | 1), FenceOp(),
                                LoadOp(round.younger, 8), FenceOp()},
                               tables));
    phases.push_back(After(&harness, {Write(kRegEccFlip, round.lost.flips), Arm(kArrayTagUpdate)},
                           {LoadOp(round.lost.pa, 8), FenceOp()}));
    phases.push_back(Registers(&harness, {Read(kRegEccInject, 0, 1),
                                          Read(kRegEccStatus, 0, kStatusAll)}));

    // Older load issued at once, younger load a few cycles later
    ProgOp older        = LoadOp(round.older, 8);
    older.issue_delay   = 0;
    ProgOp younger      = LoadOp(round.younger, 8);
    younger.issue_delay = static_cast<int>(random.Range(2, 10));
    round.race          = phases.size();
    phases.push_back(MakePhase(Rvwmo(Bare()), {older, younger, FenceOp()}, tables));

    // One loss logged, then cleared
    phases.push_back(Registers(&harness,
                               {Read(kRegEccStatus, kStatusUnfix | kStatusTag, kStatusAll),
                                Read(kRegEccUcount, 1),
                                Read(kRegEccAddr, StoredLine(round.lost.pa, round.lost.flips)),
                                Read(kRegEccInfo, kArrayTagUpdate | round.lost.syndrome << 8,
                                     kInfoMask),
                                Write(kRegEccStatus, kStatusAll), Write(kRegEccUcount, ~0ull)}));
    phases.push_back(MakePhase(
        Bare(), {LoadOp(round.lost.pa, 8), LoadOp(round.younger, 8), FenceOp()}, tables));
  }
  core.SetProgram(phases);

  // A squash flushes and reissues the load, which overwrites its timing
  harness.SetCycleHook([&](uint64_t) {
    for (auto& round : rounds) {
      FirstResult(core, round.race, 0, &round.older_result);
      FirstResult(core, round.race, 1, &round.younger_result);
    }
  });
  bool ok = harness.Run();

  const auto& squashes = core.SquashCycles();
  for (unsigned index = 0; index < kRounds; index++) {
    const Round&         round = rounds[index];
    const std::string    name  = "round " + std::to_string(index) + ": ";
    const RequestRecord* get   = FirstRequest(harness, 0, round.older >> 6, {kGetS, kGetM});
    if (!get || !round.older_result || !round.younger_result) {
      report.Fail(harness.Cycle(), name + "the older load sent no Get or a load returned nothing");
      continue;
    }

    // The younger load must hold its value before the fill can arrive
    const uint64_t fill = get->cycle + 2 * kHomeLatency;
    if (round.younger_result >= fill) {
      report.Fail(harness.Cycle(), name + "the younger load returned in cycle " +
                                       std::to_string(round.younger_result) +
                                       ", not before the fill of the older load could arrive");
      continue;
    }

    const auto named = squashes.find({round.race, 1});
    const auto older = squashes.find({round.race, 0});
    std::printf("  round %u: Get %llu, younger result %llu, squash %lld, older result %llu\n",
                index, static_cast<unsigned long long>(get->cycle),
                static_cast<unsigned long long>(round.younger_result),
                named == squashes.end() ? -1ll : static_cast<long long>(named->second),
                static_cast<unsigned long long>(round.older_result));
    if (named == squashes.end())
      report.Fail(harness.Cycle(), name + "the younger load of " + Hex(round.younger) +
                                       " was not squashed when its set was lost under the older "
                                       "load without its value");
    else if (named->second < fill)
      report.Fail(named->second, name + "the younger load was squashed before the set could be "
                                        "lost");
    if (older != squashes.end())
      report.Fail(older->second, name + "the older load of " + Hex(round.older) +
                                     " was squashed, with no older operation to order it");
    if (!FirstRequest(harness, 0, round.lost.pa >> 6, {kGetS, kGetM}, get->cycle + 1))
      report.Fail(harness.Cycle(), name + "the lost line " + Hex(round.lost.pa & ~63ull) +
                                       " was not fetched again after the loss");
  }
  return Finish(run, &harness, &report, ok);
}

const TestTable kTable({
    {"wmo_lost_set", TestLostSetOlderLoad},
});

}  // namespace

}  // namespace lgh
