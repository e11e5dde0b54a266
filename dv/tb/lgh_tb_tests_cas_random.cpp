// ----------------------------------------------------------------------------
// lgh_tb_tests_cas_random.cpp
// Random multi-hart tests of Zabha and Zacas
// ----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

using Regs = std::map<int, uint64_t>;

uint64_t LaneMask(unsigned size) { return size >= 8 ? ~0ull : (1ull << (8 * size)) - 1; }

int64_t Signed(uint64_t value, unsigned size) {
  return static_cast<int64_t>(Extend(value, size, true));
}

// High and low doublewords of a 16-byte value
std::string Quad(uint64_t high, uint64_t low) {
  char text[40];
  std::snprintf(text, sizeof text, "0x%016llx_%016llx", static_cast<unsigned long long>(high),
                static_cast<unsigned long long>(low));
  return text;
}

uint64_t Reg(const Regs& regs, int dest) {
  const auto found = regs.find(dest);
  return found == regs.end() ? 0 : found->second;
}

// Modes of a seed with at least one hart in each
std::vector<bool> HartModes(uint64_t seed, unsigned harts) {
  Random            random(seed * 613 + 29);
  std::vector<bool> modes(harts);
  for (unsigned hart = 0; hart < harts; hart++) modes[hart] = random.Chance(0.5);
  const unsigned weak   = static_cast<unsigned>(random.Range(0, harts - 1));
  modes[weak]           = true;
  modes[(weak + 1) % harts] = false;
  return modes;
}

TestConfig RandomConfig(TestRun* run, unsigned harts) {
  TestConfig config       = BaseConfig(run, harts);
  config.single_reference = false;
  config.tso_check        = true;
  config.home             = RecallingHome();
  config.core.flush_rate  = 0.01;
  config.max_cycles       = 600000;
  config.slow_hits        = true;
  return config;
}

Ctx ModeCtx(bool rvwmo) {
  Ctx ctx   = Bare();
  ctx.rvwmo = rvwmo;
  return ctx;
}

std::string ModeNames(const std::vector<bool>& modes) {
  std::string text;
  for (bool weak : modes) text += weak ? " RVWMO" : " TSO";
  return text;
}

bool Close(TestRun* run, Harness* harness, Report* report, bool ok, const std::string& label) {
  run->measures.push_back("snoop_latency_max_" + label + " " +
                          std::to_string(harness->HomeNode().MaxSnoopLatency()));
  return Finish(run, harness, report, ok);
}

// State of a run whose phases each hart builds from the registers of its last
// phase, shared by the callbacks of every hart
struct HartRun {
  Harness*              harness = nullptr;
  Report*               report  = nullptr;
  Random                random{1};
  std::vector<bool>     modes;
  std::vector<unsigned> left;    // rounds per hart
  std::vector<uint64_t> stamps;  // private store values per hart

  // Rounds per hart after scaling, with stamps counting up from hart + 1 at stamp_shift
  unsigned Start(TestRun* run, Harness* run_harness, Report* run_report, unsigned rounds,
                 unsigned stamp_shift) {
    const unsigned harts = run_harness->Config().harts;
    const unsigned total = static_cast<unsigned>(rounds * run->scale);
    harness              = run_harness;
    report               = run_report;
    random               = Random(run->seed);
    modes                = HartModes(run->seed, harts);
    left.assign(harts, total);
    for (unsigned hart = 0; hart < harts; hart++)
      stamps.push_back(static_cast<uint64_t>(hart + 1) << stamp_shift);
    return total;
  }

  void  Fail(const std::string& text) { report->Fail(harness->Cycle(), text); }
  Phase Make(unsigned hart, std::vector<ProgOp> ops) {
    return MakePhase(ModeCtx(modes[hart]), std::move(ops), harness->Tables());
  }
};

// ----------------------------------------------------------------------------
// Byte and halfword lanes
// ----------------------------------------------------------------------------

// Every lane of a word belongs to one hart, and its neighbors to others. The
// owner alone writes the lane, with AMOs of all nine opcodes and plain
// stores, each writing a value new to the lane, so it knows every value the
// lane returns to it. Any hart loads any lane.
struct Lane {
  uint64_t           address = 0;
  unsigned           size    = 1;
  unsigned           owner   = 0;
  uint64_t           value   = 0;
  std::set<uint64_t> used;
};

