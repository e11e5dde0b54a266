// ----------------------------------------------------------------------------
// lgh_tb_tests_misalign.cpp
// Top-level tests of split misaligned accesses
// ----------------------------------------------------------------------------

#include <cstdio>
#include <map>
#include <set>

#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Shapes and checks
// ----------------------------------------------------------------------------

struct Shape {
  unsigned size;
  unsigned offset;
};

// Every misaligned size and word offset that stays inside its word
const std::vector<Shape> kInsideWord = {{2, 1}, {2, 3}, {2, 5}, {4, 1}, {4, 2}, {4, 3}};

// Every size and word offset that crosses into the next word
const std::vector<Shape> kCrossing = {{2, 7}, {4, 5}, {4, 6}, {4, 7}, {8, 1}, {8, 2},
                                      {8, 3}, {8, 4}, {8, 5}, {8, 6}, {8, 7}};

bool Misaligned(const ProgOp& op) {
  return (op.kind == Kind::Load || op.kind == Kind::Store) && op.va % op.size != 0;
}

// Every byte equal, so that each half of a split store writes a value of its
// own that no other store to the location repeats
uint64_t ByteCounter(uint64_t counter, unsigned size) {
  const uint64_t value = counter * 0x0101'0101'0101'0101ull;
  return size >= 8 ? value : value & ((1ull << (8 * size)) - 1);
}

// The expected faults must be exactly the ones taken, and without the split
// unit every misaligned access must be among them
void CheckFaults(Harness* harness, Report* report, unsigned harts) {
  for (unsigned hart = 0; hart < harts; hart++) {
    Core&    core       = harness->CoreOf(hart);
    uint64_t expected   = 0;
    uint64_t misaligned = 0;
    for (const Phase& phase : core.Phases())
      for (const ProgOp& op : phase.ops) {
        expected += op.expect.valid;
        if (!Misaligned(op)) continue;
        misaligned++;
        if (!kMisalignSplit && !(op.expect.valid && (op.expect.cause == kCauseLdMisaligned ||
                                                     op.expect.cause == kCauseStMisaligned)))
          report->Fail(harness->Cycle(), "misaligned access at " + Hex(op.va) +
                                             " is not expected to fault without the split unit");
      }
    if (core.Stats().exceptions != expected)
      report->Fail(harness->Cycle(), "hart " + std::to_string(hart) + " took " +
                                         std::to_string(core.Stats().exceptions) +
                                         " faults, expected " + std::to_string(expected));
    std::printf("  hart %u: %llu misaligned accesses, %llu faults, split unit %s\n", hart,
                static_cast<unsigned long long>(misaligned),
                static_cast<unsigned long long>(expected), kMisalignSplit ? "built" : "not built");
  }
}

// With the split unit, at least this many split accesses must have committed
void CheckSplitCommits(Harness* harness, Report* report, unsigned harts, unsigned minimum) {
  if (!kMisalignSplit) return;
  unsigned split = 0;
  for (unsigned hart = 0; hart < harts; hart++)
    for (const MemoryOp& op : harness->CoreOf(hart).Committed())
      split += (op.kind == OpKind::Load || op.kind == OpKind::Store) &&
               Splits(op.address, op.size);
  std::printf("  split accesses committed: %u\n", split);
  if (split < minimum)
    report->Fail(harness->Cycle(), "only " + std::to_string(split) +
                                       " split accesses committed, expected at least " +
                                       std::to_string(minimum));
}

// ----------------------------------------------------------------------------
// Random two-hart traffic with the TSO checker
// ----------------------------------------------------------------------------

struct MisalignFootprint {
  std::vector<Location> aligned;
  std::vector<Location> misaligned;
  std::vector<uint64_t> lines;  // physical
};

// Two pages per group. Each group holds aligned words and misaligned
// locations inside a word, across words, across lines and across the page
// end. The second page of a group maps below the first, so that a page
// crossing reaches a physical page that does not follow.
// Distance of the synonym window, which changes field VA[43:36] of the µtag
// hash
constexpr uint64_t kSynonymOffset = 0x10'0000'0000ull;

