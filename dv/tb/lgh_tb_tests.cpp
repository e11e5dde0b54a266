// ----------------------------------------------------------------------------
// lgh_tb_tests.cpp
// Named top-level tests
// ----------------------------------------------------------------------------

#include "lgh_tb_tests.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "lgh_litmus.h"
#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"
#include "lgh_tb_tests_wp.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Single-hart basics
// ----------------------------------------------------------------------------

bool TestBasic(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  config.shadow     = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 8);

  std::vector<ProgOp> ops;
  for (unsigned size : {1u, 2u, 4u, 8u})
    for (unsigned offset = 0; offset < 8; offset += size) {
      const uint64_t va = kData + size * 64 + offset;
      ops.push_back(StoreOp(va, size, RandomValue(&random)));
      ops.push_back(LoadOp(va, size, false));
      ops.push_back(LoadOp(va, size, true));
      ops.push_back(LoadOp(va & ~7ull, 8, false));
    }
  const std::vector<uint64_t> lines = {kData, kData + 64, kData + 5 * 64};
  auto random_ops = RandomOps(&random, static_cast<unsigned>(300 * run->scale), lines, 0.35, 0.02);
  ops.insert(ops.end(), random_ops.begin(), random_ops.end());
  ops.push_back(FenceOp());

  harness.CoreOf(0).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  return Finish(run, &harness, &report, harness.Run());
}

// A store and a younger load to its bytes, at every issue offset
bool TestForward(TestRun* run) {
  Report     report;
  TestConfig config          = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  struct Pair {
    size_t store;
    size_t load;
  };
  std::vector<Pair>   pairs;
  std::vector<ProgOp> ops;
  uint64_t            address = kData;
  for (unsigned repeat = 0; repeat < 6; repeat++)
    for (int offset = 0; offset <= 4; offset++)
      for (int data_delay : {1, 2, 6}) {
        ProgOp store      = StoreOp(address + 8, 4, RandomValue(&random));
        store.issue_delay = 2;
        store.data_delay  = data_delay;
        ProgOp load       = LoadOp(address + 8, repeat % 2 ? 4 : 8, repeat % 3 == 0);
        load.issue_delay = 2 + offset;

        // Partial overlap across two older stores
        ProgOp older = StoreOp(address + 12, 2, RandomValue(&random));
        older.issue_delay = 1;
        older.data_delay  = 1;
        ops.push_back(older);
        pairs.push_back({ops.size(), ops.size() + 1});
        ops.push_back(store);
        ops.push_back(load);
        address += 64;
        if (address >= kData + 64 * 64) address = kData;
      }
  ops.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  bool ok = harness.Run();

  // Every offset must have been reached
  std::set<long> offsets;
  const auto&    timing = harness.CoreOf(0).LoadTimings();
  for (const auto& pair : pairs) {
    const auto store = timing.find({0, pair.store});
    const auto load  = timing.find({0, pair.load});
    if (store == timing.end() || load == timing.end()) continue;
    offsets.insert(static_cast<long>(load->second.issue) - static_cast<long>(store->second.issue));
  }
  for (long offset = 0; offset <= 4; offset++)
    if (!offsets.count(offset))
      report.Fail(harness.Cycle(), "forwarding offset " + std::to_string(offset) +
                                       " cycles was never reached");
  return Finish(run, &harness, &report, ok);
}

// A load issued in every cycle around the commit of an older store to its address
bool RunCommitRace(TestRun* run, bool rvwmo) {
  const Ctx  ctx    = rvwmo ? Rvwmo(Bare()) : Bare();
  Report     report;
  TestConfig config        = BaseConfig(run, 1);
  config.core.greedy       = true;
  config.core.issue_chance = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  // One phase per pair, so that both dispatch together into an empty ROB
  std::vector<Phase> phases;
  const int          commit_at = 14;
  for (unsigned repeat = 0; repeat < 3; repeat++)
    for (int offset = -5; offset <= 5; offset++) {
      const uint64_t va    = kData + random.Range(0, 15) * 64 + random.Range(0, 7) * 8;
      ProgOp         store = StoreOp(va, 8, RandomValue(&random));
      store.issue_delay    = 1;
      store.data_delay     = 1;
      store.commit_delay   = commit_at;
      ProgOp load          = LoadOp(va, 8);
      load.issue_delay     = commit_at + offset;
      phases.push_back(MakePhase(ctx, {store, load}, harness.Tables()));
    }
  phases.push_back(MakePhase(ctx, {FenceOp()}, harness.Tables()));
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  std::set<long> offsets;
  const auto     timing  = harness.CoreOf(0).LoadTimings();
  const auto     commits = harness.CoreOf(0).CommitCycles();
  for (size_t phase = 0; phase + 1 < phases.size(); phase++) {
    const auto commit = commits.find({phase, 0});
    const auto load   = timing.find({phase, 1});
    if (commit == commits.end() || load == timing.end()) continue;
    offsets.insert(static_cast<long>(load->second.issue) - static_cast<long>(commit->second));
  }
  std::string reached;
  for (long offset : offsets) reached += " " + std::to_string(offset);
  std::printf("  offsets from the store commit:%s\n", reached.c_str());
  for (long offset = -2; offset <= 2; offset++)
    if (!offsets.count(offset))
      report.Fail(harness.Cycle(), "load issue " + std::to_string(offset) +
                                       " cycles from the store commit was never reached");
  return Finish(run, &harness, &report, ok);
}