// Opcode and operand that turn old into target, with random bits above the lane
std::pair<AmoOp, uint64_t> LaneStep(Random* random, uint64_t old_value, uint64_t target,
                                    unsigned size) {
  const uint64_t     mask = LaneMask(size);
  std::vector<AmoOp> options = {AmoOp::Swap, AmoOp::Add, AmoOp::Xor};
  if ((target & old_value) == old_value) options.push_back(AmoOp::Or);
  if ((target & ~old_value & mask) == 0) options.push_back(AmoOp::And);
  options.push_back(target < old_value ? AmoOp::Minu : AmoOp::Maxu);
  options.push_back(Signed(target, size) < Signed(old_value, size) ? AmoOp::Min : AmoOp::Max);

  const AmoOp op      = random->Pick(options);
  uint64_t    operand = target;
  switch (op) {
    case AmoOp::Add: operand = (target - old_value) & mask; break;
    case AmoOp::Xor: operand = target ^ old_value; break;
    case AmoOp::Or:  operand = (target & ~old_value) | (random->Next() & old_value); break;
    case AmoOp::And: operand = target | (random->Next() & ~old_value & mask); break;
    default:         break;
  }
  return {op, operand | (random->Next() & ~mask)};
}

std::vector<Lane> LaneLayout(Random* random, unsigned harts, unsigned lines) {
  // Lane sizes of the three kinds of word: bytes, halfwords, and a mix
  const std::vector<std::vector<unsigned>> words = {
      {1, 1, 1, 1, 1, 1, 1, 1}, {2, 2, 2, 2}, {1, 1, 2, 2, 1, 1}};
  std::vector<Lane> lanes;
  for (unsigned line = 0; line < lines; line++) {
    const uint64_t base   = kData + line * kSetStride;
    const unsigned first  = static_cast<unsigned>(random->Range(0, 5));
    for (unsigned kind = 0; kind < words.size(); kind++) {
      uint64_t address = base + 8 * (first + kind);
      unsigned owner   = static_cast<unsigned>(random->Range(0, harts - 1));
      for (unsigned size : words[kind]) {
        Lane lane;
        lane.address = address;
        lane.size    = size;
        lane.owner   = owner;
        lanes.push_back(lane);
        address += size;
        owner = (owner + 1) % harts;
      }
    }
  }
  return lanes;
}

