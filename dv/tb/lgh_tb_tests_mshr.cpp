// ----------------------------------------------------------------------------
// lgh_tb_tests_mshr.cpp
// MSHR allocation and CompAck ordering tests
// ----------------------------------------------------------------------------

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"
#include "verilated.h"

namespace lgh {

namespace {

bool PrefetchBuilt() { return (kFeatureBits & 2) != 0; }

bool IsGet(uint8_t msg) { return msg == kGetS || msg == kGetM || msg == kUpgrade; }

std::string Offset(uint64_t cycle, uint64_t origin) {
  const long long delta = static_cast<long long>(cycle) - static_cast<long long>(origin);
  return (delta < 0 ? "" : "+") + std::to_string(delta);
}

// ----------------------------------------------------------------------------
// CompAck ahead of the next request for its line
// ----------------------------------------------------------------------------

// The home grants a Get kPendingGrant cycles after taking it and sends a
// snoop kSnoopDelay cycles after it is queued. Snoops arrive from
// kFirstOffset to kLastOffset cycles after the first Data beat of X. The
// grant leaves room for a FwdGetS to the other hart answered at the 48-cycle
// bound before the first snoop is queued.
constexpr unsigned kPendingGrant = 70;
constexpr unsigned kSnoopLatency = 12;
constexpr unsigned kSnoopDelay   = kSnoopLatency / 2;
constexpr int      kFirstOffset  = -5;
constexpr int      kLastOffset   = 14;

// Store commit, in cycles from its dispatch, swept across the first Data
// beat of X, which comes a few cycles more than kPendingGrant after it
constexpr int kFirstCommit = kPendingGrant - 4;
constexpr int kLastCommit  = kPendingGrant + 20;
constexpr int kStoreIssue  = 12;

// Rounds whose CompAck must leave right behind a snoop answer
constexpr unsigned kMinBehind = 5;

// Contended phase
constexpr unsigned kContendedLines = 4;
constexpr unsigned kContendedOps   = 600;
constexpr double   kContendedSnoop = 0.1;

// Snooped lines, four held in M and two in S, in the order of their snoops.
// Four SnoopData answers fill the snoop buffer and hold the wires for eight
// beats.
constexpr unsigned kDirtyLines  = 4;
constexpr unsigned kSharedLines = 2;

// One point of the sweep. The two lines loaded beside X put their CompAcks
// in the queue around the CompAck of X.
struct Round {
  int                     offset     = 0;
  int                     commit     = 0;
  size_t                  phase      = 0;
  uint64_t                target     = 0;
  std::array<uint64_t, 2> others{};
  uint64_t                first_beat = 0;
  bool                    snooped    = false;
};

Phase Synced(Harness* harness, std::vector<ProgOp> ops) {
  return MakePhase(Bare(), std::move(ops), harness->Tables(), true);
}

// Cycles in which snoop answers of hart 0 held the response-out wires near
// a round's grant
std::set<uint64_t> AnswerBeats(Harness& harness, uint64_t first_beat) {
  std::set<uint64_t> beats;
  for (const auto& record : harness.HomeNode().SnoopRecords()) {
    if (record.hart != 0 || record.answered + 40 < first_beat || record.answered > first_beat + 80)
      continue;
    beats.insert(record.answered);
    if (record.answer != kSnoopData) continue;
    for (const auto& data : harness.HomeNode().DataAnswers())
      if (data.hart == 0 && data.msg == kSnoopData && data.line == record.line &&
          data.cycle > record.answered) {
        beats.insert(data.cycle);
        break;
      }
  }
  return beats;
}

// A load's GetS for X (line X) while an older committed store to X waits
// at the SB head, and snoop answers for other lines on the response-out
// wires while the install's CompAck waits to leave. The sweep moves the
// store's commit across the grant of X and the snoops from before its first
// Data beat to well after the install.
bool RunPendingSweep(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 2);
  config.single_reference     = false;
  config.tso_check            = true;
  config.max_cycles           = 1000000;
  config.home.latency_min     = kSnoopLatency;
  config.home.latency_max     = kSnoopLatency;
  config.home.grant_delay     = kPendingGrant;
  config.home.beat_chance     = 1.0;
  config.home.beat_gap_chance = 0.0;
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.commit_chance   = 1.0;
  config.core.greedy          = true;
  Harness harness(config, run->context, &report);
  Home&   home = harness.HomeNode();

