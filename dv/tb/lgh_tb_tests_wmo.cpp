// ----------------------------------------------------------------------------
// lgh_tb_tests_wmo.cpp
// Top-level tests of RVWMO mode
// ----------------------------------------------------------------------------

#include <cstdio>
#include <map>
#include <string>

#include "lgh_tb_testlib.h"
#include "verilated.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Directed litmus runs
// ----------------------------------------------------------------------------

// Registers of one iteration, per hart
using Registers = std::vector<std::map<int, uint64_t>>;
using HartOps   = std::vector<std::vector<ProgOp>>;

struct Litmus {
  std::string       name;
  std::vector<bool> rvwmo;  // mode of each hart
  unsigned          iterations  = 200;
  unsigned          locations   = 2;
  unsigned          latency_max = 16;
  unsigned          skew        = 20;
  bool              axiomatic   = true;  // the checker takes one size per location

  // Warm-up and body of one iteration, given the addresses of its locations
  std::function<void(unsigned, const std::vector<uint64_t>&, Random*, HartOps*, HartOps*)> build;
  std::function<std::string(const Registers&)> outcome;
  std::function<bool(const Registers&)>        forbidden;
  std::function<bool(const Registers&)>        wanted;  // must appear when set

  // Iterations that reached the race the test is after, counted after the run
  std::function<unsigned(Harness&, unsigned, size_t)> reached;
  unsigned reached_minimum = 0;
};

Ctx ModeCtx(bool rvwmo) { return rvwmo ? Rvwmo(Bare()) : Bare(); }

// Locations of an iteration on fresh lines two lines apart
std::vector<uint64_t> LitmusAddresses(unsigned iteration, unsigned locations, Random* random) {
  std::vector<uint64_t> addresses;
  for (unsigned location = 0; location < locations; location++)
    addresses.push_back(kData + 0x10'0000 + iteration * 0x200 + location * 0x80 +
                        8 * random->Range(0, 6));
  return addresses;
}

// Body phases are the odd phases, each after a warm-up phase
size_t BodyPhase(unsigned iteration) { return 2 * iteration + 1; }

bool RunLitmusWmo(TestRun* run, const Litmus& litmus) {
  const unsigned harts = static_cast<unsigned>(litmus.rvwmo.size());
  Report         report;
  TestConfig     config       = BaseConfig(run, harts);
  config.single_reference     = false;
  config.tso_check            = litmus.axiomatic;
  config.phase_skew_max       = litmus.skew;
  config.core.issue_delay_max = 6;
  config.home.latency_min     = 2;
  config.home.latency_max     = litmus.latency_max;
  Harness  harness(config, run->context, &report);
  Random   random(run->seed);
  const unsigned iterations = static_cast<unsigned>(litmus.iterations * run->scale);

  std::vector<std::vector<Phase>> phases(harts);
  for (unsigned iteration = 0; iteration < iterations; iteration++) {
    const auto addresses = LitmusAddresses(iteration, litmus.locations, &random);
    HartOps    warm(harts), body(harts);
    litmus.build(iteration, addresses, &random, &warm, &body);
    for (unsigned hart = 0; hart < harts; hart++) {
      warm[hart].push_back(FenceOp());
      body[hart].push_back(FenceOp());
      const Ctx ctx = ModeCtx(litmus.rvwmo[hart]);
      phases[hart].push_back(MakePhase(ctx, warm[hart], harness.Tables(), true));
      phases[hart].push_back(MakePhase(ctx, body[hart], harness.Tables(), true));
    }
  }
  for (unsigned hart = 0; hart < harts; hart++) harness.CoreOf(hart).SetProgram(phases[hart]);
  bool ok = harness.Run();

  unsigned wanted = 0, forbidden = 0, reached = 0;
  std::map<std::string, unsigned> seen;
  for (unsigned iteration = 0; ok && iteration < iterations; iteration++) {
    Registers registers(harts);
    for (unsigned hart = 0; hart < harts; hart++)
      for (const auto& [key, value] : harness.CoreOf(hart).Registers())
        if (key.first == BodyPhase(iteration)) registers[hart][key.second] = value;
    seen[litmus.outcome(registers)]++;
    if (litmus.wanted && litmus.wanted(registers)) wanted++;
    if (litmus.forbidden && litmus.forbidden(registers)) {
      if (forbidden++ < 4)
        report.Fail(harness.Cycle(), litmus.name + " iteration " + std::to_string(iteration) +
                                         " shows the forbidden outcome " +
                                         litmus.outcome(registers));
    }
    if (litmus.reached) reached += litmus.reached(harness, iteration, BodyPhase(iteration));
  }
  std::printf("  %s: %u iterations, %u forbidden, %u wanted, %u reached the race\n",
              litmus.name.c_str(), iterations, forbidden, wanted, reached);
  for (const auto& [text, count] : seen) std::printf("    %5u  %s\n", count, text.c_str());
  for (unsigned hart = 0; hart < harts; hart++)
    std::printf("  hart %u (%s): %llu squashes\n", hart, litmus.rvwmo[hart] ? "RVWMO" : "TSO",
                static_cast<unsigned long long>(harness.CoreOf(hart).Stats().squash_named));
  if (ok && litmus.wanted && wanted == 0)
    report.Fail(harness.Cycle(), litmus.name + ": the wanted outcome never appeared in " +
                                     std::to_string(iterations) + " iterations");
  if (ok && reached < litmus.reached_minimum)
    report.Fail(harness.Cycle(), litmus.name + ": only " + std::to_string(reached) +
                                     " iterations reached the race, expected at least " +
                                     std::to_string(litmus.reached_minimum));
  return Finish(run, &harness, &report, ok);
}

