// ----------------------------------------------------------------------------
// lgh_tb_tests_cover.cpp
// Directed tests for hard-to-reach cover points
// ----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

constexpr uint8_t kRegControl = 0x08;

// Prefetcher off, so that only demand traffic and probes reach the home
Phase NoPrefetch(Harness* harness) {
  return Registers(harness, {Write(kRegControl, ControlReset() & ~1ull)});
}

uint64_t AnswerWord(const DataAnswer& answer, uint64_t pa) {
  uint64_t value = 0;
  for (unsigned byte = 0; byte < 8; byte++)
    value |= static_cast<uint64_t>(answer.data[(pa & 63) + byte]) << (8 * byte);
  return value;
}

// ----------------------------------------------------------------------------
// LR hold expiry
// ----------------------------------------------------------------------------

// The SC commits long after a FwdGetM has arrived for its reserved line. The
// reservation must hold the snoop through cycle 32 after arrival, then let
// it go, so the snoop takes the dirty line and the SC fails.
bool TestLrExpiry(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Home&      home = harness.HomeNode();
  Core&      core = harness.CoreOf(0);

  constexpr unsigned kRounds  = 6;
  constexpr size_t   kLrIndex = 2;
  constexpr size_t   kScIndex = 3;
  constexpr int      kScDelay = 240;

  std::vector<Phase>    phases = {NoPrefetch(&harness)};
  std::vector<uint64_t> addresses, values;
  std::vector<size_t>   rounds;
  for (unsigned round = 0; round < kRounds; round++) {
    const uint64_t pa    = kData + 0x1000 * round + 64 * random.Range(0, 63) + 8 * random.Range(0, 7);
    const uint64_t value = random.Next();
    ProgOp         sc    = AtomicOp(Kind::Sc, pa, 8, random.Next());
    sc.commit_delay      = kScDelay;
    addresses.push_back(pa);
    values.push_back(value);
    rounds.push_back(phases.size());
    phases.push_back(MakePhase(Bare(),
                               {StoreOp(pa, 8, value), FenceOp(), AtomicOp(Kind::Lr, pa, 8, 0), sc,
                                FenceOp()},
                               harness.Tables()));
  }
  core.SetProgram(phases);

  // Recall each line two cycles after its LR has completed
  std::vector<uint64_t> recalled(kRounds, 0);
  harness.SetCycleHook([&](uint64_t cycle) {
    const auto commits = core.CommitCycles();
    for (unsigned round = 0; round < kRounds; round++) {
      if (recalled[round]) continue;
      const auto done = commits.find({rounds[round], kLrIndex});
      if (done == commits.end() || cycle < done->second + 2) continue;
      if (home.Recall(addresses[round] >> 6, RecallKind::FwdGetM, cycle)) recalled[round] = cycle;
    }
  });
  bool ok = harness.Run();

  // Every SC fails, and the snoop answer carries the stored value
  std::map<uint64_t, const MemoryOp*> scs;
  for (const MemoryOp& op : core.Committed())
    if (op.kind == OpKind::Sc) scs[op.sequence >> 32] = &op;
  const auto commits = core.CommitCycles();
  for (unsigned round = 0; round < kRounds; round++) {
    const std::string name = "round " + std::to_string(round);
    if (!recalled[round]) {
      report.Fail(harness.Cycle(), name + ": the home refused the FwdGetM");
      continue;
    }
    const auto sc_done = commits.find({rounds[round], kScIndex});
    if (sc_done == commits.end() || !scs.count(rounds[round])) {
      report.Fail(harness.Cycle(), name + ": the SC never completed");
      continue;
    }
    if (sc_done->second < recalled[round] + kLrHoldBound + 1)
      report.Fail(harness.Cycle(), name + ": the SC completed within the hold bound of the snoop");
    if (scs[rounds[round]]->sc_success)
      report.Fail(harness.Cycle(), name + ": the SC succeeded after its reservation expired");
    const uint64_t line  = addresses[round] >> 6;
    bool           found = false;
    for (const DataAnswer& answer : home.DataAnswers()) {
      if (answer.msg != kSnoopData || answer.line != line || answer.cycle < recalled[round]) continue;
      found = true;
      if (!answer.dirty || AnswerWord(answer, addresses[round]) != values[round])
        report.Fail(answer.cycle, name + ": SnoopData lacks the stored value " + Hex(values[round]));
      break;
    }
    if (!found) report.Fail(harness.Cycle(), name + ": the FwdGetM was not answered with SnoopData");
  }

  // A waiting snoop is held in every cycle up to the bound
  run->measures.push_back("lr_hold_worst " + std::to_string(home.MaxLrHold()));
  if (home.MaxLrHold() != kLrHoldBound)
    report.Fail(harness.Cycle(), "the longest LR hold-off was " + std::to_string(home.MaxLrHold()) +
                                     " cycles, expected " + std::to_string(kLrHoldBound));
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// SC with a younger load
// ----------------------------------------------------------------------------

// A load of the reserved line behind an SC whose commit the core holds back.
// The load may issue before the store ahead of the FENCE has been performed,
// and every operation must still complete (rule 7).
bool TestScYoungerLoad(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  constexpr unsigned kRounds  = 8;
  constexpr int      kScDelay = 240;

  std::vector<Phase> phases = {NoPrefetch(&harness)};
  for (unsigned round = 0; round < kRounds; round++) {
    const uint64_t pa = kData + 0x1000 * round + 64 * random.Range(0, 63) + 8 * random.Range(0, 7);
    ProgOp         sc = AtomicOp(Kind::Sc, pa, 8, random.Next());
    sc.commit_delay   = kScDelay;
    phases.push_back(MakePhase(Bare(),
                               {StoreOp(pa, 8, random.Next()), FenceOp(), AtomicOp(Kind::Lr, pa, 8, 0), sc,
                                LoadOp(pa, 8), FenceOp()},
                               harness.Tables()));
  }
  harness.CoreOf(0).SetProgram(phases);
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// WbData split by a snoop answer
// ----------------------------------------------------------------------------

// A load misses into a set of eight dirty lines and evicts one of them, while
// a FwdGetM to a dirty line of another set is swept over the cycles after the
// miss reaches the home. The snoop goes to another set because the same-set
// interlock would keep it at least four cycles behind the install. A
// SnoopData that completes one cycle before a WbData was sent between its
// beats, because the beats of one message go in order.
bool TestWbSplit(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.home.latency_min = 8;
  config.home.latency_max = 8;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Home&      home = harness.HomeNode();
  Core&      core = harness.CoreOf(0);

  constexpr unsigned kRounds     = 40;
  constexpr unsigned kWays       = 8;
  constexpr unsigned kFirstDelay = 10;
  constexpr unsigned kSnoopSet   = 48;

  std::vector<Phase>           phases = {NoPrefetch(&harness)};
  std::map<uint64_t, uint64_t> stored;  // physical address to value
  std::vector<ProgOp>          check;
  auto store = [&](std::vector<ProgOp>* ops, uint64_t line) {
    const uint64_t pa    = line + 8 * random.Range(0, 7);
    const uint64_t value = random.Next();
    ops->push_back(StoreOp(pa, 8, value));
    stored[pa] = value;
    check.push_back(LoadOp(pa, 8));
  };

  // Dirty lines to snoop, at most three to a set
  std::vector<uint64_t> snooped;
  std::vector<ProgOp>   ops;
  for (unsigned round = 0; round < kRounds; round++) {
    snooped.push_back(kData + 64 * (kSnoopSet + round % 16) + round / 16 * kSetStride);
    store(&ops, snooped.back());
  }
  ops.push_back(FenceOp());
  phases.push_back(MakePhase(Bare(), ops, harness.Tables()));

  // Stores and the miss are phases of their own, so the miss issues only
  // after every store of its set has been performed
  std::vector<uint64_t> misses;
  for (unsigned round = 0; round < kRounds; round++) {
    const uint64_t set = kData + 64 * round;
    ops.clear();
    for (unsigned way = 0; way < kWays; way++) store(&ops, set + way * kSetStride);
    ops.push_back(FenceOp());
    phases.push_back(MakePhase(Bare(), ops, harness.Tables()));
    misses.push_back(set + kWays * kSetStride);
    phases.push_back(MakePhase(Bare(), {LoadOp(misses.back(), 8), FenceOp()}, harness.Tables()));
  }
  check.push_back(FenceOp());
  phases.push_back(MakePhase(Bare(), check, harness.Tables()));
  core.SetProgram(phases);

  // Recall a swept number of cycles after the home takes the miss's Get
  std::vector<uint64_t> recalled(kRounds, 0);
  harness.SetCycleHook([&](uint64_t cycle) {
    for (unsigned round = 0; round < kRounds; round++) {
      if (recalled[round]) continue;
      uint64_t get = 0;
      for (const RequestRecord& record : home.Requests())
        if (record.line == misses[round] >> 6 && (record.msg == kGetS || record.msg == kGetM))
          get = record.cycle;
      if (!get || cycle < get + kFirstDelay + round) continue;
      if (home.Recall(snooped[round] >> 6, RecallKind::FwdGetM, cycle)) recalled[round] = cycle;
    }
  });
  bool ok = harness.Run();

  // Every data answer holds the stored value, since no line is answered
  // before its store has been performed
  unsigned splits = 0, writebacks = 0;
  for (const DataAnswer& answer : home.DataAnswers()) {
    if (answer.msg != kSnoopData && answer.msg != kWbData) continue;
    for (const auto& [pa, value] : stored)
      if (pa >> 6 == answer.line && AnswerWord(answer, pa) != value)
        report.Fail(answer.cycle, "data answer of " + Hex(pa) + " holds " + Hex(AnswerWord(answer, pa)) +
                                      ", expected the stored value " + Hex(value));
    if (answer.msg != kWbData) continue;
    writebacks++;
    for (const DataAnswer& other : home.DataAnswers())
      if (other.msg == kSnoopData && other.hart == answer.hart && other.cycle + 1 == answer.cycle)
        splits++;
  }
  for (unsigned round = 0; round < kRounds; round++)
    if (!recalled[round])
      report.Fail(harness.Cycle(), "round " + std::to_string(round) + ": the home refused the FwdGetM");
  run->measures.push_back("wbdata_split " + std::to_string(splits) + " of " + std::to_string(writebacks));
  if (writebacks == 0) report.Fail(harness.Cycle(), "no dirty line was evicted");
  if (splits == 0) report.Fail(harness.Cycle(), "no snoop answer was sent between the beats of a WbData");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Takeover of a probe's GetM by the store-buffer head
// ----------------------------------------------------------------------------

// Sixteen store misses behind a slow home, so that the probes' GetMs are
// still open when their entries reach the head. The head must take each such
// MSHR over and never ask for the line a second time.
bool TestTakeover(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.home.latency_min = 40;
  config.home.latency_max = 160;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Home&      home = harness.HomeNode();

  constexpr unsigned kRounds  = 3;
  constexpr unsigned kEntries = 16;

  std::vector<Phase>    phases = {NoPrefetch(&harness)};
  std::vector<uint64_t> lines;
  std::vector<ProgOp>   check;
  for (unsigned round = 0; round < kRounds; round++) {
    std::vector<ProgOp> stores;
    for (unsigned entry = 0; entry < kEntries; entry++) {
      const uint64_t pa = kData + 0x4'0000 * round + 64 * (kEntries * round + entry) + 8 * random.Range(0, 7);
      stores.push_back(StoreOp(pa, 8, random.Next()));
      check.push_back(LoadOp(pa, 8));
      lines.push_back(pa >> 6);
    }
    stores.push_back(FenceOp());
    phases.push_back(MakePhase(Bare(), stores, harness.Tables()));
  }
  check.push_back(FenceOp());
  phases.push_back(MakePhase(Bare(), check, harness.Tables()));
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  // One ownership request per line, and the probes still open at the head
  std::map<uint64_t, std::vector<const RequestRecord*>> requests;
  for (const RequestRecord& record : home.Requests())
    if (record.msg == kGetM || record.msg == kUpgrade) requests[record.line].push_back(&record);
  unsigned open_at_head = 0;
  for (size_t index = 0; index < lines.size(); index++) {
    const auto& own = requests[lines[index]];
    if (own.size() != 1) {
      report.Fail(harness.Cycle(), "line " + Hex(lines[index] << 6) + " had " +
                                       std::to_string(own.size()) + " ownership requests, expected 1");
      continue;
    }
    if (index % kEntries == 0) continue;
    const auto& before = requests[lines[index - 1]];
    if (before.size() != 1 || !before[0]->closed) continue;
    if (own[0]->cycle < before[0]->closed && own[0]->closed > before[0]->closed + 4) open_at_head++;
  }
  run->measures.push_back("probe_getm_open_at_head " + std::to_string(open_at_head));
  if (open_at_head == 0)
    report.Fail(harness.Cycle(), "no probe GetM was still open when its entry reached the head");
  return Finish(run, &harness, &report, ok);
}

const TestTable kTable({
    {"cover_lr_expiry", TestLrExpiry},
    {"cover_sc_younger_load", TestScYoungerLoad},
    {"cover_wb_split", TestWbSplit},
    {"cover_takeover", TestTakeover},
});

}  // namespace

}  // namespace lgh