// A load that reads its value while the address of an older store to its
// bytes is still to come, with both committed as early as the core can
bool TestStoreAfterLoad(TestRun* run) {
  Report     report;
  TestConfig config         = BaseConfig(run, 1);
  config.core.greedy        = true;
  config.core.issue_chance  = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  // One phase per pair, so that both dispatch together into an empty ROB
  std::vector<Phase> phases;
  const int          load_at = 4;
  for (unsigned repeat = 0; repeat < 4; repeat++)
    for (int offset = 0; offset <= 6; offset++) {
      const uint64_t va    = kData + random.Range(0, 15) * 64 + random.Range(0, 7) * 8;
      ProgOp         store = StoreOp(va, 8, RandomValue(&random));
      store.issue_delay    = load_at + offset;
      store.data_delay     = 1;
      ProgOp load          = LoadOp(va, 8);
      load.issue_delay     = load_at;
      phases.push_back(MakePhase(Bare(), {store, load}, harness.Tables()));
    }
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  // Every offset of the store address after the load must have been reached
  std::set<long> offsets;
  const auto&    timing = harness.CoreOf(0).LoadTimings();
  for (size_t phase = 0; phase + 1 < phases.size(); phase++) {
    const auto store = timing.find({phase, 0});
    const auto load  = timing.find({phase, 1});
    if (store == timing.end() || load == timing.end()) continue;
    offsets.insert(static_cast<long>(store->second.issue) - static_cast<long>(load->second.issue));
  }
  for (long offset = 0; offset <= 4; offset++)
    if (!offsets.count(offset))
      report.Fail(harness.Cycle(), "store address " + std::to_string(offset) +
                                       " cycles after the load was never reached");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Translation
// ----------------------------------------------------------------------------

bool TestFaults(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  config.shadow = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  PageTables& tables = harness.Tables();
  FillLines(&harness, &random, kMappedPa, 64);

  // One page of each kind
  const uint64_t good     = kMapped;
  const uint64_t unmapped = kMapped + 0x1000;
  const uint64_t access   = kMapped + 0x20'0000;
  const uint64_t readonly = kMapped + 0x3000;
  const uint64_t no_a     = kMapped + 0x4000;
  const uint64_t no_d     = kMapped + 0x5000;
  const uint64_t write_only = kMapped + 0x6000;
  const uint64_t mega     = kMapped + 0x40'0000;
  const uint64_t giga     = 0x0000'8000'0000ull;
  const uint64_t bad_mega = kMapped + 0x60'0000;
  tables.Map(1, good, kMappedPa, 0, kPermRw);
  tables.Unmap(1, unmapped, 0);
  tables.MapAccessFault(1, access, 1);
  tables.Map(1, readonly, kMappedPa + 0x1000, 0, kPermR | kPermA | kPermD);
  tables.Map(1, no_a, kMappedPa + 0x2000, 0, kPermR | kPermW | kPermD);
  tables.Map(1, no_d, kMappedPa + 0x3000, 0, kPermR | kPermW | kPermA);
  tables.SetRawPte(1, write_only, 0, ((kMappedPa + 0x4000) >> 12 << 10) | 0x5 | (kPermA << 1));
  tables.Map(1, mega, kMappedPa + 0x20'0000, 1, kPermRw);
  tables.Map(1, giga, 0x1'4000'0000ull, 2, kPermRw);
  tables.Map(1, bad_mega, kMappedPa + 0x1000, 1, kPermRw);
  for (uint64_t line = 0; line < 8; line++)
    harness.InitMemory(0x1'4000'0000ull + 0x1234'0000 + line * 8, 8, random.Next());

  const std::vector<uint64_t> pages = {good,  unmapped, access, readonly, no_a, no_d,
                                       write_only, mega, giga + 0x1234'0000, bad_mega,
                                       0x0000'8000'0000'0000ull, 0xffff'0000'0000'0000ull};
  std::vector<ProgOp> ops;
  for (unsigned i = 0; i < static_cast<unsigned>(240 * run->scale); i++) {
    const uint64_t page   = random.Pick(pages);
    const unsigned size   = RandomSize(&random);
    const uint64_t va     = page + random.Range(0, 511) / size * size;
    if (random.Chance(0.5)) ops.push_back(StoreOp(va, size, RandomValue(&random)));
    else ops.push_back(LoadOp(va, size, random.Chance(0.5)));
    if (random.Chance(0.05)) ops.push_back(FenceOp());
  }
  ops.push_back(FenceOp());

  // Bare mode faults on physical bits 63:56
  std::vector<ProgOp> bare;
  for (unsigned i = 0; i < 40; i++) {
    const uint64_t va = random.Chance(0.5) ? kData + random.Range(0, 63) * 8
                                           : (1ull << (56 + random.Range(0, 7))) | kData;
    if (random.Chance(0.5)) bare.push_back(StoreOp(va, 8, random.Next()));
    else bare.push_back(LoadOp(va, 8));
  }
  bare.push_back(FenceOp());

  harness.CoreOf(0).SetProgram({MakePhase(Supervisor(), ops, tables),
                                MakePhase(Bare(), bare, tables)});
  return Finish(run, &harness, &report, harness.Run());
}

// Every combination of privilege, SUM, MXR and leaf permissions
bool TestPermissions(TestRun* run) {
  Report      report;
  TestConfig  config = BaseConfig(run, 1);
  Harness     harness(config, run->context, &report);
  Random      random(run->seed);
  PageTables& tables = harness.Tables();
  FillLines(&harness, &random, kMappedPa, 20 * 64);

  const std::vector<uint8_t> leaves = {kPermR, kPermR | kPermW, kPermX, kPermR | kPermX,
                                       kPermR | kPermW | kPermX};
  std::vector<uint64_t> pages;
  for (unsigned user = 0; user < 2; user++)
    for (size_t i = 0; i < leaves.size(); i++) {
      const uint64_t page = kMapped + pages.size() * 0x1000;
      const uint8_t  perm = leaves[i] | kPermA | kPermD | (user ? kPermU : 0);
      tables.Map(1, page, kMappedPa + pages.size() * 0x1000, 0, perm);
      pages.push_back(page);
    }

  std::vector<Phase> phases;
  for (uint8_t priv : {kPrivU, kPrivS})
    for (bool sum : {false, true})
      for (bool mxr : {false, true}) {
        Ctx ctx  = Supervisor();
        ctx.priv = priv;
        ctx.sum  = sum;
        ctx.mxr  = mxr;
        std::vector<ProgOp> ops;
        for (uint64_t page : pages) {
          ops.push_back(LoadOp(page + 8 * random.Range(0, 63), 8));
          ops.push_back(StoreOp(page + 8 * random.Range(0, 63), 8, random.Next()));
          ops.push_back(LoadOp(page + 8 * random.Range(0, 63), 4, true));
        }
        ops.push_back(FenceOp());
        phases.push_back(MakePhase(ctx, ops, tables));
      }

  // Machine mode with Sv48 set, and S-mode in bare mode, are not translated
  Ctx machine  = Supervisor();
  machine.priv = kPrivM;
  Ctx bare     = Supervisor();
  bare.sv48    = false;
  for (const Ctx& ctx : {machine, bare}) {
    std::vector<ProgOp> ops;
    for (unsigned i = 0; i < 20; i++) {
      const uint64_t va = kData + 8 * random.Range(0, 127);
      ops.push_back(random.Chance(0.5) ? LoadOp(va, 8) : StoreOp(va, 8, random.Next()));
    }
    ops.push_back(FenceOp());
    phases.push_back(MakePhase(ctx, ops, tables));
  }
  FillLines(&harness, &random, kData, 16);
  harness.CoreOf(0).SetProgram(phases);
  return Finish(run, &harness, &report, harness.Run());
}

// PTE change, SFENCE.VMA and an access to the page
bool RunSfence(TestRun* run, bool rvwmo) {
  const Ctx   ctx    = rvwmo ? Rvwmo(Supervisor()) : Supervisor();
  Report      report;
  TestConfig  config = BaseConfig(run, 1);
  config.shadow = true;
  Harness     harness(config, run->context, &report);
  Random      random(run->seed);
  PageTables& tables = harness.Tables();
  FillLines(&harness, &random, kMappedPa, 24 * 64);

  std::vector<Phase> phases;
  unsigned           variant = 0;
  for (unsigned round = 0; round < 12; round++) {
    const uint64_t page   = kMapped + round * 0x1000;
    const uint64_t old_pa = kMappedPa + round * 0x2000;
    const uint64_t new_pa = old_pa + 0x1000;

    tables.Map(1, page, old_pa, 0, kPermRw);
    std::vector<ProgOp> warm;
    for (unsigned i = 0; i < 4; i++) warm.push_back(LoadOp(page + 8 * random.Range(0, 63), 8));
    warm.push_back(StoreOp(page + 8 * random.Range(0, 63), 8, random.Next()));
    warm.push_back(FenceOp());
    Phase first  = MakePhase(ctx, warm, tables);
    first.before = [&tables, page, old_pa]() { tables.Map(1, page, old_pa, 0, kPermRw); };
    phases.push_back(first);

    // The new mapping is in place before the SFENCE.VMA is dispatched
    tables.Map(1, page, new_pa, 0, kPermRw);
    const bool by_va   = variant % 3 == 1;
    const bool by_asid = variant % 3 == 2;
    variant++;
    std::vector<ProgOp> after = {SfenceOp(page + 0x10, by_va, 1, by_asid)};
    for (unsigned i = 0; i < 6; i++) {
      const uint64_t va = page + 8 * random.Range(0, 63);
      after.push_back(random.Chance(0.3) ? StoreOp(va, 8, random.Next()) : LoadOp(va, 8));
    }
    after.push_back(FenceOp());
    Phase second  = MakePhase(ctx, after, tables);
    second.before = [&tables, page, new_pa]() { tables.Map(1, page, new_pa, 0, kPermRw); };
    phases.push_back(second);
  }
  harness.CoreOf(0).SetProgram(phases);
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Queues and fences
// ----------------------------------------------------------------------------

bool TestSqFull(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  std::vector<ProgOp> ops;
  for (unsigned round = 0; round < 3; round++) {
    ProgOp first       = StoreOp(kData + 8 * random.Range(0, 511), 8, random.Next());
    first.commit_delay = 300;
    ops.push_back(first);
    uint64_t youngest = 0;
    for (unsigned i = 1; i < kSqEntries + 2; i++) {
      youngest = kData + 8 * random.Range(0, 511);
      ops.push_back(StoreOp(youngest, 8, random.Next()));
    }
    ops.push_back(LoadOp(youngest, 8));
    ops.push_back(LoadOp(youngest + 4, 4, true));
    ops.push_back(FenceOp());
  }
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  return Finish(run, &harness, &report, harness.Run());
}

bool TestLqFull(TestRun* run) {
  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.rob_limit       = 120;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  std::vector<ProgOp> ops;
  for (unsigned round = 0; round < 3; round++) {
    ProgOp first       = LoadOp(kData + 8 * random.Range(0, 511), 8);
    first.commit_delay = 300;
    ops.push_back(first);
    for (unsigned i = 1; i < kLqEntries + 4; i++) {
      const uint64_t va = kData + 8 * random.Range(0, 511);
      ops.push_back(random.Chance(0.1) ? StoreOp(va, 8, random.Next()) : LoadOp(va, 8));
    }
    ops.push_back(FenceOp());
  }
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  return Finish(run, &harness, &report, harness.Run());
}

// Stores to more lines than the store buffer holds, all misses, then FENCE
std::vector<ProgOp> FenceBurst(Random* random, uint64_t base, unsigned rounds,
                               std::map<uint64_t, uint64_t>* values) {
  std::vector<ProgOp> ops;
  for (unsigned round = 0; round < rounds; round++) {
    std::vector<uint64_t> addresses;
    for (unsigned i = 0; i < 20; i++) {
      const uint64_t va = base + (round * 20 + i) * 64 * 3 + 8 * random->Range(0, 7);
      uint64_t       value;
      do value = random->Next() | 1; while (values && values->count(value));
      if (values) (*values)[value] = va;
      ops.push_back(StoreOp(va, 8, value));
      addresses.push_back(va);
    }
    ops.push_back(FenceOp());
    for (uint64_t va : addresses) ops.push_back(LoadOp(va, 8));
  }
  ops.push_back(FenceOp());
  return ops;
}

bool TestFenceFullSb(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  config.home.latency_min = 10;
  config.home.latency_max = 40;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), FenceBurst(&random, kData, 4, nullptr),
                                          harness.Tables())});
  return Finish(run, &harness, &report, harness.Run());
}

