// ----------------------------------------------------------------------------
// lgh_tb_core.cpp
// Behavioral ROB, dispatch and issue model of one hart
// ----------------------------------------------------------------------------

#include "lgh_tb_core.h"

#include <algorithm>
#include <cstdio>

namespace lgh {

namespace {

uint8_t MemOpCode(Kind kind) {
  switch (kind) {
    case Kind::Load:   return kMopLoad;
    case Kind::Store:  return kMopStore;
    case Kind::Amo:    return kMopAmo;
    case Kind::Lr:     return kMopLr;
    case Kind::Sc:     return kMopSc;
    case Kind::Fence:  return kMopFence;
    case Kind::Sfence: return kMopSfence;
    case Kind::Cas:    return kMopAmo;
  }
  return kMopFence;
}

uint8_t SizeCode(unsigned size) {
  switch (size) {
    case 1:  return kSizeB;
    case 2:  return kSizeH;
    case 4:  return kSizeW;
    case 16: return kSizeQ;
    default: return kSizeD;
  }
}

const char* KindName(Kind kind) {
  switch (kind) {
    case Kind::Load:   return "load";
    case Kind::Store:  return "store";
    case Kind::Amo:    return "AMO";
    case Kind::Lr:     return "LR";
    case Kind::Sc:     return "SC";
    case Kind::Fence:  return "FENCE";
    case Kind::Sfence: return "SFENCE.VMA";
    case Kind::Cas:    return "AMOCAS";
  }
  return "?";
}

uint64_t SizeMask(unsigned size) { return size >= 8 ? ~0ull : (1ull << (8 * size)) - 1; }

// An incomplete operation that younger loads may not pass in RVWMO mode
bool OrdersReads(const ProgOp& op) {
  switch (op.kind) {
    case Kind::Fence: return (op.fence_succ & kFenceR) || op.fence_fm == kFenceFmTso;
    case Kind::Amo:
    case Kind::Cas:
    case Kind::Lr:
    case Kind::Sc:    return op.aq;
    default:          return false;
  }
}

bool TouchesLine(const ProgOp& op, uint64_t line) {
  for (const auto& part : PhysicalParts(op))
    if (part.address >> 6 == line || (part.address + part.size - 1) >> 6 == line) return true;
  return false;
}

Pos Advance(Pos pos, unsigned steps) {
  for (unsigned i = 0; i < steps; i++) pos = pos.Next(kSqEntries);
  return pos;
}

// The loaded value as the ordering completion reports it
uint64_t SignExtend(uint64_t value, unsigned size) {
  return size >= 8 ? value : Extend(value, size, true);
}

}  // namespace

unsigned SqEntries(const ProgOp& op) {
  if (op.kind != Kind::Cas) return 1;
  return op.size == 16 ? 4 : 2;
}

// Operand entries hold the compare value, and for Q first the high swap half
uint64_t GroupData(const ProgOp& op, unsigned member) {
  if (member == 0) return op.data;
  if (op.size != 16) return op.cmp;
  switch (member) {
    case 1:  return op.data_hi;
    case 2:  return op.cmp;
    default: return op.cmp_hi;
  }
}

uint64_t ProgramPc(const Phase& phase, size_t index) {
  const ProgOp& op = phase.ops.at(index);
  if (op.pc >= 0) return static_cast<uint64_t>(op.pc);
  const size_t position = phase.loop_ops ? index % phase.loop_ops : index;
  return kPcBase + 4 * position;
}

std::vector<AccessPart> PhysicalParts(const ProgOp& op) {
  return SplitAccess(op.pa, op.size, op.pa_second);
}

Core::Core(unsigned hart, const CoreConfig& config, uint64_t seed, Report* report)
    : hart_(hart), config_(config), random_(seed), report_(report) {
  held_store_.fill(-1);
  lq_result_.fill(kNoResult);
}

void Core::SetProgram(std::vector<Phase> phases) {
  phases_  = std::move(phases);
  phase_   = 0;
  fetch_   = 0;
  started_ = false;
}

// The program restarts from its first phase after a reset
void Core::Reset() {
  rob_.clear();
  committed_.clear();
  flushed_now_.clear();
  lq_tail_         = Pos{};
  sq_tail_         = Pos{};
  held_load_       = {-1, -1};
  held_store_.fill(-1);
  refetch_pending_ = false;
  phase_           = 0;
  fetch_           = 0;
  started_         = false;
  ctx_             = Ctx{};
  contexts_.clear();
  directed_done_.clear();
  lq_head_         = Pos{};
  lq_result_.fill(kNoResult);
}

// The loads committed at the port, counted from the LQ head, against the
// cycles in which the result port carried them
void Core::CheckLoadCommits(uint64_t cycle, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    const uint64_t result = lq_result_[lq_head_.idx];
    if (result == kNoResult)
      Fail("load at LQ " + std::to_string(lq_head_.Raw(kLqPosW)) +
           " committed without a result since its dispatch");
    else if (cycle < result + kCommitAfterResult)
      Fail("load at LQ " + std::to_string(lq_head_.Raw(kLqPosW)) + " committed in cycle " +
           std::to_string(cycle) + ", its result was carried in cycle " + std::to_string(result));
    lq_result_[lq_head_.idx] = kNoResult;
    lq_head_                 = lq_head_.Next(kLqEntries);
  }
}

bool Core::IsOrdering(const Entry& entry) const {
  const Kind kind = Op(entry).kind;
  return kind != Kind::Load && kind != Kind::Store;
}

bool Core::NeedsData(const Entry& entry) const {
  const Kind kind = Op(entry).kind;
  return kind == Kind::Store || kind == Kind::Amo || kind == Kind::Sc || kind == Kind::Sfence ||
         kind == Kind::Cas;
}

bool Core::NeedsAddress(const Entry& entry) const {
  const Kind kind = Op(entry).kind;
  return kind != Kind::Load && kind != Kind::Fence;
}

bool Core::Done() const { return phase_ >= phases_.size(); }

