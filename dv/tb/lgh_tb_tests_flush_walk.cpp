// ----------------------------------------------------------------------------
// lgh_tb_tests_flush_walk.cpp
// Flushes that meet DTLB misses and their walks
// ----------------------------------------------------------------------------

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

constexpr unsigned kRounds      = 24;
constexpr unsigned kRoundPages  = 12;
constexpr unsigned kPageWords   = 32;
constexpr int      kFlushFirst  = 1;
constexpr int      kFlushLast   = 6;
constexpr int      kSpacerDelay = 120;
constexpr uint16_t kAsid        = 1;

// A lookup in LT or ST comes one cycle after issue, and a miss in the cycle
// after an answer may still send its own walk (section 4), so only
// operations issued this many cycles after the answer must hit.
constexpr uint64_t kHitMargin = 4;

// Issues of the same operation overlap neither the miss nor the flush of a
// walk more than this many cycles ago
constexpr uint64_t kFlushBack = 2;

// Lanes of the sweep. A load may take either pipe, so loads fill two lanes,
// and a directed port the build lacks stands for port 0.
enum Lane { kLaneLoadA, kLaneLoadB, kLaneStore0, kLaneStore1, kLanes };

uint64_t PageVa(unsigned page) { return kMapped + 0x1000ull * page; }
uint64_t PagePa(unsigned page) { return kMappedPa + 0x1000ull * page; }
uint64_t PageOf(uint64_t va) { return (va >> 12) & ((1ull << 36) - 1); }

ProgOp Access(Random* random, uint64_t page_va, bool store) {
  const uint64_t va = page_va + 8 * random->Range(0, kPageWords - 1);
  return store ? StoreOp(va, 8, RandomValue(random)) : LoadOp(va, 8, random->Chance(0.3));
}

// ----------------------------------------------------------------------------
// Operation history
// ----------------------------------------------------------------------------

// One address issue of an operation, followed from the ROB at the start of
// every cycle. live_until is the last cycle that began with the issue still
// waiting for its result or completion.
struct Issue {
  size_t   phase       = 0;
  size_t   index       = 0;
  uint64_t page        = 0;
  Kind     kind        = Kind::Load;
  int      pipe        = -1;
  uint64_t cycle       = 0;
  uint64_t live_until  = 0;
  bool     finished    = false;
  bool     flushed     = false;
  uint64_t end         = 0;  // result seen, or the cycle of the flush
};

class IssueLog {
 public:
  void Poll(Harness* harness, uint64_t cycle) {
    Core&        core  = harness->CoreOf(0);
    const size_t phase = core.PhaseIndex();
    std::set<size_t> present;
    for (const Core::LiveOp& op : core.Live()) {
      if (!op.issued || (op.kind != Kind::Load && op.kind != Kind::Store)) continue;
      const auto key   = std::make_tuple(phase, op.index, op.issue_cycle);
      auto       found = keys_.find(key);
      if (found == keys_.end()) {
        Issue issue;
        issue.phase      = phase;
        issue.index      = op.index;
        issue.page       = PageOf(op.va);
        issue.kind       = op.kind;
        issue.pipe       = op.pipe;
        issue.cycle      = op.issue_cycle;
        issue.live_until = cycle;
        found            = keys_.emplace(key, issues_.size()).first;
        issues_.push_back(issue);
        open_.insert(found->second);
      }
      Issue& issue = issues_[found->second];
      present.insert(found->second);
      if (issue.finished) continue;
      if (op.finished) {
        issue.finished = true;
        issue.end      = cycle;
        open_.erase(found->second);
      } else {
        issue.live_until = cycle;
      }
    }

    // An unfinished issue that left the ROB was flushed in the last cycle it
    // was seen, because a commit needs the result or completion first
    for (auto it = open_.begin(); it != open_.end();) {
      if (present.count(*it)) {
        ++it;
        continue;
      }
      issues_[*it].flushed = true;
      issues_[*it].end     = issues_[*it].live_until;
      it                   = open_.erase(it);
    }
  }

  const std::vector<Issue>& Issues() const { return issues_; }

 private:
  std::map<std::tuple<size_t, size_t, uint64_t>, size_t> keys_;
  std::vector<Issue>                                       issues_;
  std::set<size_t>                                         open_;
};