bool TestFenceFullSb4(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 4);
  config.single_reference = false;
  config.tso_check        = true;
  config.home.latency_min = 10;
  config.home.latency_max = 40;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  std::map<uint64_t, uint64_t> values;
  for (unsigned hart = 0; hart < 4; hart++) {
    auto ops = FenceBurst(&random, kData + hart * 0x10'0000, 3, &values);
    // A shared line read by every hart
    for (unsigned other = 0; other < 4; other++) ops.push_back(LoadOp(kData + other * 0x10'0000, 8));
    ops.push_back(FenceOp());
    harness.CoreOf(hart).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  }
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Snoop races
// ----------------------------------------------------------------------------

// Recalls at random cycles against loads reading the same lines
bool RunInvRace(TestRun* run, bool rvwmo) {
  const Ctx  ctx           = rvwmo ? Rvwmo(Bare()) : Bare();
  Report     report;
  TestConfig config        = BaseConfig(run, 1);
  config.home.recall_rate  = 0.15;
  config.home.stray_rate   = 0.03;
  config.home.latency_min  = 1;
  config.home.latency_max  = 8;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 4);
  const std::vector<uint64_t> lines = {kData, kData + 64, kData + 128, kData + 192};
  harness.HomeNode().AddRecallLines({kData >> 6, (kData >> 6) + 1, (kData >> 6) + 2,
                                     (kData >> 6) + 3});
  auto ops = RandomOps(&random, static_cast<unsigned>(1500 * run->scale), lines, 0.15, 0.01);
  ops.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(ctx, ops, harness.Tables())});

  // Sweep a recall of a loaded line over the cycles after the load issues
  Core&    core  = harness.CoreOf(0);
  Home&    home  = harness.HomeNode();
  uint64_t delay = 0;
  harness.SetCycleHook([&](uint64_t cycle) {
    delay = (delay + 1) % 7;
    for (const auto& [key, timing] : core.LoadTimings()) {
      if (timing.issue + delay != cycle) continue;
      const ProgOp& op   = core.Phases()[key.first].ops[key.second];
      const uint64_t line = op.pa >> 6;
      const RecallKind kind = home.LineOwned(line)
                                  ? (random.Chance(0.5) ? RecallKind::FwdGetM : RecallKind::FwdGetS)
                                  : RecallKind::InvSharers;
      home.Recall(line, kind, cycle);
    }
  });
  bool ok = harness.Run();
  if (harness.HomeNode().Recalls() < 20)
    report.Fail(harness.Cycle(), "fewer than 20 recalls were injected");
  return Finish(run, &harness, &report, ok);
}