// Whether a load at a position held its value when its line was lost, while
// a given older operation was still without its value or incomplete. With
// issued set, the older load must also have been issued at least four cycles
// before, so that its address is known inside the block.
unsigned LostBefore(Harness& harness, unsigned hart, size_t phase, size_t load, size_t older,
                    bool issued = false) {
  Core&      core     = harness.CoreOf(hart);
  const auto timings  = core.LoadTimings();
  const auto commits  = core.CommitCycles();
  const auto result   = timings.find({phase, older});
  const auto complete = commits.find({phase, older});
  uint64_t   until    = ~0ull;
  const Kind kind     = core.Phases()[phase].ops[older].kind;
  if (kind == Kind::Load && result != timings.end() && result->second.result)
    until = result->second.result;
  else if (kind != Kind::Load && complete != commits.end())
    until = complete->second;
  const uint64_t from = issued && result != timings.end() ? result->second.issue + 4 : 0;
  if (issued && result == timings.end()) return 0;
  unsigned count = 0;
  for (const auto& lost : core.LostValues())
    count += lost.phase == phase && lost.index == load && lost.cycle < until && lost.cycle > from;
  return count > 0;
}

uint64_t Reg(const Registers& registers, unsigned hart, int reg) {
  const auto found = registers[hart].find(reg);
  return found == registers[hart].end() ? ~0ull : found->second;
}

ProgOp Timed(ProgOp op, int issue, int data = -1) {
  op.issue_delay = issue;
  op.data_delay  = data;
  return op;
}

// ----------------------------------------------------------------------------
// Message passing
// ----------------------------------------------------------------------------

// Hart 0 writes x then y, hart 1 loads y then x. The reader has x in its
// cache and y is held in M by the writer, so the load of x hits while the
// load of y misses, and the load of y is issued a swept number of cycles
// late. The writer's store to x then invalidates x under the load of x.
enum class MpKind { Plain, Fences, Acquire };

