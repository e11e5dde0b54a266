// ----------------------------------------------------------------------------
// lgh_tb_tests_prefetch.cpp
// Stride prefetcher and store-buffer ownership probe tests
// ----------------------------------------------------------------------------

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"
#include "lgh_tb_tests_wp.h"
#include "verilated.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Registers and helpers
// ----------------------------------------------------------------------------

constexpr uint8_t kRegControl   = 0x08;
constexpr uint8_t kRegPfConfig  = 0x60;
constexpr uint8_t kRegPfIssued  = 0x68;
constexpr uint8_t kRegPfDropped = 0x70;
constexpr uint8_t kRegPfUseful  = 0x78;

constexpr uint64_t kPfConfigReset = 0x204;  // distance 4, degree 2
constexpr uint64_t kPage          = 4096;

bool PrefetchBuilt() { return (kFeatureBits & 2) != 0; }

bool Ownership(uint8_t msg) { return msg == kGetM || msg == kUpgrade; }
bool IsGet(uint8_t msg) { return msg == kGetS || msg == kGetM || msg == kUpgrade; }

// Most ownership requests of one hart open at the home at once
unsigned MaxOwnershipOpen(Harness& harness, unsigned hart, uint64_t from) {
  std::vector<std::pair<uint64_t, int>> events;
  for (const auto& record : harness.HomeNode().Requests()) {
    if (record.hart != hart || !Ownership(record.msg) || record.cycle < from) continue;
    events.push_back({record.cycle, 1});
    events.push_back({record.closed ? record.closed : harness.Cycle(), -1});
  }
  std::sort(events.begin(), events.end());
  int open = 0, most = 0;
  for (const auto& [cycle, step] : events) most = std::max(most, open += step);
  return static_cast<unsigned>(most);
}

// ----------------------------------------------------------------------------
// Option not built
// ----------------------------------------------------------------------------

