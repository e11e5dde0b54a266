// ----------------------------------------------------------------------------
// lgh_tb_tests_pairs.cpp
// Directed tests of paired store departures and data ports
// ----------------------------------------------------------------------------

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>

#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Timing and setup
// ----------------------------------------------------------------------------

constexpr uint64_t kLine = 64;

// Full dispatch and commit width, and every operation issued the cycle it is
// ready, so that the delays of an operation fix its cycles
TestConfig DirectedConfig(TestRun* run, unsigned harts = 1) {
  TestConfig config           = BaseConfig(run, harts);
  config.core.greedy          = true;
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.commit_chance   = 1.0;
  config.core.store_port1     = true;
  StorePortArgs(run, &config.core);
  if (harts > 1) {
    config.single_reference = false;
    config.tso_check        = true;
  }
  return config;
}

// Store data directed to port 1 must have used it where the build has it,
// and with both set, the two data ports must have been used in one cycle
void CheckDataPorts(Harness* harness, Report* report, bool both) {
  if (kStorePipes < 2) return;
  const StorePortUse use = StorePorts(harness);
  if (use.data[kStorePipes - 1] == 0) report->Fail(harness->Cycle(), "no store data on data port 1");
  if (both && use.dual_data == 0)
    report->Fail(harness->Cycle(), "the two data ports were never used in one cycle");
}

ProgOp Timed(ProgOp op, int issue, int data, int commit = -1) {
  op.issue_delay  = issue;
  op.data_delay   = data;
  op.commit_delay = commit;
  return op;
}

ProgOp OnPorts(ProgOp op, int addr_port, int data_port) {
  op.addr_port = addr_port;
  op.data_port = data_port;
  return op;
}

ProgOp Store(uint64_t va, unsigned size, uint64_t data, int commit = -1) {
  return Timed(StoreOp(va, size, data), 1, 1, commit);
}

ProgOp Load(uint64_t va, unsigned size, int issue, bool sign = false) {
  ProgOp load      = LoadOp(va, size, sign);
  load.issue_delay = issue;
  return load;
}

uint64_t SizeMask(unsigned size) { return size >= 8 ? ~0ull : (1ull << (8 * size)) - 1; }

// Lines held in M before the test phases, one per set
Phase OwnLines(Harness* harness, Random* random, uint64_t base, unsigned lines) {
  std::vector<ProgOp> ops;
  for (unsigned line = 0; line < lines; line++)
    ops.push_back(Store(base + line * kLine + 8 * random->Range(0, 7), 8, random->Next()));
  ops.push_back(FenceOp());
  return MakePhase(Bare(), ops, harness->Tables());
}

// Cycles the core recorded for one operation
struct Clock {
  const Core& core;

  uint64_t Dispatch(size_t phase, size_t index) const { return Find(phase, index).dispatch; }
  uint64_t Issue(size_t phase, size_t index) const { return Find(phase, index).issue; }
  uint64_t Result(size_t phase, size_t index) const { return Find(phase, index).result; }
  uint64_t Commit(size_t phase, size_t index) const {
    const auto found = core.CommitCycles().find({phase, index});
    return found == core.CommitCycles().end() ? 0 : found->second;
  }

  Core::LoadTiming Find(size_t phase, size_t index) const {
    const auto found = core.LoadTimings().find({phase, index});
    return found == core.LoadTimings().end() ? Core::LoadTiming{} : found->second;
  }
};

std::string List(const std::set<long>& values) {
  std::string text;
  for (long value : values) text += " " + std::to_string(value);
  return text.empty() ? " none" : text;
}

// Every offset of a sweep must have been reached
void CheckOffsets(Report* report, uint64_t cycle, const std::string& what,
                  const std::set<long>& reached, long first, long last) {
  std::printf("  %s:%s\n", what.c_str(), List(reached).c_str());
  for (long offset = first; offset <= last; offset++)
    if (!reached.count(offset))
      report->Fail(cycle, what + ": offset " + std::to_string(offset) + " was never reached");
}

// ----------------------------------------------------------------------------
// Store data wake-up
// ----------------------------------------------------------------------------

// A load that issued before its store's data existed and had to wait for it
struct Waiter {
  size_t phase;
  size_t store;
  size_t load;
  int    data_delay;
};

unsigned CountWaits(Harness* harness, Report* report, const std::vector<Waiter>& waiters) {
  const Clock clock{harness->CoreOf(0)};
  unsigned    waited = 0;
  for (const Waiter& waiter : waiters) {
    const uint64_t data  = clock.Dispatch(waiter.phase, waiter.store) + waiter.data_delay;
    const uint64_t issue = clock.Issue(waiter.phase, waiter.load);
    const uint64_t done  = clock.Result(waiter.phase, waiter.load);
    if (issue == 0 || done == 0) continue;
    if (issue < data) waited++;
    if (issue < data && done <= data)
      report->Fail(harness->Cycle(), "load #" + std::to_string(waiter.load) + " of phase " +
                                         std::to_string(waiter.phase) + " returned in cycle " +
                                         std::to_string(done) + ", before its store's data at " +
                                         std::to_string(data));
  }
  return waited;
}