bool RunLanes(TestRun* run, unsigned harts, unsigned lines, unsigned count) {
  Report     report;
  Harness    harness(RandomConfig(run, harts), run->context, &report);
  Random     random(run->seed);
  const auto modes = HartModes(run->seed, harts);
  auto       lanes = LaneLayout(&random, harts, lines);
  std::vector<uint64_t> line_numbers;
  for (unsigned line = 0; line < lines; line++)
    line_numbers.push_back((kData + line * kSetStride) >> 6);
  harness.HomeNode().AddRecallLines(line_numbers);

  // Expected AMO results by hart and destination register
  std::vector<std::map<int, uint64_t>> expected(harts);
  unsigned amos = 0;
  for (unsigned hart = 0; hart < harts; hart++) {
    std::vector<size_t> own;
    for (size_t index = 0; index < lanes.size(); index++)
      if (lanes[index].owner == hart) own.push_back(index);

    std::vector<ProgOp> ops;
    const unsigned      total = static_cast<unsigned>(count * run->scale);
    for (unsigned i = 0; i < total; i++) {
      const unsigned pick  = static_cast<unsigned>(random.Range(0, 99));
      Lane&          lane  = lanes[random.Pick(own)];
      const uint64_t mask  = LaneMask(lane.size);
      const bool     fresh = lane.used.size() < mask / 2;
      uint64_t       target = 0;
      while (fresh && (target == 0 || lane.used.count(target))) target = random.Next() & mask;

      if (pick < 4) {
        ops.push_back(RandomFence(&random));
      } else if (pick < 60 && fresh) {
        const auto [amo, operand] = LaneStep(&random, lane.value, target, lane.size);
        if (AmoResult(amo, lane.value, operand, lane.size) != target)
          throw std::logic_error("lane step does not reach its target");
        const int dest = static_cast<int>(ops.size());
        ProgOp    op   = AtomicOp(Kind::Amo, lane.address, lane.size, operand,
                                  static_cast<uint8_t>(amo), dest);
        op.aq          = random.Chance(0.5);
        op.rl          = random.Chance(0.5);
        expected[hart][dest] = Extend(lane.value, lane.size, true);
        ops.push_back(op);
        amos++;
      } else if (pick < 72 && fresh) {
        ops.push_back(StoreOp(lane.address, lane.size, target | (random.Next() & ~mask)));
      } else {
        const Lane& any = random.Pick(lanes);
        ops.push_back(LoadOp(any.address, any.size, random.Chance(0.5)));
        continue;
      }
      if (ops.back().kind == Kind::Fence) continue;
      lane.value = target;
      lane.used.insert(target);
    }
    ops.push_back(FenceOp());
    harness.CoreOf(hart).SetProgram({MakePhase(ModeCtx(modes[hart]), ops, harness.Tables())});
  }
  std::printf("  lanes: %u harts%s, %zu lanes, %u AMOs\n", harts, ModeNames(modes).c_str(),
              lanes.size(), amos);

  bool ok = harness.Run();

  // Each lane ends at its owner's last value, and every AMO returned the
  // owner's previous value, sign-extended
  unsigned wrong = 0;
  for (const Lane& lane : lanes) {
    const uint64_t seen = harness.HomeNode().ReadMemory(lane.address, lane.size);
    if (seen != lane.value && wrong++ < 8)
      report.Fail(harness.Cycle(), "lane " + Hex(lane.address) + " size " +
                                       std::to_string(lane.size) + " of hart " +
                                       std::to_string(lane.owner) + " ends at " + Hex(seen) +
                                       ", expected " + Hex(lane.value));
  }
  for (unsigned hart = 0; hart < harts; hart++) {
    const auto& registers = harness.CoreOf(hart).Registers();
    for (const auto& [dest, value] : expected[hart]) {
      const auto found = registers.find({0, dest});
      if (found == registers.end() || found->second != value) {
        if (wrong++ < 8)
          report.Fail(harness.Cycle(), "hart " + std::to_string(hart) + " AMO #" +
                                           std::to_string(dest) + " returned " +
                                           (found == registers.end() ? std::string("nothing")
                                                                     : Hex(found->second)) +
                                           ", expected " + Hex(value));
      }
    }
  }
  return Close(run, &harness, &report, ok, "lanes_" + std::to_string(harts) + "hart");
}

// ----------------------------------------------------------------------------
// Spin lock
// ----------------------------------------------------------------------------

// A lock word counts up from 0: even is free, odd is held. A hart takes it
// with an AMOCAS from an even value v to v + 1 and gives it back by writing
// v + 2, so every value is written once as the checker needs. Inside, the
// hart loads a counter and its shadow copy, which must be equal, and stores
// both plus one. Each step is a phase, so a branch on a loaded value waits
// for the phase to drain.
struct Lock {
  uint64_t              address = 0;
  unsigned              size    = 4;
  uint64_t              counter = 0;
  uint64_t              shadow  = 0;
  unsigned              taken   = 0;
  std::vector<uint64_t> seen;  // counter values read inside
};

struct LockRun : HartRun {
  std::vector<Lock>     locks;
  std::vector<uint64_t> privates;  // one line per hart
  unsigned              failed_cas = 0;
  unsigned              spins      = 0;

  // Private stores and loads, and loads of the other locks' lines
  void Noise(unsigned hart, std::vector<ProgOp>* ops) {
    const unsigned count = static_cast<unsigned>(random.Range(0, 2));
    for (unsigned i = 0; i < count; i++) {
      const uint64_t word = privates[hart] + 8 * random.Range(0, 7);
      switch (random.Range(0, 2)) {
        case 0:  ops->push_back(StoreOp(word, 8, ++stamps[hart])); break;
        case 1:  ops->push_back(LoadOp(word, 8)); break;
        default: {
          const Lock& lock = random.Pick(locks);
          ops->push_back(LoadOp(lock.address, lock.size));
        }
      }
    }
  }