std::string Core::HeadState() const {
  if (rob_.empty())
    return "ROB empty, phase " + std::to_string(phase_) + " fetch " + std::to_string(fetch_);
  const Entry& head = rob_.front();
  return "ROB " + std::to_string(rob_.size()) + " entries, head " + Describe(head) +
         (head.addr_issued ? " issued" : " not issued") +
         (head.resulted ? " resulted" : "") + (head.done ? " done" : "") +
         (head.data_sent ? " data sent" : "") + (head.committed ? " committed" : "");
}

// Called ahead of the phase release, so that a finished phase never starts
// the next one unsynchronized
void Core::AdvancePhase() {
  if (started_ && fetch_ >= phases_[phase_].ops.size() && rob_.empty() && !refetch_pending_) {
    if (phases_[phase_].then) {
      std::map<int, uint64_t> registers;
      for (auto it = registers_.lower_bound({phase_, -1});
           it != registers_.end() && it->first.first == phase_; ++it)
        registers[it->first.second] = it->second;
      std::vector<Phase> next = phases_[phase_].then(registers);
      phases_.insert(phases_.begin() + static_cast<std::ptrdiff_t>(phase_) + 1,
                     std::make_move_iterator(next.begin()), std::make_move_iterator(next.end()));
    }
    phase_++;
    fetch_   = 0;
    started_ = false;
  }
}

bool Core::WaitingForPhase() const { return !started_ && phase_ < phases_.size(); }

void Core::Fail(const std::string& text) {
  report_->Fail(cycle_, "hart " + std::to_string(hart_) + ": " + text);
}

std::string Core::Describe(const Entry& entry) const {
  const ProgOp& op = Op(entry);
  return std::string(KindName(op.kind)) + " #" + std::to_string(entry.index) + " of phase " +
         std::to_string(phase_) + " (rob " + std::to_string(entry.rob_id) + ", va " +
         Hex(op.va) + ", size " + std::to_string(op.size) + ")";
}

int Core::FindLoad(const Pos& lq) const {
  for (size_t i = 0; i < rob_.size(); i++)
    if (IsLoad(rob_[i]) && rob_[i].lq == lq) return static_cast<int>(i);
  return -1;
}

// AMOCAS whose group holds an operand entry at sq
int Core::FindGroup(const Pos& sq) const {
  for (size_t i = 0; i < rob_.size(); i++)
    for (unsigned member = 1; member < rob_[i].width; member++)
      if (!IsLoad(rob_[i]) && Advance(rob_[i].sq, member) == sq) return static_cast<int>(i);
  return -1;
}

int Core::FindSq(const Pos& sq) const {
  for (size_t i = 0; i < rob_.size(); i++)
    if (!IsLoad(rob_[i]) && rob_[i].sq == sq) return static_cast<int>(i);
  return -1;
}

// ----------------------------------------------------------------------------
// Drive
// ----------------------------------------------------------------------------