void CheckWaits(Harness* harness, Report* report, const std::vector<Waiter>& waiters) {
  const unsigned waited = CountWaits(harness, report, waiters);
  std::printf("  %u of %zu loads issued ahead of their store's data\n", waited, waiters.size());
  if (waited * 2 < waiters.size())
    report->Fail(harness->Cycle(), "only " + std::to_string(waited) + " of " +
                                       std::to_string(waiters.size()) +
                                       " loads issued ahead of their store's data");
}

// Loads inside, across and around an 8-byte store, all of them needing some
// of its bytes
std::vector<std::pair<uint64_t, unsigned>> LoadShapes(uint64_t word) {
  return {{word, 8},     {word + 4, 4}, {word, 4},     {word + 6, 2},
          {word + 3, 1}, {word, 1},     {word + 2, 2}, {word + 7, 1}};
}

// A load parked on a store with its address but no data, which comes on
// data port 1
bool TestWakePort1(TestRun* run) {
  Report     report;
  TestConfig config  = DirectedConfig(run);
  config.hang_cycles = 3000;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  std::vector<Phase>  phases = {OwnLines(&harness, &random, kData, 16)};
  std::vector<Waiter> waiters;
  unsigned            count = 0;
  for (int data_delay = 8; data_delay <= 14; data_delay++)
    for (int issue = 4; issue <= data_delay; issue++) {
      const uint64_t word  = kData + (count % 16) * kLine + 8 * random.Range(0, 7);
      const auto     shape = LoadShapes(word)[count % 8];
      ProgOp         store = OnPorts(Timed(StoreOp(word, 8, RandomValue(&random)), 1, data_delay),
                                     count % 3 == 0 ? 1 : 0, 1);
      ProgOp         load  = Load(shape.first, shape.second, issue, random.Chance(0.5));
      waiters.push_back({phases.size(), 0, 1, data_delay});
      phases.push_back(MakePhase(Bare(), {store, load, FenceOp()}, harness.Tables()));
      count++;
    }

  // Two loads parked on one store, and one on each of two stores
  for (int data_delay = 9; data_delay <= 12; data_delay++) {
    const uint64_t word  = kData + (count++ % 16) * kLine;
    ProgOp         store = OnPorts(Timed(StoreOp(word, 8, RandomValue(&random)), 1, data_delay), 1, 1);
    ProgOp         other = OnPorts(Timed(StoreOp(word + 32, 8, RandomValue(&random)), 1, data_delay + 1), 0, 1);
    waiters.push_back({phases.size(), 0, 2, data_delay});
    waiters.push_back({phases.size(), 0, 3, data_delay});
    waiters.push_back({phases.size(), 1, 4, data_delay + 1});
    phases.push_back(MakePhase(Bare(),
                               {store, other, Load(word, 8, 5), Load(word + 4, 2, 6, true),
                                Load(word + 32, 8, 6), FenceOp()},
                               harness.Tables()));
  }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, false);
  CheckWaits(&harness, &report, waiters);
  return Finish(run, &harness, &report, ok);
}

// A load parked on a store whose data comes on one port while the other port
// carries another entry's data in the same cycle
bool TestWakeBoth(TestRun* run) {
  Report     report;
  TestConfig config  = DirectedConfig(run);
  config.hang_cycles = 3000;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  std::vector<Phase>  phases = {OwnLines(&harness, &random, kData, 16)};
  std::vector<Waiter> waiters;
  unsigned            count = 0;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (int parked_port = 0; parked_port < 2; parked_port++)
      for (int data_delay = 8; data_delay <= 12; data_delay++) {
        const uint64_t line   = kData + (count++ % 16) * kLine;
        const uint64_t word   = line + 8 * random.Range(0, 3);
        const uint64_t busy   = line + 32 + 8 * random.Range(0, 3);
        const auto     shape  = LoadShapes(word)[count % 8];
        ProgOp         parked = OnPorts(Timed(StoreOp(word, 8, RandomValue(&random)), 1, data_delay),
                                        repeat % 2, parked_port);
        ProgOp         other  = OnPorts(Timed(StoreOp(busy, 8, RandomValue(&random)), 1, data_delay),
                                        1 - repeat % 2, 1 - parked_port);
        const int      issue  = static_cast<int>(random.Range(4, data_delay));

        // The parked store is older on even repeats and younger on odd ones
        std::vector<ProgOp> ops;
        if (repeat % 2 == 0) ops = {parked, other};
        else ops = {other, parked};
        const size_t parked_index = repeat % 2;
        ops.push_back(Load(shape.first, shape.second, issue, random.Chance(0.5)));
        ops.push_back(Load(busy, 8, issue));
        waiters.push_back({phases.size(), parked_index, 2, data_delay});
        waiters.push_back({phases.size(), 1 - parked_index, 3, data_delay});
        ops.push_back(FenceOp());
        phases.push_back(MakePhase(Bare(), ops, harness.Tables()));
      }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);
  CheckWaits(&harness, &report, waiters);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Pairs around the youngest store-buffer entry starting to drain
// ----------------------------------------------------------------------------