  Phase Try(unsigned hart, size_t index, uint64_t expect);
  Phase Spin(unsigned hart, size_t index);
  Phase Inside(unsigned hart, size_t index, uint64_t held);
  Phase Leave(unsigned hart, size_t index, uint64_t held, uint64_t count);
  std::vector<Phase> Next(unsigned hart);
};

// The aq, rl and FENCEs an RVWMO hart needs are always there, and a TSO hart
// draws them at random
Phase LockRun::Try(unsigned hart, size_t index, uint64_t expect) {
  const Lock&         lock = locks[index];
  std::vector<ProgOp> ops;
  Noise(hart, &ops);
  // Bits above a word compare value are left random, because the compare is at the access size
  const uint64_t above = lock.size < 8 ? random.Next() << (8 * lock.size) : 0;
  ProgOp         cas   = CasOp(lock.address, lock.size, expect | above, expect + 1, 0);
  const bool     fence = modes[hart] && random.Chance(0.3);
  cas.aq         = modes[hart] ? !fence : random.Chance(0.5);
  cas.rl         = random.Chance(0.5);
  ops.push_back(cas);
  if (fence) ops.push_back(FenceOp(kFenceR, kFenceR | kFenceW));
  Phase phase = Make(hart, ops);
  phase.then  = [this, hart, index, expect](const Regs& regs) -> std::vector<Phase> {
    const Lock&    lock   = locks[index];
    const uint64_t loaded = Reg(regs, 0);
    if (loaded != Extend(loaded, lock.size, true))
      Fail("hart " + std::to_string(hart) + " AMOCAS on lock " + Hex(lock.address) +
           " returned " + Hex(loaded) + ", which is not sign-extended");
    const uint64_t value = loaded & LaneMask(lock.size);
    if (value == expect) return {Inside(hart, index, expect + 1)};
    failed_cas++;
    if (value % 2 == 0) return {Try(hart, index, value)};
    return {Spin(hart, index)};
  };
  return phase;
}

Phase LockRun::Spin(unsigned hart, size_t index) {
  const Lock&         lock = locks[index];
  std::vector<ProgOp> ops;
  Noise(hart, &ops);
  ops.push_back(LoadOp(lock.address, lock.size, random.Chance(0.5), 0));
  Phase phase = Make(hart, ops);
  phase.then  = [this, hart, index](const Regs& regs) -> std::vector<Phase> {
    spins++;
    const uint64_t value = Reg(regs, 0) & LaneMask(locks[index].size);
    if (value % 2 == 0) return {Try(hart, index, value)};
    return {Spin(hart, index)};
  };
  return phase;
}

Phase LockRun::Inside(unsigned hart, size_t index, uint64_t held) {
  const Lock&         lock = locks[index];
  std::vector<ProgOp> ops;
  ops.push_back(LoadOp(lock.counter, 8, false, 1));
  Noise(hart, &ops);
  ops.push_back(LoadOp(lock.shadow, 8, false, 2));
  Phase phase = Make(hart, ops);
  phase.then  = [this, hart, index, held](const Regs& regs) -> std::vector<Phase> {
    Lock&          lock   = locks[index];
    const uint64_t count  = Reg(regs, 1);
    const uint64_t shadow = Reg(regs, 2);
    if (count != shadow)
      Fail("hart " + std::to_string(hart) + " holding lock " + Hex(lock.address) +
           " loaded counter " + Hex(count) + " and shadow " + Hex(shadow));
    lock.seen.push_back(count);
    return {Leave(hart, index, held, count)};
  };
  return phase;
}