MisalignFootprint MapMisalignFootprint(Random* random, PageTables* tables, unsigned groups) {
  MisalignFootprint footprint;
  for (unsigned group = 0; group < groups; group++) {
    const uint64_t va    = kMapped + group * 0x2000;
    const uint64_t first = kMappedPa + group * 0x2000 + 0x1000;
    const uint64_t next  = kMappedPa + group * 0x2000;
    tables->Map(1, va, first, 0, kPermRw);
    tables->Map(1, va + 0x1000, next, 0, kPermRw);
    for (uint64_t pa : {first, first + 0x40, first + 0xfc0, next})
      footprint.lines.push_back(pa >> 6);

    const Shape inside = kInsideWord[group % kInsideWord.size()];
    const Shape words  = kCrossing[group % kCrossing.size()];
    const Shape lines  = kCrossing[(group + 4) % kCrossing.size()];
    const Shape pages  = kCrossing[(group + 8) % kCrossing.size()];
    footprint.misaligned.push_back({va + 0x18 + inside.offset, inside.size});
    footprint.misaligned.push_back({va + 0x20 + words.offset, words.size});
    footprint.misaligned.push_back({va + 0x38 + lines.offset, lines.size});
    footprint.misaligned.push_back({va + 0xff8 + pages.offset, pages.size});

    const unsigned size = RandomSize(random);
    footprint.aligned.push_back({va, 8});
    footprint.aligned.push_back({va + 0x10 + random->Range(0, 8 / size - 1) * size, size});
    footprint.aligned.push_back({va + 0x50, 8});
    footprint.aligned.push_back({va + 0xfc0, 4});
    footprint.aligned.push_back({va + 0x1010, 8});
  }
  return footprint;
}

std::vector<ProgOp> MisalignTsoOps(Random* random, unsigned count,
                                   const MisalignFootprint& footprint,
                                   std::map<uint64_t, uint64_t>* counters) {
  std::vector<ProgOp> ops;
  for (unsigned i = 0; i < count; i++) {
    const bool      split    = random->Chance(0.5);
    const Location& location = random->Pick(split ? footprint.misaligned : footprint.aligned);
    uint64_t&       counter  = (*counters)[location.address];
    const uint64_t  limit    = split ? 255
                               : location.size >= 8 ? ~0ull
                                                    : (1ull << (8 * location.size)) - 1;
    const unsigned pick = static_cast<unsigned>(random->Range(0, 99));
    if (pick < 3) {
      ops.push_back(FenceOp());
    } else if (pick < 45 && counter < limit) {
      counter++;
      ops.push_back(StoreOp(location.address, location.size,
                            split ? ByteCounter(counter, location.size) : counter));
    } else {
      ops.push_back(LoadOp(location.address, location.size, random->Chance(0.3)));
    }
  }
  ops.push_back(FenceOp());
  return ops;
}