// The older store commits first, and the pair (or one store) follows it by
// 0 to 12 cycles into the line of the older store's entry, which drains as
// soon as it can. Loads to the bytes of every store issue around the
// departure.
bool TestDrainRace(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  constexpr int kCommit = 10;
  constexpr int kLast   = 12;
  struct Case {
    size_t phase;
    bool   pair;
  };
  std::vector<Phase> phases = {OwnLines(&harness, &random, kData, 16)};
  std::vector<Case>  cases;
  unsigned           count = 0;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (int offset = 0; offset <= kLast; offset++)
      for (bool pair : {true, false}) {
        const uint64_t line  = kData + (count++ % 16) * kLine;
        const uint64_t other = kData + (count % 16) * kLine;
        const unsigned word  = static_cast<unsigned>(random.Range(0, 5));
        ProgOp older  = Store(line + 8 * word, 8, RandomValue(&random), kCommit);
        ProgOp first  = Store(line + 8 * (word + 1), 8, RandomValue(&random), kCommit + offset);
        ProgOp second = pair ? Store(line + 8 * (word + 2) + 4, 4, RandomValue(&random), kCommit + offset)
                             : Store(other + 8 * word, 8, RandomValue(&random), kCommit + offset);

        // Alternate the data ports, so that a pair's data also comes on both
        first.data_port  = static_cast<int>(count % 2);
        second.data_port = static_cast<int>(1 - count % 2);

        const int around = kCommit + offset + static_cast<int>(random.Range(0, 4)) - 1;
        std::vector<ProgOp> ops = {older, first, second,
                                   Load(line + 8 * (word + 1), 8, around),
                                   Load(line + 8 * (word + 2), 8, around + 1),
                                   Load(line + 8 * word + 4, 4, around + 2, true),
                                   Load(line + 8 * (word + 1) + 2, 2, around + 3),
                                   FenceOp(),
                                   Load(line + 8 * (word + 2), 8, 1)};
        cases.push_back({phases.size(), pair});
        phases.push_back(MakePhase(Bare(), ops, harness.Tables()));
      }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);

  // The commit offsets of the sweep, and both stores of a pair committed together
  const Clock    clock{harness.CoreOf(0)};
  std::set<long> pairs, singles;
  for (const Case& entry : cases) {
    const uint64_t older  = clock.Commit(entry.phase, 0);
    const uint64_t first  = clock.Commit(entry.phase, 1);
    const uint64_t second = clock.Commit(entry.phase, 2);
    if (!older || !first || !second) continue;
    (entry.pair ? pairs : singles).insert(static_cast<long>(first) - static_cast<long>(older));
    if (first != second)
      report.Fail(harness.Cycle(), "stores of phase " + std::to_string(entry.phase) +
                                       " committed in cycles " + std::to_string(first) + " and " +
                                       std::to_string(second));
  }
  CheckOffsets(&report, harness.Cycle(), "pair commit after the older store", pairs, 0, kLast);
  CheckOffsets(&report, harness.Cycle(), "single commit after the older store", singles, 0, kLast);
  return Finish(run, &harness, &report, ok);
}

// The same race with a reader on another hart. Hart 0 writes data words into
// one line, as an older store and a pair, then a flag in another line.
// Hart 1 reads the flag, then the data in reverse order, so that TSO forbids
// it to see the flag without every data word.
bool TestDrainMp(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run, 2);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  constexpr int      kCommit = 10;
  constexpr unsigned kLines  = 8;
  const uint64_t     flags   = kData + 0x4000;
  std::vector<ProgOp> writer, reader;
  std::map<uint64_t, uint64_t> counters;
  auto next = [&counters](uint64_t address) { return ++counters[address]; };

  for (unsigned repeat = 0; repeat < 4; repeat++)
    for (int offset = 0; offset <= 12; offset++) {
      const unsigned index = (repeat * 13 + offset) % kLines;
      const uint64_t line  = kData + index * kLine;
      const uint64_t flag  = flags + index * kLine;
      ProgOp older  = Store(line, 8, next(line), kCommit);
      ProgOp first  = Store(line + 8, 8, next(line + 8), kCommit + offset);
      ProgOp second = Store(line + 16, 8, next(line + 16), kCommit + offset);
      first.data_port  = offset % 2;
      second.data_port = 1 - offset % 2;
      writer.insert(writer.end(), {older, first, second, Store(flag, 8, next(flag), kCommit + offset)});
      if (offset % 4 == 3) writer.push_back(FenceOp());

      for (unsigned poll = 0; poll < 2; poll++)
        reader.insert(reader.end(), {LoadOp(flag, 8), LoadOp(line + 16, 8), LoadOp(line + 8, 8),
                                     LoadOp(line, 8)});
    }
  writer.push_back(FenceOp());
  reader.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), writer, harness.Tables())});
  harness.CoreOf(1).SetProgram({MakePhase(Bare(), reader, harness.Tables())});
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);

  // The reader must have seen data the writer made, not only initial values
  unsigned fresh = 0;
  for (const auto& op : harness.CoreOf(1).Committed())
    fresh += op.kind == OpKind::Load && op.read_value != 0;
  std::printf("  reader loads that saw a written value: %u\n", fresh);
  if (fresh == 0) report.Fail(harness.Cycle(), "the reader never saw a written value");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Pairs with the store buffer full