Litmus MessagePassing(MpKind kind) {
  Litmus litmus;
  litmus.name        = kind == MpKind::Plain ? "MP" : kind == MpKind::Fences ? "MP+fences" : "MP+acquire";
  litmus.rvwmo       = {kind != MpKind::Plain, true};
  litmus.iterations  = 300;
  litmus.latency_max = 60;
  litmus.skew        = 8;
  litmus.build = [kind](unsigned iteration, const std::vector<uint64_t>& at, Random* random,
                        HartOps* warm, HartOps* body) {
    const uint64_t x = at[0], y = at[1];
    (*warm)[0]       = {StoreOp(y, 8, 2)};
    (*warm)[1]       = {LoadOp(x, 8)};
    auto& writer     = (*body)[0];
    writer.push_back(Timed(StoreOp(x, 8, 1), 1, 1));
    if (kind != MpKind::Plain) writer.push_back(FenceOp(kFenceW, kFenceW));
    writer.push_back(Timed(StoreOp(y, 8, 1), 1, 1));
    auto&     reader = (*body)[1];
    const int late   = static_cast<int>(random->Range(1, 60));
    if (kind == MpKind::Acquire) {
      ProgOp acquire = iteration % 2 ? AtomicOp(Kind::Lr, y, 8, 0, 0, 0)
                                     : AtomicOp(Kind::Amo, y, 8, 0x100 + iteration,
                                                static_cast<uint8_t>(AmoOp::Swap), 0);
      acquire.aq = true;
      reader.push_back(Timed(acquire, late));
    } else {
      reader.push_back(Timed(LoadOp(y, 8, false, 0), late));
    }
    if (kind == MpKind::Fences) reader.push_back(FenceOp(kFenceR, kFenceR));
    reader.push_back(Timed(LoadOp(x, 8, false, 1), 1));
  };
  litmus.outcome = [](const Registers& r) {
    return "y=" + std::to_string(Reg(r, 1, 0)) + " x=" + std::to_string(Reg(r, 1, 1));
  };
  auto relaxed = [](const Registers& r) { return Reg(r, 1, 0) == 1 && Reg(r, 1, 1) == 0; };
  if (kind == MpKind::Plain) litmus.wanted = relaxed;
  else litmus.forbidden = relaxed;
  // Without fences only the iterations whose load of y returned the new
  // value after the loss could show the relaxation
  const size_t load_x = kind == MpKind::Fences ? 2 : 1;
  litmus.reached = [kind, load_x](Harness& harness, unsigned, size_t phase) -> unsigned {
    if (kind != MpKind::Plain) return LostBefore(harness, 1, phase, load_x, 0);
    const auto& registers = harness.CoreOf(1).Registers();
    const auto  y         = registers.find({phase, 0});
    return y != registers.end() && y->second == 1 && LostBefore(harness, 1, phase, 1, 0, true);
  };
  litmus.reached_minimum = 5;
  return litmus;
}

// ----------------------------------------------------------------------------
// Store buffering
// ----------------------------------------------------------------------------

Litmus StoreBuffering(bool fences) {
  Litmus litmus;
  litmus.name   = fences ? "SB+fence.w.r" : "SB";
  litmus.rvwmo  = {true, true};
  litmus.build  = [fences](unsigned, const std::vector<uint64_t>& at, Random* random,
                          HartOps* warm, HartOps* body) {
    for (unsigned hart = 0; hart < 2; hart++) {
      (*warm)[hart] = {LoadOp(at[0], 8), LoadOp(at[1], 8)};
      auto& ops     = (*body)[hart];
      ops.push_back(Timed(StoreOp(at[hart], 8, 1), 1, 1));
      if (fences) ops.push_back(FenceOp(kFenceW, kFenceR));
      ops.push_back(Timed(LoadOp(at[1 - hart], 8, false, 0), static_cast<int>(random->Range(1, 8))));
    }
  };
  litmus.outcome = [](const Registers& r) {
    return "(" + std::to_string(Reg(r, 0, 0)) + "," + std::to_string(Reg(r, 1, 0)) + ")";
  };
  auto both_old = [](const Registers& r) { return Reg(r, 0, 0) == 0 && Reg(r, 1, 0) == 0; };
  if (fences) {
    litmus.forbidden = both_old;
    litmus.reached   = [](Harness& harness, unsigned, size_t phase) {
      return LostBefore(harness, 0, phase, 2, 1) + LostBefore(harness, 1, phase, 2, 1);
    };
    litmus.reached_minimum = 5;
  } else {
    litmus.wanted = both_old;
  }
  return litmus;
}

