// ----------------------------------------------------------------------------
// lgh_tb_main.cpp
// Test selection and result lines
// ----------------------------------------------------------------------------

#include <cstdio>
#include <cstdlib>
#include <exception>
#include <memory>
#include <string>

#include "lgh_tb_tests.h"
#include "verilated.h"

namespace {

std::string PlusArg(VerilatedContext* context, const char* name) {
  const std::string prefix = std::string("+") + name + "=";
  const std::string match  = context->commandArgsPlusMatch((std::string(name) + "=").c_str());
  return match.rfind(prefix, 0) == 0 ? match.substr(prefix.size()) : "";
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  if (!std::string(context->commandArgsPlusMatch("list")).empty()) {
    for (const auto& test : lgh::Tests()) std::printf("%s\n", test.name.c_str());
    return 0;
  }

  const std::string name  = PlusArg(context.get(), "test");
  const std::string seed  = PlusArg(context.get(), "seed");
  const std::string scale = PlusArg(context.get(), "scale");

  // Unknown values are caught only when state starts random
  if (context->randReset() != 2) {
    std::printf("FAIL %s: run with +verilator+rand+reset+2\n", name.c_str());
    return 1;
  }

  for (const auto& test : lgh::Tests()) {
    if (test.name != name) continue;
    lgh::TestRun run{context.get(), seed.empty() ? 1 : std::strtoull(seed.c_str(), nullptr, 0),
                     scale.empty() ? 1.0 : std::atof(scale.c_str()),
                     !std::string(context->commandArgsPlusMatch("trace")).empty(), {}};
    bool ok = false;
    try {
      ok = lgh::ProbeFeatures(&run) && test.run(&run);
    } catch (const std::exception& error) {
      std::printf("  exception: %s\n", error.what());
    }
    for (const auto& measure : run.measures) std::printf("MEASURE %s\n", measure.c_str());
    std::printf("%s %s seed %llu\n", ok ? "PASS" : "FAIL", name.c_str(),
                static_cast<unsigned long long>(run.seed));
    return ok ? 0 : 1;
  }
  std::printf("FAIL %s: no such test\n", name.c_str());
  return 1;
}