// ----------------------------------------------------------------------------

// Stores to 14 to 17 lines that all miss behind a slow home, then a pair into
// the line of the youngest entry, of an older entry or of a line no entry
// holds, with loads to the pair's bytes while the buffer is full
bool TestSbFull(TestRun* run) {
  Report     report;
  TestConfig config       = DirectedConfig(run);
  config.home.latency_min = 80;
  config.home.latency_max = 120;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  enum Target { kYoungest, kOlder, kFresh };
  std::vector<Phase> phases;
  unsigned           line_count = 0;
  auto fresh_line = [&line_count]() { return kData + 0x10000 + line_count++ * kLine * 3; };
  for (unsigned repeat = 0; repeat < 2; repeat++)
    for (unsigned fillers = kSbEntries - 2; fillers <= kSbEntries + 1; fillers++)
      for (Target target : {kYoungest, kOlder, kFresh}) {
        std::vector<uint64_t> lines;
        std::vector<ProgOp>   ops;
        for (unsigned i = 0; i < fillers; i++) {
          lines.push_back(fresh_line());
          ops.push_back(Store(lines.back() + 8 * random.Range(0, 7), 8, RandomValue(&random)));
        }
        const uint64_t line = target == kYoungest ? lines.back()
                              : target == kOlder  ? lines[fillers / 2]
                                                  : fresh_line();
        const unsigned word = static_cast<unsigned>(random.Range(0, 6));
        ProgOp first  = Store(line + 8 * word, 8, RandomValue(&random));
        ProgOp second = Store(line + 8 * (word + 1), 8, RandomValue(&random));
        first.data_port  = static_cast<int>(repeat);
        second.data_port = static_cast<int>(1 - repeat);
        ops.insert(ops.end(), {first, second, Load(line + 8 * word, 8, 2),
                               Load(line + 8 * word + 4, 4, 6), Load(line + 8 * (word + 1), 4, 12),
                               Load(lines.back(), 8, 8), FenceOp(), Load(line + 8 * word, 8, 1),
                               Load(line + 8 * (word + 1), 8, 1)});
        phases.push_back(MakePhase(Bare(), ops, harness.Tables()));
      }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Pairs refused
// ----------------------------------------------------------------------------

// A committed head store followed by an operation that must keep it from
// leaving as a pair, then loads to the bytes of both around the departure
bool TestRefused(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 32);

  constexpr int kCommit = 8;
  enum Refusal { kNextLine, kSameSet, kSplitSecond, kSplitHead, kAmo, kFence, kLrSc, kCas,
                 kSfence, kLate, kLateData, kCount };
  const char* names[kCount] = {"next line", "same set", "split second", "split head", "AMO",
                               "FENCE", "LR and SC", "AMOCAS", "SFENCE.VMA", "not committed",
                               "late data"};
  struct Case {
    size_t  phase;
    Refusal refusal;
  };
  std::vector<Phase> phases = {OwnLines(&harness, &random, kData, 32)};
  std::vector<Case>  cases;
  unsigned           count = 0;
  for (unsigned repeat = 0; repeat < 4; repeat++)
    for (int refusal = 0; refusal < kCount; refusal++) {
      const bool split = refusal == kSplitSecond || refusal == kSplitHead;
      if (split && !kMisalignSplit) continue;
      const uint64_t line = kData + (count++ % 16) * kLine;
      const unsigned word = static_cast<unsigned>(random.Range(0, 5));
      const uint64_t head_va = refusal == kSplitHead ? line + 8 * word + 5 : line + 8 * word;
      ProgOp head = Store(head_va, 8, RandomValue(&random), kCommit);
      const uint64_t va     = line + 8 * (word + 1);
      const int      around = kCommit + static_cast<int>(random.Range(0, 4)) - 1;
      std::vector<ProgOp> ops = {head};
      switch (refusal) {
        case kNextLine:    ops.push_back(Store(va + kLine, 8, RandomValue(&random), kCommit)); break;
        case kSameSet:     ops.push_back(Store(va + 16 * kLine * 4, 8, RandomValue(&random), kCommit)); break;
        case kSplitSecond: ops.push_back(Store(va + 3, 8, RandomValue(&random), kCommit)); break;
        case kSplitHead:   ops.push_back(Store(va + 8, 8, RandomValue(&random), kCommit)); break;
        case kAmo:
          ops.push_back(Timed(AtomicOp(Kind::Amo, va, 8, RandomValue(&random),
                                       static_cast<uint8_t>(AmoOp::Add)), 1, 1));
          break;
        case kFence:
          ops.push_back(FenceOp());
          ops.push_back(Store(va, 8, RandomValue(&random)));
          break;
        case kLrSc:
          ops.push_back(Timed(AtomicOp(Kind::Lr, va, 8, 0), 1, 1));
          ops.push_back(Timed(AtomicOp(Kind::Sc, va, 8, RandomValue(&random)), 1, 1));
          break;
        case kCas:
          ops.push_back(Timed(CasOp(va, 8, random.Next(), RandomValue(&random)), 1, 1));
          break;
        case kSfence:
          ops.push_back(Timed(SfenceOp(0, false, 0, false), 1, 1));
          ops.push_back(Store(va, 8, RandomValue(&random)));
          break;
        case kLate:
          ops.push_back(Store(va, 8, RandomValue(&random), kCommit + 1 + static_cast<int>(repeat)));
          break;
        case kLateData: {
          ProgOp late     = Store(va, 8, RandomValue(&random), kCommit);
          late.data_delay = kCommit + 1 + static_cast<int>(repeat);
          ops.push_back(late);
          break;
        }
      }
      ops.insert(ops.end(), {Load(head_va, 8, around), Load(va, 8, around + 1),
                             Load(va + 4, 4, around + 2, true), Load(head_va & ~7ull, 8, around + 3),
                             FenceOp(), Load(va, 8, 1), Load(head_va, 8, 1)});
      cases.push_back({phases.size(), static_cast<Refusal>(refusal)});
      phases.push_back(MakePhase(Bare(), ops, harness.Tables()));
    }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, false);

  // Refusals by line or split must not be refusals by commit time
  const Clock                     clock{harness.CoreOf(0)};
  std::map<std::string, unsigned> reached;
  for (const Case& entry : cases) {
    const uint64_t head   = clock.Commit(entry.phase, 0);
    const uint64_t second = clock.Commit(entry.phase, 1);
    if (!head || !second) continue;
    reached[names[entry.refusal]]++;
    const bool together = entry.refusal == kNextLine || entry.refusal == kSameSet ||
                          entry.refusal == kSplitSecond || entry.refusal == kSplitHead;
    if (together && head != second)
      report.Fail(harness.Cycle(), std::string(names[entry.refusal]) + " case of phase " +
                                       std::to_string(entry.phase) + " committed its stores in cycles " +
                                       std::to_string(head) + " and " + std::to_string(second));
    const bool late = entry.refusal == kLate || entry.refusal == kLateData;
    if (late && second <= head)
      report.Fail(harness.Cycle(), std::string(names[entry.refusal]) + " case of phase " +
                                       std::to_string(entry.phase) +
                                       " committed its second store in cycle " +
                                       std::to_string(second) + ", not after the head");
  }
  for (int refusal = 0; refusal < kCount; refusal++) {
    const bool split = refusal == kSplitSecond || refusal == kSplitHead;
    if (split && !kMisalignSplit) continue;
    std::printf("  %s: %u\n", names[refusal], reached[names[refusal]]);
    if (!reached[names[refusal]])
      report.Fail(harness.Cycle(), std::string("no ") + names[refusal] + " case completed");
  }
  return Finish(run, &harness, &report, ok);
}