// ----------------------------------------------------------------------------
// Read-read coherence
// ----------------------------------------------------------------------------

// Hart 0 writes x twice, harts 1 (TSO) and 2 (RVWMO) load x twice. The
// younger load hits early and the older one is issued late, so that the
// write invalidates x between them.
Litmus CoherentReads() {
  Litmus litmus;
  litmus.name   = "CoRR";
  litmus.rvwmo  = {false, false, true};
  litmus.locations = 1;
  litmus.latency_max = 30;
  litmus.build  = [](unsigned, const std::vector<uint64_t>& at, Random* random, HartOps* warm,
                    HartOps* body) {
    const uint64_t x = at[0];
    (*warm)[1]       = {LoadOp(x, 8)};
    (*warm)[2]       = {LoadOp(x, 8)};
    (*body)[0]       = {Timed(StoreOp(x, 8, 1), 1, 1), FenceOp(), StoreOp(x, 8, 2)};
    for (unsigned hart = 1; hart < 3; hart++)
      (*body)[hart] = {Timed(LoadOp(x, 8, false, 0), static_cast<int>(random->Range(1, 40))),
                       Timed(LoadOp(x, 8, false, 1), 1)};
  };
  litmus.outcome = [](const Registers& r) {
    return "tso " + std::to_string(Reg(r, 1, 0)) + "," + std::to_string(Reg(r, 1, 1)) +
           " rvwmo " + std::to_string(Reg(r, 2, 0)) + "," + std::to_string(Reg(r, 2, 1));
  };
  litmus.forbidden = [](const Registers& r) {
    return Reg(r, 1, 1) < Reg(r, 1, 0) || Reg(r, 2, 1) < Reg(r, 2, 0);
  };
  litmus.reached = [](Harness& harness, unsigned, size_t phase) {
    return LostBefore(harness, 1, phase, 1, 0) + LostBefore(harness, 2, phase, 1, 0);
  };
  litmus.reached_minimum = 5;
  return litmus;
}

// Merged misses (W2). The reader stores the low half of x with its address
// issued after two loads of x and its data late. Load a reads all of x and
// must wait for the store data after the install, so it gives the fill up;
// load b reads the high half and completes at the install. The writer's store
// to the high half is swept over the interval until a replays, and b must not
// keep the old half while a returns the new one. The axiomatic checker does
// not take two sizes at one location, so the outcome and the squash check
// judge this test.
Litmus MergedReads() {
  Litmus litmus;
  litmus.name        = "CoRR+merged";
  litmus.rvwmo       = {false, true};
  litmus.axiomatic   = false;
  litmus.locations   = 1;
  litmus.latency_max = 24;
  litmus.skew        = 0;
  litmus.build = [](unsigned iteration, const std::vector<uint64_t>& at, Random* random,
                    HartOps*, HartOps* body) {
    const uint64_t x = at[0] & ~7ull;
    (*body)[0] = {Timed(StoreOp(x + 4, 4, 1), static_cast<int>(random->Range(10, 90)), 1)};
    (*body)[1] = {Timed(StoreOp(x, 4, 0x5000 + iteration), static_cast<int>(random->Range(3, 12)),
                        static_cast<int>(random->Range(80, 120))),
                  Timed(LoadOp(x, 8, false, 0), 1), Timed(LoadOp(x + 4, 4, false, 1), 1)};
  };
  litmus.outcome = [](const Registers& r) {
    return "a.high=" + std::to_string(Reg(r, 1, 0) >> 32) + " b=" + std::to_string(Reg(r, 1, 1));
  };
  litmus.forbidden = [](const Registers& r) { return (Reg(r, 1, 0) >> 32) > Reg(r, 1, 1); };
  litmus.reached   = [](Harness& harness, unsigned, size_t phase) {
    return LostBefore(harness, 1, phase, 2, 1);
  };
  litmus.reached_minimum = 3;
  return litmus;
}

