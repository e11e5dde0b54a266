// ----------------------------------------------------------------------------
// lgh_litmus.cpp
// Litmus tests and their TSO-allowed outcomes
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

using Reg = Condition::RegisterValue;
using Mem = Condition::MemoryValue;

std::vector<LitmusTest> BuildTests() {
  const auto ld    = [](uint64_t location, int dest) { return MakeLoad(location, dest); };
  const auto st    = [](uint64_t location, uint64_t value) { return MakeStore(location, value); };
  const auto fence = MakeFence;
  const auto swap  = [](uint64_t location, uint64_t value, int dest) {
    return MakeAmo(AmoOp::Swap, location, value, dest);
  };
  const std::vector<std::string> xy = {"x", "y"};

  const auto Forbidden = Expectation::Forbidden;
  const auto Allowed   = Expectation::Allowed;

  return {
      {"MP", xy,
       {{st(x, 1), st(y, 1)},
        {ld(y, 0), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false},

      {"SB", xy,
       {{st(x, 1), ld(y, 0)},
        {st(y, 1), ld(x, 0)}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Allowed, true},

      {"SB+fences", xy,
       {{st(x, 1), fence(), ld(y, 0)},
        {st(y, 1), fence(), ld(x, 0)}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Forbidden, false},

      {"SB+amos", xy,
       {{swap(x, 1, 1), ld(y, 0)},
        {swap(y, 1, 1), ld(x, 0)}},
       {{Reg{0, 0, 0}, Reg{1, 0, 0}}, {}}, Forbidden, false},

      {"IRIW", xy,
       {{st(x, 1)},
        {st(y, 1)},
        {ld(x, 0), ld(y, 1)},
        {ld(y, 0), ld(x, 1)}},
       {{Reg{2, 0, 1}, Reg{2, 1, 0}, Reg{3, 0, 1}, Reg{3, 1, 0}}, {}}, Forbidden, false},

      {"2+2W", xy,
       {{st(x, 1), st(y, 2)},
        {st(y, 1), st(x, 2)}},
       {{}, {Mem{0, 1}, Mem{1, 1}}}, Forbidden, false},

      {"CoRR", {"x"},
       {{st(x, 1)},
        {ld(x, 0), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{1, 1, 0}}, {}}, Forbidden, false},

      {"LB", xy,
       {{ld(x, 0), st(y, 1)},
        {ld(y, 0), st(x, 1)}},
       {{Reg{0, 0, 1}, Reg{1, 0, 1}}, {}}, Forbidden, false},

      {"WRC", xy,
       {{st(x, 1)},
        {ld(x, 0), st(y, 1)},
        {ld(y, 0), ld(x, 1)}},
       {{Reg{1, 0, 1}, Reg{2, 0, 1}, Reg{2, 1, 0}}, {}}, Forbidden, false},

      {"S", xy,
       {{st(x, 2), st(y, 1)},
        {ld(y, 0), st(x, 1)}},
       {{Reg{1, 0, 1}}, {Mem{0, 2}}}, Forbidden, false},

      {"R", xy,
       {{st(x, 1), st(y, 1)},
        {st(y, 2), ld(x, 0)}},
       {{Reg{1, 0, 0}}, {Mem{1, 2}}}, Allowed, false},

      {"AMO-add", {"x"},
       {{MakeAmo(AmoOp::Add, x, 1, 0)},
        {MakeAmo(AmoOp::Add, x, 1, 0)}},
       {{}, {Mem{0, 1}}}, Forbidden, false},

      // SC success leaves 0 in r1
      {"LR-SC", {"x"},
       {{MakeLr(x, 0), MakeSc(x, 1, 1)},
        {st(x, 2)}},
       {{Reg{0, 0, 0}, Reg{0, 1, 0}}, {Mem{0, 1}}}, Forbidden, false},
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

bool TsoAllows(const LitmusTest& test, const Outcome& observed, bool compare_memory) {
  const auto& allowed = AllowedOutcomes(test);
  if (compare_memory) return allowed.count(observed) > 0;

  for (const auto& outcome : allowed)
    if (outcome.registers == observed.registers) return true;
  return false;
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