// Two stores in one physical line reached through two virtual pages that map
// the same physical page, so that they lie in different virtual lines. Loads
// through each store's own page issue around the departure, and loads through
// the other page only once both stores have been written.
//
// With synonyms set, loads through the other page also issue around the
// departure and while the stores are still in the store pipe, and the
// younger store may overlap the older one through the other page.
bool RunAlias(TestRun* run, bool synonyms) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  const uint64_t alias = kMapped + 0x1000;
  const uint64_t flip  = kMapped ^ alias;
  harness.Tables().Map(1, kMapped, kMappedPa, 0, kPermRw);
  harness.Tables().Map(1, alias, kMappedPa, 0, kPermRw);
  FillLines(&harness, &random, kMappedPa, 16);

  constexpr int kCommit = 8;
  const Ctx     ctx     = Supervisor(1);
  // Both pages enter the DTLB through loads and port 0, ahead of the test
  // phases, which then never wait for the walker
  std::vector<Phase>  phases;
  std::vector<ProgOp> warm = {LoadOp(kMapped, 8), LoadOp(alias, 8), FenceOp()};
  for (unsigned line = 0; line < 16; line++)
    warm.push_back(OnPorts(Store(kMapped + line * kLine, 8, random.Next()), 0, -1));
  warm.push_back(FenceOp());
  phases.push_back(MakePhase(ctx, warm, harness.Tables()));

  for (unsigned repeat = 0; repeat < 6; repeat++)
    for (int offset = -1; offset <= 4; offset++) {
      const uint64_t line    = (repeat * 6 + offset + 1) % 16 * kLine;
      const unsigned word    = static_cast<unsigned>(random.Range(0, 6));
      const bool     flipped = repeat % 2;
      const bool     overlap = synonyms && repeat % 3 == 2;
      const uint64_t head    = (flipped ? alias : kMapped) + line + 8 * word;
      const uint64_t second  = (flipped ? kMapped : alias) + line + 8 * (word + 1);
      const uint64_t inside  = (head ^ flip) + 4;
      ProgOp first_store  = Store(head, 8, RandomValue(&random), kCommit);
      ProgOp second_store = overlap ? Store(inside, 4, RandomValue(&random), kCommit)
                                    : Store(second, 8, RandomValue(&random), kCommit);
      first_store.data_port  = static_cast<int>(repeat % 2);
      second_store.data_port = static_cast<int>(1 - repeat % 2);
      // The head's address reaches SM in any cycle around a racing load's LT
      if (synonyms) {
        const int ports          = (offset + 1) % 3;
        first_store.addr_port    = ports == 2;
        second_store.addr_port   = ports == 1;
        first_store.issue_delay  = 1 + (offset + 1) % 4;
      }

      const int around = kCommit + offset;
      std::vector<ProgOp> ops = {first_store, second_store, Load(head, 8, around),
                                 Load(second, 8, around + 1), Load(head + 4, 4, around + 2, true),
                                 Load(second + 2, 2, around + 3)};
      if (synonyms)
        ops.insert(ops.end(), {Load(head ^ flip, 8, around), Load(second ^ flip, 8, around + 1),
                               Load(inside, 4, around + 2), Load(inside ^ flip, 4, around + 2)});
      const int after = synonyms ? 1 + static_cast<int>(repeat) % 3 : 40;
      ops.insert(ops.end(), {FenceOp(), Load(head ^ flip, 8, after), Load(second ^ flip, 8, after)});
      phases.push_back(MakePhase(ctx, ops, harness.Tables()));
    }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);
  return Finish(run, &harness, &report, ok);
}