bool TestMisalignTso(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.single_reference = false;
  config.tso_check        = true;
  config.home             = RecallingHome();
  config.core.flush_rate  = 0.01;
  config.max_cycles       = 400000;
  config.slow_hits        = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  const auto footprint = MapMisalignFootprint(&random, &harness.Tables(), 11);
  harness.HomeNode().AddRecallLines(footprint.lines);

  // A second window maps every group again, so that half of the accesses go
  // through a synonym of both pages. Its choices draw from a generator of
  // their own, so the programs stay those of the seed.
  for (uint64_t group = 0; group < 11; group++)
    for (uint64_t page = 0; page < 2; page++) {
      const uint64_t va = kMapped + group * 0x2000 + page * 0x1000;
      const auto     pa = harness.Tables().Translate(Supervisor(), va, 8, false, false).pa;
      harness.Tables().Map(1, va + kSynonymOffset, pa, 0, kPermRw);
    }
  Random synonyms(run->seed * 7 + 3);

  std::map<uint64_t, uint64_t> counters;
  const unsigned               count = static_cast<unsigned>(1200 * run->scale);
  for (unsigned hart = 0; hart < 2; hart++) {
    auto ops = MisalignTsoOps(&random, count, footprint, &counters);
    for (auto& op : ops)
      if (op.kind != Kind::Fence && synonyms.Chance(0.5)) op.va += kSynonymOffset;
    harness.CoreOf(hart).SetProgram({MakePhase(Supervisor(), ops, harness.Tables())});
  }
  bool ok = harness.Run();
  CheckFaults(&harness, &report, 2);
  CheckSplitCommits(&harness, &report, 2, count / 4);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Faults of the second half
// ----------------------------------------------------------------------------

// Page crossings into a page that faults, by walk, by permission and by
// range, each followed by loads that show no byte was written
bool TestMisalignPageFault(TestRun* run) {
  Report      report;
  TestConfig  config = BaseConfig(run, 1);
  config.shadow      = true;
  Harness     harness(config, run->context, &report);
  Random      random(run->seed);
  PageTables& tables = harness.Tables();
  FillLines(&harness, &random, kMappedPa, 0x3000 / 64);

  // Readable first pages, each followed by a page of one fault kind
  const uint64_t unmapped = kMapped + 0x1000;
  const uint64_t readonly = kMapped + 0x3000;
  const uint64_t walk_bad = kMapped + 0x20'0000;
  const uint64_t top      = 0x0000'7fff'ffff'f000ull;
  tables.Map(1, kMapped, kMappedPa, 0, kPermRw);
  tables.Unmap(1, unmapped, 0);
  tables.Map(1, kMapped + 0x2000, kMappedPa + 0x1000, 0, kPermRw);
  tables.Map(1, readonly, kMappedPa + 0x2000, 0, kPermR | kPermA | kPermD);
  tables.Map(1, walk_bad - 0x1000, kMappedPa, 0, kPermRw);
  tables.MapAccessFault(1, walk_bad, 1);
  tables.Map(1, top, kMappedPa + 0x1000, 0, kPermRw);

  struct Case {
    uint64_t page_end;  // start of the faulting page
    uint8_t  load_cause;  // 0 when the load does not fault
    uint8_t  store_cause;
  };
  const std::vector<Case> cases = {
      {unmapped, kCauseLdPage, kCauseStPage},
      {readonly, 0, kCauseStPage},
      {walk_bad, kCauseLdAccess, kCauseStAccess},
      {top + 0x1000, kCauseLdPage, kCauseStPage},
  };

  std::vector<ProgOp>                     ops;
  std::vector<std::pair<size_t, uint8_t>> directed;  // position and cause
  for (unsigned round = 0; round < 2; round++)
    for (const Case& entry : cases)
      for (const Shape& shape : kCrossing) {
        const uint64_t va = entry.page_end - 8 + shape.offset;
        ops.push_back(LoadOp(va, shape.size, random.Chance(0.5)));
        directed.push_back({ops.size() - 1, entry.load_cause});
        ops.push_back(StoreOp(va, shape.size, RandomValue(&random)));
        directed.push_back({ops.size() - 1, entry.store_cause});
        ops.push_back(LoadOp(entry.page_end - 8, 8));
        if (entry.load_cause == 0) ops.push_back(LoadOp(entry.page_end, 8));
      }
  ops.push_back(FenceOp());

  // Bare mode: a second half past physical bit 55
  std::vector<ProgOp> bare;
  const uint64_t      limit = 0x0100'0000'0000'0000ull;
  for (const Shape& shape : kCrossing) {
    bare.push_back(LoadOp(limit - 8 + shape.offset, shape.size));
    bare.push_back(StoreOp(limit - 8 + shape.offset, shape.size, random.Next()));
  }
  bare.push_back(FenceOp());

  Phase translated = MakePhase(Supervisor(), ops, tables);
  Phase physical   = MakePhase(Bare(), bare, tables);

  // The expectations must be the faults of the second half
  if (kMisalignSplit) {
    for (const auto& [index, cause] : directed) {
      const ProgOp&  op     = translated.ops[index];
      const uint64_t second = (op.va | 7) + 1;
      const bool     right  = cause ? op.expect.valid && op.expect.cause == cause &&
                                          op.expect.tval == second
                                    : !op.expect.valid;
      if (!right)
        report.Fail(0, "expected outcome of " + Hex(op.va) + " is not cause " +
                           std::to_string(cause) + " at the second half " + Hex(second));
    }
    for (const ProgOp& op : physical.ops)
      if (op.kind != Kind::Fence && !(op.expect.valid && op.expect.tval == limit))
        report.Fail(0, "expected range fault of " + Hex(op.va) + " does not name " + Hex(limit));
  }
  harness.CoreOf(0).SetProgram({translated, physical});
  bool ok = harness.Run();
  CheckFaults(&harness, &report, 1);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Snoops, flushes and squashes between the halves
// ----------------------------------------------------------------------------

// Hart 0 runs split loads over line pairs while hart 1 writes the word of the
// second half first and then the word of the first half. An Inv of the second
// line is swept over the cycles after each split load issues.
bool RunMisalignSnoop(TestRun* run, bool first_line) {
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.single_reference = false;
  config.tso_check        = true;
  config.home.latency_min = 1;
  config.home.latency_max = 12;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  const unsigned        pairs = 6;
  std::vector<uint64_t> bases;
  std::vector<uint64_t> lines;
  for (unsigned pair = 0; pair < pairs; pair++) {
    const uint64_t base = kData + pair * kSetStride + 0x40;
    bases.push_back(base);
    lines.push_back(base >> 6);
    lines.push_back((base >> 6) + 1);
  }
  harness.HomeNode().AddRecallLines(lines);

  std::vector<ProgOp> reader, writer;
  const unsigned      count   = static_cast<unsigned>(400 * run->scale);
  uint32_t            counter = 0;
  for (unsigned i = 0; i < count; i++) {
    const uint64_t base = random.Pick(bases);
    reader.push_back(LoadOp(base + 0x3c, 8, random.Chance(0.3)));
    if (random.Chance(0.3)) reader.push_back(LoadOp(random.Pick(bases) + 0x3c, 4));
    counter++;
    writer.push_back(StoreOp(base + 0x40, 4, counter));
    writer.push_back(StoreOp(base + 0x3c, 4, counter));
    if (i % 8 == 0) writer.push_back(FenceOp());
  }
  reader.push_back(FenceOp());
  writer.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), reader, harness.Tables())});
  harness.CoreOf(1).SetProgram({MakePhase(Bare(), writer, harness.Tables())});

  Core&    core  = harness.CoreOf(0);
  Home&    home  = harness.HomeNode();
  uint64_t delay = 0;
  harness.SetCycleHook([&](uint64_t cycle) {
    delay = (delay + 1) % 11;
    for (const auto& [key, timing] : core.LoadTimings()) {
      if (timing.issue + 1 + delay != cycle) continue;
      const ProgOp& op = core.Phases()[key.first].ops[key.second];
      if (op.size != 8) continue;
      const uint64_t line = (first_line ? op.pa : op.pa + 4) >> 6;
      home.Recall(line, home.LineOwned(line) ? RecallKind::FwdGetM : RecallKind::InvSharers,
                  cycle);
    }
  });
  bool ok = harness.Run();

  // Without the split unit the loads fault before there is anything to recall
  if (kMisalignSplit && home.Recalls() < 20)
    report.Fail(harness.Cycle(), "fewer than 20 recalls were injected");
  CheckFaults(&harness, &report, 2);
  CheckSplitCommits(&harness, &report, 2, count / 2);
  std::printf("  reader squashes %llu\n",
              static_cast<unsigned long long>(core.Stats().squashes));
  return Finish(run, &harness, &report, ok);
}

