// ----------------------------------------------------------------------------
// lgh_tb_tests_pipes.cpp
// Directed top-level tests of the second store-address pipe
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
// Setup
// ----------------------------------------------------------------------------

// Instruction addresses of one trained store set, away from the default pcs
constexpr int64_t kSetStorePc  = 0x1a000;
constexpr int64_t kSetLoadPc   = 0x1a104;
constexpr int64_t kOtherPc     = 0x1c000;
constexpr unsigned kSweepCycles = 64;

bool TwoPipes() { return kStorePipes > 1; }
bool PredictorBuilt() { return (kFeatureBits & 1) != 0; }

uint64_t ControlWithPredictor(bool on) { return on ? ControlReset() | 2 : ControlReset() & ~2ull; }

// Full-width dispatch and commit, issue as soon as allowed, and both store
// ports whenever two operations or two data entries are ready
TestConfig DirectedConfig(TestRun* run) {
  TestConfig config           = BaseConfig(run, 1);
  config.core.store_port1     = TwoPipes();
  config.core.dual_store_rate = TwoPipes() ? 1.0 : 0.0;
  config.core.greedy          = true;
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.register_chance      = 1.0;
  return config;
}

ProgOp OnPorts(ProgOp op, int address, int data) {
  op.addr_port = address;
  op.data_port = data;
  return op;
}

ProgOp Timed(ProgOp op, int issue, int data = 1) {
  op.issue_delay = issue;
  op.data_delay  = data;
  return op;
}

// Delay that issues the operation at a phase position a number of cycles
// after the phase's first dispatch. Full-width dispatch places four
// positions in every cycle, and delays count from each operation's own
// dispatch.
int FromStart(size_t position, int cycles) {
  return cycles - static_cast<int>(position / kDispSlots);
}

// Loads of every line, which also outlast the SSIT sweep after reset
Phase WarmPhase(Harness* harness, uint64_t base, unsigned lines) {
  std::vector<ProgOp> ops;
  for (unsigned line = 0; line < lines; line++) ops.push_back(LoadOp(base + 64 * line, 8));
  ops.push_back(FenceOp());
  return MakePhase(Bare(), ops, harness->Tables());
}

// An aligned store of random size inside the 8-byte word of a load that
// shares at least one byte with it
ProgOp OverlappingStore(Random* random, uint64_t load_va, unsigned load_size) {
  const uint64_t word = load_va & ~7ull;
  while (true) {
    const unsigned size = RandomSize(random);
    const uint64_t va   = word + size * random->Range(0, 8 / size - 1);
    if (va < load_va + load_size && load_va < va + size) return StoreOp(va, size, RandomValue(random));
  }
}

int64_t Issued(Harness& harness, size_t phase, size_t index) {
  const auto& timing = harness.CoreOf(0).LoadTimings();
  const auto  found  = timing.find({phase, index});
  return found == timing.end() ? -1 : static_cast<int64_t>(found->second.issue);
}

void Expect(Report* report, Harness* harness, bool condition, const std::string& text) {
  if (!condition) report->Fail(harness->Cycle(), text);
}

// First issue and result cycles of chosen loads, kept when a squash
// re-executes them
class FirstRuns {
 public:
  void Watch(size_t phase, size_t index) { runs_[{phase, index}] = Run{}; }

  // Polled at the start of every cycle, before a refetched load can issue again
  void Poll(Harness* harness) {
    Core&        core   = harness->CoreOf(0);
    const size_t phase  = core.PhaseIndex();
    const auto&  timing = core.LoadTimings();
    for (auto it = runs_.lower_bound({phase, 0}); it != runs_.end() && it->first.first == phase;
         ++it) {
      if (it->second.result) continue;
      const auto found = timing.find(it->first);
      if (found == timing.end()) continue;
      if (!it->second.issue) it->second.issue = found->second.issue;
      it->second.result = found->second.result;
    }
  }

  uint64_t Issue(size_t phase, size_t index) const { return Find(phase, index).issue; }
  uint64_t Result(size_t phase, size_t index) const { return Find(phase, index).result; }

 private:
  struct Run {
    uint64_t issue  = 0;
    uint64_t result = 0;
  };

  Run Find(size_t phase, size_t index) const {
    const auto found = runs_.find({phase, index});
    return found == runs_.end() ? Run{} : found->second;
  }

  std::map<std::pair<size_t, size_t>, Run> runs_;
};

// Cycles in which the walker answered, one cycle before the count is seen
class WalkerAnswers {
 public:
  void Poll(Harness* harness, uint64_t cycle) {
    const uint64_t walks = harness->WalkerOf(0).Walks();
    if (walks != walks_ && cycle > 0) cycles_.push_back(cycle - 1);
    walks_ = walks;
  }
  const std::vector<uint64_t>& Cycles() const { return cycles_; }

 private:
  uint64_t              walks_ = 0;
  std::vector<uint64_t> cycles_;
};

// ----------------------------------------------------------------------------
// Two stores in SM over a load in LT
// ----------------------------------------------------------------------------