// Stores issued on port 1 to pages that are not in the DTLB, so that each
// waits for the walker, with a younger load of its bytes
bool TestPort1Walk(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  constexpr unsigned kPages = 24;
  for (unsigned page = 0; page < kPages; page++)
    harness.Tables().Map(1, kMapped + page * 0x1000, kMappedPa + page * 0x1000, 0, kPermRw);
  FillLines(&harness, &random, kMappedPa, kPages * 64);

  std::vector<Phase> phases;
  for (unsigned page = 0; page < kPages; page++) {
    const uint64_t va    = kMapped + page * 0x1000 + kLine * random.Range(0, 63) + 8 * random.Range(0, 6);
    ProgOp         store = OnPorts(Timed(StoreOp(va, 8, RandomValue(&random)), 1, 1 + page % 4), 1, static_cast<int>(page % 2));
    ProgOp         next  = OnPorts(Timed(StoreOp(va + 8, 8, RandomValue(&random)), 1 + page % 3, 2), static_cast<int>(page % 3 == 0), -1);
    phases.push_back(MakePhase(Supervisor(1),
                               {store, next, Load(va, 8, 3), Load(va + 4, 4, 6), FenceOp(), Load(va, 8, 1)},
                               harness.Tables()));
  }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  if (kStorePipes > 1 && StorePorts(&harness).issued[kStorePipes - 1] < kPages)
    report.Fail(harness.Cycle(), "fewer than " + std::to_string(kPages) + " issues on port 1");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// FENCE behind pairs
// ----------------------------------------------------------------------------

// Store buffering with a FENCE on both harts. Each hart writes pairs into
// lines of its own, fences and reads the other hart's last pair. Both harts
// reading only initial values would show a FENCE that completed before an
// older pair was written, which the TSO check rejects.
bool TestFenceSb(TestRun* run) {
  Report     report;
  TestConfig config       = DirectedConfig(run, 2);
  config.phase_skew_max   = 6;
  config.home.latency_min = 2;
  config.home.latency_max = 30;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  constexpr unsigned kPairs = 4;
  std::vector<std::vector<Phase>> phases(2);
  std::vector<std::array<uint64_t, 2>> watched;
  const unsigned iterations = static_cast<unsigned>(60 * run->scale);
  for (unsigned iteration = 0; iteration < iterations; iteration++) {
    const uint64_t base = kData + (iteration % 32) * 0x1000;
    for (unsigned hart = 0; hart < 2; hart++) {
      const uint64_t mine   = base + hart * kPairs * kLine;
      const uint64_t theirs = base + (1 - hart) * kPairs * kLine;
      const uint64_t value  = iteration + 1;
      std::vector<ProgOp> ops;
      if (iteration % 2 == 0) {
        for (unsigned pair = 0; pair < kPairs; pair++)
          ops.push_back(LoadOp(theirs + pair * kLine + 8, 8));
        ops.push_back(FenceOp());
        phases[hart].push_back(MakePhase(Bare(), ops, harness.Tables(), true));
        ops.clear();
      }
      for (unsigned pair = 0; pair < kPairs; pair++) {
        ProgOp first  = Store(mine + pair * kLine, 8, value);
        ProgOp second = Store(mine + pair * kLine + 8, 8, value);
        first.data_port  = static_cast<int>(pair % 2);
        second.data_port = static_cast<int>(1 - pair % 2);
        ops.insert(ops.end(), {first, second});
      }
      ops.push_back(FenceOp());
      ops.push_back(LoadOp(theirs + (kPairs - 1) * kLine + 8, 8, false, 0));
      ops.push_back(LoadOp(theirs, 8, false, 1));
      ops.push_back(FenceOp());
      phases[hart].push_back(MakePhase(Bare(), ops, harness.Tables(), true));
    }
    watched.push_back({phases[0].size() - 1, phases[1].size() - 1});
  }
  harness.CoreOf(0).SetProgram(phases[0]);
  harness.CoreOf(1).SetProgram(phases[1]);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);

  // The forbidden outcome is judged by the TSO check, the others are counted
  std::map<std::string, unsigned> outcomes;
  for (const auto& indices : watched) {
    std::string text;
    for (unsigned hart = 0; hart < 2; hart++) {
      const auto& registers = harness.CoreOf(hart).Registers();
      const auto  found     = registers.find({indices[hart], 0});
      text += found == registers.end() ? "?" : found->second ? "1" : "0";
    }
    outcomes[text]++;
  }
  for (const auto& [text, seen] : outcomes) std::printf("  outcome %s: %u\n", text.c_str(), seen);
  return Finish(run, &harness, &report, ok);
}

