// ----------------------------------------------------------------------------
// lgh_litmus.h
// Litmus tests and their TSO and RVWMO outcomes
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <set>
#include <string>
#include <vector>

#include "lgh_tso_model.h"

namespace lgh {

enum class Expectation { Allowed, Forbidden };

// A partial outcome: every listed value must match
struct Condition {
  struct RegisterValue {
    unsigned hart;
    unsigned reg;
    uint64_t value;
  };
  struct MemoryValue {
    unsigned location;
    uint64_t value;
  };

  std::vector<RegisterValue> registers;
  std::vector<MemoryValue>   memory;

  bool Matches(const Outcome& outcome) const;
};

struct LitmusTest {
  std::string                     name;
  std::vector<std::string>        locations;     // x, y, ...
  std::vector<std::vector<Instr>> harts;         // Instr.address is a location index
  Condition                       condition;     // the outcome of interest
  Expectation                     classic;       // its textbook TSO verdict
  bool                            must_observe;  // random runs must hit the condition (TSO mode)
  Expectation                     rvwmo;         // its textbook verdict with every hart in RVWMO mode
  std::vector<Outcome>            rvwmo_only;    // whole outcomes RVWMO adds to those of TSO mode
};

const std::vector<LitmusTest>& LitmusTests();
const LitmusTest& FindLitmus(const std::string& name);  // throws std::out_of_range

// Instructions with each location replaced by its physical address
Program ToProgram(const LitmusTest& test, const std::vector<uint64_t>& location_addresses);

// Zero-filled outcome of the shape the test produces, for the harness to fill
Outcome EmptyOutcome(const LitmusTest& test);

// Enumerated once per test, with every location on its own line
const std::set<Outcome>& AllowedOutcomes(const LitmusTest& test);

// With compare_memory false, only the registers of the observation count
bool TsoAllows(const LitmusTest& test, const Outcome& observed, bool compare_memory = true);

// Every hart in RVWMO mode: the TSO outcomes plus the test's rvwmo_only table
const std::set<Outcome>& RvwmoAllowedOutcomes(const LitmusTest& test);
bool RvwmoAllows(const LitmusTest& test, const Outcome& observed, bool compare_memory = true);

std::string ToString(const LitmusTest& test);
std::string ToString(const LitmusTest& test, const Condition& condition);

}  // namespace lgh