void Core::Drive(uint64_t cycle, const CoreView& view, bool phase_released, CoreDrive* drive) {
  cycle_ = cycle;
  flushed_now_.clear();
  *drive     = CoreDrive{};
  drive->ctx = ctx_;

  // Port 1 takes no SQ replays, so its ready never falls after reset
  if (kStorePipes > 1 && !view.st_ready[kStorePipes - 1]) Fail("store-address port 1 not ready");

  // A new context is presented in a cycle without dispatch
  bool starting = false;
  if (!started_ && phase_ < phases_.size() && rob_.empty() && phase_released) {
    if (phases_[phase_].before) phases_[phase_].before();
    const Ctx& next = phases_[phase_].ctx;
    starting        = next.rvwmo != ctx_.rvwmo || next.priv != ctx_.priv || next.sum != ctx_.sum ||
               next.mxr != ctx_.mxr || next.sv48 != ctx_.sv48 || next.asid != ctx_.asid;
    if (starting || contexts_.empty()) contexts_.push_back({cycle, next});
    ran_rvwmo_ |= next.rvwmo;
    ctx_       = next;
    drive->ctx = ctx_;
    started_   = true;
  }

  // Flush choice, oldest reason first
  int    flush_at     = -1;
  size_t fetch        = 0;
  size_t commit_limit = rob_.size();
  const int named     = view.squash_valid ? view.squash.rob_id : -1;
  if (refetch_pending_) {
    refetch_pending_ = false;
    flush_at         = 0;
    fetch            = refetch_index_;
  } else {
    // A squash may be answered late, but nothing from the named load on commits
    if (view.squash_valid) {
      const int index = FindLoad(view.squash.lq);
      if (config_.trace)
        std::printf("%llu hart %u squash rob %u lq %u\n", static_cast<unsigned long long>(cycle),
                    hart_, view.squash.rob_id, static_cast<unsigned>(view.squash.lq.Raw(kLqPosW)));
      if (index < 0 || rob_[index].rob_id != view.squash.rob_id) {
        Fail("squash names ROB ID " + std::to_string(view.squash.rob_id) +
             ", which is no uncommitted load");
      } else {
        if (last_squash_ != view.squash.rob_id) stats_.squash_named++;
        squash_cycles_.emplace(std::make_pair(phase_, rob_[index].index), cycle);
        // A load executed by the install of its miss may be named before its
        // result comes, so any uncommitted load is a legal target
        if (random_.Chance(0.7)) {
          flush_at = index;
          fetch    = rob_[index].index;
          stats_.squashes++;
        } else {
          commit_limit = static_cast<size_t>(index);
        }
      }
    }
    if (!rob_.empty() && !rob_[0].committed) {
      const Entry& head    = rob_[0];
      const bool   faulted = IsLoad(head) ? head.resulted && head.exc.valid
                                          : head.done && head.exc.valid;
      if (faulted) {
        flush_at = 0;
        fetch    = head.index + 1;
        stats_.exceptions++;
      }
    }
    if (flush_at < 0) {
      flush_at = DirectedFlushAt(cycle);
      if (flush_at >= 0) fetch = rob_[flush_at].index;
    }
    if (flush_at < 0 && config_.flush_rate > 0 && random_.Chance(config_.flush_rate)) {
      size_t first = 0;
      while (first < rob_.size() && rob_[first].committed) first++;
      if (first < rob_.size()) {
        const size_t index = random_.Range(first, rob_.size() - 1);
        flush_at           = static_cast<int>(index);
        fetch              = rob_[index].index;
      }
    }
  }

  last_squash_ = named;

  // Commit, older than any flush
  size_t   limit  = flush_at < 0 ? commit_limit : std::min(commit_limit, static_cast<size_t>(flush_at));
  unsigned budget = config_.greedy ? 4 : random_.Chance(config_.commit_chance) ? random_.Range(1, 4) : 0;
  size_t   popped = 0;
  for (size_t i = 0; i < limit && budget > 0; i++) {
    Entry&        entry = rob_[i];
    const ProgOp& op    = Op(entry);
    if (entry.committed) break;
    if (op.commit_delay >= 0 && cycle < entry.dispatched + op.commit_delay) break;
    // An AMOCAS group commits whole, with or without its data
    if (IsOrdering(entry)) {
      if (i != 0) break;
      if (NeedsAddress(entry) && (!entry.done || entry.exc.valid)) break;
      if (NeedsData(entry) && !entry.data_sent && op.kind != Kind::Cas) break;
      entry.committed = true;
      drive->commit_st += entry.width;
      break;
    }
    if (IsLoad(entry)) {
      if (!entry.resulted || entry.exc.valid || cycle < entry.result_cycle + kCommitAfterResult)
        break;
      drive->commit_ld++;
    } else {
      if (!entry.done || entry.exc.valid || !entry.data_sent) break;
      drive->commit_st++;
    }
    CommitOne(entry);
    popped++;
    budget--;
  }
  rob_.erase(rob_.begin(), rob_.begin() + popped);
  CheckLoadCommits(cycle, drive->commit_ld);

  if (flush_at >= 0) FlushFrom(static_cast<size_t>(flush_at) - popped, fetch, drive);

  // Dispatch
  expected_slots_.fill(-1);
  static const std::vector<ProgOp> kNone;
  const std::vector<ProgOp>&       ops = phase_ < phases_.size() ? phases_[phase_].ops : kNone;
  const bool first_dispatch = started_ && fetch_ == 0 && rob_.empty() && phase_ < phases_.size() &&
                              phases_[phase_].dispatch_at_start;
  if (!drive->flush_valid && started_ && !starting && view.disp_ready && fetch_ < ops.size() &&
      rob_.size() < config_.rob_limit &&
      (first_dispatch || random_.Chance(config_.dispatch_chance))) {
    unsigned count = config_.greedy || first_dispatch
                         ? kDispSlots
                         : static_cast<unsigned>(random_.Range(1, kDispSlots));
    count          = std::min<unsigned>(count, static_cast<unsigned>(ops.size() - fetch_));
    count          = std::min<unsigned>(count, config_.rob_limit - static_cast<unsigned>(rob_.size()));
    std::vector<unsigned> slots;
    bool                  grouped = false;
    for (size_t next = fetch_; next < fetch_ + count; next++)
      grouped |= ops[next].kind == Kind::Cas;
    if (!grouped) {
      slots = {0, 1, 2, 3};
      while (slots.size() > count) slots.erase(slots.begin() + random_.Range(0, slots.size() - 1));
    } else {
      // Every AMOCAS group takes consecutive slots, so fewer instructions may fit
      unsigned taken = 0, used = 0;
      while (taken < count && used + SqEntries(ops[fetch_ + taken]) <= kDispSlots)
        used += SqEntries(ops[fetch_ + taken++]);
      count         = taken;
      unsigned free = kDispSlots - used, slot = 0;
      for (unsigned i = 0; i < count; i++) {
        const unsigned gap = static_cast<unsigned>(random_.Range(0, free));
        free -= gap;
        slot += gap;
        for (unsigned member = 0; member < SqEntries(ops[fetch_ + i]); member++)
          slots.push_back(slot++);
      }
    }

    size_t next_slot = 0;
    for (unsigned i = 0; i < count; i++) {
      const ProgOp& op = ops[fetch_];
      Entry         entry;
      entry.index      = fetch_++;
      entry.rob_id     = next_rob_id_++;
      entry.dispatched = cycle;
      entry.width      = SqEntries(op);
      if (op.kind == Kind::Load) {
        lq_result_[lq_tail_.idx] = kNoResult;
        entry.lq    = lq_tail_;
        entry.lq_at = lq_tail_;
        entry.sq_at = sq_tail_;
        lq_tail_    = lq_tail_.Next(kLqEntries);
      } else {
        entry.sq    = sq_tail_;
        entry.sq_at = sq_tail_;
        entry.lq_at = lq_tail_;
        sq_tail_    = Advance(sq_tail_, entry.width);
      }
      entry.issue_delay = op.issue_delay >= 0 ? op.issue_delay
                                              : static_cast<int>(random_.Range(1, config_.issue_delay_max));
      entry.data_delay  = op.data_delay >= 0 ? op.data_delay
                                             : static_cast<int>(random_.Range(1, config_.data_delay_max));
      entry.member_delay[0]    = entry.data_delay;
      entry.member_directed[0] = op.data_delay >= 0;
      entry.member_port[0]     = op.data_port;
      for (unsigned member = 1; member < entry.width; member++) {
        const int directed = op.operand_delay[member - 1];
        entry.member_delay[member] =
            directed >= 0        ? directed
            : op.data_delay >= 0 ? op.data_delay
                                 : static_cast<int>(random_.Range(1, config_.data_delay_max));
        entry.member_directed[member] = directed >= 0 || op.data_delay >= 0;
        const int port                = op.operand_port[member - 1];
        entry.member_port[member]     = port >= 0 ? port : op.data_port;
      }

      const uint64_t pc = ProgramPc(phases_[phase_], entry.index);
      for (unsigned member = 0; member < entry.width; member++) {
        const unsigned slot     = slots[next_slot++];
        DispSlot&      disp     = drive->disp[slot];
        drive->disp_valid[slot] = true;
        disp.rob_id             = entry.rob_id;
        disp.pc                 = static_cast<uint16_t>(pc >> 1);
        expected_slots_[slot]   = static_cast<int>(rob_.size());
        expected_member_[slot]  = member;

        // The block ignores every field of an operand slot but op and ROB ID
        if (member > 0) {
          disp.op          = kMopCasOperand;
          disp.aq          = random_.Chance(0.5);
          disp.rl          = random_.Chance(0.5);
          disp.amo         = static_cast<uint8_t>(random_.Range(0, 15));
          disp.fence_fm    = static_cast<uint8_t>(random_.Range(0, 15));
          disp.fence_pred  = static_cast<uint8_t>(random_.Range(0, 15));
          disp.fence_succ  = static_cast<uint8_t>(random_.Range(0, 15));
          disp.sfence_va   = random_.Chance(0.5);
          disp.sfence_asid = random_.Chance(0.5);
          disp.pc          = static_cast<uint16_t>(random_.Next());
          continue;
        }
        disp.op          = MemOpCode(op.kind);
        disp.amo         = op.kind == Kind::Cas ? kAmoCas : op.amo;
        disp.sfence_va   = op.sfence_va;
        disp.sfence_asid = op.sfence_asid;
        if (op.kind == Kind::Fence) {
          disp.fence_fm   = op.fence_fm;
          disp.fence_pred = op.fence_pred;
          disp.fence_succ = op.fence_succ;
        }
        if (op.kind == Kind::Amo || op.kind == Kind::Cas || op.kind == Kind::Lr ||
            op.kind == Kind::Sc) {
          disp.aq = op.aq;
          disp.rl = op.rl;
        }
      }
      rob_.push_back(entry);
    }
  }

  // Slots against the rule, only where a test asks for them
  if (blocked_slots_ && !view.disp_ready && !drive->flush_valid && !starting) {
    const std::vector<uint8_t> codes = blocked_slots_(cycle, view, lq_tail_, sq_tail_);
    for (unsigned slot = 0; slot < codes.size() && slot < kDispSlots; slot++) {
      drive->disp_valid[slot]  = true;
      drive->disp[slot]        = DispSlot{};
      drive->disp[slot].op     = codes[slot];
      drive->disp[slot].rob_id = static_cast<uint8_t>(next_rob_id_ + slot);
      drive->disp[slot].pc     = static_cast<uint16_t>(kPcBase >> 1);
    }
  }

  // Load issue, out of order
  for (unsigned pipe = 0; pipe < kLoadPipes; pipe++) {
    int index = -1;
    if (held_load_[pipe] >= 0) {
      for (size_t i = 0; i < rob_.size(); i++)
        if (rob_[i].rob_id == held_load_[pipe] && IsLoad(rob_[i]) && !rob_[i].addr_issued)
          index = static_cast<int>(i);
      if (index < 0) held_load_[pipe] = -1;
    }
    if (index < 0 && random_.Chance(config_.issue_chance)) {
      std::vector<int> ready;
      for (size_t i = 0; i < rob_.size(); i++) {
        const Entry& entry = rob_[i];
        if (!IsLoad(entry) || entry.addr_issued || entry.dispatched >= cycle) continue;
        if (cycle < entry.dispatched + entry.issue_delay) continue;
        if (held_load_[1 - pipe] == entry.rob_id) continue;
        ready.push_back(static_cast<int>(i));
      }
      if (!ready.empty()) {
        index            = random_.Pick(ready);
        held_load_[pipe] = rob_[index].rob_id;
      }
    }
    if (index < 0) continue;

    Entry&         entry = rob_[index];
    const ProgOp&  op    = Op(entry);
    const int64_t  imm   = static_cast<int64_t>(random_.Range(0, 4095)) - 2048;
    drive->ld_valid[pipe]  = true;
    drive->ld[pipe].lq     = entry.lq;
    drive->ld[pipe].base   = op.va - static_cast<uint64_t>(imm);
    drive->ld[pipe].imm    = static_cast<uint16_t>(imm & 0xfff);
    drive->ld[pipe].size   = SizeCode(op.size);
    drive->ld[pipe].sign   = op.sign;
    if (view.ld_ready[pipe]) {
      if (config_.trace)
        std::printf("%llu hart %u issue %s pipe %u\n", static_cast<unsigned long long>(cycle),
                    hart_, Describe(entry).c_str(), pipe);
      entry.addr_issued = true;
      entry.addr_cycle  = cycle;
      entry.pipe        = static_cast<int>(pipe);
      held_load_[pipe]  = -1;
      stats_.loads_issued++;
      timings_[{phase_, entry.index}] = {entry.dispatched, cycle, 0};
    }
  }

  IssueStores(cycle, view, drive);
  SendData(cycle, drive);
}

