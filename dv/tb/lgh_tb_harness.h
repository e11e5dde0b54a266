// ----------------------------------------------------------------------------
// lgh_tb_harness.h
// Multi-hart system of blocks, home, walkers and cores
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "lgh_tb_bits.h"
#include "lgh_tb_core.h"
#include "lgh_tb_home.h"
#include "lgh_tb_report.h"
#include "lgh_tb_walker.h"
#include "lgh_tso_checker.h"
#include "lgh_tso_model.h"

class Vlgh_lsu;
class VerilatedContext;

namespace lgh {

struct TestConfig {
  unsigned   harts          = 1;
  uint64_t   seed           = 1;
  uint64_t   max_cycles     = 200000;
  uint64_t   hang_cycles    = 20000;
  HomeConfig home;
  CoreConfig core;
  unsigned   walk_latency_min = 1;
  unsigned   walk_latency_max = 24;
  double     walk_ready       = 0.8;
  bool       shadow           = false;  // lockstep copy with other initial state
  bool       single_reference = true;   // per-hart expected values
  bool       tso_check        = false;  // axiomatic check of the whole run
  unsigned   phase_skew_max   = 0;      // start skew of synchronized phases
  double     register_chance  = 0.5;    // a queued register access is presented
  bool       slow_hits        = false;  // WP_SLOW of every hart read once the programs end
};

constexpr uint8_t kRegWpSlow = 0x88;

struct RegAccess {
  RegReq   req;
  bool     check_data = true;
  uint64_t expect     = 0;
  bool     expect_error = false;
  uint64_t mask         = ~0ull;
  std::function<void(uint64_t)> on_data;  // receives the read data
  unsigned hart = 0;
};

// Image of every block output, with payloads masked where undefined
struct DutOutputs {
  CoreView view;
  bool     ptw_req_valid = false;
  PtwReq   ptw_req;
  bool     reg_ready     = false;
  bool     reg_rsp_valid = false;
  RegRsp   reg_rsp;
  bool     irq           = false;
  HomeInputs home;
  std::string Image() const;
};

class Harness {
 public:
  Harness(const TestConfig& config, VerilatedContext* context, Report* report);
  ~Harness();

  PageTables& Tables() { return tables_; }
  Home& HomeNode() { return *home_; }
  Core& CoreOf(unsigned hart) { return *cores_.at(hart); }
  TsoMemory& Reference() { return *reference_; }
  Walker& WalkerOf(unsigned hart) { return *walkers_.at(hart); }
  uint64_t Cycle() const { return cycle_; }
  const TestConfig& Config() const { return config_; }

  // A fresh reference after a reset that lost dirty lines
  void RestartReference();
  // Memory initialized in the home and in the reference together
  void InitMemory(uint64_t pa, unsigned size, uint64_t value);
  void QueueRegister(const RegAccess& access) { reg_queue_.push_back(access); }

  // Called at the start of every cycle, after the outputs are read
  void SetCycleHook(std::function<void(uint64_t)> hook) { cycle_hook_ = std::move(hook); }
  // Reset of the whole system at a cycle, then a hook that installs new programs
  void ScheduleReset(uint64_t cycle, std::function<void()> after) {
    resets_.push_back({cycle, std::move(after)});
  }

  bool Run();
  // Reset, then one register read; the value, or ~0 without an answer
  uint64_t ReadRegister(uint8_t address);
  void RunIdle(uint64_t cycles);
  unsigned FirstCycleChecks() const { return first_cycle_checks_; }
  // Error interrupt of a hart as sampled in the last cycle
  bool Irq(unsigned hart) const { return hart < irq_.size() && irq_[hart]; }
  // WP_SLOW of each hart at the end of the programs, with slow_hits set
  const std::vector<uint64_t>& SlowHits() const { return slow_hits_; }

 private:
  struct Instance;

  void ResetAll(unsigned cycles);
  void Tick();
  void ApplyInputs(unsigned hart, Vlgh_lsu* model);
  DutOutputs ReadOutputs(const Vlgh_lsu* model) const;
  void CheckResetOutputs(unsigned hart, const DutOutputs& out);
  void CheckFirstCycle(unsigned hart, const DutOutputs& out);
  void FinalChecks();
  void ReadSlowHits();
  bool AllDone() const;
  void Fail(const std::string& text) { report_->Fail(cycle_, text); }

  TestConfig                           config_;
  VerilatedContext*                    context_;
  Report*                              report_;
  Random                               random_;
  PageTables                           tables_;
  std::unique_ptr<Home>                home_;
  std::unique_ptr<TsoMemory>           reference_;
  std::vector<std::unique_ptr<Core>>   cores_;
  std::vector<std::unique_ptr<Walker>> walkers_;
  std::vector<std::unique_ptr<Instance>> instances_;
  uint64_t                             cycle_        = 0;
  bool                                 in_reset_     = false;
  bool                                 first_cycle_  = false;
  unsigned                             first_cycle_checks_ = 0;
  std::deque<RegAccess>                reg_queue_;
  std::deque<RegAccess>                reg_waiting_;
  std::function<void(uint64_t)>        cycle_hook_;
  std::vector<std::pair<uint64_t, std::function<void()>>> resets_;
  std::set<uint64_t>                   touched_;  // reference bytes
  std::vector<uint64_t>                phase_release_;
  std::vector<size_t>                  release_for_;
  std::vector<uint64_t>                reg_accepted_;
  uint64_t                             last_phase_change_ = 0;
  std::vector<bool>                    irq_;
  std::vector<uint64_t>                slow_hits_;
};

}  // namespace lgh
