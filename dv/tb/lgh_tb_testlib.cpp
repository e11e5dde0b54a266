// ----------------------------------------------------------------------------
// lgh_tb_testlib.cpp
// Helpers shared by the top-level test files
// ----------------------------------------------------------------------------

#include "lgh_tb_testlib.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <stdexcept>
#include <string>

#include "verilated.h"

namespace lgh {

uint64_t kFeatureBits   = 0;
bool     kMisalignSplit = false;

Ctx Bare() { return Ctx{}; }

Ctx Rvwmo(Ctx ctx) {
  ctx.rvwmo = true;
  return ctx;
}

Ctx Supervisor(uint16_t asid) {
  Ctx ctx;
  ctx.priv = kPrivS;
  ctx.sv48 = true;
  ctx.asid = asid;
  return ctx;
}

// ----------------------------------------------------------------------------
// Operations
// ----------------------------------------------------------------------------

ProgOp LoadOp(uint64_t va, unsigned size, bool sign, int dest) {
  ProgOp op;
  op.kind = Kind::Load;
  op.va   = va;
  op.size = size;
  op.sign = sign;
  op.dest = dest;
  return op;
}

ProgOp StoreOp(uint64_t va, unsigned size, uint64_t data) {
  ProgOp op;
  op.kind = Kind::Store;
  op.va   = va;
  op.size = size;
  op.data = data;
  return op;
}

ProgOp FenceOp() { return ProgOp{}; }

ProgOp FenceOp(uint8_t pred, uint8_t succ) {
  ProgOp op;
  op.fence_pred = pred;
  op.fence_succ = succ;
  return op;
}

ProgOp FenceTsoOp() {
  ProgOp op;
  op.fence_fm = kFenceFmTso;
  return op;
}

ProgOp RandomFence(Random* random) {
  constexpr uint8_t kRw = kFenceR | kFenceW;
  switch (random->Range(0, 6)) {
    case 0:  return FenceOp(kRw, kRw);
    case 1:  return FenceTsoOp();
    case 2:  return FenceOp(kFenceW, kFenceR);
    case 3:  return FenceOp(kFenceR, kFenceR);
    case 4:  return FenceOp(kFenceW, kFenceW);
    case 5:  return FenceOp(kFenceR, kRw);
    default: return FenceOp(static_cast<uint8_t>(random->Range(0, 15)),
                            static_cast<uint8_t>(random->Range(0, 15)));
  }
}

ProgOp AtomicOp(Kind kind, uint64_t va, unsigned size, uint64_t data, uint8_t amo, int dest) {
  ProgOp op;
  op.kind = kind;
  op.va   = va;
  op.size = size;
  op.data = data;
  op.amo  = amo;
  op.dest = dest;
  return op;
}

ProgOp CasOp(uint64_t va, unsigned size, uint64_t compare, uint64_t swap, int dest,
             uint64_t compare_hi, uint64_t swap_hi, int dest_hi) {
  ProgOp op;
  op.kind    = Kind::Cas;
  op.va      = va;
  op.size    = size;
  op.cmp     = compare;
  op.cmp_hi  = compare_hi;
  op.data    = swap;
  op.data_hi = swap_hi;
  op.dest    = dest;
  op.dest_hi = dest_hi;
  return op;
}

ProgOp SfenceOp(uint64_t va, bool by_va, uint16_t asid, bool by_asid) {
  ProgOp op;
  op.kind        = Kind::Sfence;
  op.va          = va;
  op.size        = 8;
  op.data        = asid;
  op.sfence_va   = by_va;
  op.sfence_asid = by_asid;
  return op;
}

bool StoreLike(Kind kind) {
  return kind == Kind::Store || kind == Kind::Amo || kind == Kind::Sc || kind == Kind::Cas;
}

// Expected physical address and fault of every operation of a phase
void Resolve(Phase* phase, const PageTables& tables) {
  for (auto& op : phase->ops) {
    if (op.kind == Kind::Fence || op.kind == Kind::Sfence) continue;
    const bool split = kMisalignSplit && (op.kind == Kind::Load || op.kind == Kind::Store);
    const auto xlat  = tables.Translate(phase->ctx, op.va, op.size, StoreLike(op.kind), split);
    op.expect        = xlat.exc;
    op.pa            = xlat.pa;
    op.pa_second     = xlat.pa_second;
  }
}

Phase MakePhase(const Ctx& ctx, std::vector<ProgOp> ops, const PageTables& tables, bool sync) {
  Phase phase;
  phase.ctx  = ctx;
  phase.ops  = std::move(ops);
  phase.sync = sync;
  Resolve(&phase, tables);
  return phase;
}

unsigned RandomSize(Random* random) { return 1u << random->Range(0, 3); }

uint64_t RandomValue(Random* random) {
  switch (random->Range(0, 3)) {
    case 0:  return random->Next() | 0x8080'8080'8080'8080ull;
    case 1:  return random->Next() & 0x7f7f'7f7f'7f7f'7f7full;
    default: return random->Next();
  }
}

// Random single-hart traffic over a few lines, sizes aligned
std::vector<ProgOp> RandomOps(Random* random, unsigned count, const std::vector<uint64_t>& lines,
                              double store_share, double fence_share) {
  std::vector<ProgOp> ops;
  for (unsigned i = 0; i < count; i++) {
    const unsigned size = RandomSize(random);
    const uint64_t va   = random->Pick(lines) + random->Range(0, 63) / size * size;
    const double   pick = static_cast<double>(random->Range(0, 999)) / 1000.0;
    if (pick < fence_share) ops.push_back(FenceOp());
    else if (pick < fence_share + store_share) ops.push_back(StoreOp(va, size, RandomValue(random)));
    else ops.push_back(LoadOp(va, size, random->Chance(0.5)));
  }
  return ops;
}

void FillLines(Harness* harness, Random* random, uint64_t pa, unsigned lines) {
  for (unsigned i = 0; i < lines * 8; i++) harness->InitMemory(pa + i * 8, 8, random->Next());
}

// ----------------------------------------------------------------------------
// Running and reporting
// ----------------------------------------------------------------------------

bool Finish(TestRun* run, Harness* harness, Report* report, bool ok) {
  CheckStorePorts(harness, report);
  ok = ok && report->Ok();
  if (!harness->SlowHits().empty()) ReportSlowHits(run, harness);
  std::printf("  cycles %llu, snoops %llu, max snoop latency %u, recalls %llu\n",
              static_cast<unsigned long long>(harness->Cycle()),
              static_cast<unsigned long long>(harness->HomeNode().Snoops()),
              harness->HomeNode().MaxSnoopLatency(),
              static_cast<unsigned long long>(harness->HomeNode().Recalls()));
  const StorePortUse use = StorePorts(harness);
  if (kStorePipes > 1)
    std::printf("  store ports: issued %llu/%llu, data %llu/%llu, dual issue %llu (older on "
                "port 0 %llu, on port 1 %llu), dual data %llu\n",
                static_cast<unsigned long long>(use.issued[0]),
                static_cast<unsigned long long>(use.issued[kStorePipes - 1]),
                static_cast<unsigned long long>(use.data[0]),
                static_cast<unsigned long long>(use.data[kStorePipes - 1]),
                static_cast<unsigned long long>(use.dual),
                static_cast<unsigned long long>(use.older_port0),
                static_cast<unsigned long long>(use.older_port1),
                static_cast<unsigned long long>(use.dual_data));
  for (const auto& line : report->Messages()) std::printf("  %s\n", line.c_str());
  return ok;
}

// WP_SLOW against the load results that the cores took, per hart and in sum
void ReportSlowHits(TestRun* run, Harness* harness) {
  uint64_t    slow    = 0;
  uint64_t    results = 0;
  std::string harts;
  for (unsigned hart = 0; hart < harness->SlowHits().size(); hart++) {
    const uint64_t hits  = harness->SlowHits()[hart];
    const uint64_t taken = harness->CoreOf(hart).Stats().results;
    slow += hits;
    results += taken;
    harts += " " + std::to_string(hits) + "/" + std::to_string(taken);
  }
  std::printf("  slow hits %llu of %llu load results, per hart%s\n",
              static_cast<unsigned long long>(slow), static_cast<unsigned long long>(results),
              harts.c_str());
  run->measures.push_back("slow_hits " + std::to_string(slow));
  run->measures.push_back("load_results " + std::to_string(results));

  // Loads whose last issue returned in cycle 3 or 4, which are the hits that
  // needed no replay
  uint64_t in_three = 0;
  uint64_t in_four  = 0;
  for (unsigned hart = 0; hart < harness->SlowHits().size(); hart++) {
    for (const auto& [key, timing] : harness->CoreOf(hart).LoadTimings()) {
      if (timing.result == 0) continue;
      in_three += timing.result - timing.issue == 3;
      in_four += timing.result - timing.issue == 4;
    }
  }
  run->measures.push_back("results_cycle3 " + std::to_string(in_three));
  run->measures.push_back("results_cycle4 " + std::to_string(in_four));
}

TestConfig BaseConfig(TestRun* run, unsigned harts) {
  TestConfig config;
  config.harts      = harts;
  config.seed       = run->seed;
  config.core.trace = run->trace;
  StorePortArgs(run, &config.core);
  return config;
}

void StorePortArgs(TestRun* run, CoreConfig* core) {
  const std::string port1 = run->context->commandArgsPlusMatch("store_port1=");
  if (!port1.empty()) core->store_port1 = port1.back() != '0';
  const std::string dual = run->context->commandArgsPlusMatch("dual_store_rate=");
  if (!dual.empty()) core->dual_store_rate = std::atof(dual.c_str() + dual.find('=') + 1);
}

// ----------------------------------------------------------------------------
// Store pipes
// ----------------------------------------------------------------------------

StorePortUse StorePorts(Harness* harness) {
  StorePortUse use;
  for (unsigned hart = 0; hart < harness->Config().harts; hart++) {
    const CoreStats& stats = harness->CoreOf(hart).Stats();
    for (unsigned port = 0; port < kStorePipes; port++) {
      use.issued[port] += stats.stores_issued[port];
      use.data[port] += stats.data_sent[port];
    }
    use.dual += stats.dual_issue;
    use.older_port0 += stats.dual_older_port0;
    use.older_port1 += stats.dual_older_port1;
    use.dual_data += stats.dual_data;
    use.directed += stats.directed_ports;
  }
  return use;
}

// The chooser puts an operation without a directed port on either port with
// equal chance, so a long run that never used port 1, or never saw one of
// the age orders, points at the model or the harness, not at chance
bool CheckStorePorts(Harness* harness, Report* report) {
  const CoreConfig&  core = harness->Config().core;
  const StorePortUse use  = StorePorts(harness);
  if (kStorePipes < 2 || !core.store_port1 || use.directed > 0) return true;

  constexpr unsigned last  = kStorePipes - 1;
  uint64_t           total = 0;
  for (uint64_t issued : use.issued) total += issued;
  bool ok = true;
  if (total >= kPortSample && use.issued[last] == 0) {
    report->Fail(harness->Cycle(), std::to_string(total) + " store-address issues, none on port 1");
    ok = false;
  }
  if (total >= kPortSample && use.data[last] == 0) {
    report->Fail(harness->Cycle(), "no store data on data port 1");
    ok = false;
  }
  if (use.dual >= kDualSample && (use.older_port0 == 0 || use.older_port1 == 0)) {
    report->Fail(harness->Cycle(), std::to_string(use.dual) +
                                       " dual store issues, the older operation always on port " +
                                       (use.older_port0 ? "0" : "1"));
    ok = false;
  }
  return ok;
}

// ----------------------------------------------------------------------------
// Random multi-hart TSO runs
// ----------------------------------------------------------------------------

Footprint SameSetFootprint(Random* random, unsigned lines) {
  Footprint footprint;
  for (unsigned line = 0; line < lines; line++) {
    const uint64_t base = kData + line * kSetStride;
    footprint.lines.push_back(base >> 6);
    for (unsigned word = 0; word < 8; word += 2) {
      const unsigned size = RandomSize(random);
      footprint.locations.push_back({base + word * 8 + random->Range(0, 8 / size - 1) * size, size});
    }
  }
  return footprint;
}

std::vector<ProgOp> TsoOps(Random* random, unsigned count, const Footprint& footprint,
                           std::map<uint64_t, uint64_t>* counters, bool atomics) {
  std::vector<ProgOp> ops;
  for (unsigned i = 0; i < count; i++) {
    const Location& location = random->Pick(footprint.locations);
    const uint64_t  limit    = location.size >= 8 ? ~0ull : (1ull << (8 * location.size)) - 1;
    uint64_t&       counter  = (*counters)[location.address];
    const unsigned  pick     = static_cast<unsigned>(random->Range(0, 99));
    const bool      fresh    = counter < limit;
    const bool      wide     = location.size >= 4;
    if (pick < 4) {
      ops.push_back(FenceOp());
    } else if (pick < 45 && fresh) {
      ops.push_back(StoreOp(location.address, location.size, ++counter));
    } else if (atomics && wide && pick < 52 && fresh) {
      ops.push_back(AtomicOp(Kind::Amo, location.address, location.size, ++counter, 0));
    } else if (atomics && wide && pick < 56 && fresh) {
      ops.push_back(AtomicOp(Kind::Lr, location.address, location.size, 0));
      ops.push_back(AtomicOp(Kind::Sc, location.address, location.size, ++counter));
    } else {
      ops.push_back(LoadOp(location.address, location.size, random->Chance(0.3)));
    }
  }
  ops.push_back(FenceOp());
  return ops;
}

bool RunTso(TestRun* run, unsigned harts, unsigned lines, unsigned count, bool translate,
            bool atomics, const HomeConfig& home, bool aliases) {
  Report     report;
  TestConfig config       = BaseConfig(run, harts);
  config.single_reference = false;
  config.tso_check        = true;
  config.home             = home;
  config.core.flush_rate  = 0.01;
  config.max_cycles       = 400000;
  config.slow_hits        = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Footprint  footprint = SameSetFootprint(&random, lines);
  harness.HomeNode().AddRecallLines(footprint.lines);

  // Identity map through 2 MiB leaves when translated
  Ctx ctx = Bare();
  if (translate) {
    ctx = Supervisor();
    for (uint64_t mega = 0; mega < 4; mega++)
      harness.Tables().Map(1, kData + mega * 0x20'0000, kData + mega * 0x20'0000, 1, kPermRw);
  }
  // Aliases draw from a generator of their own, so the programs stay those
  // of the seed
  Random   alias_random(run->seed * 7 + 3);
  AliasMap alias_map;
  if (aliases) {
    ctx       = Supervisor();
    alias_map = MapAliases(&harness.Tables(), &alias_random, footprint.lines);
  }
  std::map<uint64_t, uint64_t> counters;
  for (unsigned hart = 0; hart < harts; hart++) {
    const auto ops = TsoOps(&random, static_cast<unsigned>(count * run->scale), footprint,
                            &counters, atomics);
    harness.CoreOf(hart).SetProgram(
        aliases ? AliasedPhases(alias_map, &alias_random, ctx, ops, harness.Tables())
                : std::vector<Phase>{MakePhase(ctx, ops, harness.Tables())});
  }
  bool ok = harness.Run();
  run->measures.push_back("snoop_latency_max_" + std::to_string(harts) + "hart " +
                          std::to_string(harness.HomeNode().MaxSnoopLatency()));
  if (kStorePipes > 1) {
    const StorePortUse use = StorePorts(&harness);
    run->measures.push_back("store_port1_issues_" + std::to_string(harts) + "hart " +
                            std::to_string(use.issued[kStorePipes - 1]));
    run->measures.push_back("store_dual_older_port0_" + std::to_string(harts) + "hart " +
                            std::to_string(use.older_port0));
    run->measures.push_back("store_dual_older_port1_" + std::to_string(harts) + "hart " +
                            std::to_string(use.older_port1));
  }
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Synonyms and ASID reuse
// ----------------------------------------------------------------------------

// Virtual pages are drawn from VA[44:12] at random, so that their µtag hashes
// differ in every field
AliasMap MapAliases(PageTables* tables, Random* random, const std::vector<uint64_t>& lines) {
  std::vector<uint64_t> physical;
  for (uint64_t line : lines) {
    const uint64_t page = (line << 6) & ~0xfffull;
    if (std::find(physical.begin(), physical.end(), page) == physical.end())
      physical.push_back(page);
  }
  std::set<uint64_t>    taken;
  std::vector<uint64_t> virtual_pages;
  while (virtual_pages.size() < physical.size() * kAliasSynonyms) {
    const uint64_t page = random->Range(1ull << 32, (1ull << 33) - 1) << 12;
    if (taken.insert(page).second) virtual_pages.push_back(page);
  }

  AliasMap map;
  for (unsigned index = 0; index < kAliasAsids; index++) {
    const uint16_t asid = static_cast<uint16_t>(1 + index);
    map.asids.push_back(asid);
    for (size_t page = 0; page < virtual_pages.size(); page++) {
      const uint64_t target = physical[(page + index) % physical.size()];
      tables->Map(asid, virtual_pages[page], target, 0, kPermRw);
      map.pages[{asid, target}].push_back(virtual_pages[page]);
    }
  }
  return map;
}

// A cut never falls between an LR and its SC
std::vector<Phase> AliasedPhases(const AliasMap& map, Random* random, Ctx ctx,
                                 const std::vector<ProgOp>& ops, const PageTables& tables) {
  std::vector<Phase> phases;
  size_t             next = 0;
  uint16_t           last = 0;
  for (unsigned phase = 0; phase < kAliasPhases && next < ops.size(); phase++) {
    size_t end = phase + 1 == kAliasPhases ? ops.size() : next + ops.size() / kAliasPhases;
    end        = std::min(end, ops.size());
    while (end < ops.size() && end > next && ops[end - 1].kind == Kind::Lr) end++;

    uint16_t asid = random->Pick(map.asids);
    if (asid == last) asid = map.asids[(asid - map.asids[0] + 1) % map.asids.size()];
    last     = asid;
    ctx.asid = asid;

    std::vector<ProgOp> chunk(ops.begin() + static_cast<std::ptrdiff_t>(next),
                              ops.begin() + static_cast<std::ptrdiff_t>(end));
    std::vector<uint64_t> physical;
    for (auto& op : chunk) {
      physical.push_back(op.va);
      if (op.kind == Kind::Fence || op.kind == Kind::Sfence) continue;
      const auto& synonyms = map.pages.at({asid, op.va & ~0xfffull});
      op.va                = random->Pick(synonyms) | (op.va & 0xfff);
    }
    phases.push_back(MakePhase(ctx, chunk, tables));
    for (size_t i = 0; i < chunk.size(); i++) {
      const ProgOp& op = phases.back().ops[i];
      if (op.kind != Kind::Fence && (op.expect.valid || op.pa != physical[i]))
        throw std::logic_error("synonym " + Hex(op.va) + " of ASID " + std::to_string(asid) +
                               " translates to " + Hex(op.pa) + ", not " + Hex(physical[i]));
    }
    next = end;
  }
  return phases;
}

HomeConfig RecallingHome() {
  HomeConfig home;
  home.recall_rate = 0.02;
  home.stray_rate  = 0.01;
  return home;
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

uint64_t ControlReset() {
  return (kFeatureBits >> 1 & 1) | (kFeatureBits & 1) << 1 | (kFeatureBits & 4) | 8;
}

RegAccess Read(uint8_t address, uint64_t expect, uint64_t mask) {
  return {{false, address, 0}, true, expect, false, mask};
}

RegAccess Write(uint8_t address, uint64_t data) { return {{true, address, data}, false, 0, false}; }

RegAccess Bad(bool write, uint8_t address) { return {{write, address, 0}, true, 0, true}; }

RegAccess Capture(uint8_t address, std::function<void(uint64_t)> on_data) {
  RegAccess access = {{false, address, 0}, false, 0, false};
  access.on_data   = std::move(on_data);
  return access;
}

RegAccess Capture(uint8_t address, uint64_t* value) {
  return Capture(address, [value](uint64_t data) { *value = data; });
}

ProgOp Settle(size_t accesses) {
  ProgOp fence       = FenceOp();
  fence.commit_delay = static_cast<int>(30 + 6 * accesses);
  return fence;
}

Phase Registers(Harness* harness, std::vector<RegAccess> accesses, std::function<void()> also) {
  Phase phase  = MakePhase(Bare(), {Settle(accesses.size())}, harness->Tables());
  phase.before = [harness, accesses, also]() {
    if (also) also();
    for (const auto& access : accesses) harness->QueueRegister(access);
  };
  return phase;
}

// Zabha, Zacas, the RVWMO mode and way prediction are in every build, and
// bit 7 follows the store pipes of the build
uint64_t FeatureReset() {
  return (0x4c474831ull << 32) | 0x100 | (kStorePipes > 1 ? 0x80 : 0) | 0x70 | kFeatureBits;
}

std::vector<RegAccess> RegisterChecks() {
  return {Read(kRegFeature, FeatureReset()), Read(kRegControl, ControlReset())};
}

// ----------------------------------------------------------------------------
// Error registers and injections
// ----------------------------------------------------------------------------

bool EccBuilt() { return (kFeatureBits & 4) != 0; }

unsigned CodePosition(unsigned bit) {
  for (unsigned position = 3;; position++)
    if (position & (position - 1))
      if (bit-- == 0) return position;
}

uint64_t DataSyndrome(unsigned bit) { return 0x80 | CodePosition(bit); }

uint64_t CheckSyndrome(unsigned check, unsigned overall) {
  return check == overall ? 0x80 : 0x80 | (1u << check);
}

uint64_t QuietControl() { return ControlReset() & ~kControlPrefetch; }

RegAccess Arm(uint64_t array, uint64_t check_flips) {
  return Write(kRegEccInject, 1 | array << 1 | check_flips << 8);
}

// Two flipped tag bits leave the overall parity intact
LostLine PickLost(Random* random, uint64_t pa) {
  const unsigned low  = static_cast<unsigned>(random->Range(0, kTagBits - 2));
  const unsigned high = static_cast<unsigned>(random->Range(low + 1, kTagBits - 1));
  return {pa, 1ull << low | 1ull << high, CodePosition(low) ^ CodePosition(high)};
}

// The tag is PA[55:12]
uint64_t StoredLine(uint64_t pa, uint64_t flips) { return (pa ^ flips << 12) & ~63ull; }

Phase Quiet(Harness* harness) { return Registers(harness, {Write(kRegControl, QuietControl())}); }

Phase After(Harness* harness, std::vector<RegAccess> accesses, std::vector<ProgOp> ops) {
  ops.insert(ops.begin(), Settle(accesses.size()));
  Phase phase  = MakePhase(Bare(), ops, harness->Tables());
  phase.before = [harness, accesses]() {
    for (const auto& access : accesses) harness->QueueRegister(access);
  };
  return phase;
}

// ----------------------------------------------------------------------------
// Line states and snoops
// ----------------------------------------------------------------------------

Phase Downgrade(Harness* harness, uint64_t line, std::function<void(bool)> granted) {
  Phase phase  = MakePhase(Bare(), {Settle(4)}, harness->Tables());
  phase.before = [harness, line, granted]() {
    granted(harness->HomeNode().Recall(line, RecallKind::FwdGetS, harness->Cycle()));
  };
  return phase;
}

const SnoopRecord* FindSnoop(Harness& harness, Report* report, uint64_t line, uint64_t after) {
  const SnoopRecord* found = nullptr;
  for (const auto& record : harness.HomeNode().SnoopRecords())
    if (record.hart == 0 && record.line == line && record.arrived >= after &&
        (!found || record.arrived < found->arrived))
      found = &record;
  if (!found)
    report->Fail(harness.Cycle(), "no answered snoop of " + Hex(line << 6) + " after cycle " +
                                      std::to_string(after));
  return found;
}

const RequestRecord* FirstRequest(Harness& harness, unsigned hart, uint64_t line,
                                  std::vector<uint8_t> messages, uint64_t after) {
  for (const auto& record : harness.HomeNode().Requests()) {
    if (record.hart != hart || record.line != line || record.cycle < after) continue;
    for (uint8_t msg : messages)
      if (record.msg == msg) return &record;
  }
  return nullptr;
}

TestConfig UpgradeRaceConfig(TestRun* run) {
  TestConfig config       = BaseConfig(run, 1);
  config.home.latency_min = 12;
  config.home.latency_max = 20;
  return config;
}

void InvalidateUpgrade(Home& home, uint64_t line, uint64_t cycle, size_t* upgrade,
                       uint64_t* invalidated) {
  const auto& requests = home.Requests();
  for (size_t i = 0; i < requests.size(); i++)
    if (requests[i].line == line && requests[i].msg == kUpgrade) *upgrade = i;
  if (*upgrade == ~size_t(0) || requests[*upgrade].closed) return;
  if (home.Recall(line, RecallKind::InvSharers, cycle)) *invalidated = cycle;
}

}  // namespace lgh