// Another hart writes the old value back; squash must follow the address
bool TestAba(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.single_reference = false;
  config.home.recall_rate = 0.05;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  const uint64_t x = kData, y = kData + kSetStride;
  harness.HomeNode().AddRecallLines({y >> 6});
  harness.InitMemory(x, 8, 0x1111);

  std::vector<ProgOp> reader, writer;
  for (unsigned i = 0; i < static_cast<unsigned>(300 * run->scale); i++) {
    ProgOp slow = LoadOp(y, 8);
    reader.push_back(slow);
    ProgOp fast = LoadOp(x, 8);
    reader.push_back(fast);
    writer.push_back(StoreOp(x, 8, 0x2222));
    writer.push_back(StoreOp(x, 8, 0x1111));
    if (i % 4 == 0) writer.push_back(FenceOp());
  }
  reader.push_back(FenceOp());
  writer.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), reader, harness.Tables())});
  harness.CoreOf(1).SetProgram({MakePhase(Bare(), writer, harness.Tables())});
  bool ok = harness.Run();

  // Every value read of x must be one of the two written
  for (const auto& op : harness.CoreOf(0).Committed())
    if (op.kind == OpKind::Load && op.address == x && op.read_value != 0x1111 &&
        op.read_value != 0x2222)
      report.Fail(harness.Cycle(), "load of x returned " + Hex(op.read_value));
  if (harness.CoreOf(0).Stats().squashes == 0)
    report.Fail(harness.Cycle(), "no load of the reader was ever squashed");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Litmus tests
// ----------------------------------------------------------------------------

bool RunLitmus(TestRun* run, const std::string& name, unsigned iterations) {
  const LitmusTest& test  = FindLitmus(name);
  const unsigned    harts = static_cast<unsigned>(test.harts.size());
  Report            report;
  TestConfig        config  = BaseConfig(run, harts);
  config.single_reference   = false;
  config.phase_skew_max     = 40;
  config.core.issue_delay_max = 6;
  config.home.latency_min   = 1;
  config.home.latency_max   = 10;
  Harness           harness(config, run->context, &report);
  Random            random(run->seed);
  iterations = static_cast<unsigned>(iterations * run->scale);

  // Fresh zeroed lines every iteration; even iterations warm them first
  std::vector<std::vector<uint64_t>> addresses;
  std::vector<std::vector<Phase>>    phases(harts);
  std::vector<size_t>                litmus_phase;
  for (unsigned iteration = 0; iteration < iterations; iteration++) {
    std::vector<uint64_t> locations;
    for (size_t loc = 0; loc < test.locations.size(); loc++)
      locations.push_back(kData + (iteration * 8 + loc * 2 + random.Range(0, 1)) * 64 +
                          8 * random.Range(0, 7));
    addresses.push_back(locations);
    const Program program = ToProgram(test, locations);
    const bool    warm    = iteration % 2 == 0;
    for (unsigned hart = 0; hart < harts; hart++) {
      if (warm) {
        std::vector<ProgOp> ops;
        for (uint64_t address : locations) ops.push_back(LoadOp(address, 8));
        ops.push_back(FenceOp());
        phases[hart].push_back(MakePhase(Bare(), ops, harness.Tables(), true));
      }
      std::vector<ProgOp> ops;
      for (const Instr& instr : program.harts[hart]) {
        ProgOp op;
        switch (instr.kind) {
          case OpKind::Load:  op = LoadOp(instr.address, instr.size, instr.sign_extend, instr.dest); break;
          case OpKind::Store: op = StoreOp(instr.address, instr.size, instr.value); break;
          case OpKind::Fence: op = FenceOp(); break;
          case OpKind::Amo:
            op = AtomicOp(Kind::Amo, instr.address, instr.size, instr.value,
                          static_cast<uint8_t>(instr.amo), instr.dest);
            break;
          case OpKind::Lr: op = AtomicOp(Kind::Lr, instr.address, instr.size, 0, 0, instr.dest); break;
          case OpKind::Sc:
            op = AtomicOp(Kind::Sc, instr.address, instr.size, instr.value, 0, instr.dest);
            break;
        }
        ops.push_back(op);
      }
      ops.push_back(FenceOp());
      if (hart == 0) litmus_phase.push_back(phases[hart].size());
      phases[hart].push_back(MakePhase(Bare(), ops, harness.Tables(), true));
    }
  }
  for (unsigned hart = 0; hart < harts; hart++) harness.CoreOf(hart).SetProgram(phases[hart]);
  bool ok = harness.Run();

  unsigned                     hits = 0;
  std::map<std::string, unsigned> seen;
  if (ok) {
    for (unsigned iteration = 0; iteration < iterations; iteration++) {
      Outcome outcome = EmptyOutcome(test);
      for (unsigned hart = 0; hart < harts; hart++) {
        const auto& registers = harness.CoreOf(hart).Registers();
        for (size_t reg = 0; reg < outcome.registers[hart].size(); reg++) {
          const auto found = registers.find({litmus_phase[iteration], static_cast<int>(reg)});
          if (found != registers.end()) outcome.registers[hart][reg] = found->second;
        }
      }
      const Program program = ToProgram(test, addresses[iteration]);
      for (size_t w = 0; w < program.watch.size(); w++)
        outcome.memory[w] = harness.HomeNode().ReadMemory(program.watch[w].address,
                                                          program.watch[w].size);
      seen[ToString(outcome)]++;
      if (test.condition.Matches(outcome)) hits++;
      if (!TsoAllows(test, outcome, true))
        report.Fail(harness.Cycle(), name + " iteration " + std::to_string(iteration) +
                                         " shows an outcome TSO forbids: " + ToString(outcome));
    }
    if (test.must_observe && hits == 0)
      report.Fail(harness.Cycle(), name + ": the outcome " + ToString(test, test.condition) +
                                       " never appeared in " + std::to_string(iterations) +
                                       " iterations");
  }
  std::printf("  %s: %u of %u iterations match %s\n", name.c_str(), hits, iterations,
              ToString(test, test.condition).c_str());
  for (const auto& [text, count] : seen) std::printf("    %5u  %s\n", count, text.c_str());
  return Finish(run, &harness, &report, ok);
}