  // The snooped lines are taken again in every round, and X is new
  std::vector<uint64_t> dirty, shared;
  uint64_t              next_line = kData >> 6;
  for (unsigned i = 0; i < kDirtyLines; i++) dirty.push_back(next_line++);
  for (unsigned i = 0; i < kSharedLines; i++) shared.push_back(next_line++);
  std::vector<Round> rounds;
  for (int commit = kFirstCommit; commit <= kLastCommit; commit++)
    for (int offset = kFirstOffset; offset <= kLastOffset; offset++) {
      Round round;
      round.offset = offset;
      round.commit = commit;
      round.target = next_line++;
      round.others = {next_line, next_line + 1};
      next_line += 2;
      rounds.push_back(round);
    }

  // Prefetcher off on both harts, where it is built
  std::vector<Phase> first, second;
  if (PrefetchBuilt()) {
    RegAccess other = Write(kRegControl, QuietControl());
    other.hart      = 1;
    Phase quiet     = Registers(&harness, {Write(kRegControl, QuietControl()), other});
    quiet.sync      = true;
    first.push_back(quiet);
    second.push_back(Synced(&harness, {Settle(2)}));
  }

  // Programs
  uint64_t value = 1;
  for (Round& round : rounds) {
    const uint64_t      target = round.target << 6;
    std::vector<ProgOp> stores, loads;
    for (uint64_t line : dirty) stores.push_back(StoreOp(line << 6, 8, value++));
    for (uint64_t line : shared) loads.push_back(LoadOp(line << 6, 8));
    stores.push_back(FenceOp());
    loads.push_back(FenceOp());

    std::vector<ProgOp> owner = loads;
    owner.insert(owner.end() - 1, LoadOp(target, 8));
    first.push_back(Synced(&harness, stores));
    second.push_back(Synced(&harness, owner));
    first.push_back(Synced(&harness, loads));
    second.push_back(Synced(&harness, {FenceOp()}));

    // The load misses first, and the older store commits around the grant
    ProgOp store       = StoreOp(target, 8, value++);
    store.issue_delay  = kStoreIssue;
    store.data_delay   = kStoreIssue;
    store.commit_delay = round.commit;
    ProgOp load        = LoadOp(target + 8, 8);
    load.issue_delay   = 1;
    round.phase        = first.size();
    std::vector<ProgOp> ops = {store, load};
    for (uint64_t line : round.others) {
      ProgOp other      = LoadOp(line << 6, 8);
      other.issue_delay = 1;
      ops.push_back(other);
    }
    ops.push_back(FenceOp());
    first.push_back(Synced(&harness, ops));
    second.push_back(Synced(&harness, {FenceOp()}));
  }
  harness.CoreOf(0).SetProgram(first);
  harness.CoreOf(1).SetProgram(second);

  // Snoops timed from the first Data beat of X
  std::map<uint64_t, Round*> by_target;
  for (Round& round : rounds) by_target[round.target] = &round;
  home.SetGrantHook([&](unsigned hart, uint64_t line, uint64_t ready) {
    const auto found = by_target.find(line);
    if (hart == 0 && found != by_target.end() && found->second->first_beat == 0)
      found->second->first_beat = ready;
  });
  harness.SetCycleHook([&](uint64_t cycle) {
    for (Round& round : rounds) {
      if (round.first_beat == 0 || round.snooped) continue;
      const long long due = static_cast<long long>(round.first_beat) + round.offset -
                            static_cast<long long>(kSnoopDelay);
      if (static_cast<long long>(cycle) < due) continue;
      round.snooped = true;
      if (static_cast<long long>(cycle) > due)
        report.Fail(cycle, "X " + Hex(round.target << 6) + ": snoops queued " +
                               std::to_string(cycle - due) + " cycles late");
      bool sent = true;
      for (uint64_t line : dirty) sent = home.Recall(line, RecallKind::FwdGetM, cycle) && sent;
      for (uint64_t line : shared) sent = home.Recall(line, RecallKind::InvSharers, cycle) && sent;
      if (!sent)
        report.Fail(cycle, "X " + Hex(round.target << 6) +
                               ": the home could not snoop every line of the round");
    }
  });
  bool ok = harness.Run();