bool LiveAt(const Issue& issue, uint64_t cycle) {
  return issue.cycle < cycle && issue.live_until >= cycle;
}

int LaneOf(Kind kind, int pipe) {
  if (kind == Kind::Load) return pipe == 0 ? kLaneLoadA : kLaneLoadB;
  return pipe == 0 ? kLaneStore0 : kLaneStore1;
}

int LaneOf(const Issue& issue) { return LaneOf(issue.kind, issue.pipe); }

const char* LaneName(int lane) {
  switch (lane) {
    case kLaneLoadA:  return "load pipe 0";
    case kLaneLoadB:  return "load pipe 1";
    case kLaneStore0: return "store port 0";
    default:          return "store port 1";
  }
}

// ----------------------------------------------------------------------------
// Flush and a DTLB miss in the same cycle
// ----------------------------------------------------------------------------

// Every round maps fresh pages and reaches each one first with an operation
// that the core flushes 1 to 6 cycles after its address issue, so that the
// flush meets the lookup and the miss of either load pipe and either store
// port. A second access to every page follows in the same phase, and after
// a FENCE that outlasts every walk, a third phase reads and writes the pages
// again. The walker log and the ROB history are compared after the run.
bool TestFlushTlbMiss(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  config.core.greedy          = true;
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.store_port1     = kStorePipes > 1;
  config.core.dual_store_rate = kStorePipes > 1 ? 0.5 : 0.0;
  config.max_cycles           = 400000;
  Harness harness(config, run->context, &report);
  Random  random(run->seed);

  // Pages
  const unsigned pages = kRounds * kRoundPages;
  for (unsigned page = 1; page <= pages; page++) {
    harness.Tables().Map(kAsid, PageVa(page), PagePa(page), 0, kPermRw);
    for (unsigned word = 0; word < kPageWords; word++)
      harness.InitMemory(PagePa(page) + 8 * word, 8, RandomValue(&random));
  }

  // Sweep of lane and flush distance, spread over the rounds
  std::vector<std::pair<int, int>> sweep;
  for (int distance = kFlushFirst; distance <= kFlushLast; distance++)
    for (int lane = 0; lane < kLanes; lane++) sweep.push_back({lane, distance});

  std::vector<Phase> phases;
  const Ctx          ctx  = Supervisor(kAsid);
  size_t             next = 0;
  for (unsigned round = 0; round < kRounds; round++) {
    const unsigned      first = 1 + round * kRoundPages;
    std::vector<ProgOp> ops;
    for (unsigned page = first; page < first + kRoundPages; page++) {
      const auto [lane, distance] = sweep[next++ % sweep.size()];
      const bool store            = lane == kLaneStore0 || lane == kLaneStore1;
      ProgOp     op               = Access(&random, PageVa(page), store);
      op.flush_delay              = distance;
      op.issue_delay              = static_cast<int>(random.Range(1, 6));
      if (store) op.addr_port = lane == kLaneStore0 ? 0 : 1;
      ops.push_back(op);
    }
    for (unsigned page = first; page < first + kRoundPages; page++)
      ops.push_back(Access(&random, PageVa(page), random.Chance(0.4)));
    phases.push_back(MakePhase(ctx, ops, harness.Tables()));

    ProgOp spacer       = FenceOp();
    spacer.commit_delay = kSpacerDelay;
    phases.push_back(MakePhase(ctx, {spacer}, harness.Tables()));

    std::vector<ProgOp> again;
    for (unsigned page = first; page < first + kRoundPages; page++) {
      again.push_back(Access(&random, PageVa(page), random.Chance(0.4)));
      again.push_back(Access(&random, PageVa(page), false));
    }
    for (size_t i = again.size(); i > 1; i--) std::swap(again[i - 1], again[random.Range(0, i - 1)]);
    phases.push_back(MakePhase(ctx, again, harness.Tables()));
  }
  phases.push_back(MakePhase(ctx, {FenceOp()}, harness.Tables()));

  IssueLog issues;
  harness.SetCycleHook([&](uint64_t cycle) { issues.Poll(&harness, cycle); });
  harness.CoreOf(0).SetProgram(phases);
  const bool ran = harness.Run();

  const std::vector<Walker::WalkRecord>& walks = harness.WalkerOf(0).Log();
  const std::vector<Issue>&              log   = issues.Issues();
  std::map<uint64_t, std::vector<size_t>> by_page;
  for (size_t i = 0; i < log.size(); i++) by_page[log[i].page].push_back(i);

  // Answers and walks in flight
  std::map<uint8_t, uint64_t>  slot_answered;
  std::map<uint64_t, int>      flight;
  for (const auto& walk : walks) {
    if (!walk.answer) {
      report.Fail(walk.accepted, "walk of page " + Hex(walk.req.vpn) + " in slot " +
                                     std::to_string(walk.req.slot) + " was never answered");
      continue;
    }
    const auto last = slot_answered.find(walk.req.slot);
    if (last != slot_answered.end() && walk.presented <= last->second)
      report.Fail(walk.presented, "slot " + std::to_string(walk.req.slot) +
                                      " requested again before its answer in cycle " +
                                      std::to_string(last->second) + " was seen");
    slot_answered[walk.req.slot] = walk.answered;
    flight[walk.accepted]++;
    flight[walk.answered + 1]--;
  }
  int in_flight = 0, most = 0;
  for (const auto& [cycle, change] : flight) {
    in_flight += change;
    if (in_flight > static_cast<int>(kWalkSlots))
      report.Fail(cycle, std::to_string(in_flight) + " walks in flight at the walker port");
    most = std::max(most, in_flight);
  }

  // Leaves answered, by cycle, for the fills that could have evicted an entry
  std::vector<uint64_t> leaves;
  for (const auto& walk : walks)
    if (walk.answer && walk.result == kPtwOk) leaves.push_back(walk.answered);
  std::sort(leaves.begin(), leaves.end());
  auto fills_between = [&](uint64_t after, uint64_t until) {
    return std::upper_bound(leaves.begin(), leaves.end(), until) -
           std::upper_bound(leaves.begin(), leaves.end(), after);
  };
  const long kFillLimit = static_cast<long>(kTlbEntries) - 1;

  // Walks whose requesters had all been flushed, and the flushed issue
  // nearest before each
  std::vector<bool>                         flushed_walk(walks.size(), false);
  std::array<std::map<int, unsigned>, kLanes> flushed_by_lane;
  unsigned                                  flushed_walks = 0, unowned = 0;
  for (size_t w = 0; w < walks.size(); w++) {
    const auto& walk    = walks[w];
    bool        live    = false;
    int         nearest = -1;
    for (size_t i : by_page[walk.req.vpn]) {
      const Issue& issue = log[i];
      live |= LiveAt(issue, walk.presented);
      if (issue.flushed && issue.cycle < walk.presented && issue.end < walk.presented &&
          (nearest < 0 || issue.end > log[nearest].end))
        nearest = static_cast<int>(i);
    }
    if (live) continue;
    if (nearest < 0) {
      unowned++;
      continue;
    }
    flushed_walk[w] = true;
    flushed_walks++;
    flushed_by_lane[LaneOf(log[nearest])][static_cast<int>(log[nearest].end - log[nearest].cycle)]++;
  }

  // A walk of a page after a leaf answer for it, with fewer fills since than
  // DTLB entries, must come from an issue that could have missed before the
  // entry was filled: one issued before the hit margin and still waiting,
  // or flushed after it could have missed
  unsigned second_walks = 0;
  std::map<uint64_t, size_t> leaf_of;  // page to its last walk with a leaf
  for (size_t w = 0; w < walks.size(); w++) {
    const auto&    walk  = walks[w];
    const auto     prior = leaf_of.find(walk.req.vpn);
    if (prior != leaf_of.end() && walks[prior->second].answered < walk.presented) {
      const uint64_t answered = walks[prior->second].answered;
      if (fills_between(answered, walk.presented) < kFillLimit) {
        bool explained = false;
        for (size_t i : by_page[walk.req.vpn]) {
          const Issue& issue = log[i];
          if (issue.cycle >= answered + kHitMargin) continue;
          explained |= LiveAt(issue, walk.presented) ||
                       (issue.flushed && issue.end + kFlushBack >= answered &&
                        issue.end < walk.presented);
        }
        if (!explained) {
          second_walks++;
          report.Fail(walk.presented,
                      "second walk of page " + Hex(walk.req.vpn) + " (slot " +
                          std::to_string(walk.req.slot) + "), its leaf was answered in cycle " +
                          std::to_string(answered) +
                          (flushed_walk[prior->second] ? " to a walk of flushed operations" : "") +
                          " and no access issued before cycle " +
                          std::to_string(answered + kHitMargin) + " could still miss");
        }
      }
    }
    if (walk.answer && walk.result == kPtwOk &&
        (prior == leaf_of.end() || walks[prior->second].answered < walk.answered))
      leaf_of[walk.req.vpn] = w;
  }

  // Later accesses that found their page filled: issued past the margin of
  // the page's last leaf, with fewer fills since than entries and no walk of
  // the page before they finished
  unsigned later = 0, later_flushed = 0;
  for (const auto& [page, list] : by_page) {
    std::vector<size_t> page_walks;
    for (size_t w = 0; w < walks.size(); w++)
      if (walks[w].req.vpn == page) page_walks.push_back(w);
    for (size_t i : list) {
      const Issue& issue = log[i];
      if (!issue.finished) continue;
      int leaf = -1;
      for (size_t w : page_walks)
        if (walks[w].answer && walks[w].result == kPtwOk && walks[w].answered < issue.cycle &&
            (leaf < 0 || walks[w].answered > walks[leaf].answered))
          leaf = static_cast<int>(w);
      if (leaf < 0 || issue.cycle < walks[leaf].answered + kHitMargin) continue;
      if (fills_between(walks[leaf].answered, issue.cycle + kHitMargin) >= kFillLimit) continue;
      bool walked = false;
      for (size_t w : page_walks)
        walked |= walks[w].presented > walks[leaf].answered && walks[w].presented <= issue.end;
      if (walked) continue;
      later++;
      later_flushed += flushed_walk[leaf];
    }
  }

  // Sweep reached
  std::array<std::set<int>, kLanes> swept;
  for (const auto& flush : harness.CoreOf(0).DirectedFlushes())
    swept[LaneOf(flush.kind, flush.pipe)].insert(static_cast<int>(flush.cycle - flush.issue_cycle));
  const int lanes = kStorePipes > 1 ? kLanes : kLaneStore1;
  for (int lane = 0; lane < lanes; lane++)
    for (int distance = kFlushFirst; distance <= kFlushLast; distance++)
      if (!swept[lane].count(distance))
        report.Fail(harness.Cycle(), std::string("no flush ") + std::to_string(distance) +
                                         " cycles after an issue on " + LaneName(lane));

  std::printf("  walks %zu, most in flight %d, directed flushes %zu, flushes %llu\n",
              walks.size(), most, harness.CoreOf(0).DirectedFlushes().size(),
              static_cast<unsigned long long>(harness.CoreOf(0).Stats().flushes));
  std::printf("  walks whose requesters were all flushed %u, without a requester found %u, "
              "second walks %u\n", flushed_walks, unowned, second_walks);
  for (int lane = 0; lane < lanes; lane++) {
    std::string row;
    for (const auto& [distance, count] : flushed_by_lane[lane])
      row += " " + std::to_string(distance) + ":" + std::to_string(count);
    std::printf("  flushed walks by flush distance, %s:%s\n", LaneName(lane),
                row.empty() ? " none" : row.c_str());
  }
  std::printf("  later accesses that hit their filled page %u, of them after a walk of flushed "
              "operations %u\n", later, later_flushed);
  run->measures.push_back("flushed_walks " + std::to_string(flushed_walks));
  run->measures.push_back("later_accesses " + std::to_string(later));
  run->measures.push_back("later_accesses_flushed_walk " + std::to_string(later_flushed));

  if (flushed_walks == 0)
    report.Fail(harness.Cycle(), "case not reached: no walk whose requesters were all flushed");
  for (int lane = 0; lane < lanes; lane++)
    if (flushed_by_lane[lane].empty())
      report.Fail(harness.Cycle(), std::string("case not reached: no walk of flushed operations "
                                               "from ") + LaneName(lane));
  if (later_flushed == 0)
    report.Fail(harness.Cycle(),
                "case not reached: no later access to a page filled by a walk of flushed "
                "operations");
  return Finish(run, &harness, &report, ran);
}

const TestTable kTable({
    {"flush_tlb_miss", TestFlushTlbMiss},
});

}  // namespace

}  // namespace lgh