bool TestReset(TestRun* run) {
  Report     report;
  TestConfig config        = BaseConfig(run, 1);
  config.shadow = true;
  config.home.recall_rate  = 0.02;
  config.core.check_values = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 16);

  // Traffic that the reset cuts off
  const std::vector<uint64_t> before_lines = {kData, kData + 64, kData + kSetStride};
  harness.HomeNode().AddRecallLines({kData >> 6});
  auto before = RandomOps(&random, 4000, before_lines, 0.4, 0.02);
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), before, harness.Tables())});
  for (const auto& access : RegisterChecks()) harness.QueueRegister(access);

  const uint64_t region = kData + 0x10'0000;
  harness.ScheduleReset(700 + random.Range(0, 200), [&]() {
    harness.RestartReference();
    FillLines(&harness, &random, region, 4);
    std::vector<ProgOp> after;
    for (unsigned i = 0; i < 4; i++) after.push_back(LoadOp(region + i * 64, 8));
    auto rest = RandomOps(&random, 300, {region, region + 64, region + 128}, 0.35, 0.02);
    after.insert(after.end(), rest.begin(), rest.end());
    after.push_back(FenceOp());
    harness.CoreOf(0).SetProgram({MakePhase(Bare(), after, harness.Tables())});
    for (const auto& access : RegisterChecks()) harness.QueueRegister(access);
  });
  bool ok = harness.Run();
  if (harness.FirstCycleChecks() < 2)
    report.Fail(harness.Cycle(), "the reset in mid-traffic was not applied");
  return Finish(run, &harness, &report, ok);
}

bool TestRegisters(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  config.shadow     = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 1);
  const uint64_t         feature  = FeatureReset();
  const uint64_t         control  = ControlReset();
  const uint64_t         slow_off = control | kControlFastOff;
  std::vector<RegAccess> accesses = {
      Read(0x00, feature),      Read(0x08, control),
      Write(0x08, 0),           Read(0x08, 0),
      Write(0x08, ~0ull),       Read(0x08, slow_off),
      Write(0x08, 0x10),        Read(0x08, 0x10),
      Write(0x08, control),     Read(0x08, control),
      Write(0x00, 0),           Read(0x00, feature),
      Read(0x10, 0),            Read(0x18, 0),
      Read(0x20, 0),            Read(0x28, 0),
      Write(0x20, 0xf0),        Read(0x20, 0),
      Bad(false, 0x04),         Bad(true, 0x09),
      Read(0x80, 0),            Bad(false, 0xf8),
      Read(0x88, 0),            Write(0x88, ~0ull),
      Read(0x88, 0),            Bad(false, 0x8c),
      Bad(false, 0x90),         Read(0x08, control),
      Write(0x08, slow_off),    Read(0x08, slow_off),
  };

  // Hits on distinct words of one line, counted from a clear after the miss
  // that brought it. Every hit is counted with the fast path off, and none
  // with it on, because the install wrote the µtag of the same virtual page.
  constexpr unsigned  kHits = 7;
  std::vector<ProgOp> hits;
  for (unsigned word = 0; word < kHits; word++) hits.push_back(LoadOp(kData + 8 * word, 8));
  harness.CoreOf(0).SetProgram({
      Registers(&harness, accesses),
      MakePhase(Bare(), {LoadOp(kData + 56, 8)}, harness.Tables()),
      Registers(&harness, {Write(0x88, ~0ull), Read(0x88, 0)}),
      MakePhase(Bare(), hits, harness.Tables()),
      Registers(&harness, {Read(0x88, kHits), Read(0x88, kHits), Write(0x88, 0x2),
                           Read(0x88, kHits & ~0x2ull), Write(0x88, ~0ull), Read(0x88, 0),
                           Write(0x08, control), Read(0x08, control)}),
      MakePhase(Bare(), hits, harness.Tables()),
      Registers(&harness, {Read(0x88, 0), Read(0x08, control)}),
  });
  return Finish(run, &harness, &report, harness.Run());
}

// A single-bit data error injected into the next update-pipe write is
// corrected without effect on any value and logged as corrected
bool TestEcc(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 4);

  std::vector<ProgOp> ops;
  for (unsigned pass = 0; pass < 3; pass++) {
    for (unsigned word = 0; word < 32; word++) ops.push_back(LoadOp(kData + 8 * word, 8));
    ops.push_back(StoreOp(kData + 8 * random.Range(0, 31), 8, random.Next()));
    ops.push_back(FenceOp());
  }
  const bool ecc     = (kFeatureBits & 4) != 0;
  Phase      traffic = MakePhase(Bare(), ops, harness.Tables());
  Phase      check   = MakePhase(Bare(), {FenceOp()}, harness.Tables());
  check.before       = [&harness, ecc]() {
    harness.QueueRegister(Read(0x20, 0));
    harness.QueueRegister(Read(0x10, ecc ? 0x1 : 0x0, 0xf));
  };
  harness.QueueRegister(Write(0x20, 0x1));
  harness.CoreOf(0).SetProgram({traffic, check});
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Atomics and misaligned accesses
// ----------------------------------------------------------------------------

bool TestAtomics(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 4);

  std::vector<ProgOp> ops;
  for (unsigned amo = 0; amo <= 8; amo++)
    for (unsigned size : {4u, 8u}) {
      const uint64_t va = kData + 8 * random.Range(0, 31) + (size == 4 ? 4 * random.Range(0, 1) : 0);
      ops.push_back(StoreOp(va, size, RandomValue(&random)));
      ops.push_back(AtomicOp(Kind::Amo, va, size, RandomValue(&random), static_cast<uint8_t>(amo)));
      ops.push_back(LoadOp(va, size, true));
    }
  for (unsigned i = 0; i < 8; i++) {
    const uint64_t va = kData + 8 * random.Range(0, 31);
    ops.push_back(AtomicOp(Kind::Lr, va, 8, 0));
    ops.push_back(AtomicOp(Kind::Sc, va, 8, random.Next()));
    ops.push_back(LoadOp(va, 8));
    ops.push_back(AtomicOp(Kind::Sc, va, 8, random.Next()));
  }
  ops.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Snoop hold-off at its limits
// ----------------------------------------------------------------------------

// The first snoop of hart 0 to a line that arrived at or after a cycle, or
// nullptr with a failure
const SnoopRecord* SnoopAfter(Harness& harness, Report* report, uint64_t line, uint64_t after) {
  const SnoopRecord* found = FindSnoop(harness, report, line, after);
  if (!found) return nullptr;
  std::printf("  snoop %s answered %llu cycles after it arrived, held %u cycles by the "
              "reservation\n",
              Hex(line << 6).c_str(),
              static_cast<unsigned long long>(found->answered - found->arrived), found->lr_hold);
  if (found->answered - found->arrived > kSnoopBound)
    report->Fail(harness.Cycle(), "snoop answered " +
                                      std::to_string(found->answered - found->arrived) +
                                      " cycles after it arrived, bound " +
                                      std::to_string(kSnoopBound));
  return found;
}