// Both stores overlap the load and issue together, the older one on port 0
// or on port 1, and the load issues 0 to 4 cycles after them. The younger
// store's data comes early or after the load has looked.
bool TestSmPairLoad(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  struct Case {
    size_t phase;
    bool   older_on_zero;
    int    offset;
  };
  std::vector<Case>  cases;
  std::vector<Phase> phases = {WarmPhase(&harness, kData, 64)};
  FirstRuns          first;
  const int          store_at = 3;
  unsigned           line     = 0;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (bool older_on_zero : {true, false})
      for (int offset = 0; offset <= 4; offset++)
        for (int late_data : {1, 5}) {
          const uint64_t word      = kData + 64 * (line++ % 64) + 8 * random.Range(0, 7);
          const unsigned load_size = random.Chance(0.5) ? 8 : 4;
          const uint64_t load_va   = word + (load_size == 4 ? 4 * random.Range(0, 1) : 0);
          const int      older_port = older_on_zero ? 0 : 1;
          const int      data_port  = static_cast<int>(random.Range(0, 1));
          ProgOp older   = OnPorts(Timed(OverlappingStore(&random, load_va, load_size), store_at),
                                   older_port, data_port);
          ProgOp younger = OnPorts(Timed(OverlappingStore(&random, load_va, load_size), store_at,
                                         late_data),
                                   1 - older_port, 1 - data_port);
          ProgOp load    = Timed(LoadOp(load_va, load_size, random.Chance(0.3)), store_at + offset);
          cases.push_back({phases.size(), older_on_zero, offset});
          first.Watch(phases.size(), 2);
          phases.push_back(MakePhase(Bare(), {older, younger, load}, harness.Tables()));
        }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  harness.QueueRegister(Write(kRegControl, ControlWithPredictor(false)));
  harness.SetCycleHook([&](uint64_t) { first.Poll(&harness); });
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  // Every age order and load offset must be reached with both stores together
  std::set<std::pair<bool, int>> reached;
  unsigned                       together = 0;
  for (const Case& entry : cases) {
    const int64_t older   = Issued(harness, entry.phase, 0);
    const int64_t younger = Issued(harness, entry.phase, 1);
    const int64_t load    = static_cast<int64_t>(first.Issue(entry.phase, 2));
    if (older < 0 || younger < 0 || !load || older != younger) continue;
    together++;
    reached.insert({entry.older_on_zero, static_cast<int>(load - older)});
  }
  std::printf("  store pairs issued in one cycle: %u of %zu\n", together, cases.size());
  if (TwoPipes())
    for (bool older_on_zero : {true, false})
      for (int offset = 0; offset <= 4; offset++)
        Expect(&report, &harness, reached.count({older_on_zero, offset}) != 0,
               std::string("older store on port ") + (older_on_zero ? "0" : "1") +
                   ", load " + std::to_string(offset) +
                   " cycles after the pair: never reached with both stores in one cycle");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Violations found by both pipes in one cycle
// ----------------------------------------------------------------------------

// Two loads read their lines early, then two older stores write addresses
// that overlap them, one on each pipe in the same cycle. Which store covers
// which load and which pipe takes the older store vary.
bool TestViolationBothPipes(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  struct Case {
    size_t phase;
    int    store_at;
  };
  std::vector<Case>  cases;
  std::vector<Phase> phases = {WarmPhase(&harness, kData, 64)};
  FirstRuns          first;
  for (unsigned repeat = 0; repeat < 5; repeat++)
    for (unsigned variant = 0; variant < 4; variant++) {
      const bool     crossed    = variant & 1;
      const int      older_port = variant >> 1 & 1;
      const uint64_t line_old   = kData + 64 * random.Range(0, 31);
      const uint64_t line_young = kData + 64 * random.Range(32, 63);
      const uint64_t word_old   = line_old + 8 * random.Range(0, 7);
      const uint64_t word_young = line_young + 8 * random.Range(0, 7);
      const int      store_at   = 16 + static_cast<int>(random.Range(0, 3));
      ProgOp load_old   = Timed(LoadOp(word_old, 8), 2);
      ProgOp load_young = Timed(LoadOp(word_young, 8), 2 + static_cast<int>(random.Range(0, 1)));
      ProgOp store_first  = OverlappingStore(&random, crossed ? word_young : word_old, 8);
      ProgOp store_second = OverlappingStore(&random, crossed ? word_old : word_young, 8);
      store_first  = OnPorts(Timed(store_first, store_at), older_port, older_port);
      store_second = OnPorts(Timed(store_second, store_at), 1 - older_port, 1 - older_port);
      cases.push_back({phases.size(), store_at});
      first.Watch(phases.size(), 2);
      first.Watch(phases.size(), 3);
      phases.push_back(
          MakePhase(Bare(), {store_first, store_second, load_old, load_young}, harness.Tables()));
    }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  harness.QueueRegister(Write(kRegControl, ControlWithPredictor(false)));
  harness.SetCycleHook([&](uint64_t) { first.Poll(&harness); });
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  // A load that returned before the store addresses must be squashed, and
  // the first squash of a pair found together names the older load
  const auto& squashed = harness.CoreOf(0).SquashCycles();
  unsigned    judged = 0, together = 0;
  for (const Case& entry : cases) {
    const int64_t  first_store  = Issued(harness, entry.phase, 0);
    const int64_t  second_store = Issued(harness, entry.phase, 1);
    const uint64_t old_result   = first.Result(entry.phase, 2);
    const uint64_t young_result = first.Result(entry.phase, 3);
    if (first_store < 0 || second_store < 0 || !old_result || !young_result) continue;
    const uint64_t written = static_cast<uint64_t>(std::min(first_store, second_store));
    if (old_result > written || young_result > written) continue;
    judged++;
    const auto old_named   = squashed.find({entry.phase, 2});
    const auto young_named = squashed.find({entry.phase, 3});
    Expect(&report, &harness, old_named != squashed.end(),
           "phase " + std::to_string(entry.phase) +
               ": the older load read its line before both store addresses and was never "
               "squashed");
    if (first_store != second_store || old_named == squashed.end()) continue;
    together++;
    Expect(&report, &harness,
           young_named == squashed.end() || young_named->second >= old_named->second,
           "phase " + std::to_string(entry.phase) + ": the younger load was named in cycle " +
               (young_named == squashed.end() ? std::string("-")
                                              : std::to_string(young_named->second)) +
               ", before the older one in cycle " + std::to_string(old_named->second));
  }
  std::printf("  pairs with both loads executed first: %u of %zu, stores in one cycle: %u\n",
              judged, cases.size(), together);
  Expect(&report, &harness, judged * 2 >= cases.size(),
         "too few pairs had both loads executed before the store addresses");
  if (TwoPipes())
    Expect(&report, &harness, together * 2 >= cases.size(),
           "too few pairs had both store addresses in one cycle");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// DTLB misses on both pipes
// ----------------------------------------------------------------------------

// Outcomes of a test page
enum class PageKind { ReadWrite, ReadOnly, Unmapped, AccessFault };

// Pages in the translated window, each mapped once for the whole run
class PageMaker {
 public:
  // Words at the start of every page that tests touch
  static constexpr unsigned kWords = 128;

  explicit PageMaker(Harness* harness) : harness_(harness) {}

  uint64_t Make(PageKind kind) {
    PageTables& tables = harness_->Tables();
    if (kind == PageKind::AccessFault) {
      // Every 2 MiB region walked through a bad table answers with an access fault
      const uint64_t va = kMapped + 0x100'0000 + 0x20'0000 * bad_++;
      tables.MapAccessFault(1, va, 1);
      return va;
    }
    const uint64_t va = kMapped + 0x1000 * next_;
    const uint64_t pa = kMappedPa + 0x1000 * next_++;
    if (kind == PageKind::Unmapped) {
      tables.Unmap(1, va, 0);
      return va;
    }
    tables.Map(1, va, pa, 0, kind == PageKind::ReadOnly ? kPermR | kPermA | kPermD : kPermRw);
    for (uint64_t word = 0; word < kWords; word++)
      harness_->InitMemory(pa + 8 * word, 8, next_ * 0x0101'0101'0000ull + word);
    return va;
  }

 private:
  Harness* harness_;
  uint64_t next_ = 1;
  uint64_t bad_  = 0;
};

bool Faults(const Phase& phase) {
  for (const ProgOp& op : phase.ops)
    if (op.expect.valid) return true;
  return false;
}

// Walks counted between the starts of consecutive phases
struct WalkCount {
  std::vector<uint64_t> at_start;
  void Attach(Harness* harness, Phase* phase) {
    const size_t slot = at_start.size();
    at_start.push_back(0);
    phase->before = [this, harness, slot]() { at_start[slot] = harness->WalkerOf(0).Walks(); };
  }
};

// Every phase dispatches its operations into an empty ROB and issues the
// pair in one cycle. A walk that answers quickly could install before the
// second miss is taken, so the walker answers no sooner than 8 cycles, and
// the loads that read back both words issue only after every walk is done.
bool TestTlbMissPair(TestRun* run) {
  Report     report;
  TestConfig config       = DirectedConfig(run);
  config.walk_latency_min = 8;
  config.walk_latency_max = 30;
  config.walk_ready       = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  PageMaker  pages(&harness);

  struct Case {
    size_t   phase;
    unsigned pages;
  };
  std::vector<Case>  cases;
  std::vector<Phase> phases;
  WalkCount          walks;
  FirstRuns          runs;
  const std::vector<PageKind> kinds = {PageKind::ReadWrite, PageKind::ReadWrite,
                                       PageKind::ReadOnly, PageKind::Unmapped,
                                       PageKind::AccessFault};
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (PageKind kind : kinds)
      for (unsigned shape = 0; shape < 3; shape++) {
        const uint64_t page   = pages.Make(kind);
        const int      at     = 2 + static_cast<int>(random.Range(0, 2));
        const int      port   = static_cast<int>(random.Range(0, 1));
        const uint64_t first  = page + 8 * random.Range(0, PageMaker::kWords - 1);
        const uint64_t second = page + 8 * random.Range(0, PageMaker::kWords - 1);
        std::vector<ProgOp> ops;
        // Two stores, a store then a load, or a load then a store
        ProgOp a = shape == 2 ? Timed(LoadOp(first, 8), at)
                              : OnPorts(Timed(StoreOp(first, 8, random.Next()), at), port, port);
        ProgOp b = shape == 1 ? Timed(LoadOp(second, 8), at)
                              : OnPorts(Timed(StoreOp(second, 8, random.Next()), at), 1 - port, 1 - port);
        ops      = {a, b, Timed(LoadOp(first, 8), 60), Timed(LoadOp(second, 8), 60), FenceOp()};
        Phase phase = MakePhase(Supervisor(), ops, harness.Tables());
        walks.Attach(&harness, &phase);
        cases.push_back({phases.size(), 1});
        runs.Watch(phases.size(), 0);
        runs.Watch(phases.size(), 1);
        phases.push_back(phase);
      }
  Phase last = MakePhase(Supervisor(), {FenceOp()}, harness.Tables());
  walks.Attach(&harness, &last);
  phases.push_back(last);
  harness.SetCycleHook([&](uint64_t) { runs.Poll(&harness); });
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  // Misses to one page share one walk where nothing faulted. A fault refetches
  // the younger operation, so issue cycles are those of the first run.
  unsigned together = 0;
  for (const Case& entry : cases) {
    const uint64_t a = runs.Issue(entry.phase, 0);
    const uint64_t b = runs.Issue(entry.phase, 1);
    together += a && a == b;
    if (Faults(phases[entry.phase])) continue;
    const uint64_t count = walks.at_start[entry.phase + 1] - walks.at_start[entry.phase];
    Expect(&report, &harness, count == entry.pages,
           "phase " + std::to_string(entry.phase) + ": " + std::to_string(count) +
               " walks for misses to one page");
  }
  std::printf("  pairs issued in one cycle: %u of %zu\n", together, cases.size());
  if (TwoPipes())
    Expect(&report, &harness, together * 2 >= cases.size(),
           "too few pairs were issued in one cycle");
  return Finish(run, &harness, &report, ok);
}

// Six or seven long walks hold most of the eight walker slots while two
// loads and two stores miss in one cycle, to four, two or one new pages
bool TestTlbMissFour(TestRun* run) {
  Report     report;
  TestConfig config       = DirectedConfig(run);
  config.walk_latency_min = 60;
  config.walk_latency_max = 80;
  config.walk_ready       = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  PageMaker  pages(&harness);

  struct Case {
    size_t   phase;
    unsigned pages;
  };
  std::vector<Case>  cases;
  std::vector<Phase> phases;
  WalkCount          walks;
  FirstRuns          first;
  for (unsigned repeat = 0; repeat < 2; repeat++)
    for (unsigned filler : {6u, 7u})
      for (unsigned spread : {4u, 2u, 1u})
        for (bool faulting : {false, true}) {
          std::vector<ProgOp> ops;
          for (unsigned i = 0; i < filler; i++) {
            const uint64_t va = pages.Make(PageKind::ReadWrite) + 8 * random.Range(0, PageMaker::kWords - 1);
            ops.push_back(Timed(LoadOp(va, 8), FromStart(i, 2 + static_cast<int>(i / 2))));
          }
          std::vector<uint64_t> targets;
          for (unsigned i = 0; i < spread; i++) {
            const bool bad = faulting && i == spread - 1;
            targets.push_back(pages.Make(bad ? (random.Chance(0.5) ? PageKind::Unmapped
                                                                   : PageKind::ReadOnly)
                                             : PageKind::ReadWrite));
          }
          const int at = 2 + static_cast<int>(filler / 2) + 1;
          for (unsigned i = 0; i < 4; i++) {
            const uint64_t va    = targets[i % spread] + 8 * random.Range(0, PageMaker::kWords - 1);
            const int      port  = static_cast<int>(i % 2);
            const int      delay = FromStart(ops.size(), at);
            ops.push_back(i < 2 ? Timed(LoadOp(va, 8), delay)
                                : OnPorts(Timed(StoreOp(va, 8, random.Next()), delay), port, port));
          }
          ops.push_back(FenceOp());
          Phase phase = MakePhase(Supervisor(), ops, harness.Tables());
          walks.Attach(&harness, &phase);
          cases.push_back({phases.size(), filler + spread});
          for (size_t i = ops.size() - 5; i < ops.size() - 1; i++) first.Watch(phases.size(), i);
          phases.push_back(phase);
        }
  Phase last = MakePhase(Supervisor(), {FenceOp()}, harness.Tables());
  walks.Attach(&harness, &last);
  phases.push_back(last);
  harness.SetCycleHook([&](uint64_t) { first.Poll(&harness); });
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  unsigned together = 0;
  for (const Case& entry : cases) {
    const size_t   base  = phases[entry.phase].ops.size() - 5;
    const uint64_t start = first.Issue(entry.phase, base);
    bool           same  = start != 0;
    for (size_t i = base + 1; i < base + 4; i++) same = same && first.Issue(entry.phase, i) == start;
    together += same;
    if (Faults(phases[entry.phase])) continue;
    const uint64_t count = walks.at_start[entry.phase + 1] - walks.at_start[entry.phase];
    Expect(&report, &harness, count == entry.pages,
           "phase " + std::to_string(entry.phase) + ": " + std::to_string(count) + " walks, " +
               std::to_string(entry.pages) + " pages missed");
  }
  std::printf("  phases with all four misses issued in one cycle: %u of %zu\n", together,
              cases.size());
  if (TwoPipes())
    Expect(&report, &harness, together * 2 >= cases.size(),
           "too few phases issued their four misses in one cycle");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Page-crossing store on pipe 1
// ----------------------------------------------------------------------------

// Every crossing shape against a second page that is absent from the DTLB
// and maps, is read-only, is unmapped or is walked through a bad table. The
// first page is resident, so the second half alone waits for the walker and
// replays on pipe 0. Loads of both sides afterwards show what was written.
bool TestCrossPagePipe1(TestRun* run) {
  Report      report;
  TestConfig  config       = DirectedConfig(run);
  config.walk_latency_min = 4;
  config.walk_latency_max = 20;
  Harness     harness(config, run->context, &report);
  Random      random(run->seed);
  PageTables& tables = harness.Tables();

  struct Shape {
    unsigned size;
    unsigned offset;
  };
  const std::vector<Shape> crossing = {{2, 7}, {4, 5}, {4, 6}, {4, 7}, {8, 1}, {8, 2},
                                       {8, 3}, {8, 4}, {8, 5}, {8, 6}, {8, 7}};
  const std::vector<PageKind> kinds = {PageKind::ReadWrite, PageKind::ReadOnly,
                                       PageKind::Unmapped, PageKind::AccessFault};

  std::vector<Phase> phases;
  unsigned           group = 0;
  for (PageKind kind : kinds)
    for (const Shape& shape : crossing) {
      // The second page maps below the first, so the halves are not
      // contiguous. A bad table spoils a whole 2 MiB region, so that case
      // crosses from the end of one region into the next.
      const bool     bad   = kind == PageKind::AccessFault;
      const uint64_t first = bad ? kMapped + 0x200'0000 + 0x40'0000 * group + 0x1f'f000
                                 : kMapped + 0x2000 * group;
      const uint64_t next  = first + 0x1000;
      const uint64_t pa    = kMappedPa + 0x2000 * group;
      group++;
      tables.Map(1, first, pa + 0x1000, 0, kPermRw);
      switch (kind) {
        case PageKind::ReadWrite:   tables.Map(1, next, pa, 0, kPermRw); break;
        case PageKind::ReadOnly:    tables.Map(1, next, pa, 0, kPermR | kPermA | kPermD); break;
        case PageKind::Unmapped:    tables.Unmap(1, next, 0); break;
        case PageKind::AccessFault: tables.MapAccessFault(1, next, 1); break;
      }
      FillLines(&harness, &random, pa + 0x1fc0, 1);
      FillLines(&harness, &random, pa, 1);

      // The first page enters the DTLB in a phase of its own
      phases.push_back(MakePhase(Supervisor(), {LoadOp(first + 0xfc0, 8), FenceOp()}, tables));

      const uint64_t target = next - 8 + shape.offset;
      const int      at     = 2 + static_cast<int>(random.Range(0, 1));
      const int      data   = static_cast<int>(random.Range(0, 1));
      ProgOp split  = OnPorts(Timed(StoreOp(target, shape.size, RandomValue(&random)), at), 1, data);
      ProgOp beside = OnPorts(Timed(StoreOp(first + 0xfc0 + 8 * random.Range(0, 6), 8, random.Next()), at),
                              0, 1 - data);
      std::vector<ProgOp> ops = {beside, split, LoadOp(next - 8, 8)};
      if (kind == PageKind::ReadWrite || kind == PageKind::ReadOnly) ops.push_back(LoadOp(next, 8));
      ops.push_back(FenceOp());
      phases.push_back(MakePhase(Supervisor(), ops, tables));
    }
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  // The expected fault of a crossing store must be the one of its second half
  unsigned faults = 0;
  for (const Phase& phase : phases)
    for (const ProgOp& op : phase.ops) {
      faults += op.expect.valid;
      const bool crossing = op.kind == Kind::Store && op.va % 8 + op.size > 8;
      if (crossing && kMisalignSplit && op.expect.valid)
        Expect(&report, &harness, op.expect.tval == (op.va | 7) + 1,
               "expected fault of the crossing store at " + Hex(op.va) + " names " +
                   Hex(op.expect.tval) + ", not the second page");
    }
  const uint64_t exceptions = harness.CoreOf(0).Stats().exceptions;
  Expect(&report, &harness, exceptions == faults,
         std::to_string(exceptions) + " faults taken, expected " + std::to_string(faults));
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Ordering operations on pipe 1
// ----------------------------------------------------------------------------

// AMOs of every opcode, LR and SC pairs and AMOCAS on pipe 1, each with a
// plain store on pipe 0 in the same cycle, older or younger, to the same
// word or to another line
bool TestAtomicsPipe1(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  // One phase per group, so that the pair is dispatched together
  std::vector<Phase> phases;
  auto               add = [&](std::vector<ProgOp> ops) {
    phases.push_back(MakePhase(Bare(), ops, harness.Tables()));
  };
  for (unsigned amo = 0; amo <= 8; amo++)
    for (unsigned size : {4u, 8u})
      for (bool store_first : {true, false}) {
        const uint64_t va    = kData + 8 * random.Range(0, 63) + (size == 4 ? 4 * random.Range(0, 1) : 0);
        const uint64_t other = random.Chance(0.5) ? va : kData + 0x200 + 8 * random.Range(0, 63);
        ProgOp atomic = OnPorts(Timed(AtomicOp(Kind::Amo, va, size, RandomValue(&random),
                                               static_cast<uint8_t>(amo)), 2),
                                1, 1);
        ProgOp store  = OnPorts(Timed(StoreOp(other & ~(size - 1ull), size, RandomValue(&random)), 2), 0, 0);
        if (store_first) add({store, atomic, LoadOp(va, size, true)});
        else add({atomic, store, LoadOp(va, size, true)});
      }

  // A clean pair has nothing between its LR and SC. The SC result lands in
  // register 1 of its phase.
  std::vector<size_t> clean;
  for (unsigned pair = 0; pair < 12; pair++) {
    const uint64_t      va   = kData + 8 * random.Range(0, 63);
    const bool          busy = pair % 2;
    std::vector<ProgOp> ops  = {OnPorts(Timed(AtomicOp(Kind::Lr, va, 8, 0), 2), 1, 1)};
    if (busy)
      ops.push_back(OnPorts(Timed(StoreOp(kData + 0x200 + 8 * random.Range(0, 63), 8, random.Next()), 2),
                            0, 0));
    else
      clean.push_back(phases.size());
    ops.push_back(OnPorts(Timed(AtomicOp(Kind::Sc, va, 8, random.Next(), 0, 1), 2), 1, 1));
    ops.push_back(LoadOp(va, 8));
    add(ops);
  }

  // AMOCAS on pipe 1, with its operands on either data port. Known values
  // stored first make about half of them succeed.
  for (unsigned round = 0; round < 4; round++)
    for (unsigned size : {4u, 8u, 16u}) {
      const uint64_t va   = kData + 0x300 + 16 * random.Range(0, 15);
      const uint64_t low  = random.Next();
      const uint64_t high = random.Next();
      const bool     hit  = random.Chance(0.5);
      ProgOp         cas  = CasOp(va, size, hit ? low : ~low, random.Next(), -1, high, random.Next());
      cas                 = OnPorts(Timed(cas, 2), 1, static_cast<int>(round % 2));
      for (unsigned member = 0; member < 3; member++)
        cas.operand_port[member] = static_cast<int>((member + round) % 2);
      add({OnPorts(Timed(StoreOp(va, 8, low), 1), 0, 0), OnPorts(Timed(StoreOp(va + 8, 8, high), 1), 1, 1),
           OnPorts(Timed(StoreOp(kData + 0x200 + 8 * random.Range(0, 63), 8, random.Next()), 2), 0, 0),
           cas, LoadOp(va, 8)});
    }
  add({FenceOp()});

  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  unsigned    succeeded = 0;
  const auto& registers = harness.CoreOf(0).Registers();
  for (size_t phase : clean) {
    const auto found = registers.find({phase, 1});
    succeeded += found != registers.end() && found->second == 0;
  }
  std::printf("  clean LR and SC pairs on pipe 1 that succeeded: %u of %zu\n", succeeded,
              clean.size());
  Expect(&report, &harness, succeeded > 0, "no SC of a clean pair on pipe 1 succeeded");
  return Finish(run, &harness, &report, ok);
}

// A PTE change, then an SFENCE.VMA on pipe 1 with a store on pipe 0 in the
// same cycle, then accesses that must use the new mapping
bool TestSfencePipe1(TestRun* run) {
  Report      report;
  TestConfig  config = DirectedConfig(run);
  Harness     harness(config, run->context, &report);
  Random      random(run->seed);
  PageTables& tables = harness.Tables();
  FillLines(&harness, &random, kMappedPa, 32 * 64);

  // A page that never changes takes the stores beside the SFENCE.VMA
  const uint64_t stable = kMapped + 0x40'0000;
  tables.Map(1, stable, kMappedPa + 0x4'0000, 0, kPermRw);
  FillLines(&harness, &random, kMappedPa + 0x4'0000, 64);

  std::vector<Phase> phases;
  for (unsigned round = 0; round < 16; round++) {
    const uint64_t page   = kMapped + round * 0x1000;
    const uint64_t old_pa = kMappedPa + round * 0x2000;
    const uint64_t new_pa = old_pa + 0x1000;

    tables.Map(1, page, old_pa, 0, kPermRw);
    std::vector<ProgOp> warm;
    for (unsigned i = 0; i < 3; i++) warm.push_back(LoadOp(page + 8 * random.Range(0, 63), 8));
    warm.push_back(StoreOp(page + 8 * random.Range(0, 63), 8, random.Next()));
    warm.push_back(FenceOp());
    Phase before  = MakePhase(Supervisor(), warm, tables);
    before.before = [&tables, page, old_pa]() { tables.Map(1, page, old_pa, 0, kPermRw); };
    phases.push_back(before);

    tables.Map(1, page, new_pa, 0, kPermRw);
    const bool by_va   = round % 3 == 1;
    const bool by_asid = round % 3 == 2;
    ProgOp     sfence  = OnPorts(Timed(SfenceOp(page + 0x10, by_va, 1, by_asid), 2), 1, 1);
    ProgOp     store   = OnPorts(Timed(StoreOp(stable + 8 * random.Range(0, 511), 8, random.Next()), 2), 0, 0);
    std::vector<ProgOp> after;
    if (round % 2) after = {store, sfence};
    else after = {sfence, store};
    for (unsigned i = 0; i < 6; i++) {
      const uint64_t va = page + 8 * random.Range(0, 63);
      after.push_back(random.Chance(0.4) ? OnPorts(StoreOp(va, 8, random.Next()), static_cast<int>(i % 2), -1)
                                         : LoadOp(va, 8));
    }
    after.push_back(FenceOp());
    Phase changed  = MakePhase(Supervisor(), after, tables);
    changed.before = [&tables, page, new_pa]() { tables.Map(1, page, new_pa, 0, kPermRw); };
    phases.push_back(changed);
  }
  harness.CoreOf(0).SetProgram(phases);
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Loads around a pair departure
// ----------------------------------------------------------------------------

// Two 8-byte stores to one line, adjacent in program order, commit in one
// cycle and may leave the SQ together. A younger load of bytes of either
// store, or of both with the split unit, issues in every cycle from 4 before
// that commit to 8 after it.
bool TestPairDepartureLoads(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  std::vector<Phase> phases = {WarmPhase(&harness, kData, 64)};
  std::vector<std::pair<size_t, int>> cases;
  const int commit_at = 14;
  unsigned  line      = 0;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (int offset = -4; offset <= 8; offset++) {
      const uint64_t base   = kData + 64 * (line++ % 64);
      const uint64_t first  = base + 8 * random.Range(0, 7);
      const uint64_t second = random.Chance(0.2) ? first : base + 8 * random.Range(0, 7);
      const int      port   = static_cast<int>(random.Range(0, 1));
      ProgOp older   = OnPorts(Timed(StoreOp(first, 8, random.Next()), 1), port, port);
      ProgOp younger = OnPorts(Timed(StoreOp(second, 8, random.Next()), 1), 1 - port, 1 - port);
      older.commit_delay = younger.commit_delay = commit_at;

      // Bytes of one store, or a split load across both when they are adjacent
      uint64_t load_va   = random.Chance(0.5) ? first : second;
      unsigned load_size = RandomSize(&random);
      load_va += load_size * random.Range(0, 8 / load_size - 1);
      if (kMisalignSplit && second == first + 8 && random.Chance(0.4)) {
        load_size = 8;
        load_va   = first + random.Range(1, 7);
      }
      ProgOp load = Timed(LoadOp(load_va, load_size, random.Chance(0.3)), commit_at + offset);
      cases.push_back({phases.size(), offset});
      phases.push_back(MakePhase(Bare(), {older, younger, load}, harness.Tables()));
    }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  harness.QueueRegister(Write(kRegControl, ControlWithPredictor(false)));
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  // Load issue against the cycle both stores committed
  std::set<long> offsets;
  const auto&    commits = harness.CoreOf(0).CommitCycles();
  for (const auto& [phase, offset] : cases) {
    const auto    older   = commits.find({phase, 0});
    const auto    younger = commits.find({phase, 1});
    const int64_t load    = Issued(harness, phase, 2);
    if (older == commits.end() || younger == commits.end() || load < 0 ||
        older->second != younger->second)
      continue;
    offsets.insert(static_cast<long>(load) - static_cast<long>(older->second));
  }
  std::string reached;
  for (long offset : offsets) reached += " " + std::to_string(offset);
  std::printf("  load issue against the pair commit:%s\n", reached.c_str());
  for (long offset = -2; offset <= 6; offset++)
    Expect(&report, &harness, offsets.count(offset) != 0,
           "load issue " + std::to_string(offset) +
               " cycles from the pair commit was never reached");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Address writes that race a wait
// ----------------------------------------------------------------------------

// A store and a load of one word with the set's pcs, the store late and the
// load early, so that the predictor learns the pair
std::vector<ProgOp> TrainingPair(Random* random, uint64_t word) {
  ProgOp store = Timed(StoreOp(word, 8, random->Next()), 24);
  store.pc     = kSetStorePc;
  ProgOp load  = Timed(LoadOp(word, 8), 3);
  load.pc      = kSetLoadPc;
  return {store, load, FenceOp()};
}

// Warm lines, then four training pairs on their first words
std::vector<Phase> TrainedPhases(Harness* harness, Random* random) {
  FillLines(harness, random, kData, 64);
  std::vector<Phase> phases = {WarmPhase(harness, kData, 64)};
  for (unsigned i = 0; i < 4; i++)
    phases.push_back(MakePhase(Bare(), TrainingPair(random, kData + 64 * i), harness->Tables()));
  return phases;
}

// Training must start after the SSIT sweep, or the predictor ignores it
void ExpectAfterSweep(Harness* harness, Report* report) {
  const auto& timing = harness->CoreOf(0).LoadTimings();
  const auto  warm   = timing.find({0, 0});
  const auto  train  = timing.find({1, 0});
  Expect(report, harness,
         warm != timing.end() && train != timing.end() &&
             train->second.dispatch >= warm->second.dispatch + kSweepCycles,
         "the training started within the SSIT sweep");
}

// After training, the store of the set issues on either pipe with an
// unrelated store on the other, and the predicted load issues from 3 cycles
// before to 3 after it, so that it parks in or around the cycle of the
// address write
bool TestParkRace(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  std::vector<Phase> phases = TrainedPhases(&harness, &random);

  struct Case {
    size_t phase;
    int    offset;
    int    port;
  };
  std::vector<Case> cases;
  FirstRuns         first;
  const int         store_at = 8;
  unsigned          line     = 4;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (int port : {0, 1})
      for (int offset = -3; offset <= 3; offset++) {
        const uint64_t word  = kData + 64 * (line++ % 60 + 4) + 8 * random.Range(0, 7);
        ProgOp         store = OnPorts(Timed(StoreOp(word, 8, random.Next()), store_at,
                                             1 + static_cast<int>(random.Range(0, 6))),
                                       port, port);
        store.pc             = kSetStorePc;
        ProgOp other = OnPorts(Timed(StoreOp(kData + 0x1'0000 + 8 * random.Range(0, 63), 8, random.Next()),
                                     store_at),
                               1 - port, 1 - port);
        other.pc     = kOtherPc;
        ProgOp load  = Timed(LoadOp(word, 8), store_at + offset);
        load.pc      = kSetLoadPc;
        cases.push_back({phases.size(), offset, port});
        first.Watch(phases.size(), 2);
        phases.push_back(MakePhase(Bare(), {store, other, load}, harness.Tables()));
      }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  FillLines(&harness, &random, kData + 0x1'0000, 8);
  harness.SetCycleHook([&](uint64_t) { first.Poll(&harness); });
  harness.QueueRegister(Write(kRegControl, ControlWithPredictor(true)));
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  ExpectAfterSweep(&harness, &report);

  // A predicted load returns only after its store's address is written
  std::set<std::pair<int, int>> reached;
  unsigned                      early = 0;
  for (const Case& entry : cases) {
    const int64_t  store  = Issued(harness, entry.phase, 0);
    const int64_t  other  = Issued(harness, entry.phase, 1);
    const int64_t  load   = static_cast<int64_t>(first.Issue(entry.phase, 2));
    const uint64_t result = first.Result(entry.phase, 2);
    if (store < 0 || !load) continue;
    if (!TwoPipes() || store == other) reached.insert({entry.port, static_cast<int>(load - store)});
    if (result && result <= static_cast<uint64_t>(store) + 2) early++;
  }
  std::printf("  predicted loads that returned before their store address: %u\n", early);
  if (PredictorBuilt())
    Expect(&report, &harness, early == 0,
           std::to_string(early) + " predicted loads returned before their store address");
  if (TwoPipes())
    for (int port : {0, 1})
      for (int offset = -2; offset <= 2; offset++)
        Expect(&report, &harness, reached.count({port, offset}) != 0,
               "store on port " + std::to_string(port) + " with the load " +
                   std::to_string(offset) + " cycles from it was never reached");
  return Finish(run, &harness, &report, ok);
}

// Two stores with the set's pc, so that the younger is held behind the older,
// issue on different pipes, the younger first or together, and a load of the
// set reads the younger store's word. The older store's address write on
// the other pipe must release the younger store.
bool TestSetHoldOtherPipe(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  std::vector<Phase> phases = TrainedPhases(&harness, &random);

  struct Case {
    size_t phase;
    int    gap;
    int    older_port;
  };
  std::vector<Case> cases;
  FirstRuns         first;
  const int         younger_at = 6;
  unsigned          line       = 4;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (int older_port : {0, 1})
      for (int gap = 0; gap <= 4; gap++) {
        const uint64_t base        = kData + 64 * (line++ % 60 + 4);
        const uint64_t older_word  = base + 8 * random.Range(0, 3);
        const uint64_t younger_word = base + 32 + 8 * random.Range(0, 3);
        ProgOp older   = OnPorts(Timed(StoreOp(older_word, 8, random.Next()), younger_at + gap),
                                 older_port, older_port);
        ProgOp younger = OnPorts(Timed(StoreOp(younger_word, 8, random.Next()), younger_at),
                                 1 - older_port, 1 - older_port);
        older.pc = younger.pc = kSetStorePc;
        ProgOp load = Timed(LoadOp(younger_word, 8), 2);
        load.pc     = kSetLoadPc;
        cases.push_back({phases.size(), gap, older_port});
        first.Watch(phases.size(), 2);
        phases.push_back(MakePhase(Bare(), {older, younger, load}, harness.Tables()));
      }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  harness.SetCycleHook([&](uint64_t) { first.Poll(&harness); });
  harness.QueueRegister(Write(kRegControl, ControlWithPredictor(true)));
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  ExpectAfterSweep(&harness, &report);

  // The load waits for the younger store, which waits for the older one
  std::set<std::pair<int, int>> reached;
  unsigned                      early = 0;
  for (const Case& entry : cases) {
    const int64_t  older   = Issued(harness, entry.phase, 0);
    const int64_t  younger = Issued(harness, entry.phase, 1);
    const uint64_t result  = first.Result(entry.phase, 2);
    if (older < 0 || younger < 0) continue;
    reached.insert({entry.older_port, static_cast<int>(older - younger)});
    if (result && result <= static_cast<uint64_t>(std::max(older, younger)) + 2) early++;
  }
  std::printf("  loads of the set that returned before the older store address: %u\n", early);
  if (PredictorBuilt())
    Expect(&report, &harness, early == 0,
           std::to_string(early) + " loads of the set returned before the older store's address");
  if (TwoPipes())
    for (int older_port : {0, 1})
      for (int gap = 0; gap <= 4; gap++)
        Expect(&report, &harness, reached.count({older_port, gap}) != 0,
               "older store on port " + std::to_string(older_port) + " " + std::to_string(gap) +
                   " cycles after the younger was never reached");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// SQ replay on pipe 0 beside issues on pipe 1
// ----------------------------------------------------------------------------

// A store to a page absent from the DTLB issues on pipe 0 and replays there
// when the walker answers, or with the split unit a crossing store replays
// its second half, while pipe 1 issues a store in every cycle of the window.
// Loads read back the stream.
bool TestReplayBesidePipe1(TestRun* run) {
  Report     report;
  TestConfig config       = DirectedConfig(run);
  config.walk_latency_min = 4;
  config.walk_latency_max = 14;
  config.walk_ready       = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  PageMaker  pages(&harness);

  const uint64_t resident = pages.Make(PageKind::ReadWrite);
  std::vector<Phase> phases = {MakePhase(Supervisor(), {LoadOp(resident, 8), FenceOp()}, harness.Tables())};

  struct Case {
    size_t   phase;
    unsigned stream;  // position of the first stream store
    unsigned count;
  };
  std::vector<Case> cases;
  const unsigned    stream = 24;
  for (unsigned round = 0; round < 12; round++) {
    const bool crossing = kMisalignSplit && round % 3 == 2;
    const bool faulting = round % 4 == 3;

    // A crossing store starts in a resident page and ends in a fresh one
    const uint64_t low   = crossing ? pages.Make(PageKind::ReadWrite) : 0;
    const uint64_t fresh = pages.Make(faulting ? PageKind::Unmapped : PageKind::ReadWrite);
    if (crossing)
      phases.push_back(MakePhase(Supervisor(), {LoadOp(low, 8), FenceOp()}, harness.Tables()));

    const uint64_t words    = resident + 8 * (8 * round % 64);
    ProgOp         replayed = crossing ? StoreOp(fresh - 8 + random.Range(1, 7), 8, random.Next())
                                       : StoreOp(fresh + 8 * random.Range(0, PageMaker::kWords - 1),
                                                 8, random.Next());
    std::vector<ProgOp> ops = {OnPorts(Timed(replayed, 2), 0, 0)};
    for (unsigned i = 0; i < stream; i++)
      ops.push_back(OnPorts(Timed(StoreOp(words + 8 * i, 8, random.Next()),
                                  FromStart(ops.size(), 3 + static_cast<int>(i))),
                            1, 1));
    for (unsigned i = 0; i < 6; i++) ops.push_back(LoadOp(words + 8 * random.Range(0, stream - 1), 8));
    ops.push_back(FenceOp());
    cases.push_back({phases.size(), 1, stream});
    phases.push_back(MakePhase(Supervisor(), ops, harness.Tables()));
  }
  phases.push_back(MakePhase(Supervisor(), {FenceOp()}, harness.Tables()));

  WalkerAnswers answers;
  harness.SetCycleHook([&](uint64_t cycle) { answers.Poll(&harness, cycle); });
  harness.CoreOf(0).SetProgram(phases);
  const bool ok = harness.Run();

  // Pipe 1 must issue in every cycle from the walker's answer to 6 after it
  unsigned covered = 0, answered = 0;
  for (const Case& entry : cases) {
    std::set<int64_t> issued;
    for (unsigned i = 0; i < entry.count; i++) issued.insert(Issued(harness, entry.phase, entry.stream + i));
    const int64_t start = Issued(harness, entry.phase, entry.stream);
    const int64_t end   = Issued(harness, entry.phase, entry.stream + entry.count - 1);
    for (uint64_t cycle : answers.Cycles()) {
      if (static_cast<int64_t>(cycle) < start || static_cast<int64_t>(cycle) > end) continue;
      answered++;
      bool full = true;
      for (int64_t at = cycle; at <= static_cast<int64_t>(cycle) + 6; at++) full = full && issued.count(at);
      covered += full;
    }
  }
  std::printf("  walker answers inside a pipe 1 stream: %u, with pipe 1 issuing in each of the "
              "next 7 cycles: %u\n", answered, covered);
  if (TwoPipes())
    Expect(&report, &harness, covered * 2 >= cases.size(),
           "too few walker answers fell inside a pipe 1 stream that issued in every cycle");
  return Finish(run, &harness, &report, ok);
}

const TestTable kPipeTests({
    {"sp2_sm_pair_load", TestSmPairLoad},
    {"sp2_viol_both_pipes", TestViolationBothPipes},
    {"sp2_tlb_miss_pair", TestTlbMissPair},
    {"sp2_tlb_miss_four", TestTlbMissFour},
    {"sp2_cross_page_pipe1", TestCrossPagePipe1},
    {"sp2_atomics_pipe1", TestAtomicsPipe1},
    {"sp2_sfence_pipe1", TestSfencePipe1},
    {"sp2_pair_departure_loads", TestPairDepartureLoads},
    {"sp2_park_race", TestParkRace},
    {"sp2_set_hold_other_pipe", TestSetHoldOtherPipe},
    {"sp2_replay_beside_pipe1", TestReplayBesidePipe1},
});

}  // namespace

}  // namespace lgh