Phase LockRun::Leave(unsigned hart, size_t index, uint64_t held, uint64_t count) {
  const Lock&         lock = locks[index];
  std::vector<ProgOp> ops;
  ops.push_back(StoreOp(lock.counter, 8, count + 1));
  Noise(hart, &ops);
  ops.push_back(StoreOp(lock.shadow, 8, count + 1));

  // Release by store, AMOSWAP or AMOCAS
  const unsigned kind = static_cast<unsigned>(random.Range(0, 2));
  ProgOp         release;
  if (kind == 0) {
    if (modes[hart] || random.Chance(0.3))
      ops.push_back(random.Chance(0.5) ? FenceOp(kFenceR | kFenceW, kFenceW) : FenceTsoOp());
    release = StoreOp(lock.address, lock.size, held + 1);
  } else {
    release = kind == 1 ? AtomicOp(Kind::Amo, lock.address, lock.size, held + 1,
                                   static_cast<uint8_t>(AmoOp::Swap), 3)
                        : CasOp(lock.address, lock.size, held, held + 1, 3);
    release.rl = modes[hart] || random.Chance(0.5);
    release.aq = random.Chance(0.5);
  }
  ops.push_back(release);
  Phase phase = Make(hart, ops);
  phase.then  = [this, hart, index, held, kind](const Regs& regs) -> std::vector<Phase> {
    Lock& lock = locks[index];
    lock.taken++;
    if (kind != 0 && Reg(regs, 3) != held)
      Fail("hart " + std::to_string(hart) + " release of lock " + Hex(lock.address) +
           " returned " + Hex(Reg(regs, 3)) + ", expected " + Hex(held));
    return Next(hart);
  };
  return phase;
}

// A guess of the lock value that may be stale, so that some AMOCAS fail
std::vector<Phase> LockRun::Next(unsigned hart) {
  if (left[hart] == 0) return {};
  left[hart]--;
  const size_t index = random.Range(0, locks.size() - 1);
  const Lock&  lock  = locks[index];
  uint64_t     guess = random.Chance(0.5) ? 2 * lock.taken : 2 * random.Range(0, lock.taken);
  return {Try(hart, index, guess)};
}

bool RunLock(TestRun* run, unsigned harts, unsigned iterations) {
  Report         report;
  Harness        harness(RandomConfig(run, harts), run->context, &report);
  auto           state    = std::make_shared<LockRun>();
  LockRun&       lock_run = *state;
  const unsigned total    = lock_run.Start(run, &harness, &report, iterations, 32);
  Random&        random   = lock_run.random;

  // A word lock with its counters on their own line, and a doubleword lock
  // with its counters beside it
  std::vector<uint64_t> line_numbers;
  auto line = [&line_numbers](unsigned index) {
    const uint64_t base = kData + index * kSetStride;
    line_numbers.push_back(base >> 6);
    return base;
  };
  Lock word;
  word.address = line(0) + 4 * random.Range(0, 15);
  word.size    = 4;
  const uint64_t counters = line(1);
  word.counter = counters + 8 * random.Range(0, 3);
  word.shadow  = counters + 8 * random.Range(4, 7);
  Lock dword;
  const uint64_t shared = line(2);
  const unsigned slot   = static_cast<unsigned>(random.Range(0, 7));
  dword.address = shared + 8 * slot;
  dword.size    = 8;
  dword.counter = shared + 8 * ((slot + 1 + random.Range(0, 2)) % 8);
  dword.shadow  = shared + 8 * ((slot + 4 + random.Range(0, 2)) % 8);
  lock_run.locks = {word, dword};
  for (unsigned hart = 0; hart < harts; hart++) lock_run.privates.push_back(line(3 + hart));
  harness.HomeNode().AddRecallLines(line_numbers);

  for (unsigned hart = 0; hart < harts; hart++) {
    std::vector<Phase> program = lock_run.Next(hart);
    harness.CoreOf(hart).SetProgram(std::move(program));
  }
  std::printf("  lock: %u harts%s, %u iterations each, locks at %s (W) and %s (D)\n", harts,
              ModeNames(lock_run.modes).c_str(), total, Hex(word.address).c_str(),
              Hex(dword.address).c_str());

  bool ok = harness.Run();

  // Each lock was taken the counted number of times, and every value of its
  // counter was read inside exactly once
  unsigned taken = 0;
  for (Lock& lock : lock_run.locks) {
    taken += lock.taken;
    const uint64_t value   = harness.HomeNode().ReadMemory(lock.address, lock.size);
    const uint64_t counter = harness.HomeNode().ReadMemory(lock.counter, 8);
    const uint64_t shadow  = harness.HomeNode().ReadMemory(lock.shadow, 8);
    if (value != 2 * lock.taken || counter != lock.taken || shadow != lock.taken)
      report.Fail(harness.Cycle(), "lock " + Hex(lock.address) + " taken " +
                                       std::to_string(lock.taken) + " times ends at " +
                                       Hex(value) + " with counter " + Hex(counter) +
                                       " and shadow " + Hex(shadow));
    std::sort(lock.seen.begin(), lock.seen.end());
    for (uint64_t i = 0; i < lock.seen.size(); i++)
      if (lock.seen[i] != i) {
        report.Fail(harness.Cycle(), "lock " + Hex(lock.address) + ": counter value " +
                                         Hex(i) + " was not read exactly once inside");
        break;
      }
  }
  if (ok && taken != harts * total)
    report.Fail(harness.Cycle(), "locks taken " + std::to_string(taken) + " times, expected " +
                                     std::to_string(harts * total));
  std::printf("  lock: %u failed AMOCAS, %u spins\n", lock_run.failed_cas, lock_run.spins);
  return Close(run, &harness, &report, ok, "lock_" + std::to_string(harts) + "hart");
}