// An SC that commits long after a snoop reached its reserved line. The
// reservation holds the snoop for at most 32 cycles, and the SC fails.
bool TestLrHoldLimit(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 8);
  const uint64_t va   = kData + 0x80 + 8 * random.Range(0, 7);
  const uint64_t line = va >> 6;
  Home&          home = harness.HomeNode();
  Core&          core = harness.CoreOf(0);

  constexpr size_t kLrPhase = 1;
  ProgOp sc       = AtomicOp(Kind::Sc, va, 8, random.Next());
  sc.commit_delay = 300;
  core.SetProgram({MakePhase(Bare(), {LoadOp(va, 8), FenceOp()}, harness.Tables()),
                   MakePhase(Bare(), {AtomicOp(Kind::Lr, va, 8, 0), sc, LoadOp(va, 8), FenceOp()},
                             harness.Tables())});

  // Recall the line a few cycles after the LR has completed
  uint64_t lr_done = 0, snooped = 0;
  const uint64_t delay = random.Range(0, 6);
  harness.SetCycleHook([&](uint64_t cycle) {
    if (snooped || core.PhaseIndex() != kLrPhase) return;
    if (!lr_done) {
      const auto cycles = core.CommitCycles();
      if (cycles.count({kLrPhase, 0})) lr_done = cycle;
      return;
    }
    if (cycle < lr_done + delay) return;
    const RecallKind kind = home.LineOwned(line) ? RecallKind::FwdGetM : RecallKind::InvSharers;
    if (home.Recall(line, kind, cycle)) snooped = cycle;
  });
  bool ok = harness.Run();

  if (!snooped) {
    report.Fail(harness.Cycle(), "the reserved line was never snooped");
    return Finish(run, &harness, &report, false);
  }
  const SnoopRecord* snoop = SnoopAfter(harness, &report, line, snooped);
  const auto         sc_at = core.CommitCycles().find({kLrPhase, 1});
  bool               failed_sc = false;
  for (const auto& op : core.Committed())
    if (op.kind == OpKind::Sc) failed_sc = !op.sc_success;
  if (snoop) {
    run->measures.push_back("lr_hold_limit " + std::to_string(snoop->lr_hold));
    run->measures.push_back("lr_hold_snoop_latency " +
                            std::to_string(snoop->answered - snoop->arrived));
    if (snoop->lr_hold == 0)
      report.Fail(harness.Cycle(), "the reservation never held the snoop");
    if (snoop->lr_hold > kLrHoldBound)
      report.Fail(harness.Cycle(), "reservation held the snoop " + std::to_string(snoop->lr_hold) +
                                       " cycles, bound " + std::to_string(kLrHoldBound));
    if (sc_at == core.CommitCycles().end() || sc_at->second <= snoop->arrived + kLrHoldBound)
      report.Fail(harness.Cycle(), "the SC completed within the hold limit, so the limit was "
                                   "not reached");
  }
  if (!failed_sc) report.Fail(harness.Cycle(), "the SC after the held snoop succeeded");
  return Finish(run, &harness, &report, ok);
}

// An AMO on a line in S sends an Upgrade, and an Inv of the line reaches the
// block before the home serves it, so the Upgrade is answered with data. The
// InvAck must come within the snoop bound and the AMO must return the
// reference value.
bool TestAmoUpgradeInv(TestRun* run) {
  Report     report;
  TestConfig config = UpgradeRaceConfig(run);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 8);
  const unsigned size = random.Chance(0.5) ? 8 : 4;
  const uint64_t va   = kData + 0xc0 + size * random.Range(0, 64 / size - 1);
  const uint64_t line = va >> 6;
  const uint8_t  amo  = static_cast<uint8_t>(random.Range(0, 8));
  Home&          home = harness.HomeNode();
  Core&          core = harness.CoreOf(0);

  // The owner is downgraded to S before the AMO
  bool  shared    = false;
  Phase downgrade = Downgrade(&harness, line, [&shared](bool granted) { shared = granted; });
  core.SetProgram({MakePhase(Bare(), {LoadOp(va, size), FenceOp()}, harness.Tables()),
                   downgrade,
                   MakePhase(Bare(),
                             {AtomicOp(Kind::Amo, va, size, RandomValue(&random), amo),
                              LoadOp(va, size, true), FenceOp()},
                             harness.Tables())});

  // Inv as soon as the Upgrade reaches the home
  uint64_t invalidated = 0;
  size_t   upgrade     = ~size_t(0);
  harness.SetCycleHook([&](uint64_t cycle) {
    if (!invalidated) InvalidateUpgrade(home, line, cycle, &upgrade, &invalidated);
  });
  bool ok = harness.Run();

  if (!shared) report.Fail(harness.Cycle(), "the home refused the downgrade to S");
  if (upgrade == ~size_t(0)) {
    report.Fail(harness.Cycle(), "the AMO on the S line sent no Upgrade");
  } else if (!invalidated) {
    report.Fail(harness.Cycle(), "no Inv was sent while the Upgrade was open");
  } else {
    const SnoopRecord* snoop = SnoopAfter(harness, &report, line, invalidated);
    if (snoop && snoop->answer != kInvAck)
      report.Fail(harness.Cycle(), "Inv during the Upgrade not answered with InvAck");
    if (snoop) run->measures.push_back("amo_upgrade_inv_latency " +
                                       std::to_string(snoop->answered - snoop->arrived));
  }
  bool performed = false;
  for (const auto& op : core.Committed()) performed |= op.kind == OpKind::Amo;
  if (!performed) report.Fail(harness.Cycle(), "the AMO never completed");
  return Finish(run, &harness, &report, ok);
}