// Pairs into lines that miss, then a FENCE, with another hart reading the
// lines after the writer's flag
bool TestFenceMiss(TestRun* run) {
  Report     report;
  TestConfig config       = DirectedConfig(run, 2);
  config.core.greedy      = false;
  config.home.latency_min = 10;
  config.home.latency_max = 60;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  std::vector<ProgOp> writer, reader;
  const uint64_t      flag = kData + 0x20000;
  uint64_t            value = 0;
  for (unsigned round = 0; round < 6; round++) {
    std::vector<uint64_t> lines;
    value++;
    for (unsigned i = 0; i < 10; i++) {
      const uint64_t line = kData + (round * 10 + i) * kLine * 3;
      lines.push_back(line);
      ProgOp first  = Store(line, 8, value);
      ProgOp second = Store(line + 8, 8, value);
      first.data_port  = static_cast<int>(i % 2);
      second.data_port = static_cast<int>(1 - i % 2);
      writer.insert(writer.end(), {first, second});
    }
    writer.push_back(FenceOp());
    writer.push_back(Store(flag, 8, value));
    for (unsigned poll = 0; poll < 6; poll++) {
      reader.push_back(LoadOp(flag, 8));
      for (uint64_t line : lines) reader.push_back(LoadOp(line + 8 * (poll % 2), 8));
    }
  }
  writer.push_back(FenceOp());
  reader.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), writer, harness.Tables())});
  harness.CoreOf(1).SetProgram({MakePhase(Bare(), reader, harness.Tables())});
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Overlapping bytes within a pair
// ----------------------------------------------------------------------------

struct Overlap {
  unsigned first_size;
  unsigned first_offset;
  unsigned second_size;
  unsigned second_offset;
};

// Offsets in a 16-byte block, the younger store covering some bytes of the
// older or all of them
const std::vector<Overlap> kOverlaps = {
    {8, 0, 4, 4}, {8, 0, 1, 3}, {4, 4, 8, 0}, {2, 2, 2, 2}, {8, 0, 8, 0}, {1, 7, 8, 0},
    {8, 8, 2, 12}, {4, 0, 2, 2}, {2, 6, 4, 4}, {8, 0, 4, 0}, {1, 5, 1, 5}, {4, 12, 8, 8}};

// Later loads of one hart read the bytes of both stores of a pair, from the
// queues, the store buffer and the array
bool TestOverlap(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  constexpr int kCommit = 8;
  std::vector<Phase> phases = {OwnLines(&harness, &random, kData, 16)};
  unsigned           count  = 0;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (const Overlap& shape : kOverlaps)
      for (int offset = -1; offset <= 3; offset++) {
        const uint64_t block = kData + (count++ % 16) * kLine + 16 * random.Range(0, 3);
        ProgOp first  = Store(block + shape.first_offset, shape.first_size, RandomValue(&random), kCommit);
        ProgOp second = Store(block + shape.second_offset, shape.second_size, RandomValue(&random), kCommit);
        first.data_port  = static_cast<int>(count % 2);
        second.data_port = static_cast<int>((count + repeat) % 2);
        const int around = kCommit + offset;
        phases.push_back(MakePhase(Bare(),
                                   {first, second, Load(block, 8, around), Load(block + 8, 8, around),
                                    Load(block + shape.second_offset, shape.second_size, around + 1),
                                    Load(block + shape.first_offset, shape.first_size, around + 2, true),
                                    Load(block + 4, 4, around + 3), FenceOp(), Load(block, 8, 1),
                                    Load(block + 8, 8, 1)},
                                   harness.Tables()));
      }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);
  return Finish(run, &harness, &report, ok);
}

// Another hart reads a location written twice by one pair, after a flag.
// The younger value must be the one that stays, and a reader that saw the
// flag must never see the older one.
bool TestOverlapMp(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run, 2);
  config.core.greedy = false;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  constexpr unsigned kLines = 8;
  const uint64_t     flags  = kData + 0x8000;
  std::vector<ProgOp> writer, reader;
  std::map<uint64_t, uint64_t> counters;
  auto next = [&counters](uint64_t address) { return ++counters[address]; };
  for (unsigned round = 0; round < 40; round++) {
    const unsigned index = round % kLines;
    const uint64_t line  = kData + index * kLine;
    const uint64_t word  = line + 8 * (round % 8);
    const uint64_t flag  = flags + index * kLine;
    ProgOp older   = Store(word, 8, next(word), 6);
    ProgOp younger = Store(word, 8, next(word), 6);
    older.data_port   = static_cast<int>(round % 2);
    younger.data_port = static_cast<int>(1 - round % 2);
    writer.insert(writer.end(), {older, younger, Store(flag, 8, next(flag), 6)});
    if (round % 5 == 4) writer.push_back(FenceOp());
    reader.insert(reader.end(), {LoadOp(flag, 8), LoadOp(word, 8), LoadOp(flag, 8)});
  }
  writer.push_back(FenceOp());
  reader.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), writer, harness.Tables())});
  harness.CoreOf(1).SetProgram({MakePhase(Bare(), reader, harness.Tables())});
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// AMOCAS operand data on both ports
// ----------------------------------------------------------------------------