// ----------------------------------------------------------------------------
// Store pipes
// ----------------------------------------------------------------------------

// Ports open to an operation, its directed port alone when it has one
std::vector<unsigned> Core::PortsFor(int directed) const {
  if (directed >= static_cast<int>(kStorePipes)) return {0};
  if (directed >= 0) return {static_cast<unsigned>(directed)};
  if (kStorePipes > 1 && config_.store_port1) return {0, 1};
  return {0};
}

// An operation presented on a port and not taken stays there until it is.
// With one usable port the choice is the single-pipe one, a random ready
// operation. With two, operations with a directed issue delay are placed
// first, so that two of them ready in one cycle issue together, and
// issue_chance still gates both.
void Core::IssueStores(uint64_t cycle, const CoreView& view, CoreDrive* drive) {
  std::array<int, kStorePipes> chosen;
  chosen.fill(-1);
  for (unsigned port = 0; port < kStorePipes; port++) {
    if (held_store_[port] < 0) continue;
    for (size_t i = 0; i < rob_.size(); i++)
      if (rob_[i].rob_id == held_store_[port] && !IsLoad(rob_[i]) && NeedsAddress(rob_[i]) &&
          !rob_[i].addr_issued)
        chosen[port] = static_cast<int>(i);
    if (chosen[port] < 0) held_store_[port] = -1;
  }

  std::vector<int>              ready;
  std::array<bool, kStorePipes> usable{};
  for (unsigned port : PortsFor(-1)) usable[port] = true;
  for (size_t i = 0; i < rob_.size(); i++) {
    const Entry& entry = rob_[i];
    if (IsLoad(entry) || !NeedsAddress(entry) || entry.addr_issued || entry.dispatched >= cycle)
      continue;
    if (cycle < entry.dispatched + entry.issue_delay) continue;
    if (std::find(chosen.begin(), chosen.end(), static_cast<int>(i)) != chosen.end()) continue;
    for (unsigned port : PortsFor(Op(entry).addr_port)) usable[port] = true;
    ready.push_back(static_cast<int>(i));
  }
  unsigned open = 0;
  for (unsigned port = 0; port < kStorePipes; port++) open += usable[port] && chosen[port] < 0;

  // Place one operation on a random open port it may use
  auto place = [&](int index) {
    std::vector<unsigned> ports;
    for (unsigned port : PortsFor(Op(rob_[index]).addr_port))
      if (chosen[port] < 0) ports.push_back(port);
    if (ports.empty()) return false;
    const unsigned port = random_.Pick(ports);
    chosen[port]        = index;
    held_store_[port]   = rob_[index].rob_id;
    return true;
  };

  unsigned usable_ports = 0;
  for (bool port : usable) usable_ports += port;
  if (open > 0 && random_.Chance(config_.issue_chance) && !ready.empty()) {
    if (usable_ports == 1) {
      place(random_.Pick(ready));
    } else {
      std::vector<int> free;
      unsigned         placed = 0;
      for (int index : ready) {
        if (Op(rob_[index]).issue_delay < 0) free.push_back(index);
        else if (place(index)) placed++;
      }
      const bool dual    = random_.Chance(config_.dual_store_rate);
      unsigned   wanted  = placed == 0 ? (dual && free.size() > 1 ? 2 : 1) : (dual ? 1 : 0);
      while (wanted > 0 && !free.empty()) {
        const size_t pick  = random_.Range(0, free.size() - 1);
        const int    index = free[pick];
        free.erase(free.begin() + static_cast<std::ptrdiff_t>(pick));
        if (place(index)) wanted--;
      }
    }
  }

  std::array<int, kStorePipes> taken;
  taken.fill(-1);
  for (unsigned port = 0; port < kStorePipes; port++) {
    if (chosen[port] < 0) continue;
    Entry&        entry = rob_[chosen[port]];
    const ProgOp& op    = Op(entry);
    const bool    plain = op.kind == Kind::Store;
    const int64_t imm   = plain ? static_cast<int64_t>(random_.Range(0, 4095)) - 2048 : 0;
    StIssue&      issue = drive->st[port];
    drive->st_valid[port] = true;
    issue.sq              = entry.sq;
    issue.base            = op.va - static_cast<uint64_t>(imm);
    issue.imm             = static_cast<uint16_t>(imm & 0xfff);
    issue.size            = op.kind == Kind::Sfence ? kSizeD : SizeCode(op.size);
    if (!view.st_ready[port]) continue;
    if (config_.trace)
      std::printf("%llu hart %u store address %s port %u\n", static_cast<unsigned long long>(cycle),
                  hart_, Describe(entry).c_str(), port);
    entry.addr_issued = true;
    entry.addr_cycle  = cycle;
    entry.pipe        = static_cast<int>(port);
    held_store_[port] = -1;
    taken[port]       = chosen[port];
    stats_.stores_issued[port]++;
    if (op.addr_port >= 0) stats_.directed_ports++;
    timings_[{phase_, entry.index}] = {entry.dispatched, cycle, 0};
  }
  if (kStorePipes > 1 && taken[0] >= 0 && taken[kStorePipes - 1] >= 0) {
    stats_.dual_issue++;
    if (Older(rob_[taken[0]].sq, rob_[taken[kStorePipes - 1]].sq)) stats_.dual_older_port0++;
    else stats_.dual_older_port1++;
  }
}