bool TestMisaligned(TestRun* run) {
  Report      report;
  TestConfig  config = BaseConfig(run, 1);
  Harness     harness(config, run->context, &report);
  Random      random(run->seed);
  PageTables& tables = harness.Tables();
  FillLines(&harness, &random, kMappedPa, 130);
  tables.Map(1, kMapped, kMappedPa, 0, kPermRw);
  tables.Map(1, kMapped + 0x1000, kMappedPa + 0x1000, 0, kPermRw);
  tables.Unmap(1, kMapped + 0x2000, 0);

  std::vector<ProgOp> ops;
  for (unsigned i = 0; i < 120; i++) {
    const unsigned size = 1u << random.Range(1, 3);
    uint64_t       va;
    switch (random.Range(0, 2)) {
      case 0:  va = kMapped + 64 * random.Range(1, 62) - random.Range(1, size - 1); break;
      case 1:  va = kMapped + 0x1000 - random.Range(1, size - 1); break;
      default: va = kMapped + 0x2000 - random.Range(1, size - 1); break;
    }
    if (random.Chance(0.4)) ops.push_back(StoreOp(va, size, RandomValue(&random)));
    else ops.push_back(LoadOp(va, size, random.Chance(0.5)));
  }
  ops.push_back(FenceOp());
  harness.CoreOf(0).SetProgram({MakePhase(Supervisor(), ops, tables)});
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Measurements
// ----------------------------------------------------------------------------

// Issue to result of a split load whose halves both hit
constexpr unsigned kSplitLoadCycles = 10;

// Each sample is a phase of its own, so that its load is alone in the pipes.
// Stores are ready one cycle after dispatch and their loads follow well after
// the store pipe, so that every byte is found without a replay. The home
// answers no sooner than kOwnerLatency cycles, which keeps a committed store
// to a line that is not present waiting in the SB while its load executes.
bool TestLoadToUse(TestRun* run) {
  constexpr unsigned kSamples      = 8;
  constexpr unsigned kOwnerLatency = 40;
  constexpr uint64_t kLine         = 64;
  const uint64_t     pair          = kData + 8 * kLine;
  const uint64_t     other         = SameMicroTag(pair);
  const uint64_t     queued        = kData + 32 * kLine;  // never present
  const uint64_t     buffered      = kData + 48 * kLine;  // never present
  const uint64_t     page_a        = kMapped;
  const uint64_t     page_b        = kMapped + 0x1000;

  Report     report;
  TestConfig config           = BaseConfig(run, 1);
  config.core.dispatch_chance = 1.0;
  config.core.issue_chance    = 1.0;
  config.core.commit_chance   = 1.0;
  config.register_chance      = 1.0;
  config.home.latency_min     = kOwnerLatency;
  config.home.latency_max     = kOwnerLatency + 8;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  FillLines(&harness, &random, other, 1);
  FillLines(&harness, &random, kMappedPa, 64);
  harness.Tables().Map(1, page_a, kMappedPa, 0, kPermRw);
  harness.Tables().Map(1, page_b, kMappedPa, 0, kPermRw);
  if (MicroTag(page_a) == MicroTag(page_b) || MicroTag(pair) != MicroTag(other))
    report.Fail(0, "synonym or pair hashes not as planned");

  // Lines 0 to 7 held in M, the pair installed in order, page A installed
  // through its own address and page B in the DTLB
  std::vector<Phase> phases = {Registers(&harness, {Write(kRegControl, QuietFastControl(false))})};
  std::vector<ProgOp> warm;
  for (unsigned line = 0; line < 8; line++)
    warm.push_back(StoreOp(kData + line * kLine, 8, random.Next()));
  warm.push_back(FenceOp());
  phases.push_back(MakePhase(Bare(), warm, harness.Tables()));
  phases.push_back(MakePhase(Bare(), {LoadOp(pair, 8), FenceOp()}, harness.Tables()));
  phases.push_back(MakePhase(Bare(), {LoadOp(other, 8), FenceOp()}, harness.Tables()));
  warm.clear();
  for (unsigned line = 0; line < 8; line++) warm.push_back(LoadOp(page_a + line * kLine, 8));
  warm.push_back(LoadOp(page_b + 63 * kLine, 8));
  warm.push_back(FenceOp());
  phases.push_back(MakePhase(Supervisor(), warm, harness.Tables()));

  // Samples
  struct Sample {
    size_t phase;
    size_t index;
  };
  std::map<std::string, std::vector<Sample>> samples;
  auto add = [&](const std::string& name, const Ctx& ctx, std::vector<ProgOp> ops) {
    samples[name].push_back({phases.size(), ops.size() - 1});
    ops.push_back(FenceOp());
    phases.push_back(MakePhase(ctx, ops, harness.Tables()));
  };
  auto load = [](uint64_t va, unsigned size, int delay) {
    ProgOp op      = LoadOp(va, size);
    op.issue_delay = delay;
    return op;
  };
  auto store = [&random](uint64_t va, unsigned size, int commit) {
    ProgOp op       = StoreOp(va, size, random.Next());
    op.issue_delay  = 1;
    op.data_delay   = 1;
    op.commit_delay = commit;
    return op;
  };

  for (unsigned i = 0; i < kSamples; i++) {
    const uint64_t line = page_a + i * kLine;
    const uint64_t word = 8 * random.Range(0, 7);
    add("no_prediction", Supervisor(), {load(page_b + (line - page_a) + word, 8, 1)});
    add("corrected", Supervisor(), {load(page_b + (line - page_a) + word, 8, 1)});
  }
  for (unsigned i = 0; i < kSamples; i++) {
    const uint64_t word = 8 * random.Range(0, 7);
    add("hit", Bare(), {load(kData + i * kLine + word, 8, 1)});
    add("other_way", Bare(), {load((i % 2 ? other : pair) + word, 8, 1)});
    const uint64_t in_sq = queued + i * kLine + word;
    const uint64_t in_sb = buffered + i * kLine + word;
    const uint64_t mixed = kData + i * kLine + word;
    add("forward_sq", Bare(), {store(in_sq, 8, 30), load(in_sq, 8, 10)});
    add("forward_sb", Bare(), {store(in_sb, 8, -1), load(in_sb, 8, 12)});
    add("forward_mixed", Bare(), {store(mixed, 4, 30), load(mixed, 8, 10)});
    if (kMisalignSplit) add("split", Bare(), {load(kData + 63 - random.Range(0, 6), 8, 1)});
  }

  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  const Core&                           core = harness.CoreOf(0);
  const std::map<std::string, unsigned> expect = {
      {"hit", 3},        {"forward_sq", 3},    {"forward_sb", 3}, {"forward_mixed", 3},
      {"other_way", 4},  {"no_prediction", 4}, {"corrected", 3},  {"split", kSplitLoadCycles}};
  // Each forward_sb store has committed ahead of its load, and no grant can
  // have reached its line before the load's result
  for (const Sample& sample : samples["forward_sb"]) {
    const auto found = core.LoadTimings().find({sample.phase, sample.index});
    if (found == core.LoadTimings().end()) continue;
    const auto&          timing = found->second;
    const auto           commit = core.CommitCycles().find({sample.phase, 0});
    const uint64_t       line   = core.Phases()[sample.phase].ops[0].pa >> 6;
    const RequestRecord* owner  = FirstRequest(harness, 0, line, {kGetM, kUpgrade});
    if (commit == core.CommitCycles().end() || commit->second >= timing.issue)
      report.Fail(timing.issue, "forward_sb load of phase " + std::to_string(sample.phase) +
                                    " issued before its store committed");
    if (!owner || owner->cycle + kOwnerLatency <= timing.result)
      report.Fail(timing.issue, "forward_sb store of phase " + std::to_string(sample.phase) +
                                    " may have drained before its load");
  }

  for (const auto& [name, list] : samples) {
    unsigned best = ~0u;
    for (const Sample& sample : list) {
      const auto found = core.LoadTimings().find({sample.phase, sample.index});
      if (found == core.LoadTimings().end() || found->second.result == 0) {
        report.Fail(harness.Cycle(), name + " sample in phase " + std::to_string(sample.phase) +
                                         " has no result");
        continue;
      }
      const auto&    timing = found->second;
      const unsigned cycles = static_cast<unsigned>(timing.result - timing.issue);
      best                  = std::min(best, cycles);
      const bool split = name == "split";
      if (split ? cycles > kSplitLoadCycles : cycles != expect.at(name))
        report.Fail(timing.result, name + " load of phase " + std::to_string(sample.phase) +
                                       " returned in cycle " + std::to_string(cycles) +
                                       (split ? ", target at most " : ", expected ") +
                                       std::to_string(expect.at(name)));
    }
    run->measures.push_back("load_to_use_" + name + " " + std::to_string(best));
  }
  const size_t cases = kMisalignSplit ? expect.size() : expect.size() - 1;
  if (samples.size() != cases) report.Fail(harness.Cycle(), "a load-to-use case has no sample");
  return Finish(run, &harness, &report, ok);
}

bool TestThroughput(TestRun* run) { return RunThroughput(run, false); }

bool TestSlowHome(TestRun* run) {
  HomeConfig home;
  home.credit_delay_max = 40;
  home.putack_delay_min = 30;
  home.putack_delay_max = 90;
  home.get_depth        = 2;
  home.put_depth        = 2;
  home.wb_credits       = 1;
  home.compack_credits  = 1;
  home.recall_rate      = 0.02;
  return RunTso(run, 2, 14, 700, false, false, home);
}

}  // namespace