// ----------------------------------------------------------------------------
// 128-bit pairs
// ----------------------------------------------------------------------------

// Pairs (n, ~n) are updated by AMOCAS.Q from the value a hart last saw, and
// read by AMOCAS.Q with a compare no pair ever holds and by plain loads of
// the two halves. A hart's AMOCAS.Q results name its next compare values.
// Successful AMOCAS.Q of one pair must form one chain from (0, 0) to the
// final value, each reading what the one before it wrote.
using Pair = std::pair<uint64_t, uint64_t>;

struct CasRecord {
  size_t pair;
  Pair   compare;
  Pair   swap;
  int    dest;
};

struct PairRun : HartRun {
  std::vector<uint64_t>             pairs;
  std::vector<std::vector<Pair>>    known;   // per hart and pair
  std::vector<std::map<Pair, Pair>> chains;  // per pair, value read to value written
  unsigned                          reads = 0, updates = 0, successes = 0;

  std::vector<Phase> Batch(unsigned hart);
};

std::vector<Phase> PairRun::Batch(unsigned hart) {
  if (left[hart] == 0) return {};
  left[hart]--;

  std::vector<ProgOp>    ops;
  std::vector<CasRecord> records;
  std::vector<Pair>      guess = known[hart];
  const unsigned         count = static_cast<unsigned>(random.Range(4, 10));
  for (unsigned i = 0; i < count; i++) {
    const size_t   index = random.Range(0, pairs.size() - 1);
    const uint64_t pair  = pairs[index];
    const unsigned pick  = static_cast<unsigned>(random.Range(0, 99));
    const int      dest  = static_cast<int>(ops.size()) * 2;
    if (pick < 40) {
      const uint64_t n       = ++stamps[hart];
      CasRecord      record  = {index, guess[index], {n, ~n}, dest};
      ProgOp         op      = CasOp(pair, 16, record.compare.first, n, dest,
                                     record.compare.second, ~n, dest + 1);
      op.aq                  = random.Chance(0.5);
      op.rl                  = random.Chance(0.5);
      guess[index]           = record.swap;
      records.push_back(record);
      ops.push_back(op);
      updates++;
    } else if (pick < 55) {
      // A high half of 0 with a low half not 0 is never a pair
      const uint64_t n      = ++stamps[hart];
      CasRecord      record = {index, {n, 0}, {n, ~n}, dest};
      ProgOp         op     = CasOp(pair, 16, n, n, dest, 0, ~n, dest + 1);
      op.aq                 = random.Chance(0.5);
      op.rl                 = random.Chance(0.5);
      records.push_back(record);
      ops.push_back(op);
      reads++;
    } else if (pick < 92) {
      const bool high_first = random.Chance(0.5);
      ops.push_back(LoadOp(pair + (high_first ? 8 : 0), 8, random.Chance(0.3)));
      if (random.Chance(0.3)) ops.push_back(RandomFence(&random));
      ops.push_back(LoadOp(pair + (high_first ? 0 : 8), 8, random.Chance(0.3)));
    } else {
      ops.push_back(RandomFence(&random));
    }
  }

  Phase phase = Make(hart, ops);
  phase.then  = [this, hart, records](const Regs& regs) -> std::vector<Phase> {
    for (const CasRecord& record : records) {
      const Pair loaded = {Reg(regs, record.dest), Reg(regs, record.dest + 1)};
      if (loaded != Pair{0, 0} && loaded.second != ~loaded.first) {
        Fail("hart " + std::to_string(hart) + " AMOCAS.Q of " + Hex(pairs[record.pair]) +
             " read the torn pair " + Quad(loaded.second, loaded.first));
        continue;
      }
      if (loaded != record.compare) {
        known[hart][record.pair] = loaded;
        continue;
      }
      successes++;
      known[hart][record.pair] = record.swap;
      if (!chains[record.pair].emplace(loaded, record.swap).second)
        Fail("two AMOCAS.Q of " + Hex(pairs[record.pair]) + " succeeded on " +
           Quad(loaded.second, loaded.first));
    }
    return Batch(hart);
  };
  return {phase};
}