// Store data is always taken, each entry of a group once, in any order and
// on either port, never one entry on both ports in a cycle. The choice
// follows the rules of the address issue.
void Core::SendData(uint64_t cycle, CoreDrive* drive) {
  struct Ready {
    size_t   index;
    unsigned member;
  };
  std::vector<Ready>            ready;
  std::array<bool, kStorePipes> usable{};
  for (unsigned port : PortsFor(-1)) usable[port] = true;
  for (size_t i = 0; i < rob_.size(); i++) {
    const Entry& entry = rob_[i];
    if (IsLoad(entry) || !NeedsData(entry) || entry.data_sent || entry.dispatched >= cycle)
      continue;
    for (unsigned member = 0; member < entry.width; member++) {
      if (entry.member_sent[member] || cycle < entry.dispatched + entry.member_delay[member])
        continue;
      for (unsigned port : PortsFor(entry.member_port[member])) usable[port] = true;
      ready.push_back({i, member});
    }
  }
  if (ready.empty() || !random_.Chance(config_.issue_chance)) return;

  std::array<bool, kStorePipes> used{};
  unsigned                      sent = 0;
  auto send = [&](const Ready& next) {
    Entry&                entry = rob_[next.index];
    std::vector<unsigned> ports;
    for (unsigned port : PortsFor(entry.member_port[next.member]))
      if (!used[port]) ports.push_back(port);
    if (ports.empty()) return false;
    const unsigned port    = random_.Pick(ports);
    used[port]             = true;
    drive->std_valid[port] = true;
    drive->std[port].sq    = Advance(entry.sq, next.member);
    drive->std[port].data  = GroupData(Op(entry), next.member);
    entry.member_sent[next.member] = true;
    entry.data_sent                = true;
    for (unsigned other = 0; other < entry.width; other++)
      entry.data_sent = entry.data_sent && entry.member_sent[other];
    stats_.data_sent[port]++;
    if (entry.member_port[next.member] >= 0) stats_.directed_ports++;
    sent++;
    return true;
  };

  unsigned usable_ports = 0;
  for (bool port : usable) usable_ports += port;
  if (usable_ports == 1) {
    send(random_.Pick(ready));
    return;
  }
  std::vector<Ready> free;
  for (const Ready& next : ready) {
    if (rob_[next.index].member_directed[next.member]) send(next);
    else free.push_back(next);
  }
  const bool dual   = random_.Chance(config_.dual_store_rate);
  unsigned   wanted = sent == 0 ? (dual && free.size() > 1 ? 2 : 1) : (dual ? 1 : 0);
  while (wanted > 0 && !free.empty()) {
    const size_t pick = random_.Range(0, free.size() - 1);
    const Ready  next = free[pick];
    free.erase(free.begin() + static_cast<std::ptrdiff_t>(pick));
    if (send(next)) wanted--;
  }
  if (sent > 1) stats_.dual_data++;
}