// The data of each entry of an AMOCAS group on a chosen port and cycle,
// including two entries of one group in one cycle on the two ports
struct CasTiming {
  std::array<int, 4> delay;
  std::array<int, 4> port;
};

const std::vector<CasTiming> kCasTimings = {
    {{4, 4, 6, 6}, {0, 1, 1, 0}},   {{4, 4, 6, 6}, {1, 0, 0, 1}},   {{3, 5, 7, 9}, {1, 1, 1, 1}},
    {{9, 7, 5, 3}, {1, 0, 1, 0}},   {{6, 3, 3, 6}, {1, 0, 1, 0}},   {{2, 12, 12, 2}, {0, 0, 1, 1}},
    {{12, 12, 12, 12}, {1, 0, 1, 0}}, {{1, 1, 20, 20}, {1, 0, 0, 1}}};

// A plain store's data meets the data of a group entry that is alone on the
// other port in its cycle, or comes in a cycle of its own
int StoreDataCycle(const CasTiming& timing, unsigned entries, int* port) {
  for (unsigned member = 0; member < entries; member++) {
    unsigned sharing = 0;
    for (unsigned other = 0; other < entries; other++)
      sharing += timing.delay[other] == timing.delay[member];
    if (sharing != 1) continue;
    *port = 1 - timing.port[member];
    return timing.delay[member];
  }
  *port = 0;
  return 2;
}

bool TestCasPorts(TestRun* run) {
  Report     report;
  TestConfig config = DirectedConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  const uint64_t     blocks = kData + 0x2000;
  std::vector<Phase> phases;
  unsigned           count = 0;
  for (unsigned repeat = 0; repeat < 2; repeat++)
    for (unsigned size : {1u, 2u, 4u, 8u, 16u})
      for (const CasTiming& timing : kCasTimings) {
        const uint64_t line = blocks + (count % 64) * kLine;
        const uint64_t low  = random.Next();
        const uint64_t high = random.Next();
        const uint64_t va   = line + 16 * random.Range(0, 1);
        harness.InitMemory(va, 8, low);
        harness.InitMemory(va + 8, 8, high);

        // Two groups in three compare equal, the compare taken from memory
        const uint64_t place   = size >= 16 ? va : va + size * random.Range(0, 8 / size - 1);
        const uint64_t current = size >= 16 ? low : low >> (8 * (place - va)) & SizeMask(size);
        const bool     match   = count % 3 != 2;
        const uint64_t flip    = 1ull << random.Range(0, 8 * std::min(size, 8u) - 1);
        const uint64_t compare = match ? current : current ^ flip;
        ProgOp cas = CasOp(place, size, compare, RandomValue(&random), -1,
                           match || count % 2 ? high : high ^ 1, RandomValue(&random));
        cas.issue_delay = 1 + static_cast<int>(count % 3);
        cas.addr_port   = static_cast<int>(count % 2);
        cas.data_delay  = timing.delay[0];
        cas.data_port   = timing.port[0];
        for (unsigned member = 1; member < SqEntries(cas); member++) {
          cas.operand_delay[member - 1] = timing.delay[member];
          cas.operand_port[member - 1]  = timing.port[member];
        }

        // A Q group fills the dispatch slots, so the store dispatches a cycle later
        int    port  = 0;
        ProgOp store = Store(line + 32 + 8 * random.Range(0, 3), 8, RandomValue(&random));
        store.data_delay = StoreDataCycle(timing, SqEntries(cas), &port) - (size >= 16 ? 1 : 0);
        store.data_port  = port;
        phases.push_back(MakePhase(Bare(),
                                   {cas, store, LoadOp(va, 8), LoadOp(va + 8, 8),
                                    LoadOp(store.va, 4, true), FenceOp()},
                                   harness.Tables()));
        count++;
      }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();
  CheckDataPorts(&harness, &report, true);
  return Finish(run, &harness, &report, ok);
}

const TestTable kTable({
    {"std_wake_port1", TestWakePort1},
    {"std_wake_both", TestWakeBoth},
    {"std_cas_ports", TestCasPorts},
    {"std_port1_walk", TestPort1Walk},
    {"pair_drain_race", TestDrainRace},
    {"pair_drain_mp", TestDrainMp},
    {"pair_sb_full", TestSbFull},
    {"pair_refused", TestRefused},
    {"pair_alias", [](TestRun* run) { return RunAlias(run, false); }},
    {"pair_alias_synonym", [](TestRun* run) { return RunAlias(run, true); }},
    {"pair_fence_sb", TestFenceSb},
    {"pair_fence_miss", TestFenceMiss},
    {"pair_overlap", TestOverlap},
    {"pair_overlap_mp", TestOverlapMp},
});

}  // namespace

}  // namespace lgh