bool RunNotBuilt(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  std::vector<RegAccess> accesses;
  for (uint8_t address = kRegPfConfig; address <= kRegPfUseful; address += 8)
    accesses.push_back(Write(address, ~0ull));
  for (uint8_t address = kRegPfConfig; address <= kRegPfUseful; address += 8)
    accesses.push_back(Read(address, 0));
  accesses.push_back(Write(kRegControl, ~0ull));
  accesses.push_back(Read(kRegControl, 0, 1));
  harness.CoreOf(0).SetProgram({Registers(&harness, accesses)});
  std::printf("  prefetcher is not built: checking that its registers read 0\n");
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Strided streams
// ----------------------------------------------------------------------------

struct StreamResult {
  bool     ok      = false;
  uint64_t cycles  = 0;
  uint64_t gets    = 0;
  uint64_t issued  = 0;
  uint64_t dropped = 0;
  uint64_t useful  = 0;
  uint64_t demand  = 0;
};

// Four interleaved load streams of strides 1, 2, 3 and 5 lines, each walking
// its own pages once, so that every line is cold
std::vector<ProgOp> StreamOps(Random* random, unsigned steps) {
  const unsigned strides[4] = {1, 2, 3, 5};
  std::vector<ProgOp> ops;
  for (unsigned step = 0; step < steps; step++)
    for (unsigned stream = 0; stream < 4; stream++) {
      const uint64_t base = kData + 0x10'0000 * (stream + 1);
      ops.push_back(LoadOp(base + step * strides[stream] * 64 + 8 * random->Range(0, 7), 8));
    }
  ops.push_back(FenceOp());
  return ops;
}

StreamResult RunStreams(TestRun* run, bool enable, Report* report) {
  // Each run adds a fresh model, which Verilator accepts only at time zero
  run->context->time(0);
  // A core that keeps few misses in flight, so that the stream can be run ahead of
  TestConfig config           = BaseConfig(run, 1);
  config.home.latency_min     = 20;
  config.home.latency_max     = 40;
  config.core.rob_limit       = 8;
  config.core.dispatch_chance = 0.3;
  Harness    harness(config, run->context, report);
  Random     random(run->seed);
  const unsigned steps = static_cast<unsigned>(160 * run->scale);
  for (unsigned stream = 0; stream < 4; stream++)
    FillLines(&harness, &random, kData + 0x10'0000 * (stream + 1), 5 * steps + 8);

  StreamResult result;
  uint64_t     start = 0, end = 0;
  const uint64_t control = enable ? ControlReset() : ControlReset() & ~1ull;
  Phase streams  = MakePhase(Bare(), StreamOps(&random, steps), harness.Tables());
  streams.before = [&]() { start = harness.Cycle(); };
  Phase counters = Registers(&harness, {Capture(kRegPfIssued, &result.issued),
                                        Capture(kRegPfDropped, &result.dropped),
                                        Capture(kRegPfUseful, &result.useful)},
                             [&]() { end = harness.Cycle(); });
  harness.CoreOf(0).SetProgram({Registers(&harness, {Write(kRegControl, control),
                                                     Read(kRegPfConfig, kPfConfigReset)}),
                                streams, counters});
  result.ok     = harness.Run();
  result.cycles = end - start;
  for (const auto& record : harness.HomeNode().Requests())
    if (IsGet(record.msg) && record.cycle >= start && record.cycle <= end) result.gets++;
  result.demand = result.gets - std::min(result.gets, result.issued);
  Finish(run, &harness, report, result.ok);
  return result;
}

bool TestStreams(TestRun* run) {
  if (!PrefetchBuilt()) return RunNotBuilt(run);
  Report       report;
  StreamResult off = RunStreams(run, false, &report);
  StreamResult on  = RunStreams(run, true, &report);
  for (const auto& [name, result] : {std::make_pair("off", off), std::make_pair("on", on)}) {
    std::printf("  prefetcher %s: %llu cycles, %llu Gets, %llu demand, issued %llu, dropped %llu, "
                "useful %llu\n", name, static_cast<unsigned long long>(result.cycles),
                static_cast<unsigned long long>(result.gets),
                static_cast<unsigned long long>(result.demand),
                static_cast<unsigned long long>(result.issued),
                static_cast<unsigned long long>(result.dropped),
                static_cast<unsigned long long>(result.useful));
    run->measures.push_back(std::string("pf_") + name + "_demand_misses " + std::to_string(result.demand));
    run->measures.push_back(std::string("pf_") + name + "_cycles " + std::to_string(result.cycles));
  }
  if (off.issued || off.useful) report.Fail(0, "prefetches counted with the prefetcher off");
  if (on.issued == 0 || on.useful == 0) report.Fail(0, "no useful prefetch with the prefetcher on");
  if (on.demand * 4 > off.demand * 3)
    report.Fail(0, "demand misses fell only from " + std::to_string(off.demand) + " to " +
                       std::to_string(on.demand) + ", expected at least a quarter fewer");
  return off.ok && on.ok && report.Ok();
}

// ----------------------------------------------------------------------------
// FENCE behind a full store buffer
// ----------------------------------------------------------------------------

// Sixteen stores to cold lines fill the store buffer, then a FENCE alone
bool TestFenceProbes(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.home.latency_min = 10;
  config.home.latency_max = 40;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  // The prefetcher would also learn the store stride, so only probes run
  constexpr unsigned kRounds = 3;
  std::vector<Phase> phases = {Registers(&harness, {Write(kRegControl, ControlReset() & ~1ull)})};
  size_t             fences[kRounds] = {};
  uint64_t           starts[kRounds] = {};
  std::vector<uint64_t> addresses;
  for (unsigned round = 0; round < kRounds; round++) {
    std::vector<ProgOp> stores;
    for (unsigned entry = 0; entry < 16; entry++) {
      const uint64_t va = kData + 0x2'0000 * round + 64 * 3 * entry + 8 * random.Range(0, 7);
      stores.push_back(StoreOp(va, 8, random.Next()));
      addresses.push_back(va);
    }
    phases.push_back(MakePhase(Bare(), stores, harness.Tables()));
    Phase fence  = MakePhase(Bare(), {FenceOp()}, harness.Tables());
    fence.before = [&starts, &harness, round]() { starts[round] = harness.Cycle(); };
    fences[round] = phases.size();
    phases.push_back(fence);
  }
  std::vector<ProgOp> loads;
  for (uint64_t va : addresses) loads.push_back(LoadOp(va, 8));
  loads.push_back(FenceOp());
  phases.push_back(MakePhase(Bare(), loads, harness.Tables()));
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  const auto commits = harness.CoreOf(0).CommitCycles();
  uint64_t   worst = 0, total = 0;
  for (unsigned round = 0; round < kRounds; round++) {
    const auto found = commits.find({fences[round], 0});
    if (found == commits.end()) {
      report.Fail(harness.Cycle(), "FENCE of round " + std::to_string(round) + " never completed");
      continue;
    }
    const uint64_t cycles = found->second - starts[round];
    worst = std::max(worst, cycles);
    total += cycles;
  }
  const unsigned overlap = MaxOwnershipOpen(harness, 0, 0);
  run->measures.push_back("fence_full_sb_cycles_mean " + std::to_string(total / kRounds));
  run->measures.push_back("fence_full_sb_cycles_worst " + std::to_string(worst));
  run->measures.push_back("getm_open_max " + std::to_string(overlap));
  if (overlap < 4)
    report.Fail(harness.Cycle(), "at most " + std::to_string(overlap) +
                                     " ownership requests were open at once behind the FENCE, "
                                     "expected the misses to overlap (4 or more)");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Lines already held
// ----------------------------------------------------------------------------

// Probes and prefetches for lines held in M send nothing
bool TestHeldLines(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.home.latency_min = 30;
  config.home.latency_max = 60;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t held   = kData + 0x400;  // lines 16 to 31
  const uint64_t missed = kData + 0x4'0000;

  std::vector<ProgOp> own, probe;
  for (unsigned line = 0; line < 16; line++) own.push_back(StoreOp(held + 64 * line, 8, random.Next()));
  own.push_back(FenceOp());
  for (unsigned round = 0; round < 2; round++) {
    probe.push_back(StoreOp(missed + 64 * 3 * round, 8, random.Next()));
    for (unsigned line = 0; line < 8; line++)
      probe.push_back(StoreOp(held + 64 * (8 * round + line) + 8 * random.Range(1, 7), 8, random.Next()));
  }
  probe.push_back(FenceOp());

  uint64_t start = 0, dropped = 0;
  Phase    probes = MakePhase(Bare(), probe, harness.Tables());
  probes.before   = [&]() { start = harness.Cycle(); };
  std::vector<Phase> phases = {MakePhase(Bare(), own, harness.Tables()), probes};

  // One load a phase, so that the stream trains in program order
  for (unsigned line = 0; line < 10; line++)
    phases.push_back(MakePhase(Bare(), {LoadOp(held + 64 * line + 16, 8)}, harness.Tables()));
  if (PrefetchBuilt()) phases.push_back(Registers(&harness, {Capture(kRegPfDropped, &dropped)}));
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  unsigned sent = 0;
  for (const auto& record : harness.HomeNode().Requests())
    if (record.cycle >= start && record.line >= held >> 6 && record.line < (held >> 6) + 16 &&
        IsGet(record.msg)) {
      sent++;
      report.Fail(record.cycle, "request " + std::to_string(record.msg) + " sent for " +
                                    Hex(record.line << 6) + ", already held in M");
    }
  unsigned missed_gets = 0;
  for (const auto& record : harness.HomeNode().Requests())
    if (record.cycle >= start && (record.line == missed >> 6 || record.line == (missed >> 6) + 3))
      missed_gets++;
  if (missed_gets == 0) report.Fail(harness.Cycle(), "the store-buffer head never missed");
  if (PrefetchBuilt() && dropped == 0)
    report.Fail(harness.Cycle(), "the stream over held lines dropped no prefetch");
  std::printf("  %u requests for held lines, %llu prefetches dropped\n", sent,
              static_cast<unsigned long long>(dropped));
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Lines taken by another hart
// ----------------------------------------------------------------------------

// Hart 0 probes lines behind a slow head while hart 1 takes them with GetM,
// which reaches hart 0 as FwdGetM after a probe's install or as Inv during
// a probe's Upgrade
bool TestTakenLines(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.single_reference = false;
  config.tso_check        = true;
  config.phase_skew_max   = 30;
  config.home.latency_min = 15;
  config.home.latency_max = 50;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  const unsigned rounds = static_cast<unsigned>(24 * run->scale);
  std::vector<Phase> phases[2];
  std::set<uint64_t> probed;
  for (unsigned round = 0; round < rounds; round++) {
    const uint64_t base = kData + 0x1'0000 * (round + 1);
    std::vector<ProgOp> warm = {LoadOp(base + 64 * 5, 8), LoadOp(base + 64 * 6, 8),
                                LoadOp(base + 64 * 7, 8), FenceOp()};
    std::vector<ProgOp> mine = {StoreOp(base + 64 * 16, 8, random.Next())};
    for (unsigned line = 1; line <= 7; line++) {
      mine.push_back(StoreOp(base + 64 * line, 8, random.Next()));
      probed.insert((base >> 6) + line);
    }
    mine.push_back(FenceOp());
    ProgOp wait       = FenceOp();
    wait.commit_delay = static_cast<int>(random.Range(10, 90));
    std::vector<ProgOp> theirs = {wait};
    for (unsigned line = 1; line <= 7; line++)
      if (random.Chance(0.6)) theirs.push_back(StoreOp(base + 64 * line + 8, 8, random.Next()));
    theirs.push_back(FenceOp());
    for (unsigned hart = 0; hart < 2; hart++)
      phases[hart].push_back(MakePhase(Bare(), warm, harness.Tables(), true));
    phases[0].push_back(MakePhase(Bare(), mine, harness.Tables(), true));
    phases[1].push_back(MakePhase(Bare(), theirs, harness.Tables(), true));
  }
  for (unsigned hart = 0; hart < 2; hart++) harness.CoreOf(hart).SetProgram(phases[hart]);
  bool ok = harness.Run();

  // Lines that hart 0 asked to own, lost to hart 1 and asked for again
  std::map<uint64_t, std::vector<unsigned>> order;
  for (const auto& record : harness.HomeNode().Requests())
    if (probed.count(record.line) && Ownership(record.msg)) order[record.line].push_back(record.hart);
  unsigned taken = 0;
  for (const auto& [line, harts] : order)
    for (size_t i = 0; i + 2 < harts.size(); i++)
      if (harts[i] == 0 && harts[i + 1] == 1 && harts[i + 2] == 0) {
        taken++;
        break;
      }
  run->measures.push_back("probe_lines_taken " + std::to_string(taken));
  run->measures.push_back("snoop_latency_max_probes " +
                          std::to_string(harness.HomeNode().MaxSnoopLatency()));
  if (taken == 0)
    report.Fail(harness.Cycle(), "no probed line was taken by hart 1 between hart 0's requests");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// TSO with streams
// ----------------------------------------------------------------------------

// Random TSO traffic over lines at strides within pages, so that streams
// train and prefetch lines that other harts write
bool TestTsoStreams(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 3);
  config.single_reference = false;
  config.tso_check        = true;
  config.home             = RecallingHome();
  config.core.flush_rate  = 0.01;
  config.max_cycles       = 400000;
  config.slow_hits        = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);

  Footprint footprint;
  for (unsigned page = 0; page < 3; page++)
    for (unsigned step = 0; step < 8; step++) {
      const uint64_t base = kData + page * kPage + step * (page + 1) * 64;
      footprint.lines.push_back(base >> 6);
      for (unsigned word = 0; word < 8; word += 4)
        footprint.locations.push_back({base + word * 8, 8});
    }
  harness.HomeNode().AddRecallLines(footprint.lines);

  std::map<uint64_t, uint64_t> counters;
  for (unsigned hart = 0; hart < 3; hart++) {
    std::vector<ProgOp> ops;
    for (unsigned sweep = 0; sweep < static_cast<unsigned>(30 * run->scale); sweep++) {
      // A strided walk, then random traffic over the same lines
      const unsigned page = static_cast<unsigned>(random.Range(0, 2));
      for (unsigned step = 0; step < 8; step++)
        ops.push_back(LoadOp(kData + page * kPage + step * (page + 1) * 64, 8));
      auto rest = TsoOps(&random, 24, footprint, &counters, hart == 2);
      ops.insert(ops.end(), rest.begin(), rest.end());
    }
    harness.CoreOf(hart).SetProgram({MakePhase(Bare(), ops, harness.Tables())});
  }
  bool ok = harness.Run();
  run->measures.push_back("snoop_latency_max_streams " +
                          std::to_string(harness.HomeNode().MaxSnoopLatency()));
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Write streams on both store pipes
// ----------------------------------------------------------------------------

constexpr uint64_t kStreamBase    = kData + 0x10'0000;
constexpr unsigned kWritePages    = 3;
constexpr unsigned kPageLines     = kPage / 64;
constexpr unsigned kTrainingLines = 3;  // accesses that confirm a stride
constexpr unsigned kStreamPorts   = 2;

enum class StreamPorts { Second, First, Alternating };

const char* PortsName(StreamPorts ports) {
  switch (ports) {
    case StreamPorts::Second: return "pipe 1";
    case StreamPorts::First:  return "pipe 0";
    default:                  return "alternating";
  }
}

const char* PortsKey(StreamPorts ports) {
  switch (ports) {
    case StreamPorts::Second: return "pipe1";
    case StreamPorts::First:  return "pipe0";
    default:                  return "alternating";
  }
}

int StreamPort(StreamPorts ports, unsigned line) {
  switch (ports) {
    case StreamPorts::Second: return 1;
    case StreamPorts::First:  return 0;
    default:                  return static_cast<int>(line % 2);
  }
}

// Every line is classed by its first Get. A Get before the store's
// address issue is ahead of the stream, and one after its commit is a demand
// miss of the SB head or a probe. Nothing but the prefetcher asks for a line
// in between, because probes and head requests come from committed stores.
//
// A line prefetched ahead was installed with the µtag of its training store,
// which lies in the line's own page, so its read-back load must hit in the
// predicted way and return in cycle 3.
struct WriteStreamResult {
  bool     ok      = false;
  uint64_t cycles  = 0;
  uint64_t gets    = 0;
  uint64_t ahead   = 0;
  uint64_t late    = 0;
  uint64_t demand  = 0;
  uint64_t shared  = 0;
  uint64_t issued  = 0;
  uint64_t dropped = 0;
  uint64_t useful  = 0;
  std::array<uint64_t, kStreamPorts> stores{};
  std::array<uint64_t, kStreamPorts> done{};
  std::array<uint64_t, kStreamPorts> ahead_by_port{};

  // Read-back of the lines requested ahead
  uint64_t readback_hits   = 0;
  uint64_t readback_fast   = 0;
  uint64_t readback_slow   = 0;
  uint64_t readback_later  = 0;
  uint64_t readback_misses = 0;
  uint64_t slow_before     = ~0ull;
  uint64_t slow_after      = ~0ull;

  // First demand miss of a line that a trained stream plans
  std::string missed;
  // First read-back hit of a line requested ahead that missed cycle 3
  std::string late_hit;
  uint64_t    late_hit_cycle = 0;
};

WriteStreamResult RunWriteStream(TestRun* run, StreamPorts ports, bool enable) {
  run->context->time(0);
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.tso_check        = true;
  config.home.latency_min = 20;
  config.home.latency_max = 40;
  Harness harness(config, run->context, &report);
  Random  random(run->seed);
  const uint64_t base  = kStreamBase;
  const unsigned lines = kWritePages * kPageLines;

  // One store a phase, so that the addresses train in program order. The
  // lines start at zero and every store writes a nonzero value, because the
  // TSO checker orders stores by the values that they leave in memory.
  WriteStreamResult   result;
  uint64_t            start = 0, end = 0;
  const uint64_t      control = enable ? ControlReset() : ControlReset() & ~kControlPrefetch;
  std::vector<Phase>  phases  = {Registers(&harness, {Write(kRegControl, control),
                                                      Read(kRegPfConfig, kPfConfigReset)})};
  std::vector<int>    port(lines);
  std::vector<ProgOp> readback;
  const size_t        first = phases.size();
  for (unsigned line = 0; line < lines; line++) {
    const unsigned size  = RandomSize(&random);
    ProgOp         store = StoreOp(base + 64 * line + random.Range(0, 63) / size * size, size,
                                   RandomValue(&random) | 1);
    store.addr_port = port[line] = StreamPort(ports, line);
    result.stores[port[line]]++;
    phases.push_back(MakePhase(Bare(), {store}, harness.Tables()));
    readback.push_back(LoadOp(store.va, size, random.Chance(0.5)));
  }
  phases[first].before = [&]() { start = harness.Cycle(); };
  phases.push_back(MakePhase(Bare(), {FenceOp()}, harness.Tables()));
  phases.push_back(Registers(&harness,
                             {Capture(kRegPfIssued, &result.issued),
                              Capture(kRegPfDropped, &result.dropped),
                              Capture(kRegPfUseful, &result.useful)},
                             [&]() { end = harness.Cycle(); }));

  // Read-back, one load a phase, so that no result waits behind another in
  // its pipe and the two pipes never meet on a bank. The prefetcher and the
  // scrub are turned off first, because their update-pipe operations could
  // park a load or deny its bank and send a hit to the slow path.
  uint64_t            readback_start = 0;
  std::vector<size_t> readback_phase(lines);
  phases.push_back(Registers(&harness, {Write(kRegControl, QuietFastControl(false)),
                                        Read(kRegControl, QuietFastControl(false)),
                                        Capture(kRegWpSlow, &result.slow_before)}));
  for (unsigned line = 0; line < lines; line++) {
    readback_phase[line] = phases.size();
    phases.push_back(MakePhase(Bare(), {readback[line]}, harness.Tables()));
  }
  phases[readback_phase[0]].before = [&]() { readback_start = harness.Cycle(); };
  phases.push_back(Registers(&harness, {Capture(kRegWpSlow, &result.slow_after)}));
  harness.CoreOf(0).SetProgram(phases);
  const bool ran = harness.Run();
  result.cycles  = end - start;

  // First Get of every line
  std::map<uint64_t, const RequestRecord*> first_get;
  for (const auto& record : harness.HomeNode().Requests()) {
    if (!IsGet(record.msg) || record.cycle < start || record.cycle > end) continue;
    result.gets++;
    const RequestRecord*& earliest = first_get[record.line];
    if (!earliest || record.cycle < earliest->cycle) earliest = &record;
  }

  Core& core = harness.CoreOf(0);
  for (unsigned port_index = 0; port_index < kStorePipes; port_index++)
    result.done[port_index] = core.Stats().store_done[port_index];
  std::vector<bool> ahead(lines, false);
  for (unsigned line = 0; line < lines && ran; line++) {
    const uint64_t pa     = base + 64 * line;
    const auto     issue  = core.LoadTimings().find({first + line, 0});
    const auto     commit = core.CommitCycles().find({first + line, 0});
    const auto     get    = first_get.find(pa >> 6);
    if (issue == core.LoadTimings().end() || commit == core.CommitCycles().end()) {
      report.Fail(harness.Cycle(), "the store to " + Hex(pa) + " never issued or committed");
      continue;
    }
    if (get == first_get.end()) {
      report.Fail(harness.Cycle(), "line " + Hex(pa) + " was written without a Get");
      continue;
    }
    const RequestRecord& request = *get->second;
    if (request.cycle < issue->second.issue) {
      ahead[line] = true;
      result.ahead++;
      result.ahead_by_port[port[line]]++;
      if (request.msg == kGetS) result.shared++;
    } else if (request.cycle <= commit->second) {
      result.late++;
    } else {
      result.demand++;
      if (result.missed.empty() && line % kPageLines >= kTrainingLines)
        result.missed = "line " + Hex(pa) + " on pipe " + std::to_string(port[line]) +
                        ", store issued at cycle " + std::to_string(issue->second.issue) +
                        " and committed at " + std::to_string(commit->second) + ", first Get at " +
                        std::to_string(request.cycle);
    }
  }

  // Read-back hits, a line being hit when no Get for it reached the home
  // after the read-back began
  std::set<uint64_t> fetched;
  for (const auto& record : harness.HomeNode().Requests())
    if (IsGet(record.msg) && readback_start && record.cycle >= readback_start)
      fetched.insert(record.line);
  uint64_t slow_hits = 0, later_hits = 0;
  for (unsigned line = 0; line < lines && ran; line++) {
    const uint64_t pa     = base + 64 * line;
    const auto     timing = core.LoadTimings().find({readback_phase[line], 0});
    if (timing == core.LoadTimings().end() || timing->second.result == 0) {
      report.Fail(harness.Cycle(), "the read-back load of " + Hex(pa) + " never returned");
      continue;
    }
    if (fetched.count(pa >> 6)) {
      if (ahead[line]) result.readback_misses++;
      continue;
    }
    const uint64_t cycles = timing->second.result - timing->second.issue;
    slow_hits += cycles == 4;
    later_hits += cycles > 4;
    if (!ahead[line]) continue;
    result.readback_hits++;
    if (cycles == 3) {
      result.readback_fast++;
      continue;
    }
    if (cycles == 4)
      result.readback_slow++;
    else
      result.readback_later++;
    if (result.late_hit.empty()) {
      result.late_hit_cycle = timing->second.issue;
      result.late_hit       = "line " + Hex(pa) + " on pipe " + std::to_string(port[line]) +
                              ", load issued at cycle " + std::to_string(timing->second.issue) +
                              " returned in cycle " + std::to_string(cycles);
    }
  }

  // WP_SLOW counts every hit of cycle 4 and none of cycle 3. A hit after a
  // replay may have come from either path on its final pass.
  const uint64_t slow_counted = (result.slow_after - result.slow_before) & kCounterMask;
  if (ran && (result.slow_before == ~0ull || result.slow_after == ~0ull))
    report.Fail(harness.Cycle(), "no WP_SLOW reading around the read-back");
  else if (ran && (slow_counted < slow_hits || slow_counted > slow_hits + later_hits))
    report.Fail(harness.Cycle(), std::string(PortsName(ports)) + ": WP_SLOW rose by " +
                                     std::to_string(slow_counted) + " over the read-back, with " +
                                     std::to_string(slow_hits) + " hits in cycle 4 and " +
                                     std::to_string(later_hits) + " later");

  // A store that replays runs in pipe 0 and reports there
  for (unsigned port_index = 0; port_index < kStorePipes; port_index++)
    if (result.done[port_index] != result.stores[port_index])
      report.Fail(harness.Cycle(),
                  std::string(PortsName(ports)) + ": " + std::to_string(result.done[port_index]) +
                      " store completions on port " + std::to_string(port_index) + ", expected " +
                      std::to_string(result.stores[port_index]) + " with no replay");
  result.ok = Finish(run, &harness, &report, ran);
  return result;
}

bool TestStorePipes(TestRun* run) {
  Report report;
  if (!PrefetchBuilt() || kStorePipes < 2) {
    report.Fail(0, "the prefetcher or the second store-address pipe is not built");
    return false;
  }

  // A stream of the layout trains on the first lines of each page and then
  // plans every later line of the page
  constexpr unsigned kLines   = kWritePages * kPageLines;
  constexpr unsigned kPlanned = kWritePages * (kPageLines - kTrainingLines);
  // The µtags of the three pages differ, so the lines of one set never share one
  std::set<unsigned> hashes;
  for (unsigned page = 0; page < kWritePages; page++)
    hashes.insert(MicroTag(kStreamBase + page * kPage));
  if (hashes.size() != kWritePages) {
    report.Fail(0, "the pages of the write stream share a µtag");
    return false;
  }

  bool ok = true;
  for (StreamPorts ports : {StreamPorts::Second, StreamPorts::First, StreamPorts::Alternating}) {
    const std::string       name = PortsName(ports);
    const WriteStreamResult off  = RunWriteStream(run, ports, false);
    const WriteStreamResult on   = RunWriteStream(run, ports, true);
    ok = ok && off.ok && on.ok;

    for (const auto& [state, result] : {std::make_pair("off", off), std::make_pair("on", on)}) {
      std::printf("  %s, prefetcher %s: %llu cycles, %llu Gets, %llu demand, %llu ahead, "
                  "%llu late, issued %llu, dropped %llu, useful %llu\n",
                  name.c_str(), state, static_cast<unsigned long long>(result.cycles),
                  static_cast<unsigned long long>(result.gets),
                  static_cast<unsigned long long>(result.demand),
                  static_cast<unsigned long long>(result.ahead),
                  static_cast<unsigned long long>(result.late),
                  static_cast<unsigned long long>(result.issued),
                  static_cast<unsigned long long>(result.dropped),
                  static_cast<unsigned long long>(result.useful));
      std::printf("  %s, prefetcher %s: stores on ports 0/1 %llu/%llu, ahead %llu/%llu\n",
                  name.c_str(), state, static_cast<unsigned long long>(result.stores[0]),
                  static_cast<unsigned long long>(result.stores[1]),
                  static_cast<unsigned long long>(result.ahead_by_port[0]),
                  static_cast<unsigned long long>(result.ahead_by_port[1]));
      std::printf("  %s, prefetcher %s: read-back of lines ahead %llu hits, %llu in cycle 3, "
                  "%llu in cycle 4, %llu later, %llu misses, WP_SLOW %llu before and %llu "
                  "after\n",
                  name.c_str(), state, static_cast<unsigned long long>(result.readback_hits),
                  static_cast<unsigned long long>(result.readback_fast),
                  static_cast<unsigned long long>(result.readback_slow),
                  static_cast<unsigned long long>(result.readback_later),
                  static_cast<unsigned long long>(result.readback_misses),
                  static_cast<unsigned long long>(result.slow_before & kCounterMask),
                  static_cast<unsigned long long>(result.slow_after & kCounterMask));
      const std::string prefix = std::string("pf_") + PortsKey(ports) + "_" + state + "_";
      run->measures.push_back(prefix + "demand_misses " + std::to_string(result.demand));
      run->measures.push_back(prefix + "issued " + std::to_string(result.issued));
      run->measures.push_back(prefix + "ahead " + std::to_string(result.ahead));
      run->measures.push_back(prefix + "readback_hits " + std::to_string(result.readback_hits));
      run->measures.push_back(prefix + "readback_3cycle " + std::to_string(result.readback_fast));
      run->measures.push_back(prefix + "readback_4cycle " + std::to_string(result.readback_slow));
      run->measures.push_back(prefix + "wp_slow_before " +
                              std::to_string(result.slow_before & kCounterMask));
      run->measures.push_back(prefix + "wp_slow_after " +
                              std::to_string(result.slow_after & kCounterMask));
    }

    // Prefetcher off
    if (off.issued || off.useful)
      report.Fail(0, name + ": prefetches counted with the prefetcher off");
    if (off.ahead || off.late)
      report.Fail(0, name + ": " + std::to_string(off.ahead + off.late) +
                         " lines requested before their store committed with the prefetcher off");
    if (off.demand != kLines)
      report.Fail(0, name + ": " + std::to_string(off.demand) + " demand misses with the "
                         "prefetcher off, expected one for each of the " + std::to_string(kLines) +
                         " lines");

    // Prefetcher on
    if (on.issued == 0 || on.useful == 0)
      report.Fail(0, name + ": no useful prefetch with the prefetcher on (issued " +
                         std::to_string(on.issued) + ", useful " + std::to_string(on.useful) + ")");
    if (on.ahead + on.late > on.issued || on.issued > on.gets)
      report.Fail(0, name + ": " + std::to_string(on.ahead + on.late) + " lines prefetched and " +
                         std::to_string(on.gets) + " Gets do not match " +
                         std::to_string(on.issued) + " issued prefetches");
    if (on.ahead * 2 < kPlanned)
      report.Fail(0, name + ": " + std::to_string(on.ahead) + " lines requested ahead of their "
                         "stores, expected at least half of the " + std::to_string(kPlanned) +
                         " lines a trained stream plans (first demand miss: " + on.missed + ")");
    if (on.shared)
      report.Fail(0, name + ": " + std::to_string(on.shared) + " prefetches of a write stream "
                         "asked for GetS");
    if (on.demand * 4 > off.demand * 3)
      report.Fail(0, name + ": demand misses fell only from " + std::to_string(off.demand) +
                         " to " + std::to_string(on.demand) + ", expected at least a quarter fewer");
    if (on.readback_hits == 0)
      report.Fail(0, name + ": no read-back load hit a line requested ahead");
    if (on.readback_fast < on.readback_hits)
      report.Fail(on.late_hit_cycle,
                  name + ": " + std::to_string(on.readback_fast) + " of the " +
                      std::to_string(on.readback_hits) + " read-back hits to lines requested "
                      "ahead returned in cycle 3 (" + std::to_string(on.readback_slow) +
                      " in cycle 4, " + std::to_string(on.readback_later) + " later), "
                      "expected all in the predicted way (first: " + on.late_hit + ")");
    for (unsigned port = 0; port < kStreamPorts; port++)
      if (on.stores[port] && on.ahead_by_port[port] * 4 < on.stores[port])
        report.Fail(0, name + ": " + std::to_string(on.ahead_by_port[port]) + " of the " +
                           std::to_string(on.stores[port]) + " lines stored through pipe " +
                           std::to_string(port) + " were requested ahead, expected a quarter");
  }
  return ok && report.Ok();
}

const TestTable kTable({
    {"pf_streams", TestStreams},
    {"pf_fence_probes", TestFenceProbes},
    {"pf_held_lines", TestHeldLines},
    {"pf_taken_lines", TestTakenLines},
    {"pf_tso_streams", TestTsoStreams},
    {"pf_store_pipes", TestStorePipes},
});

}  // namespace

}  // namespace lgh
