// ----------------------------------------------------------------------------
// lgh_litmus.cpp
// Litmus tests and their TSO and RVWMO outcomes
// ----------------------------------------------------------------------------

#include "lgh_litmus.h"

#include <map>
#include <sstream>
#include <stdexcept>

#include "lgh_tso_checker.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------

constexpr uint64_t x = 0;
constexpr uint64_t y = 1;
constexpr uint64_t z = 2;

using Reg = Condition::RegisterValue;
using Mem = Condition::MemoryValue;

// Tests hold the condition's textbook verdict under TSO and under RVWMO, and
// the complete outcomes that RVWMO allows beyond TSO mode. The RVWMO
// outcomes are written out by hand from the litmus verdicts of the RISC-V
// memory model, because no operational RVWMO model is part of this library.
// TSO mode ignores the FENCE sets, the fence mode and aq and rl, so its
// verdicts are those of full fences and of AMOs that order everything.
std::vector<LitmusTest> BuildTests() {
  const auto ld    = [](uint64_t location, int dest) { return MakeLoad(location, dest); };
  const auto st    = [](uint64_t location, uint64_t value) { return MakeStore(location, value); };
  const auto fence = [] { return MakeFence(); };
  const auto swap  = [](uint64_t location, uint64_t value, int dest) {
    return MakeAmo(AmoOp::Swap, location, value, dest);
  };
  const auto acquire = [](Instr instr) { return WithOrdering(instr, true, false); };
  const auto release = [](Instr instr) { return WithOrdering(instr, false, true); };

  const Instr fence_rr  = MakeFence(true, false, true, false);
  const Instr fence_rw  = MakeFence(true, false, false, true);
  const Instr fence_ww  = MakeFence(false, true, false, true);
  const Instr fence_tso = MakeFenceTso();

  const std::vector<std::string> xy  = {"x", "y"};
  const std::vector<std::string> xyz = {"x", "y", "z"};

  const auto Forbidden = Expectation::Forbidden;
  const auto Allowed   = Expectation::Allowed;

  return {
      {"MP", xy,
       {{st(x, 1), st(y, 1)},
        {ld(y, 0), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false,
       Allowed, {{{{}, {1, 0}}, {1, 1}}}},

      {"SB", xy,
       {{st(x, 1), ld(y, 0)},
        {st(y, 1), ld(x, 0)}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Allowed, true,
       Allowed, {}},

      {"SB+fences", xy,
       {{st(x, 1), fence(), ld(y, 0)},
        {st(y, 1), fence(), ld(x, 0)}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      {"SB+amos", xy,
       {{swap(x, 1, 1), ld(y, 0)},
        {swap(y, 1, 1), ld(x, 0)}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Forbidden, false,
       Allowed, {{{{0, 0}, {0, 0}}, {1, 1}}}},

      {"IRIW", xy,
       {{st(x, 1)},
        {st(y, 1)},
        {ld(x, 0), ld(y, 1)},
        {ld(y, 0), ld(x, 1)}},
       {{Reg{2, 0, 1}, Reg{2, 1, 0}, Reg{3, 0, 1}, Reg{3, 1, 0}}, {}}, Forbidden, false,
       Allowed, {{{{}, {}, {1, 0}, {1, 0}}, {1, 1}}}},

      {"2+2W", xy,
       {{st(x, 1), st(y, 2)},
        {st(y, 1), st(x, 2)}},
       {{}, {Mem{0, 1}, Mem{1, 1}}}, Forbidden, false,
       Allowed, {{{{}, {}}, {1, 1}}}},

      {"CoRR", {"x"},
       {{st(x, 1)},
        {ld(x, 0), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      {"LB", xy,
       {{ld(x, 0), st(y, 1)},
        {ld(y, 0), st(x, 1)}},
       {{Reg{0, 0, 1}, Reg{1, 0, 1}}, {}}, Forbidden, false,
       Allowed, {{{{1}, {1}}, {1, 1}}}},

      {"WRC", xy,
       {{st(x, 1)},
        {ld(x, 0), st(y, 1)},
        {ld(y, 0), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{2, 0, 1}, Reg{2, 1, 0}}, {}}, Forbidden, false,
       Allowed, {{{{}, {1}, {1, 0}}, {1, 1}}}},

      {"S", xy,
       {{st(x, 2), st(y, 1)},
        {ld(y, 0), st(x, 1)}},
       {{Reg{1, 0, 1}}, {Mem{0, 2}}}, Forbidden, false,
       Allowed, {{{{}, {1}}, {2, 1}}}},

      {"R", xy,
       {{st(x, 1), st(y, 1)},
        {st(y, 2), ld(x, 0)}},
       {{Reg{1, 0, 0}}, {Mem{1, 2}}}, Allowed, false,
       Allowed, {}},

      {"AMO-add", {"x"},
       {{MakeAmo(AmoOp::Add, x, 1, 0)},
        {MakeAmo(AmoOp::Add, x, 1, 0)}},
       {{}, {Mem{0, 1}}}, Forbidden, false,
       Forbidden, {}},

      // SC success leaves 0 in r1
      {"LR-SC", {"x"},
       {{MakeLr(x, 0), MakeSc(x, 1, 1)},
        {st(x, 2)}},
       {{Reg{0, 0, 0}, Reg{0, 1, 0}}, {Mem{0, 1}}}, Forbidden, false,
       Forbidden, {}},

      // Ordered variants for RVWMO mode
      {"MP+fences", xy,
       {{st(x, 1), fence_ww, st(y, 1)},
        {ld(y, 0), fence_rr, ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      {"MP+fence+lr.aq", xy,
       {{st(x, 1), fence_ww, st(y, 1)},
        {acquire(MakeLr(y, 0)), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      {"MP+fence+amo.aq", xy,
       {{st(x, 1), fence_ww, st(y, 1)},
        {acquire(swap(y, 2, 0)), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      {"MP+fence.tsos", xy,
       {{st(x, 1), fence_tso, st(y, 1)},
        {ld(y, 0), fence_tso, ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      // FENCE.TSO leaves a store and a younger load unordered under RVWMO
      {"SB+fence.tsos", xy,
       {{st(x, 1), fence_tso, ld(y, 0)},
        {st(y, 1), fence_tso, ld(x, 0)}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Forbidden, false,
       Allowed, {{{{0}, {0}}, {1, 1}}}},

      // A release followed by an acquire is ordered, both being RCsc
      {"SB+rl+aq", xy,
       {{release(swap(x, 1, 1)), acquire(MakeLr(y, 0))},
        {release(swap(y, 1, 1)), acquire(MakeLr(x, 0))}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      {"WRC+fences", xy,
       {{st(x, 1)},
        {ld(x, 0), fence_rw, st(y, 1)},
        {ld(y, 0), fence_rr, ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{2, 0, 1}, Reg{2, 1, 0}}, {}}, Forbidden, false,
       Forbidden, {}},

      {"ISA2+fences", xyz,
       {{st(x, 1), fence_ww, st(y, 1)},
        {ld(y, 0), fence_rw, st(z, 1)},
        {ld(z, 0), fence_rr, ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{2, 0, 1}, Reg{2, 1, 0}}, {}}, Forbidden, false,
       Forbidden, {}},
  };
}

Program DefaultProgram(const LitmusTest& test) {
  std::vector<uint64_t> addresses;
  for (size_t location = 0; location < test.locations.size(); location++)
    addresses.push_back(location * kLineBytes);
  return ToProgram(test, addresses);
}

}  // namespace

// ----------------------------------------------------------------------------
// Access
// ----------------------------------------------------------------------------

bool Condition::Matches(const Outcome& outcome) const {
  for (const auto& reg : registers)
    if (outcome.registers.at(reg.hart).at(reg.reg) != reg.value) return false;
  for (const auto& mem : memory)
    if (outcome.memory.at(mem.location) != mem.value) return false;
  return true;
}

const std::vector<LitmusTest>& LitmusTests() {
  static const std::vector<LitmusTest> tests = BuildTests();
  return tests;
}

const LitmusTest& FindLitmus(const std::string& name) {
  for (const auto& test : LitmusTests())
    if (test.name == name) return test;
  throw std::out_of_range("no litmus test " + name);
}

Program ToProgram(const LitmusTest& test, const std::vector<uint64_t>& location_addresses) {
  if (location_addresses.size() != test.locations.size())
    throw std::invalid_argument(test.name + ": one address per location is needed");

  Program program;
  for (const auto& thread : test.harts) {
    program.harts.emplace_back();
    for (Instr instr : thread) {
      if (instr.kind != OpKind::Fence) instr.address = location_addresses.at(instr.address);
      program.harts.back().push_back(instr);
    }
  }
  for (uint64_t address : location_addresses) program.watch.push_back({address, 8});
  return program;
}

Outcome EmptyOutcome(const LitmusTest& test) {
  Outcome outcome;
  for (const auto& thread : test.harts) outcome.registers.emplace_back(RegisterCount(thread), 0);
  outcome.memory.assign(test.locations.size(), 0);
  return outcome;
}

const std::set<Outcome>& AllowedOutcomes(const LitmusTest& test) {
  static std::map<std::string, std::set<Outcome>> cache;
  const auto found = cache.find(test.name);
  if (found != cache.end()) return found->second;
  return cache.emplace(test.name, EnumerateOutcomes(DefaultProgram(test))).first->second;
}

const std::set<Outcome>& RvwmoAllowedOutcomes(const LitmusTest& test) {
  static std::map<std::string, std::set<Outcome>> cache;
  const auto found = cache.find(test.name);
  if (found != cache.end()) return found->second;

  std::set<Outcome> outcomes = AllowedOutcomes(test);
  outcomes.insert(test.rvwmo_only.begin(), test.rvwmo_only.end());
  return cache.emplace(test.name, outcomes).first->second;
}

namespace {

bool Contains(const std::set<Outcome>& allowed, const Outcome& observed, bool compare_memory) {
  if (compare_memory) return allowed.count(observed) > 0;

  for (const auto& outcome : allowed)
    if (outcome.registers == observed.registers) return true;
  return false;
}

}  // namespace

bool TsoAllows(const LitmusTest& test, const Outcome& observed, bool compare_memory) {
  return Contains(AllowedOutcomes(test), observed, compare_memory);
}

bool RvwmoAllows(const LitmusTest& test, const Outcome& observed, bool compare_memory) {
  return Contains(RvwmoAllowedOutcomes(test), observed, compare_memory);
}

// ----------------------------------------------------------------------------
// Printing
// ----------------------------------------------------------------------------

std::string ToString(const LitmusTest& test, const Condition& condition) {
  std::ostringstream text;
  const char*        separator = "";
  for (const auto& reg : condition.registers) {
    text << separator << reg.hart << ":r" << reg.reg << "=" << reg.value;
    separator = " /\\ ";
  }
  for (const auto& mem : condition.memory) {
    text << separator << test.locations.at(mem.location) << "=" << mem.value;
    separator = " /\\ ";
  }
  return text.str();
}

std::string ToString(const LitmusTest& test) {
  std::ostringstream text;
  text << test.name << "\n";
  for (size_t hart = 0; hart < test.harts.size(); hart++) {
    text << "  H" << hart << ":";
    for (const auto& instr : test.harts[hart]) {
      Instr named = instr;
      named.address = 0;
      std::string line = ToString(named);
      const auto  mark = line.find("[0x0]");
      if (instr.kind != OpKind::Fence && mark != std::string::npos)
        line.replace(mark, 5, test.locations.at(instr.address));
      text << "  " << line << ";";
    }
    text << "\n";
  }
  text << "  exists (" << ToString(test, test.condition) << ") is "
       << (test.classic == Expectation::Allowed ? "allowed" : "forbidden");
  return text.str();
}

}  // namespace lgh