// Split loads (W3), default build. Line pair A, B per iteration with the
// split load s reading the last four bytes of A and the first four of B.
// Case second: the reader holds B and loads B+0 after s, which hits early,
// while A misses; the writer's store to B+0 is swept over the interval until
// s returns. Case first: MP over flag and A with FENCE r,r before s, the
// reader holds A and not B, so s waits between its passes for B while the
// writer's store to A invalidates its first half.
Litmus SplitReads(bool first_line) {
  Litmus litmus;
  litmus.name        = first_line ? "MP+fence.r.r+split" : "CoRR+split";
  litmus.rvwmo       = {true, true};
  litmus.locations   = 3;
  litmus.latency_max = 40;
  litmus.skew        = 10;
  litmus.build = [first_line](unsigned, const std::vector<uint64_t>& at, Random* random,
                              HartOps* warm, HartOps* body) {
    const uint64_t a = at[0] & ~63ull, b = a + 64, flag = at[2];
    const uint64_t split = a + 60;
    if (first_line) {
      (*warm)[0] = {StoreOp(flag, 8, 2)};
      (*warm)[1] = {LoadOp(a, 8)};
      (*body)[0] = {Timed(StoreOp(split, 4, 1), 1, 1), FenceOp(kFenceW, kFenceW),
                    Timed(StoreOp(flag, 8, 1), 1, 1)};
      (*body)[1] = {Timed(LoadOp(flag, 8, false, 0), static_cast<int>(random->Range(1, 40))),
                    FenceOp(kFenceR, kFenceR), Timed(LoadOp(split, 8, false, 1), 1)};
    } else {
      (*warm)[1] = {LoadOp(b, 4)};
      (*body)[0] = {Timed(StoreOp(b, 4, 1), static_cast<int>(random->Range(1, 40)), 1)};
      (*body)[1] = {Timed(LoadOp(split, 8, false, 0), 1),
                    Timed(LoadOp(b, 4, false, 1), static_cast<int>(random->Range(1, 6)))};
    }
  };
  if (first_line) {
    litmus.outcome = [](const Registers& r) {
      return "flag=" + std::to_string(Reg(r, 1, 0)) +
             " a=" + std::to_string(Reg(r, 1, 1) & 0xffff'ffffull);
    };
    litmus.forbidden = [](const Registers& r) {
      return Reg(r, 1, 0) == 1 && (Reg(r, 1, 1) & 0xffff'ffffull) == 0;
    };
    // s was squashed, which only an Inv of A can cause here, or a snoop of A
    // arrived between the last issue of s and its result
    litmus.reached = [](Harness& harness, unsigned, size_t phase) -> unsigned {
      Core&      core   = harness.CoreOf(1);
      if (core.SquashCycles().count({phase, 2})) return 1;
      const auto timing = core.LoadTimings().find({phase, 2});
      if (timing == core.LoadTimings().end() || !timing->second.result) return 0;
      const uint64_t line = core.Phases()[phase].ops[2].pa >> 6;
      for (const auto& snoop : harness.HomeNode().SnoopRecords())
        if (snoop.hart == 1 && snoop.line == line && snoop.arrived > timing->second.issue &&
            snoop.arrived < timing->second.result)
          return 1;
      return 0;
    };
  } else {
    litmus.outcome = [](const Registers& r) {
      return "s.b=" + std::to_string(Reg(r, 1, 0) >> 32) + " b=" + std::to_string(Reg(r, 1, 1));
    };
    litmus.forbidden = [](const Registers& r) { return (Reg(r, 1, 0) >> 32) > Reg(r, 1, 1); };
    litmus.reached   = [](Harness& harness, unsigned, size_t phase) {
      return LostBefore(harness, 1, phase, 1, 0);
    };
  }
  litmus.reached_minimum = 3;
  return litmus;
}

// A second system in one test needs simulation time back at zero, because
// Verilator adds models only then
void Restart(TestRun* run) { run->context->time(0); }

bool TestSplitReads(TestRun* run) {
  if (!kMisalignSplit) {
    std::printf("  the misaligned split unit is not built, so the split cases cannot run\n");
    return false;
  }
  const bool second = RunLitmusWmo(run, SplitReads(false));
  Restart(run);
  return RunLitmusWmo(run, SplitReads(true)) && second;
}

// ----------------------------------------------------------------------------
// Random multi-hart runs in both modes
// ----------------------------------------------------------------------------

// TSO traffic with FENCEs of random sets and atomics with random aq and rl
std::vector<ProgOp> WmoOps(Random* random, unsigned count, const Footprint& footprint,
                           std::map<uint64_t, uint64_t>* counters, bool atomics) {
  std::vector<ProgOp> ops = TsoOps(random, count, footprint, counters, atomics);
  for (auto& op : ops) {
    if (op.kind == Kind::Fence && &op != &ops.back()) op = RandomFence(random);
    if (op.kind == Kind::Amo || op.kind == Kind::Lr || op.kind == Kind::Sc) {
      op.aq = random->Chance(0.5);
      op.rl = random->Chance(0.5);
    }
  }
  return ops;
}

struct WmoRun {
  uint64_t squashes = 0;
  bool     ok       = false;
};

WmoRun RunWmo(TestRun* run, const std::vector<bool>& modes, unsigned lines, unsigned count,
              bool translate, bool atomics, const char* label, bool aliases = false) {
  const unsigned harts = static_cast<unsigned>(modes.size());
  Report     report;
  TestConfig config       = BaseConfig(run, harts);
  config.single_reference = false;
  config.tso_check        = true;
  config.home             = RecallingHome();
  config.core.flush_rate  = 0.01;
  config.max_cycles       = 400000;
  config.slow_hits        = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Footprint  footprint = SameSetFootprint(&random, lines);
  harness.HomeNode().AddRecallLines(footprint.lines);

  Ctx ctx = Bare();
  if (translate) {
    ctx = Supervisor();
    for (uint64_t mega = 0; mega < 4; mega++)
      harness.Tables().Map(1, kData + mega * 0x20'0000, kData + mega * 0x20'0000, 1, kPermRw);
  }
  Random   alias_random(run->seed * 7 + 3);
  AliasMap alias_map;
  if (aliases) {
    ctx       = Supervisor();
    alias_map = MapAliases(&harness.Tables(), &alias_random, footprint.lines);
  }
  std::map<uint64_t, uint64_t> counters;
  std::string                  shown;
  for (unsigned hart = 0; hart < harts; hart++) {
    Ctx mode = ctx;
    mode.rvwmo = modes[hart];
    shown += modes[hart] ? " RVWMO" : " TSO";
    const auto ops =
        WmoOps(&random, static_cast<unsigned>(count * run->scale), footprint, &counters, atomics);
    harness.CoreOf(hart).SetProgram(
        aliases ? AliasedPhases(alias_map, &alias_random, mode, ops, harness.Tables())
                : std::vector<Phase>{MakePhase(mode, ops, harness.Tables())});
  }
  std::printf("  %s: harts%s\n", label, shown.c_str());
  WmoRun result;
  result.ok = harness.Run();
  for (unsigned hart = 0; hart < harts; hart++)
    result.squashes += harness.CoreOf(hart).Stats().squash_named;
  run->measures.push_back("snoop_latency_max_" + std::string(label) + " " +
                          std::to_string(harness.HomeNode().MaxSnoopLatency()));
  result.ok = Finish(run, &harness, &report, result.ok);
  return result;
}

// Modes for a seed with at least one hart in each
std::vector<bool> MixedModes(uint64_t seed, unsigned harts) {
  Random            random(seed * 977 + 5);
  std::vector<bool> modes(harts);
  for (unsigned hart = 0; hart < harts; hart++) modes[hart] = random.Chance(0.5);
  modes[random.Range(0, harts - 1)] = true;
  bool any_tso                      = false;
  for (bool mode : modes) any_tso |= !mode;
  if (!any_tso) modes[0] = false;
  return modes;
}

// The same program and seed with every hart in TSO mode and then in RVWMO
// mode. The figures are only reported, because the two runs take different
// paths once a squash differs.
bool TestSquashCount(TestRun* run) {
  const unsigned harts = 4;
  const WmoRun   tso   = RunWmo(run, std::vector<bool>(harts, false), 6, 900, false, false, "tso");
  Restart(run);
  const WmoRun   wmo   = RunWmo(run, std::vector<bool>(harts, true), 6, 900, false, false, "rvwmo");
  std::printf("SQUASHES wmo_squash_count seed %llu tso %llu rvwmo %llu\n",
              static_cast<unsigned long long>(run->seed),
              static_cast<unsigned long long>(tso.squashes),
              static_cast<unsigned long long>(wmo.squashes));
  run->measures.push_back("squashes_tso " + std::to_string(tso.squashes));
  run->measures.push_back("squashes_rvwmo " + std::to_string(wmo.squashes));
  return tso.ok && wmo.ok;
}

// ----------------------------------------------------------------------------
// Mode change
// ----------------------------------------------------------------------------

// Hart 0 alternates TSO and RVWMO phases of random traffic on lines shared
// with harts 1 to 3, which run without a break. Each phase after the first
// dispatches in the first cycle after its context, with a load issued at
// once. MODEL is read in the cycle of every change and in the cycle after,
// and while traffic runs.
bool RunModeChange(TestRun* run, bool registers) {
  Report     report;
  TestConfig config       = BaseConfig(run, 4);
  config.single_reference = false;
  config.tso_check        = true;
  config.register_chance  = 1.0;
  config.max_cycles       = 400000;
  config.home             = RecallingHome();
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Footprint  footprint = SameSetFootprint(&random, 6);
  harness.HomeNode().AddRecallLines(footprint.lines);
  Core& core = harness.CoreOf(0);

  struct ModelRead {
    uint64_t accepted;
    uint64_t data;
  };
  std::vector<ModelRead> reads;
  auto read_model = [&harness, &reads, registers]() {
    if (!registers) return;
    harness.QueueRegister(Capture(0x80, [&harness, &reads](uint64_t data) {
      reads.push_back({harness.Cycle() - 1, data});
    }));
  };

  std::map<uint64_t, uint64_t> counters;
  constexpr unsigned           kPhases = 8;
  std::vector<Phase>           phases;
  for (unsigned phase = 0; phase < kPhases; phase++) {
    auto ops = WmoOps(&random, static_cast<unsigned>(120 * run->scale), footprint, &counters, false);
    const Location& location = random.Pick(footprint.locations);
    ProgOp          first    = LoadOp(location.address, location.size);
    first.issue_delay        = 1;
    ops.insert(ops.begin(), first);
    Phase next             = MakePhase(ModeCtx(phase % 2 == 1), ops, harness.Tables());
    next.dispatch_at_start = phase > 0;
    next.before            = read_model;
    phases.push_back(next);
  }
  core.SetProgram(phases);
  for (unsigned hart = 1; hart < 4; hart++)
    harness.CoreOf(hart).SetProgram(
        {MakePhase(ModeCtx(hart % 2 == 1),
                   WmoOps(&random, static_cast<unsigned>(900 * run->scale), footprint, &counters,
                          false),
                   harness.Tables())});

  // A read in the cycle after each change, and one every 2000 cycles
  size_t changes = 0;
  harness.SetCycleHook([&](uint64_t cycle) {
    const auto& contexts = core.Contexts();
    if (contexts.size() > changes) {
      changes = contexts.size();
      if (contexts.back().first + 1 == cycle) read_model();
    }
    if (cycle % 2000 == 0) read_model();
  });
  if (registers) harness.QueueRegister(Read(0x00, 1u << 4, 1u << 4));
  bool ok = harness.Run();

  // Expected MODEL: the mode presented in the cycle before the accept
  const auto& contexts = core.Contexts();
  auto mode_at = [&contexts](uint64_t cycle) {
    bool mode = false;
    for (const auto& [from, ctx] : contexts)
      if (from <= cycle) mode = ctx.rvwmo;
    return mode;
  };
  unsigned at_change = 0, after_change = 0, wrong = 0;
  for (const auto& read : reads) {
    const bool expect = mode_at(read.accepted - 1);
    if ((read.data & 1) != expect || (read.data >> 1) != 0) {
      if (wrong++ < 4)
        report.Fail(harness.Cycle(), "MODEL read accepted in cycle " +
                                         std::to_string(read.accepted) + " gave " +
                                         Hex(read.data) + ", expected " + std::to_string(expect));
    }
    for (size_t change = 1; change < contexts.size(); change++) {
      at_change += read.accepted == contexts[change].first;
      after_change += read.accepted == contexts[change].first + 1;
    }
  }

  // The first load of each later phase is dispatched right after the change
  unsigned prompt = 0;
  for (size_t change = 1; change < contexts.size(); change++) {
    const auto timing = core.LoadTimings().find({change, 0});
    if (timing != core.LoadTimings().end() &&
        timing->second.dispatch == contexts[change].first + 1)
      prompt++;
  }
  std::printf("  mode changes %zu, MODEL reads %zu (%u in a change cycle, %u in the cycle "
              "after), first dispatch in the cycle after the change %u\n",
              contexts.size() - 1, reads.size(), at_change, after_change, prompt);
  if (ok && contexts.size() != kPhases)
    report.Fail(harness.Cycle(), "hart 0 presented " + std::to_string(contexts.size()) +
                                     " contexts, expected " + std::to_string(kPhases));
  if (ok && registers && (at_change + 1 < kPhases || after_change + 1 < kPhases))
    report.Fail(harness.Cycle(), "MODEL was not read in every change cycle and the cycle after");
  if (ok && prompt + 1 < kPhases)
    report.Fail(harness.Cycle(), "a phase did not dispatch in the first cycle after its change");
  return Finish(run, &harness, &report, ok);
}

const TestTable kWmoTests({
    {"wmo_random_2",
     [](TestRun* run) { return RunWmo(run, {true, false}, 12, 1200, false, false, "2hart").ok; }},
    {"wmo_random_4",
     [](TestRun* run) { return RunWmo(run, MixedModes(run->seed, 4), 10, 800, true, false, "4hart", true).ok; }},
    {"wmo_atomics",
     [](TestRun* run) { return RunWmo(run, MixedModes(run->seed, 3), 10, 600, false, true, "atomics").ok; }},
    {"wmo_squash_count", TestSquashCount},
    {"wmo_mode_change", [](TestRun* run) { return RunModeChange(run, true); }},
    {"wmo_mode_traffic", [](TestRun* run) { return RunModeChange(run, false); }},
    {"wmo_mp", [](TestRun* run) { return RunLitmusWmo(run, MessagePassing(MpKind::Plain)); }},
    {"wmo_mp_fences", [](TestRun* run) { return RunLitmusWmo(run, MessagePassing(MpKind::Fences)); }},
    {"wmo_mp_acquire", [](TestRun* run) { return RunLitmusWmo(run, MessagePassing(MpKind::Acquire)); }},
    {"wmo_sb", [](TestRun* run) { return RunLitmusWmo(run, StoreBuffering(false)); }},
    {"wmo_sb_fences", [](TestRun* run) { return RunLitmusWmo(run, StoreBuffering(true)); }},
    {"wmo_corr", [](TestRun* run) { return RunLitmusWmo(run, CoherentReads()); }},
    {"wmo_corr_merged", [](TestRun* run) { return RunLitmusWmo(run, MergedReads()); }},
    {"wmo_corr_split", TestSplitReads},
});

}  // namespace

}  // namespace lgh