// The oldest operation whose directed flush is due. One that committed
// first keeps its place and is not flushed.
int Core::DirectedFlushAt(uint64_t cycle) {
  for (size_t i = 0; i < rob_.size(); i++) {
    const Entry&  entry = rob_[i];
    const ProgOp& op    = Op(entry);
    if (op.flush_delay < 0 || !entry.addr_issued) continue;
    if (cycle < entry.addr_cycle + static_cast<uint64_t>(op.flush_delay)) continue;
    if (!directed_done_.insert({phase_, entry.index}).second) continue;
    if (entry.committed) continue;
    directed_flushes_.push_back({phase_, entry.index, op.kind, entry.pipe, entry.addr_cycle, cycle});
    return static_cast<int>(i);
  }
  return -1;
}

std::vector<Core::LiveOp> Core::Live() const {
  std::vector<LiveOp> live;
  for (const Entry& entry : rob_) {
    LiveOp op;
    op.index       = entry.index;
    op.kind        = Op(entry).kind;
    op.va          = Op(entry).va;
    op.issued      = entry.addr_issued;
    op.issue_cycle = entry.addr_cycle;
    op.pipe        = entry.pipe;
    op.finished    = IsLoad(entry) ? entry.resulted : entry.done;
    live.push_back(op);
  }
  return live;
}

void Core::FlushFrom(size_t index, size_t fetch, CoreDrive* drive) {
  if (config_.trace)
    std::printf("%llu hart %u flush from %s\n", static_cast<unsigned long long>(cycle_), hart_,
                index < rob_.size() ? Describe(rob_[index]).c_str() : "the tail");
  drive->flush_valid = true;
  drive->flush_lq    = index < rob_.size() ? rob_[index].lq_at : lq_tail_;
  drive->flush_sq    = index < rob_.size() ? rob_[index].sq_at : sq_tail_;
  for (size_t i = index; i < rob_.size(); i++) {
    if (rob_[i].committed) Fail("flush would remove committed " + Describe(rob_[i]));
    for (int& held : held_store_)
      if (rob_[i].rob_id == held) held = -1;
    flushed_now_.push_back(rob_[i]);
  }
  rob_.erase(rob_.begin() + index, rob_.end());
  lq_tail_ = drive->flush_lq;
  sq_tail_ = drive->flush_sq;
  fetch_   = fetch;
  stats_.flushes++;
}

// ----------------------------------------------------------------------------
// Sample
// ----------------------------------------------------------------------------

