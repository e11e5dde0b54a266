// ----------------------------------------------------------------------------
// lgh_tb_tests_wp.h
// Way prediction registers, µtags and result timing
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

// WP_SLOW comes from the harness and CONTROL bit 4 from the test library
constexpr uint64_t kFeatureWayPred = 0x100;
constexpr uint64_t kCounterMask    = 0xffff'ffffull;

// Fast path on or off over the reset value of the other bits
uint64_t FastControl(bool fast_off);
// Fast path on or off with the prefetcher and the scrub off, so that nothing
// but the test's own loads reaches the banks and the µtags
uint64_t QuietFastControl(bool fast_off);

// ----------------------------------------------------------------------------
// µtags
// ----------------------------------------------------------------------------

unsigned MicroTag(uint64_t va);
// Another line of the same set whose virtual tag folds to the same µtag
uint64_t SameMicroTag(uint64_t va);

// ----------------------------------------------------------------------------
// Result timing of one load pipe
// ----------------------------------------------------------------------------

enum class Path { Fast, SlowPredicted, SlowUnpredicted };

// A load presented on one pipe, with the issue and result cycles that the
// result port and skipped-slot rules give it
struct PipeLoad {
  uint64_t present = 0;
  Path     path    = Path::Fast;
  uint64_t issue   = 0;
  uint64_t result  = 0;
};

// Loads in presentation order, each presented no earlier than the issue of
// the one ahead
void PipeSchedule(std::vector<PipeLoad>* loads, bool fast_off);

// ----------------------------------------------------------------------------
// Sustained loads
// ----------------------------------------------------------------------------

bool RunThroughput(TestRun* run, bool fast_off);

}  // namespace lgh
