// ----------------------------------------------------------------------------
// lgh_tb_tests.h
// Named top-level tests
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

class VerilatedContext;

namespace lgh {

struct TestRun {
  VerilatedContext*        context;
  uint64_t                 seed;
  double                   scale;  // soak runs lengthen every random test
  bool                     trace;
  std::vector<std::string> measures;
};

struct TestEntry {
  std::string                     name;
  std::function<bool(TestRun*)>   run;
};

const std::vector<TestEntry>& Tests();

// A test file other than lgh_tb_tests.cpp adds its entries to the table with
// one static TestTable
struct TestTable {
  explicit TestTable(std::vector<TestEntry> entries);
};

// Reads FEATURE from a fresh block and sets the option expectations
bool ProbeFeatures(TestRun* run);

}  // namespace lgh