bool RunPairs(TestRun* run, unsigned harts, unsigned batches) {
  Report         report;
  Harness        harness(RandomConfig(run, harts), run->context, &report);
  auto           state    = std::make_shared<PairRun>();
  PairRun&       pair_run = *state;
  const unsigned total    = pair_run.Start(run, &harness, &report, batches, 40);
  Random&        random   = pair_run.random;

  // Two pairs in each of two lines one set apart, at random 16-byte slots
  std::vector<uint64_t> line_numbers;
  for (unsigned line = 0; line < 2; line++) {
    const uint64_t base  = kData + line * kSetStride;
    const unsigned first = static_cast<unsigned>(random.Range(0, 3));
    const unsigned other = (first + 1 + static_cast<unsigned>(random.Range(0, 2))) % 4;
    pair_run.pairs.push_back(base + 16 * first);
    pair_run.pairs.push_back(base + 16 * other);
    line_numbers.push_back(base >> 6);
  }
  harness.HomeNode().AddRecallLines(line_numbers);
  pair_run.chains.resize(pair_run.pairs.size());
  pair_run.known.assign(harts, std::vector<Pair>(pair_run.pairs.size(), Pair{0, 0}));

  for (unsigned hart = 0; hart < harts; hart++)
    harness.CoreOf(hart).SetProgram(pair_run.Batch(hart));
  std::printf("  pairs: %u harts%s, %u batches each, pairs at", harts,
              ModeNames(pair_run.modes).c_str(), total);
  for (uint64_t pair : pair_run.pairs) std::printf(" %s", Hex(pair).c_str());
  std::printf("\n");

  bool ok = harness.Run();

  // Follow each chain from (0, 0) to the value in memory
  for (size_t index = 0; index < pair_run.pairs.size(); index++) {
    const uint64_t pair  = pair_run.pairs[index];
    const auto&    chain = pair_run.chains[index];
    Pair           value = {0, 0};
    size_t         steps = 0;
    for (auto next = chain.find(value); next != chain.end() && steps <= chain.size();
         next = chain.find(value)) {
      value = next->second;
      steps++;
    }
    const Pair seen = {harness.HomeNode().ReadMemory(pair, 8),
                       harness.HomeNode().ReadMemory(pair + 8, 8)};
    if (steps != chain.size() || seen != value)
      report.Fail(harness.Cycle(), "pair " + Hex(pair) + ": " + std::to_string(chain.size()) +
                                       " successful AMOCAS.Q, chain of " +
                                       std::to_string(steps) + " ending at " +
                                       Quad(value.second, value.first) + ", memory holds " +
                                       Quad(seen.second, seen.first));
  }
  std::printf("  pairs: %u updates (%u succeeded), %u reads by AMOCAS.Q\n", pair_run.updates,
              pair_run.successes, pair_run.reads);
  return Close(run, &harness, &report, ok, "pairs_" + std::to_string(harts) + "hart");
}

const TestTable kCasRandomTests({
    {"zabha_lanes_2", [](TestRun* run) { return RunLanes(run, 2, 4, 700); }},
    {"zabha_lanes_4", [](TestRun* run) { return RunLanes(run, 4, 4, 500); }},
    {"cas_lock_2", [](TestRun* run) { return RunLock(run, 2, 16); }},
    {"cas_lock_4", [](TestRun* run) { return RunLock(run, 4, 10); }},
    {"cas_pairs_2", [](TestRun* run) { return RunPairs(run, 2, 40); }},
    {"cas_pairs_4", [](TestRun* run) { return RunPairs(run, 4, 30); }},
});

}  // namespace

}  // namespace lgh