  // Order of CompAck and the ownership request, per round
  unsigned behind = 0;
  for (const Round& round : rounds) {
    const std::string name = "commit +" + std::to_string(round.commit) + ", snoops " +
                             (round.offset < 0 ? "" : "+") + std::to_string(round.offset) +
                             ", X " + Hex(round.target << 6);
    const RequestRecord* get = FirstRequest(harness, 0, round.target, {kGetS});
    if (!get || !get->granted || !get->closed) {
      report.Fail(harness.Cycle(), name + ": no GetS of X granted and acknowledged");
      continue;
    }
    const RequestRecord* own =
        FirstRequest(harness, 0, round.target, {kUpgrade, kGetM}, get->cycle + 1);
    const std::set<uint64_t> beats = AnswerBeats(harness, get->granted);
    const bool               late  = !own || own->cycle <= get->closed;
    if (beats.count(get->closed - 1)) behind++;
    if (!beats.count(get->closed - 1) && !late) continue;

    std::string answers;
    for (uint64_t beat : beats) answers += " " + Offset(beat, get->granted);
    std::printf("  %s: Data in cycle %llu, snoop answers at%s, CompAck at %s, %s at %s\n",
                name.c_str(), static_cast<unsigned long long>(get->granted), answers.c_str(),
                Offset(get->closed, get->granted).c_str(),
                own ? (own->msg == kUpgrade ? "Upgrade" : "GetM") : "no request",
                own ? Offset(own->cycle, get->granted).c_str() : "-");
    if (!own)
      report.Fail(harness.Cycle(), name + ": the store to X sent no Upgrade or GetM");
    else if (own->cycle <= get->closed)
      report.Fail(own->cycle, name + ": " + (own->msg == kUpgrade ? "Upgrade" : "GetM") +
                                  " txn " + std::to_string(own->txn) + " in cycle " +
                                  std::to_string(own->cycle) +
                                  ", expected after the CompAck of GetS txn " +
                                  std::to_string(get->txn) + " (Data in cycle " +
                                  std::to_string(get->granted) + "), which left in cycle " +
                                  std::to_string(get->closed));
  }
  std::printf("  %u of %zu rounds sent the CompAck right behind a snoop answer\n", behind,
              rounds.size());
  run->measures.push_back("compack_behind_answers " + std::to_string(behind));
  if (behind < kMinBehind)
    report.Fail(harness.Cycle(), std::to_string(behind) + " rounds sent the CompAck right behind "
                                 "a snoop answer, expected at least " + std::to_string(kMinBehind));
  return Finish(run, &harness, &report, ok);
}

bool TestCompAckPending(TestRun* run) {
  const bool sweep = RunPendingSweep(run);

  // Two harts on a few lines with frequent recalls
  HomeConfig home  = RecallingHome();
  home.recall_rate = kContendedSnoop;
  std::printf("  contended phase\n");
  run->context->time(0);
  const bool contended = RunTso(run, 2, kContendedLines, kContendedOps, false, false, home);
  return sweep && contended;
}

// ----------------------------------------------------------------------------
// Sixteen primary misses
// ----------------------------------------------------------------------------

constexpr unsigned kWaitingLoads = 60;
constexpr unsigned kSlowGrant    = 300;
constexpr int      kStoreAt      = 40;

// Each round draws other issue delays, because the MSHR offers of one
// program depend on the order in which its loads reach the pipes. Four
// rounds of fresh lines fill at most the eight ways of a set.
constexpr unsigned kSixteenRounds = 4;

struct SixteenRound {
  uint64_t           store_line = 0;
  std::set<uint64_t> mixed_lines;
  size_t             mixed_phase = 0;
  size_t             alone_phase = 0;
};

// Sixty load misses behind a slow home, first behind a store whose miss
// must take the MSHR that loads leave free, then alone
bool TestMshrSixteen(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.home.get_depth       = kMshrs;
  config.home.grant_delay     = kSlowGrant;
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.commit_chance   = 1.0;
  config.core.greedy          = true;
  Harness harness(config, run->context, &report);
  Random  random(run->seed);
  Home&   home = harness.HomeNode();

  std::vector<Phase> phases;
  if (PrefetchBuilt()) phases.push_back(Quiet(&harness));

  // Consecutive lines, so that no set holds more than one line per round
  std::vector<SixteenRound> rounds(kSixteenRounds);
  uint64_t                  next_line = kData >> 6;
  auto                      loads     = [&](std::vector<ProgOp>* ops, std::set<uint64_t>* lines) {
    for (unsigned i = 0; i < kWaitingLoads; i++) {
      const uint64_t line = next_line++;
      if (lines) lines->insert(line);
      harness.InitMemory(line << 6, 8, random.Next());
      ProgOp load      = LoadOp(line << 6, 8);
      load.issue_delay = static_cast<int>(random.Range(1, 3));
      ops->push_back(load);
    }
  };
  for (SixteenRound& round : rounds) {
    round.store_line  = next_line++;
    round.mixed_lines = {round.store_line};
    ProgOp store      = StoreOp(round.store_line << 6, 8, random.Next() | 1);
    store.issue_delay = kStoreAt;
    store.data_delay  = kStoreAt;
    std::vector<ProgOp> mixed = {store}, alone;
    loads(&mixed, &round.mixed_lines);
    loads(&alone, nullptr);

    round.mixed_phase = phases.size();
    phases.push_back(MakePhase(Bare(), mixed, harness.Tables()));
    round.alone_phase = phases.size();
    phases.push_back(MakePhase(Bare(), alone, harness.Tables()));
    for (size_t phase : {round.mixed_phase, round.alone_phase})
      phases[phase].dispatch_at_start = true;
  }
  harness.CoreOf(0).SetProgram(phases);

  // Open Gets as the home counts them, per phase
  std::map<size_t, unsigned> most;
  harness.SetCycleHook([&](uint64_t) {
    unsigned& phase_most = most[harness.CoreOf(0).PhaseIndex()];
    phase_most           = std::max(phase_most, home.OpenGets(0));
  });
  bool ok = harness.Run();

  for (size_t index = 0; index < rounds.size(); index++) {
    const SixteenRound& round = rounds[index];
    const std::string   name  = "round " + std::to_string(index);
    const unsigned      mixed = most[round.mixed_phase];
    const unsigned      alone = most[round.alone_phase];

    // Store miss against the first grant of the mixed phase, in cycles from
    // the store's dispatch
    const auto&          timings = harness.CoreOf(0).LoadTimings();
    const auto           timing  = timings.find({round.mixed_phase, 0});
    const uint64_t       origin  = timing == timings.end() ? 0 : timing->second.dispatch;
    const RequestRecord* own     = FirstRequest(harness, 0, round.store_line, {kGetM, kUpgrade});
    uint64_t             first_grant = ~0ull;
    unsigned             loads_out   = 0;
    for (const auto& record : home.Requests()) {
      if (record.hart != 0 || !IsGet(record.msg) || !round.mixed_lines.count(record.line)) continue;
      if (record.granted) first_grant = std::min(first_grant, record.granted);
      if (record.msg == kGetS && own && record.cycle < own->cycle) loads_out++;
    }
    std::printf("  %s from cycle %llu: store miss %s at %s, first grant at %s, %u GetS before "
                "the store miss, most open Gets %u, then %u with loads alone\n",
                name.c_str(), static_cast<unsigned long long>(origin),
                own ? (own->msg == kGetM ? "GetM" : "Upgrade") : "never sent",
                own ? Offset(own->cycle, origin).c_str() : "-",
                first_grant == ~0ull ? "-" : Offset(first_grant, origin).c_str(), loads_out, mixed,
                alone);
    const std::string suffix = "_" + std::to_string(index) + " ";
    run->measures.push_back("open_gets_mixed" + suffix + std::to_string(mixed));
    run->measures.push_back("open_gets_loads" + suffix + std::to_string(alone));

    if (!own)
      report.Fail(harness.Cycle(), name + ": the store to " + Hex(round.store_line << 6) +
                                       " sent no GetM or Upgrade");
    else if (own->cycle >= first_grant)
      report.Fail(own->cycle, name + ": store miss for " + Hex(round.store_line << 6) +
                                  " left in cycle " + std::to_string(own->cycle) +
                                  ", after the first grant in cycle " +
                                  std::to_string(first_grant) + ", expected while the loads wait");
    if (mixed != kMshrs)
      report.Fail(harness.Cycle(), name + ": most Gets open at once with the store miss " +
                                       std::to_string(mixed) + ", expected " +
                                       std::to_string(kMshrs));
    if (alone != kMshrs - 1)
      report.Fail(harness.Cycle(), name + ": most Gets open at once with loads alone " +
                                       std::to_string(alone) + ", expected " +
                                       std::to_string(kMshrs - 1));
  }
  return Finish(run, &harness, &report, ok);
}

const TestTable kTable({
    {"compack_pending", TestCompAckPending},
    {"mshr_sixteen", TestMshrSixteen},
});

}  // namespace

}  // namespace lgh