// Split loads and stores, mostly misses, with frequent flushes from random
// younger instructions, and Inv of the first line to squash loads between
// their halves
bool TestMisalignFlush(TestRun* run) {
  Report     report;
  TestConfig config        = BaseConfig(run, 1);
  config.shadow            = true;
  config.core.flush_rate   = 0.05;
  config.home.latency_min  = 10;
  config.home.latency_max  = 40;
  config.home.recall_rate  = 0.03;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 256);

  std::vector<uint64_t> recall;
  for (unsigned line = 0; line < 256; line++) recall.push_back((kData >> 6) + line);
  harness.HomeNode().AddRecallLines(recall);

  std::vector<ProgOp> ops;
  const unsigned      count = static_cast<unsigned>(600 * run->scale);
  for (unsigned i = 0; i < count; i++) {
    const Shape    shape = random.Pick(kCrossing);
    const uint64_t word  = random.Chance(0.5) ? 7 : random.Range(0, 6);
    const uint64_t va    = kData + random.Range(0, 254) * 64 + word * 8 + shape.offset;
    if (random.Chance(0.35)) ops.push_back(StoreOp(va, shape.size, RandomValue(&random)));
    else ops.push_back(LoadOp(va, shape.size, random.Chance(0.5)));
  }
  ops.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), ops, harness.Tables())});

  Core&    core  = harness.CoreOf(0);
  Home&    home  = harness.HomeNode();
  uint64_t delay = 0;
  harness.SetCycleHook([&](uint64_t cycle) {
    delay = (delay + 1) % 13;
    for (const auto& [key, timing] : core.LoadTimings()) {
      if (timing.issue + 2 + delay != cycle) continue;
      const uint64_t line = core.Phases()[key.first].ops[key.second].pa >> 6;
      home.Recall(line, home.LineOwned(line) ? RecallKind::FwdGetS : RecallKind::InvSharers,
                  cycle);
    }
  });
  bool ok = harness.Run();
  std::printf("  flushes %llu, squashes %llu\n",
              static_cast<unsigned long long>(core.Stats().flushes),
              static_cast<unsigned long long>(core.Stats().squashes));
  if (core.Stats().flushes < 10) report.Fail(harness.Cycle(), "fewer than 10 flushes");
  if (kMisalignSplit && home.Recalls() < 20)
    report.Fail(harness.Cycle(), "fewer than 20 recalls were injected");
  CheckFaults(&harness, &report, 1);
  CheckSplitCommits(&harness, &report, 1, count / 4);
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Forwarding into both halves
// ----------------------------------------------------------------------------

