// ----------------------------------------------------------------------------
// lgh_cov_dump.cpp
// Writes and clears the coverage database
// ----------------------------------------------------------------------------

#include <unistd.h>

#include <string>

#include "verilated.h"
#include "verilated_cov.h"

namespace {
unsigned write_count = 0;
}

// Every model of a harness is still alive at its first final call, and the
// database sums points of the same name. The points are cleared after the
// write because the counters of a finished model are freed with it.
extern "C" void lgh_cov_write() {
  VerilatedContext* context = Verilated::threadContextp();
  const std::string name = context->coverageFilename() + "-" + std::to_string(getpid()) + "-" +
                           std::to_string(write_count++) + ".dat";
  context->coveragep()->write(name);
  context->coveragep()->clear();
}