void Core::Sample(uint64_t cycle, const CoreView& view) {
  cycle_ = cycle;

  // Positions handed out at dispatch
  for (unsigned slot = 0; slot < kDispSlots; slot++) {
    if (expected_slots_[slot] < 0) continue;
    const Entry& entry = rob_[expected_slots_[slot]];
    if (IsLoad(entry) && view.disp_lq[slot] != entry.lq)
      Fail("dispatch slot " + std::to_string(slot) + " LQ position " +
           std::to_string(view.disp_lq[slot].Raw(kLqPosW)) + ", expected " +
           std::to_string(entry.lq.Raw(kLqPosW)));
    const Pos sq = Advance(entry.sq, expected_member_[slot]);
    if (!IsLoad(entry) && view.disp_sq[slot] != sq)
      Fail("dispatch slot " + std::to_string(slot) + " SQ position " +
           std::to_string(view.disp_sq[slot].Raw(kSqPosW)) + ", expected " +
           std::to_string(sq.Raw(kSqPosW)));
  }
  expected_slots_.fill(-1);

  // Load results
  for (unsigned pipe = 0; pipe < kLoadPipes; pipe++) {
    if (!view.result_valid[pipe]) continue;
    const LdResult& result = view.result[pipe];
    const int       index  = FindLoad(result.lq);
    if (index < 0 || rob_[index].rob_id != result.rob_id) {
      bool flushed = false;
      for (const auto& entry : flushed_now_)
        flushed |= IsLoad(entry) && entry.lq == result.lq && entry.rob_id == result.rob_id;
      if (!flushed)
        Fail("result on pipe " + std::to_string(pipe) + " for LQ " +
             std::to_string(result.lq.Raw(kLqPosW)) + " ROB " + std::to_string(result.rob_id) +
             ", which is no issued load");
      continue;
    }
    Entry& entry = rob_[index];
    if (!entry.addr_issued || entry.addr_cycle >= cycle) {
      Fail("result for " + Describe(entry) + " before it was issued");
      continue;
    }
    // A replay returns on the pipe of its LQ position's parity
    if (entry.pipe != static_cast<int>(pipe) && (entry.lq.idx & 1) != pipe)
      Fail("result for " + Describe(entry) + " at LQ " + std::to_string(entry.lq.idx) +
           " on pipe " + std::to_string(pipe) + ", issued to pipe " + std::to_string(entry.pipe));
    if (entry.resulted) {
      Fail("second result for " + Describe(entry));
      continue;
    }
    if (config_.trace)
      std::printf("%llu hart %u result %s pipe %u data %s exc %d\n",
                  static_cast<unsigned long long>(cycle), hart_, Describe(entry).c_str(), pipe,
                  Hex(result.data).c_str(), result.exc.valid);
    entry.resulted     = true;
    entry.value        = result.data;
    entry.exc          = result.exc;
    entry.result_cycle = cycle;
    lq_result_[result.lq.idx] = cycle;
    stats_.results++;
    stats_.last_progress = cycle;
    timings_[{phase_, entry.index}].result = cycle;
    if (!result.exc.valid)
      stats_.load_to_use_min =
          std::min(stats_.load_to_use_min, static_cast<unsigned>(cycle - entry.addr_cycle));
    CheckResult(entry);
  }

  // Store address completions, each on the port of its issue or, after a
  // replay, which runs in pipe 0, on port 0
  for (unsigned port = 0; port < kStorePipes; port++) {
    if (!view.st_done_valid[port]) continue;
    const StDone& done  = view.st_done[port];
    const int     index = FindSq(done.sq);
    const std::string where = " on completion port " + std::to_string(port);
    if (index < 0 || rob_[index].rob_id != done.rob_id) {
      bool flushed = false;
      for (const auto& entry : flushed_now_)
        flushed |= !IsLoad(entry) && entry.sq == done.sq && entry.rob_id == done.rob_id;
      const int group = FindGroup(done.sq);
      if (group >= 0)
        Fail("store completion for SQ " + std::to_string(done.sq.Raw(kSqPosW)) + where +
             ", an operand entry of " + Describe(rob_[group]));
      else if (!flushed)
        Fail("store completion for SQ " + std::to_string(done.sq.Raw(kSqPosW)) + " ROB " +
             std::to_string(done.rob_id) + where + ", which is no issued SQ operation");
      continue;
    }
    Entry& entry = rob_[index];
    if (!entry.addr_issued || entry.addr_cycle >= cycle)
      Fail("store completion for " + Describe(entry) + where + " before its address was issued");
    else if (entry.done)
      Fail("second store completion for " + Describe(entry) + where);
    else if (port != 0 && entry.pipe != static_cast<int>(port))
      Fail("store completion for " + Describe(entry) + where + ", issued on port " +
           std::to_string(entry.pipe));
    entry.done = true;
    entry.exc  = done.exc;
    stats_.store_done[port]++;
    stats_.last_progress = cycle;
    CheckResult(entry);
  }

  // Ordering completions. An AMOCAS reports first, then its operand entries
  // in SQ order, data 0 but the high loaded half on the first one of a Q.
  if (view.ord_done_valid) {
    const OrdDone& done = view.ord_done;
    if (rob_.empty() || !rob_[0].committed ||
        Advance(rob_[0].sq, rob_[0].reports) != done.sq || rob_[0].rob_id != done.rob_id) {
      Fail("ordering completion for SQ " + std::to_string(done.sq.Raw(kSqPosW)) + " ROB " +
           std::to_string(done.rob_id) + ", which is no committed ordering operation" +
           (rob_.empty() || !rob_[0].committed
                ? std::string()
                : ", expected SQ " + std::to_string(Advance(rob_[0].sq, rob_[0].reports).Raw(kSqPosW)) +
                      " of " + Describe(rob_[0])));
    } else if (rob_[0].reports == 0) {
      rob_[0].first_report = done;
      rob_[0].report_cycle = cycle;
      rob_[0].reports      = 1;
    } else {
      Entry&         head   = rob_[0];
      const ProgOp&  op     = Op(head);
      const bool     high   = op.size == 16 && head.reports == 1;
      if (head.report_cycle >= cycle)
        Fail("operand entry of " + Describe(head) +
             " reported in the cycle of the previous report");
      if (done.exc.valid || done.refetch)
        Fail("operand entry " + std::to_string(head.reports) + " of " + Describe(head) +
             " reported exception " + std::to_string(done.exc.valid) + " refetch " +
             std::to_string(done.refetch));
      if (high)
        head.loaded_hi = head.first_report.exc.valid ? 0 : done.data;
      else if (done.data != 0)
        Fail("operand entry " + std::to_string(head.reports) + " of " + Describe(head) +
             " reported data " + Hex(done.data) + ", expected 0");
      head.report_cycle = cycle;
      head.reports++;
    }
    if (!rob_.empty() && rob_[0].committed && rob_[0].reports == rob_[0].width) {
      FinishOrdering(rob_[0], rob_[0].first_report);
      rob_.pop_front();
    }
  }
}

// ----------------------------------------------------------------------------
// Ordering checks
// ----------------------------------------------------------------------------

// Exemption only grows while the snoop waits, so judging it at the answer
// can pass a load the block squashed but never fails a correct one. In RVWMO
// mode an older load counts only when it has not issued or has a half on the
// line, because one that issued to another line may or may not have its
// address in the block.
void Core::LineLost(uint64_t line, uint64_t arrival) {
  const bool rvwmo          = ctx_.rvwmo;
  bool       older_ordering = false;
  bool       older_load     = false;
  bool       older_pending  = false;
  for (auto& entry : rob_) {
    const ProgOp& op = Op(entry);
    if (IsOrdering(entry)) {
      older_ordering |= !rvwmo || OrdersReads(op);
      continue;
    }
    if (!IsLoad(entry) || entry.committed) continue;
    const bool exempt = rvwmo ? !older_pending && !older_ordering : !older_load && !older_ordering;
    const bool before = older_pending;
    older_load        = true;
    older_pending |= !entry.resulted && (!entry.addr_issued || TouchesLine(op, line));
    if (!entry.resulted || entry.exc.valid || entry.result_cycle >= arrival) continue;
    if (!TouchesLine(op, line)) continue;
    lost_values_.push_back({phase_, entry.index, arrival, before});
    if (!exempt) entry.must_squash = true;
  }
}

// ----------------------------------------------------------------------------
// Reference
// ----------------------------------------------------------------------------

void Core::CheckResult(const Entry& entry) {
  const ProgOp& op   = Op(entry);
  const Exc&    seen = entry.exc;
  if (seen.valid != op.expect.valid) {
    Fail(Describe(entry) + (seen.valid ? " faulted with cause " + std::to_string(seen.cause)
                                       : " did not fault") +
         ", expected " +
         (op.expect.valid ? "cause " + std::to_string(op.expect.cause) : "no fault"));
    return;
  }
  if (seen.valid && (seen.cause != op.expect.cause || seen.tval != op.expect.tval))
    Fail(Describe(entry) + " fault cause " + std::to_string(seen.cause) + " tval " +
         Hex(seen.tval) + ", expected cause " + std::to_string(op.expect.cause) + " tval " +
         Hex(op.expect.tval));
}