// Two older stores, one under each half of a split load, at every issue
// offset. The load result must come before either store commits for the
// forwarding to count.
bool TestMisalignForward(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  struct Triple {
    size_t first;
    size_t second;
    size_t load;
  };
  std::vector<Triple> triples;
  std::vector<ProgOp> ops;
  uint64_t            line = 0;
  for (unsigned repeat = 0; repeat < 4; repeat++)
    for (const Shape& shape : kCrossing)
      for (int offset = 0; offset <= 4; offset += 2) {
        // Across words inside a line on even repeats, across lines on odd ones
        const uint64_t word = kData + 64 * line + (repeat % 2 ? 56 : 8 * random.Range(0, 6));
        line                = (line + 1) % 63;
        const uint64_t va   = word + shape.offset;
        const unsigned low  = 8 - shape.offset;
        const unsigned high = shape.size - low;

        // The widest aligned store inside each half
        const unsigned first_size  = low >= 4 && va % 4 == 0 ? 4 : low >= 2 && va % 2 == 0 ? 2 : 1;
        const unsigned second_size = high >= 4 ? 4 : high >= 2 ? 2 : 1;
        ProgOp first       = StoreOp(va, first_size, RandomValue(&random));
        ProgOp second      = StoreOp(word + 8, second_size, RandomValue(&random));
        first.issue_delay  = 1;
        first.data_delay   = 1 + offset;
        first.commit_delay = 30;
        second.issue_delay = 1 + offset;
        second.data_delay  = 1;
        ProgOp load        = LoadOp(va, shape.size, random.Chance(0.5));
        load.issue_delay   = 2 + offset;
        triples.push_back({ops.size(), ops.size() + 1, ops.size() + 2});
        ops.push_back(first);
        ops.push_back(second);
        ops.push_back(load);
      }
  ops.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  bool ok = harness.Run();

  unsigned    forwarded = 0;
  const auto& timing    = harness.CoreOf(0).LoadTimings();
  const auto  commits   = harness.CoreOf(0).CommitCycles();
  for (const auto& triple : triples) {
    const auto load  = timing.find({0, triple.load});
    const auto first = commits.find({0, triple.first});
    if (load == timing.end() || first == commits.end() || load->second.result == 0) continue;
    forwarded += load->second.result < first->second;
  }
  std::printf("  split loads returned before the older stores committed: %u of %zu\n", forwarded,
              triples.size());
  if (kMisalignSplit && forwarded < triples.size() / 2)
    report.Fail(harness.Cycle(), "too few split loads were forwarded from uncommitted stores");
  CheckFaults(&harness, &report, 1);
  return Finish(run, &harness, &report, ok);
}

const TestTable kMisalignTests({
    {"misalign_tso", TestMisalignTso},
    {"misalign_page_fault", TestMisalignPageFault},
    {"misalign_inv_second", [](TestRun* run) { return RunMisalignSnoop(run, false); }},
    {"misalign_inv_first", [](TestRun* run) { return RunMisalignSnoop(run, true); }},
    {"misalign_flush", TestMisalignFlush},
    {"misalign_forward", TestMisalignForward},
});

}  // namespace

}  // namespace lgh
