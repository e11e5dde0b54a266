// ----------------------------------------------------------------------------
// lgh_tb_harness.cpp
// Multi-hart system of blocks, home, walkers and cores
// ----------------------------------------------------------------------------

#include "lgh_tb_harness.h"

#include <algorithm>
#include <sstream>

#include "Vlgh_lsu.h"
#include "lgh_tb_probe.h"
#include "verilated.h"

namespace lgh {

struct Harness::Instance {
  std::unique_ptr<Vlgh_lsu> model;
  std::unique_ptr<Vlgh_lsu> shadow;
  CoreDrive                 core;
  HomeOutputs               home;
  bool                      ptw_ready     = false;
  bool                      ptw_rsp_valid = false;
  PtwRsp                    ptw_rsp;
  bool                      reg_valid     = false;
  RegReq                    reg;
  bool                      shadow_failed = false;
};

namespace {

template <typename T>
void Zero(T* signal, unsigned width) {
  Drive(signal, Bits(width));
}

}  // namespace

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------

Harness::Harness(const TestConfig& config, VerilatedContext* context, Report* report)
    : config_(config), context_(context), report_(report), random_(config.seed * 7919 + 13) {
  home_      = std::make_unique<Home>(config.harts, config.home, config.seed * 31 + 1, report);
  reference_ = std::make_unique<TsoMemory>(config.harts);
  for (unsigned hart = 0; hart < config.harts; hart++) {
    cores_.push_back(
        std::make_unique<Core>(hart, config.core, config.seed * 101 + hart, report));
    walkers_.push_back(std::make_unique<Walker>(&tables_, config.seed * 211 + hart, report, hart));
    walkers_.back()->SetLatency(config.walk_latency_min, config.walk_latency_max);
    walkers_.back()->SetReadyChance(config.walk_ready);
    if (config.single_reference && config.harts == 1) cores_.back()->SetReference(reference_.get());

    // Every model starts from its own random state
    auto instance = std::make_unique<Instance>();
    context_->randSeed(static_cast<int>(config.seed * 16 + hart * 2 + 1));
    instance->model = std::make_unique<Vlgh_lsu>(context_);
    if (config.shadow) {
      context_->randSeed(static_cast<int>(config.seed * 16 + hart * 2 + 2));
      instance->shadow = std::make_unique<Vlgh_lsu>(context_);
    }
    instances_.push_back(std::move(instance));
  }
  home_->SetTrace(config.core.trace);
  home_->SetLineLostHook([this](unsigned hart, uint64_t line, uint64_t arrival) {
    cores_.at(hart)->LineLost(line, arrival);
  });
  phase_release_.assign(config.harts, 0);
  release_for_.assign(config.harts, ~size_t{0});
}

Harness::~Harness() {
  for (auto& instance : instances_) {
    instance->model->final();
    if (instance->shadow) instance->shadow->final();
  }
}

void Harness::RestartReference() {
  reference_ = std::make_unique<TsoMemory>(config_.harts);
  touched_.clear();
  if (config_.single_reference && config_.harts == 1) cores_[0]->SetReference(reference_.get());
}

void Harness::InitMemory(uint64_t pa, unsigned size, uint64_t value) {
  home_->WriteMemory(pa, size, value);
  reference_->WriteMemory(pa, size, value);
  for (unsigned i = 0; i < size; i++) touched_.insert(pa + i);
}

// ----------------------------------------------------------------------------
// Signals
// ----------------------------------------------------------------------------

void Harness::ApplyInputs(unsigned hart, Vlgh_lsu* model) {
  Instance&        instance = *instances_[hart];
  const CoreDrive& core     = instance.core;

  uint8_t disp_valid = 0;
  Bits    disp(kDispSlots * kDispW);
  for (unsigned slot = 0; slot < kDispSlots; slot++) {
    if (core.disp_valid[slot]) disp_valid |= 1u << slot;
    Pack(&disp, slot, core.disp[slot]);
  }
  model->core_lsu_disp_valid_i = disp_valid;
  Drive(&model->core_lsu_disp_i, disp);

  uint8_t ld_valid = 0;
  Bits    ld(kLoadPipes * kLdIssueW);
  for (unsigned pipe = 0; pipe < kLoadPipes; pipe++) {
    if (core.ld_valid[pipe]) ld_valid |= 1u << pipe;
    Pack(&ld, pipe, core.ld[pipe]);
  }
  model->core_lsu_ld_valid_i = ld_valid;
  Drive(&model->core_lsu_ld_i, ld);

  uint8_t st_valid  = 0;
  uint8_t std_valid = 0;
  Bits    st(kStorePipes * kStIssueW);
  Bits    std_data(kStorePipes * kStDataW);
  for (unsigned port = 0; port < kStorePipes; port++) {
    if (core.st_valid[port]) st_valid |= 1u << port;
    if (core.std_valid[port]) std_valid |= 1u << port;
    Pack(&st, port, core.st[port]);
    Pack(&std_data, port, core.std[port]);
  }
  model->core_lsu_st_valid_i  = st_valid;
  Drive(&model->core_lsu_st_i, st);
  model->core_lsu_std_valid_i = std_valid;
  Drive(&model->core_lsu_std_i, std_data);

  Bits commit(kCommitW);
  Pack(&commit, core.commit_ld, core.commit_st);
  Drive(&model->core_lsu_commit_i, commit);

  Bits flush(kFlushW);
  Pack(&flush, core.flush_lq, core.flush_sq);
  model->core_lsu_flush_valid_i = core.flush_valid;
  Drive(&model->core_lsu_flush_i, flush);

  Bits ctx(kCtxW);
  Pack(&ctx, core.ctx);
  Drive(&model->core_lsu_ctx_i, ctx);

  Bits ptw(kPtwRspW);
  Pack(&ptw, instance.ptw_rsp);
  model->ptw_lsu_req_ready_i = instance.ptw_ready;
  model->ptw_lsu_rsp_valid_i = instance.ptw_rsp_valid;
  Drive(&model->ptw_lsu_rsp_i, ptw);

  Bits reg(kRegReqW);
  Pack(&reg, instance.reg);
  model->reg_lsu_req_valid_i = instance.reg_valid;
  Drive(&model->reg_lsu_req_i, reg);

  const HomeOutputs& home = instance.home;
  Bits               snp(kHomeSnpW);
  Pack(&snp, home.snp);
  Bits rspi(kHomeRspiW);
  Pack(&rspi, home.rspi);
  model->home_lsu_req_credit_i  = home.req_credit;
  model->home_lsu_snp_valid_i   = home.snp_valid;
  Drive(&model->home_lsu_snp_i, snp);
  model->home_lsu_rspi_valid_i  = home.rspi_valid;
  Drive(&model->home_lsu_rspi_i, rspi);
  model->home_lsu_rspo_credit_i = home.rspo_credit;
}

DutOutputs Harness::ReadOutputs(const Vlgh_lsu* model) const {
  DutOutputs out;
  CoreView&  view = out.view;

  view.disp_ready = model->lsu_core_disp_ready_o;
  const Bits lq   = Sample(model->lsu_core_disp_lq_o, kDispSlots * kLqPosW);
  const Bits sq   = Sample(model->lsu_core_disp_sq_o, kDispSlots * kSqPosW);
  for (unsigned slot = 0; slot < kDispSlots; slot++) {
    view.disp_lq[slot] = Pos::FromRaw(lq.Get(slot * kLqPosW, kLqPosW), kLqPosW);
    view.disp_sq[slot] = Pos::FromRaw(sq.Get(slot * kSqPosW, kSqPosW), kSqPosW);
  }
  const Bits results = Sample(model->lsu_core_ld_result_o, kLoadPipes * kLdResultW);
  for (unsigned pipe = 0; pipe < kLoadPipes; pipe++) {
    view.ld_ready[pipe]     = (model->lsu_core_ld_ready_o >> pipe) & 1;
    view.result_valid[pipe] = (model->lsu_core_ld_result_valid_o >> pipe) & 1;
    view.result[pipe]       = UnpackLdResult(results, pipe);
  }
  const Bits done = Sample(model->lsu_core_st_done_o, kStorePipes * kStDoneW);
  for (unsigned port = 0; port < kStorePipes; port++) {
    view.st_ready[port]      = (model->lsu_core_st_ready_o >> port) & 1;
    view.st_done_valid[port] = (model->lsu_core_st_done_valid_o >> port) & 1;
    view.st_done[port]       = UnpackStDone(done, port);
  }
  view.ord_done_valid = model->lsu_core_ord_done_valid_o;
  view.ord_done       = UnpackOrdDone(Sample(model->lsu_core_ord_done_o, kOrdDoneW));
  view.squash_valid   = model->lsu_core_squash_valid_o;
  view.squash         = UnpackSquash(Sample(model->lsu_core_squash_o, kSquashW));

  out.ptw_req_valid = model->lsu_ptw_req_valid_o;
  out.ptw_req       = UnpackPtwReq(Sample(model->lsu_ptw_req_o, kPtwReqW));
  out.reg_ready     = model->lsu_reg_req_ready_o;
  out.reg_rsp_valid = model->lsu_reg_rsp_valid_o;
  out.reg_rsp       = UnpackRegRsp(Sample(model->lsu_reg_rsp_o, kRegRspW));
  out.irq           = model->lsu_irq_error_o;

  out.home.req_valid   = model->lsu_home_req_valid_o;
  out.home.req         = UnpackHomeReq(Sample(model->lsu_home_req_o, kHomeReqW));
  out.home.snp_credit  = model->lsu_home_snp_credit_o;
  out.home.rspi_credit = model->lsu_home_rspi_credit_o;
  out.home.rspo_valid  = model->lsu_home_rspo_valid_o;
  out.home.rspo        = UnpackHomeRspo(Sample(model->lsu_home_rspo_o, kHomeRspoW));
  ReadHoldProbe(model, &out.home.hold);
  return out;
}

std::string DutOutputs::Image() const {
  std::ostringstream text;
  text << std::hex << "ready " << view.disp_ready << view.ld_ready[0] << view.ld_ready[1];
  for (bool ready : view.st_ready) text << ready;
  text << reg_ready << " pos";
  for (unsigned slot = 0; slot < kDispSlots; slot++)
    text << " " << view.disp_lq[slot].Raw(kLqPosW) << "/" << view.disp_sq[slot].Raw(kSqPosW);
  for (unsigned pipe = 0; pipe < kLoadPipes; pipe++) {
    text << " result" << pipe << " " << view.result_valid[pipe];
    if (view.result_valid[pipe]) {
      const LdResult& result = view.result[pipe];
      text << " " << unsigned(result.rob_id) << " " << result.lq.Raw(kLqPosW) << " " << result.exc.valid;
      if (result.exc.valid) text << " " << unsigned(result.exc.cause) << " " << result.exc.tval;
      else text << " " << result.data;
    }
  }
  for (unsigned port = 0; port < kStorePipes; port++) {
    const StDone& done = view.st_done[port];
    text << " st_done" << port << " " << view.st_done_valid[port];
    if (view.st_done_valid[port])
      text << " " << unsigned(done.rob_id) << " " << done.sq.Raw(kSqPosW) << " " << done.exc.valid
           << " " << unsigned(done.exc.cause) << " " << done.exc.tval;
  }
  text << " ord_done " << view.ord_done_valid;
  if (view.ord_done_valid)
    text << " " << unsigned(view.ord_done.rob_id) << " " << view.ord_done.sq.Raw(kSqPosW) << " "
         << view.ord_done.refetch << " " << view.ord_done.exc.valid;
  text << " squash " << view.squash_valid;
  if (view.squash_valid) text << " " << unsigned(view.squash.rob_id) << " " << view.squash.lq.Raw(kLqPosW);
  text << " ptw " << ptw_req_valid;
  if (ptw_req_valid) text << " " << unsigned(ptw_req.slot) << " " << ptw_req.vpn << " " << ptw_req.asid;
  text << " reg " << reg_rsp_valid;
  if (reg_rsp_valid) text << " " << reg_rsp.rdata << " " << reg_rsp.error;
  text << " irq " << irq << " req " << home.req_valid;
  if (home.req_valid)
    text << " " << unsigned(home.req.msg) << " " << home.req.line << " " << unsigned(home.req.txn);
  text << " credits " << home.snp_credit << home.rspi_credit << " rspo " << home.rspo_valid;
  if (home.rspo_valid) {
    const HomeRspo& rspo = home.rspo;
    text << " " << unsigned(rspo.msg) << " " << rspo.line << " " << unsigned(rspo.tag) << " "
         << rspo.beat << rspo.dirty << rspo.poison;
    if (rspo.msg == kSnoopData || rspo.msg == kWbData)
      for (uint64_t word : rspo.data) text << " " << word;
  }
  return text.str();
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------

void Harness::CheckResetOutputs(unsigned hart, const DutOutputs& out) {
  const CoreView&                           view    = out.view;
  std::vector<std::pair<std::string, bool>> outputs = {
      {"lsu_core_disp_ready_o", view.disp_ready},
      {"lsu_core_ld_ready_o[0]", view.ld_ready[0]},
      {"lsu_core_ld_ready_o[1]", view.ld_ready[1]},
      {"lsu_core_ld_result_valid_o[0]", view.result_valid[0]},
      {"lsu_core_ld_result_valid_o[1]", view.result_valid[1]},
      {"lsu_core_ord_done_valid_o", view.ord_done_valid},
      {"lsu_core_squash_valid_o", view.squash_valid},
      {"lsu_ptw_req_valid_o", out.ptw_req_valid},
      {"lsu_reg_req_ready_o", out.reg_ready},
      {"lsu_reg_rsp_valid_o", out.reg_rsp_valid},
      {"lsu_home_req_valid_o", out.home.req_valid},
      {"lsu_home_snp_credit_o", out.home.snp_credit},
      {"lsu_home_rspi_credit_o", out.home.rspi_credit},
      {"lsu_home_rspo_valid_o", out.home.rspo_valid}};
  for (unsigned port = 0; port < kStorePipes; port++) {
    const std::string index = "[" + std::to_string(port) + "]";
    outputs.push_back({"lsu_core_st_ready_o" + index, view.st_ready[port]});
    outputs.push_back({"lsu_core_st_done_valid_o" + index, view.st_done_valid[port]});
  }
  for (const auto& [name, high] : outputs)
    if (high) Fail("hart " + std::to_string(hart) + ": " + name + " is high in reset");
}

void Harness::CheckFirstCycle(unsigned hart, const DutOutputs& out) {
  first_cycle_checks_++;
  const CoreView& view = out.view;
  bool st_ready = true;
  for (bool ready : view.st_ready) st_ready = st_ready && ready;
  if (!view.disp_ready || !view.ld_ready[0] || !view.ld_ready[1] || !st_ready || !out.reg_ready)
    Fail("hart " + std::to_string(hart) +
         ": dispatch, load issue, store address or register port not ready in the first "
         "cycle after reset");
}

void Harness::ResetAll(unsigned cycles) {
  in_reset_ = true;
  for (auto& instance : instances_) {
    instance->core = CoreDrive{};
    instance->home = HomeOutputs{};
    instance->ptw_ready = instance->ptw_rsp_valid = instance->reg_valid = false;
  }
  // Start from a high reset so that the assertion is an edge, whatever the
  // random initial value of rst_ni was
  for (auto& instance : instances_)
    for (Vlgh_lsu* model : {instance->model.get(), instance->shadow.get()}) {
      if (!model) continue;
      model->clk_i  = 0;
      model->rst_ni = 1;
      model->eval();
      model->rst_ni = 0;
      model->eval();
    }

  for (unsigned cycle = 0; cycle < cycles; cycle++) {
    for (unsigned hart = 0; hart < instances_.size(); hart++) {
      Instance& instance = *instances_[hart];
      for (Vlgh_lsu* model : {instance.model.get(), instance.shadow.get()}) {
        if (!model) continue;
        ApplyInputs(hart, model);
        model->rst_ni = 0;
        model->clk_i  = 0;
        model->eval();
      }
      CheckResetOutputs(hart, ReadOutputs(instance.model.get()));
    }
    for (auto& instance : instances_)
      for (Vlgh_lsu* model : {instance->model.get(), instance->shadow.get()}) {
        if (!model) continue;
        model->clk_i = 1;
        model->eval();
      }
    cycle_++;
  }

  home_->Reset();
  for (auto& walker : walkers_) walker->Reset();
  for (auto& core : cores_) core->Reset();
  reg_waiting_.clear();
  reg_accepted_.clear();
  release_for_.assign(cores_.size(), ~size_t{0});

  // Release synchronously, ahead of the next rising edge
  for (auto& instance : instances_)
    for (Vlgh_lsu* model : {instance->model.get(), instance->shadow.get()}) {
      if (!model) continue;
      model->clk_i  = 0;
      model->rst_ni = 1;
      model->eval();
    }
  in_reset_          = false;
  first_cycle_       = true;
  last_phase_change_ = cycle_;
}

// ----------------------------------------------------------------------------
// One cycle
// ----------------------------------------------------------------------------

void Harness::Tick() {
  const unsigned harts = static_cast<unsigned>(instances_.size());

  std::vector<DutOutputs> start(harts);
  for (unsigned hart = 0; hart < harts; hart++)
    start[hart] = ReadOutputs(instances_[hart]->model.get());
  if (cycle_hook_) cycle_hook_(cycle_);

  // Synchronized phases start together, each hart after its own skew
  for (auto& core : cores_) {
    const size_t before = core->PhaseIndex();
    core->AdvancePhase();
    if (core->PhaseIndex() != before) last_phase_change_ = cycle_;
  }
  bool   all_waiting = true;
  size_t phase       = ~size_t{0};
  for (auto& core : cores_) {
    if (!core->WaitingForPhase() || !core->PhaseSync()) all_waiting = false;
    if (phase == ~size_t{0}) phase = core->PhaseIndex();
    else if (phase != core->PhaseIndex()) all_waiting = false;
  }
  for (unsigned hart = 0; hart < harts; hart++) {
    Core& core     = *cores_[hart];
    bool  released = true;
    if (core.WaitingForPhase() && core.PhaseSync()) {
      if (all_waiting && release_for_[hart] != core.PhaseIndex()) {
        release_for_[hart]   = core.PhaseIndex();
        phase_release_[hart] = cycle_ + random_.Range(0, config_.phase_skew_max);
      }
      released = release_for_[hart] == core.PhaseIndex() && cycle_ >= phase_release_[hart];
    }
    core.Drive(cycle_, start[hart].view, released, &instances_[hart]->core);
  }

  std::vector<HomeOutputs> home_out;
  home_->Drive(cycle_, &home_out);
  for (unsigned hart = 0; hart < harts; hart++) {
    Instance& instance = *instances_[hart];
    instance.home      = home_out[hart];
    walkers_[hart]->Drive(cycle_, &instance.ptw_ready, &instance.ptw_rsp_valid, &instance.ptw_rsp);
  }

  // Register accesses in queue order, each to its own hart
  for (auto& instance : instances_) instance->reg_valid = false;
  if (!reg_queue_.empty() && (first_cycle_ || random_.Chance(config_.register_chance))) {
    const unsigned target = reg_queue_.front().hart;
    Instance&      chosen = *instances_.at(target);
    chosen.reg_valid      = true;
    chosen.reg            = reg_queue_.front().req;
    if (start[target].reg_ready) {
      reg_waiting_.push_back(reg_queue_.front());
      reg_accepted_.push_back(cycle_);
      reg_queue_.pop_front();
    }
  }

  // Simulation time runs at two units a cycle, as in the assertion messages
  context_->time(2 * cycle_);

  // Evaluate with this cycle's inputs
  std::vector<DutOutputs> out(harts);
  for (unsigned hart = 0; hart < harts; hart++) {
    Instance& instance = *instances_[hart];
    for (Vlgh_lsu* model : {instance.model.get(), instance.shadow.get()}) {
      if (!model) continue;
      ApplyInputs(hart, model);
      model->clk_i = 0;
      model->eval();
    }
    out[hart] = ReadOutputs(instance.model.get());
    if (first_cycle_) CheckFirstCycle(hart, out[hart]);
    if (instance.shadow && !instance.shadow_failed) {
      const std::string mine   = out[hart].Image();
      const std::string theirs = ReadOutputs(instance.shadow.get()).Image();
      if (mine != theirs) {
        instance.shadow_failed = true;
        Fail("hart " + std::to_string(hart) +
             ": outputs depend on the initial state (unknown value)\n  one:   " + mine +
             "\n  other: " + theirs);
      }
    }
  }
  first_cycle_ = false;

  std::vector<HomeInputs> home_in(harts);
  irq_.resize(harts);
  for (unsigned hart = 0; hart < harts; hart++) {
    irq_[hart] = out[hart].irq;
    cores_[hart]->Sample(cycle_, out[hart].view);
    walkers_[hart]->Sample(cycle_, out[hart].ptw_req_valid, out[hart].ptw_req,
                           instances_[hart]->ptw_ready);
    home_in[hart] = out[hart].home;
  }
  home_->Sample(cycle_, home_in);

  // Register responses, one cycle after the accept
  const unsigned answering = reg_waiting_.empty() ? 0 : reg_waiting_.front().hart;
  for (unsigned hart = 0; hart < harts; hart++)
    if (hart != answering && out[hart].reg_rsp_valid)
      Fail("hart " + std::to_string(hart) + ": register response without an access");
  if (out[answering].reg_rsp_valid) {
    if (reg_waiting_.empty() || reg_accepted_.front() + 1 != cycle_) {
      Fail("register response without an access accepted in the previous cycle");
    } else {
      const RegAccess access = reg_waiting_.front();
      reg_waiting_.pop_front();
      reg_accepted_.erase(reg_accepted_.begin());
      const RegRsp& rsp = out[answering].reg_rsp;
      if (rsp.error != access.expect_error ||
          (access.check_data && (rsp.rdata & access.mask) != access.expect))
        Fail("register " + std::string(access.req.write ? "write" : "read") + " at " +
             Hex(access.req.addr) + " answered " + Hex(rsp.rdata) + " error " +
             std::to_string(rsp.error) + ", expected " + Hex(access.expect) + " error " +
             std::to_string(access.expect_error));
      if (access.on_data) access.on_data(rsp.rdata);
    }
  } else if (!reg_accepted_.empty() && reg_accepted_.front() + 1 <= cycle_) {
    Fail("no register response in the cycle after the accept");
    reg_waiting_.pop_front();
    reg_accepted_.erase(reg_accepted_.begin());
  }

  context_->time(2 * cycle_ + 1);
  for (auto& instance : instances_)
    for (Vlgh_lsu* model : {instance->model.get(), instance->shadow.get()}) {
      if (!model) continue;
      model->clk_i = 1;
      model->eval();
    }
  cycle_++;
}

// ----------------------------------------------------------------------------
// Run
// ----------------------------------------------------------------------------

bool Harness::AllDone() const {
  for (const auto& core : cores_)
    if (!core->Done()) return false;
  return reg_queue_.empty() && reg_waiting_.empty();
}

void Harness::RunIdle(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) Tick();
}

uint64_t Harness::ReadRegister(uint8_t address) {
  ResetAll(4);
  Instance& first = *instances_[0];
  for (unsigned cycle = 0; cycle < 8; cycle++) {
    for (unsigned hart = 0; hart < instances_.size(); hart++) {
      Instance& instance = *instances_[hart];
      instance.core      = CoreDrive{};
      instance.home      = HomeOutputs{};
      instance.ptw_ready = instance.ptw_rsp_valid = false;
      instance.reg_valid = hart == 0 && cycle == 0;
      instance.reg       = RegReq{false, address, 0};
      for (Vlgh_lsu* model : {instance.model.get(), instance.shadow.get()}) {
        if (!model) continue;
        ApplyInputs(hart, model);
        model->clk_i = 0;
        model->eval();
      }
    }
    const DutOutputs out = ReadOutputs(first.model.get());
    for (auto& instance : instances_)
      for (Vlgh_lsu* model : {instance->model.get(), instance->shadow.get()}) {
        if (!model) continue;
        model->clk_i = 1;
        model->eval();
      }
    cycle_++;
    if (cycle == 1 && out.reg_rsp_valid) return out.reg_rsp.rdata;
  }
  return ~0ull;
}

bool Harness::Run() {
  ResetAll(4);
  uint64_t start = cycle_;

  while (true) {
    for (auto& reset : resets_) {
      if (reset.first != cycle_ - start) continue;
      ResetAll(3);
      if (reset.second) reset.second();
    }
    Tick();
    if (AllDone()) {
      if (config_.slow_hits) ReadSlowHits();
      break;
    }

    uint64_t progress = last_phase_change_;
    for (const auto& core : cores_) progress = std::max(progress, core->Stats().last_progress);
    if (cycle_ - progress > config_.hang_cycles) {
      std::string where;
      for (unsigned hart = 0; hart < cores_.size(); hart++)
        where += " hart " + std::to_string(hart) + " phase " +
                 std::to_string(cores_[hart]->PhaseIndex()) + " commits " +
                 std::to_string(cores_[hart]->Stats().commits) + " (" +
                 cores_[hart]->HeadState() + ")";
      Fail("hang: no commit or result for " + std::to_string(config_.hang_cycles) + " cycles;" +
           where);
      return false;
    }
    if (cycle_ - start > config_.max_cycles) {
      Fail("cycle limit of " + std::to_string(config_.max_cycles) + " reached");
      return false;
    }
    if (report_->Failures() > 50) return false;
  }

  // Bring every owned line home, so memory holds the final values
  bool settled = false;
  for (unsigned round = 0; round < 100 && !settled; round++) {
    home_->RecallAllOwned(cycle_);
    RunIdle(60);
    settled = home_->Idle() && !home_->AnyOwned();
    for (auto& walker : walkers_) settled = settled && walker->Idle();
  }
  if (!settled) Fail("lines still owned or home still busy after the final recalls");
  FinalChecks();
  return report_->Ok();
}

// The programs have ended, so every load has returned its result
void Harness::ReadSlowHits() {
  slow_hits_.assign(cores_.size(), ~0ull);
  for (unsigned hart = 0; hart < cores_.size(); hart++) {
    RegAccess access{{false, kRegWpSlow, 0}, false};
    access.hart    = hart;
    access.on_data = [this, hart](uint64_t data) { slow_hits_[hart] = data; };
    reg_queue_.push_back(access);
  }
  for (unsigned cycle = 0; cycle < 64 * cores_.size() && !AllDone(); cycle++) Tick();
  for (unsigned hart = 0; hart < cores_.size(); hart++)
    if (slow_hits_[hart] == ~0ull) Fail("hart " + std::to_string(hart) + ": WP_SLOW was not read");
}

void Harness::FinalChecks() {
  home_->Finish(cycle_);

  if (config_.single_reference && cores_.size() == 1) {
    for (const Phase& phase : cores_[0]->Phases())
      for (const ProgOp& op : phase.ops)
        if (op.kind != Kind::Fence && op.kind != Kind::Sfence && !op.expect.valid)
          for (const auto& part : PhysicalParts(op))
            for (unsigned i = 0; i < part.size; i++) touched_.insert(part.address + i);
    reference_->DrainAll(0);
    unsigned shown = 0;
    for (uint64_t byte : touched_) {
      const uint64_t expect = reference_->ReadMemory(byte, 1);
      const uint64_t seen   = home_->ReadMemory(byte, 1);
      if (expect != seen && shown++ < 4)
        Fail("memory byte " + Hex(byte) + " is " + Hex(seen) + " at the end, expected " +
             Hex(expect));
    }
  }

  if (config_.tso_check) {
    Execution execution;
    // A hart that ran any phase in RVWMO mode is checked under RVWMO
    for (const auto& core : cores_) {
      execution.harts.push_back(core->Committed());
      execution.rvwmo.push_back(core->RanRvwmo());
    }
    std::string error;
    if (!DeriveCoherence(execution, home_->Histories(), &execution.coherence, &error)) {
      Fail("coherence order: " + error);
      return;
    }
    const CheckResult result = CheckExecution(execution);
    if (!result.ok()) Fail(result.report);
  }
}

}  // namespace lgh