Instr Core::ReferenceInstr(const ProgOp& op) const {
  switch (op.kind) {
    case Kind::Load: {
      Instr load          = MakeLoad(op.pa, op.dest, op.size, op.sign);
      load.second_address = op.pa_second;
      return load;
    }
    case Kind::Store: {
      Instr store          = MakeStore(op.pa, op.data, op.size);
      store.second_address = op.pa_second;
      return store;
    }
    case Kind::Amo:   return MakeAmo(static_cast<AmoOp>(op.amo), op.pa, op.data, op.dest, op.size);
    case Kind::Cas:
      return MakeCas(op.pa, op.cmp, op.data, op.dest, op.size, op.cmp_hi, op.data_hi);
    case Kind::Lr:    return MakeLr(op.pa, op.dest, op.size);
    case Kind::Sc:    return MakeSc(op.pa, op.data, op.dest, op.size);
    default:          return MakeFence();
  }
}

void Core::CommitOne(Entry& entry) {
  const ProgOp& op = Op(entry);
  stats_.commits++;
  stats_.last_progress                   = cycle_;
  commit_cycles_[{phase_, entry.index}]  = cycle_;

  if (entry.must_squash)
    Fail(Describe(entry) + " committed although its line was invalidated or evicted after it "
         "returned its value");

  MemoryOp record;
  record.kind     = op.kind == Kind::Load ? OpKind::Load : OpKind::Store;
  record.address  = op.pa;
  record.size     = op.size;
  record.sequence = (static_cast<uint64_t>(phase_) << 32) | entry.index;
  record.second_address = op.pa_second;

  if (op.kind == Kind::Load) {
    record.read_value = entry.value & SizeMask(op.size);
    if (op.dest >= 0) registers_[{phase_, op.dest}] = entry.value;
    if (reference_ && config_.check_values) {
      const uint64_t expected = reference_->Execute(hart_, ReferenceInstr(op));
      if (expected != entry.value)
        Fail(Describe(entry) + " at pa " + Hex(op.pa) + " returned " + Hex(entry.value) +
             ", expected " + Hex(expected));
    }
  } else {
    record.write_value = op.data & SizeMask(op.size);
    if (reference_) reference_->Execute(hart_, ReferenceInstr(op));
  }
  committed_.push_back(record);
}

void Core::FinishOrdering(Entry& entry, const OrdDone& done) {
  const ProgOp& op = Op(entry);
  stats_.commits++;
  stats_.last_progress                  = cycle_;
  commit_cycles_[{phase_, entry.index}] = cycle_;

  if (done.refetch != (op.kind == Kind::Sfence))
    Fail(Describe(entry) + " completed with refetch " + std::to_string(done.refetch));
  if (done.exc.valid != op.order_expect.valid ||
      (done.exc.valid && done.exc.cause != op.order_expect.cause))
    Fail(Describe(entry) + " completed with " +
         (done.exc.valid ? "cause " + std::to_string(done.exc.cause) : std::string("no fault")) +
         (op.order_expect.valid ? ", expected cause " + std::to_string(op.order_expect.cause)
                                : std::string()));
  if (op.kind == Kind::Sfence) {
    refetch_pending_ = true;
    refetch_index_   = entry.index + 1;
  }

  // A faulted operation wrote nothing, and the core traps past it
  if (done.exc.valid) {
    refetch_pending_ = true;
    refetch_index_   = entry.index + 1;
    return;
  }

  if ((op.kind == Kind::Amo || op.kind == Kind::Cas) && done.data != SignExtend(done.data, op.size))
    Fail(Describe(entry) + " returned " + Hex(done.data) + ", which is not sign-extended");

  MemoryOp record;
  record.sequence = (static_cast<uint64_t>(phase_) << 32) | entry.index;
  record.address  = op.pa;
  record.size     = op.size;
  record.acquire  = op.aq;
  record.release  = op.rl;
  switch (op.kind) {
    case Kind::Amo:
      record.kind        = OpKind::Amo;
      record.read_value  = done.data & SizeMask(op.size);
      record.write_value = AmoResult(static_cast<AmoOp>(op.amo), done.data, op.data, op.size) &
                           SizeMask(op.size);
      break;
    case Kind::Cas:
      record.kind           = OpKind::Amo;
      record.cas            = true;
      record.cas_success    = CasEqual(ReferenceInstr(op), done.data, entry.loaded_hi);
      record.read_value     = done.data & SizeMask(op.size);
      record.read_value_hi  = entry.loaded_hi;
      record.write_value    = op.data & SizeMask(op.size);
      record.write_value_hi = op.data_hi;
      break;
    case Kind::Lr:
      record.kind       = OpKind::Lr;
      record.read_value = done.data & SizeMask(op.size);
      break;
    case Kind::Sc:
      record.kind        = OpKind::Sc;
      record.sc_success  = done.data == 0;
      record.write_value = op.data & SizeMask(op.size);
      if (done.data > 1) Fail(Describe(entry) + " SC result " + Hex(done.data));
      break;
    default:
      record.kind       = OpKind::Fence;
      record.acquire    = false;
      record.release    = false;
      record.pred_read  = op.fence_pred & kFenceR;
      record.pred_write = op.fence_pred & kFenceW;
      record.succ_read  = op.fence_succ & kFenceR;
      record.succ_write = op.fence_succ & kFenceW;
      record.fence_tso  = op.fence_fm == kFenceFmTso;
      break;
  }
  if (op.dest >= 0) registers_[{phase_, op.dest}] = done.data;
  if (op.dest_hi >= 0) registers_[{phase_, op.dest_hi}] = entry.loaded_hi;

  if (reference_ && config_.check_values && op.kind != Kind::Sfence) {
    const bool     sc_failed   = op.kind == Kind::Sc && done.data == 1;
    uint64_t       expected_hi = 0;
    reference_->DrainAll(hart_);
    const uint64_t expected =
        reference_->Perform(hart_, ReferenceInstr(op), sc_failed, &expected_hi);
    if (op.kind != Kind::Fence && expected != done.data)
      Fail(Describe(entry) + " returned " + Hex(done.data) + ", expected " + Hex(expected));
    if (op.kind == Kind::Cas && op.size == 16 && expected_hi != entry.loaded_hi)
      Fail(Describe(entry) + " returned the high doubleword " + Hex(entry.loaded_hi) +
           ", expected " + Hex(expected_hi));
  }
  if (op.kind != Kind::Sfence) committed_.push_back(record);
}

}  // namespace lgh