// ----------------------------------------------------------------------------
// Options
// ----------------------------------------------------------------------------

bool ProbeFeatures(TestRun* run) {
  Report     report;
  TestConfig config;
  config.seed = run->seed;
  Harness        harness(config, run->context, &report);
  const uint64_t feature = harness.ReadRegister(0x00);
  if (feature == ~0ull || (feature >> 32) != 0x4c474831ull) {
    std::printf("  FEATURE read failed: %s\n", Hex(feature).c_str());
    return false;
  }
  kFeatureBits   = feature & 0xf;
  kMisalignSplit = (kFeatureBits & 8) != 0;
  const char* names[4] = {"store-set predictor", "prefetcher", "ECC", "misaligned split"};
  for (unsigned bit = 0; bit < 4; bit++)
    if ((kSelected >> bit & 1) && !(kFeatureBits >> bit & 1))
      std::printf("NOTE option selected but not built: %s\n", names[bit]);
  if (kFeatureBits & ~kSelected) {
    std::printf("  FEATURE %s claims an option the build does not select\n", Hex(feature).c_str());
    return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Table
// ----------------------------------------------------------------------------

namespace {

// Entries of other files, gathered during static initialization
std::vector<TestEntry>& AddedTests() {
  static std::vector<TestEntry> added;
  return added;
}

}  // namespace

TestTable::TestTable(std::vector<TestEntry> entries) {
  auto& added = AddedTests();
  added.insert(added.end(), entries.begin(), entries.end());
}

const std::vector<TestEntry>& Tests() {
  static const std::vector<TestEntry> tests = [] {
    std::vector<TestEntry> all = {
        {"basic", TestBasic},
        {"forward", TestForward},
        {"commit_race", [](TestRun* run) { return RunCommitRace(run, false); }},
        {"commit_race_wmo", [](TestRun* run) { return RunCommitRace(run, true); }},
        {"store_after_load", TestStoreAfterLoad},
        {"faults", TestFaults},
        {"permissions", TestPermissions},
        {"sfence", [](TestRun* run) { return RunSfence(run, false); }},
        {"sfence_wmo", [](TestRun* run) { return RunSfence(run, true); }},
        {"sq_full", TestSqFull},
        {"lq_full", TestLqFull},
        {"fence_full_sb", TestFenceFullSb},
        {"fence_full_sb_4", TestFenceFullSb4},
        {"inv_race", [](TestRun* run) { return RunInvRace(run, false); }},
        {"inv_race_wmo", [](TestRun* run) { return RunInvRace(run, true); }},
        {"aba", TestAba},
        {"litmus_mp", [](TestRun* run) { return RunLitmus(run, "MP", 200); }},
        {"litmus_sb", [](TestRun* run) { return RunLitmus(run, "SB", 300); }},
        {"litmus_iriw", [](TestRun* run) { return RunLitmus(run, "IRIW", 150); }},
        {"litmus_2p2w", [](TestRun* run) { return RunLitmus(run, "2+2W", 200); }},
        {"litmus_corr", [](TestRun* run) { return RunLitmus(run, "CoRR", 200); }},
        {"litmus_wrc", [](TestRun* run) { return RunLitmus(run, "WRC", 150); }},
        {"litmus_sb_fences", [](TestRun* run) { return RunLitmus(run, "SB+fences", 150); }},
        {"litmus_amo", [](TestRun* run) { return RunLitmus(run, "AMO-add", 100); }},
        {"litmus_lrsc", [](TestRun* run) { return RunLitmus(run, "LR-SC", 100); }},
        {"tso_random_2", [](TestRun* run) { return RunTso(run, 2, 12, 1200, true, false, RecallingHome(), true); }},
        {"tso_random_4", [](TestRun* run) { return RunTso(run, 4, 10, 800, true, false, RecallingHome(), true); }},
        {"tso_atomics", [](TestRun* run) { return RunTso(run, 3, 10, 600, false, true, RecallingHome()); }},
        {"slow_home", TestSlowHome},
        {"reset_mid", TestReset},
        {"registers", TestRegisters},
        {"ecc_correct", TestEcc},
        {"atomics", TestAtomics},
        {"lr_hold_limit", TestLrHoldLimit},
        {"amo_upgrade_inv", TestAmoUpgradeInv},
        {"misaligned", TestMisaligned},
        {"measure_load_to_use", TestLoadToUse},
        {"measure_throughput", TestThroughput},
    };
    all.insert(all.end(), AddedTests().begin(), AddedTests().end());
    return all;
  }();
  return tests;
}

}  // namespace lgh
