// ----------------------------------------------------------------------------
// lq_test.cpp
// Random load queue unit test against a reference model
// ----------------------------------------------------------------------------

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vlgh_lq.h"
#include "lgh_tb_bits.h"
#include "verilated.h"

namespace {

using lgh::Bits;
using lgh::Packer;
using lgh::Pos;
using lgh::Unpacker;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr int kEntries    = 64;
constexpr int kSqEntries  = 48;
constexpr int kPipes      = 2;
constexpr int kStorePipes = lgh::kStorePipes;
constexpr int kLastPipe   = kStorePipes - 1;
constexpr int kSlots      = 4;
constexpr int kCycles     = 36000;
constexpr int kPipeDepth  = 4;
constexpr int kReadyLimit = kEntries - kSlots;

constexpr int kPosW       = 7;
constexpr int kXlatW      = 56;
constexpr int kSizeW      = 3;
constexpr int kWbW        = 1 + kPosW + 2 + 4 + 6 + 64 + kSizeW + 1 + 1 + 56 + kXlatW + 1 + 1 + 8 + 1 + 1 +
                            1 + 64;
constexpr int kReplayW    = 1 + kPosW + kPosW + 64 + kSizeW + 1 + kXlatW + 1 + 4 + 1 + 64;
constexpr int kInfoW      = 8 + kPosW;
constexpr int kDispW      = 4 + 4 + 4 + 1 + 1 + 3 + 4 + 1 + 1 + 8 + 16;
constexpr int kViolW      = 1 + kPosW + kPosW + 53 + 8 + 53 + 8;
constexpr int kAddrW      = 1 + kPosW + 64 + 56 + kSizeW + 8 + 69 + 1 + 1 + 3 + 1 + 1 + 1 + 53 + 8;
constexpr int kStdW       = kPosW + 64;
constexpr int kWakeW      = 1 + 3 + kXlatW;
constexpr int kSetW       = 6;
constexpr uint64_t kSetMask = (1ull << kSetW) - 1;

enum Outcome : uint8_t { kDone = 0, kFault = 1, kPark = 2 };
enum Wake : uint8_t {
  kWakeNext,
  kWakeWalk,
  kWakeFill,
  kWakeMshrFree,
  kWakeStoreData,
  kWakeStoreAddr,
  kWakeDrain,
  kWakeScrub,
  kWakeOrder,
  kWakeCount
};
constexpr uint8_t kTagAny = 0x3f;
constexpr uint8_t kMopLoad = 0;
constexpr uint8_t kMopStore = 1;

// ----------------------------------------------------------------------------
// Stimulus records
// ----------------------------------------------------------------------------

struct Writeback {
  bool     valid    = false;
  Pos      lq;
  uint8_t  outcome  = 0;
  uint8_t  wake     = 0;
  uint8_t  tag      = 0;
  uint64_t va       = 0;
  uint8_t  size     = 0;
  bool     sign     = false;
  bool     pa_valid = false;
  uint64_t pa       = 0;
  uint64_t xlat     = 0;
  bool     inv_hit  = false;
  bool     viol_hit = false;
  uint8_t  pass_mask = 0;
  bool     split     = false;
  bool     second    = false;
  bool     half_done = false;
  uint64_t held      = 0;
};

struct Events {
  bool     walk       = false;
  uint8_t  walk_slot  = 0;
  uint64_t walk_xlat  = 0;
  bool     fill       = false;
  uint8_t  fill_mshr  = 0;
  bool     retire     = false;
  bool     wb_retire  = false;
  bool     std_valid[kStorePipes]  = {};
  uint8_t  std_idx[kStorePipes]    = {};
  bool     addr_valid[kStorePipes] = {};
  bool     addr_park[kStorePipes]  = {};
  uint8_t  addr_idx[kStorePipes]   = {};
  bool     drain      = false;
  bool     order_done = false;
  bool     scrub      = false;
};

// Ordering search of one store pipe in SM
struct Violation {
  bool     valid   = false;
  Pos      younger;
  uint64_t word    = 0;
  uint8_t  mask    = 0;
  uint64_t word2   = 0;
  uint8_t  mask2   = 0;
};

struct Replay {
  bool     valid    = false;
  Pos      lq;
  Pos      sq_older;
  uint64_t va       = 0;
  uint8_t  size     = 0;
  bool     sign     = false;
  uint64_t xlat     = 0;
  bool     fill     = false;
  uint8_t  mshr     = 0;
  bool     second   = false;
  uint64_t held     = 0;

  bool operator==(const Replay& other) const {
    if (valid != other.valid) return false;
    if (!valid) return true;
    return lq == other.lq && sq_older == other.sq_older && va == other.va &&
           size == other.size && sign == other.sign && xlat == other.xlat &&
           fill == other.fill && (!fill || mshr == other.mshr) && second == other.second &&
           (!second || held == other.held);
  }
};

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------

enum State { kIdle, kWaiting, kWoken, kInFlight, kComplete };

struct Entry {
  bool     valid = false;
  bool     wrap  = false;
  uint8_t  rob_id = 0;
  Pos      sq_older;
  State    state = kIdle;
  bool     issued = false;
  bool     exec  = false;
  bool     fill  = false;
  bool     mark  = false;
  bool     wb_mark = false;  // marked by its own writeback
  uint8_t  wake  = 0;
  uint8_t  tag   = 0;
  bool     pa_known = false;
  uint64_t word  = 0;
  uint8_t  bytes = 0;
  uint64_t va    = 0;
  uint8_t  size  = 0;
  bool     sign  = false;
  uint64_t xlat  = 0;
  uint8_t  mshr  = 0;
  uint64_t complete_cycle = 0;

  // Split load: the first half held, and the second half's word once known
  bool     split       = false;
  bool     half        = false;
  uint64_t held        = 0;
  bool     second_seen = false;
  bool     second_done = false;
  uint64_t word2       = 0;
  uint8_t  bytes2      = 0;
};

// mshr_event_t: valid, MSHR index, line address
uint64_t MshrEvent(bool valid, unsigned mshr, uint64_t line) {
  return (static_cast<uint64_t>(valid) << 54) | (static_cast<uint64_t>(mshr & 15) << 50) |
         (line & ((1ull << 50) - 1));
}

uint8_t SizeMask(uint8_t size, unsigned offset) {
  const unsigned base = size == 0 ? 0x1 : size == 1 ? 0x3 : size == 2 ? 0xf : 0xff;
  return static_cast<uint8_t>((base << offset) & 0xff);
}

bool StoreDataHit(uint8_t tag, const Events& ev, int port) {
  return ev.std_valid[port] && tag == ev.std_idx[port];
}

bool StoreAddrHit(uint8_t tag, const Events& ev, int port) {
  return ev.addr_valid[port] && !ev.addr_park[port] && tag == ev.addr_idx[port];
}

bool WakeHit(uint8_t wake, uint8_t tag, const Events& ev) {
  bool data = false;
  bool addr = false;
  for (int port = 0; port < kStorePipes; port++) {
    data = data || StoreDataHit(tag, ev, port);
    addr = addr || StoreAddrHit(tag, ev, port);
  }
  switch (wake) {
    case kWakeNext: return true;
    case kWakeWalk: return ev.walk && (tag == kTagAny || tag == ev.walk_slot);
    case kWakeFill: return ev.fill && tag == ev.fill_mshr;
    case kWakeMshrFree: return ev.retire || ev.wb_retire;
    case kWakeStoreData: return data;
    case kWakeStoreAddr: return addr;
    case kWakeDrain: return ev.drain;
    case kWakeScrub: return ev.scrub;
    default: return ev.order_done;
  }
}

bool FillHit(uint8_t wake, uint8_t tag, const Events& ev) {
  return wake == kWakeFill && ev.fill && tag == ev.fill_mshr;
}

bool WalkKeep(uint8_t wake, uint8_t tag, const Events& ev) {
  return wake == kWakeWalk && ev.walk && tag == ev.walk_slot;
}

unsigned Distance(const Pos& from, const Pos& to, unsigned entries) {
  const unsigned a = from.wrap * entries + from.idx;
  const unsigned b = to.wrap * entries + to.idx;
  return (b + 2 * entries - a) % (2 * entries);
}

Pos Advance(Pos pos, unsigned count, unsigned entries) {
  for (unsigned i = 0; i < count; i++) pos = pos.Next(entries);
  return pos;
}

Pos Back(Pos pos, unsigned entries) {
  if (pos.idx == 0) return {!pos.wrap, static_cast<uint8_t>(entries - 1)};
  return {pos.wrap, static_cast<uint8_t>(pos.idx - 1)};
}

// ----------------------------------------------------------------------------
// Test bench
// ----------------------------------------------------------------------------

class Bench {
 public:
  explicit Bench(unsigned seed) : rng_(seed), dut_(new Vlgh_lq) {
    for (int line = 0; line < 4; line++) lines_.push_back((rng_() & 0xffffffffffull) | 0x100);

    // Two lines share a set, so a lost set squashes loads of both
    lines_[1] = (lines_[1] & ~kSetMask) | (lines_[0] & kSetMask);
    if (lines_[1] == lines_[0]) lines_[1] ^= 1ull << 20;
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  int Run();

 private:
  bool Chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  unsigned Pick(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  Pos Head() const { return head_; }
  unsigned Used() const { return Distance(head_, tail_, kEntries); }
  Pos PosOf(unsigned idx) const { return {entries_[idx].wrap, static_cast<uint8_t>(idx)}; }
  bool Fail(const std::string& what);
  void Reset();
  void Step();
  void Tick();
  int  OldestFrom(const std::vector<bool>& candidates) const;
  Writeback MakeWriteback(unsigned idx);

  std::mt19937_64 rng_;
  Vlgh_lq*        dut_;
  uint64_t        cycle_ = 0;
  std::vector<uint64_t> lines_;

  Entry entries_[kEntries];
  Pos   head_;
  Pos   tail_;
  Pos   sq_tail_;
  uint8_t next_rob_ = 0;

  bool     exp_ready_ = true;
  uint64_t exp_free_  = 0;
  Replay   exp_replay_[kPipes];
  bool     exp_squash_valid_ = false;
  Pos      exp_squash_lq_;
  uint8_t  exp_squash_rob_ = 0;

  // Events of the three previous cycles, without walker and fill events,
  // also wake a parking load, and so does a walker answer of the cycle before
  Events recent_[3];
  Events walk_last_;

  // Per pipe, the entry whose writeback is due in a given cycle
  std::map<uint64_t, Pos> schedule_[kPipes];

  uint64_t replays_ = 0, fill_replays_ = 0, squashes_ = 0, flushes_ = 0, commits_ = 0;
  uint64_t marks_ = 0, exempted_ = 0, full_cycles_ = 0, full_tail_flushes_ = 0, lap_denials_ = 0;
  uint64_t halves_ = 0, second_replays_ = 0, second_marks_ = 0, split_done_ = 0;
  uint64_t late_marks_ = 0, late_halves_ = 0;
  uint64_t dual_marks_ = 0, data_port1_wakes_ = 0, data_port0_busy_wakes_ = 0;
  uint64_t addr_port1_wakes_ = 0, park_data_port1_ = 0, park_addr_port1_ = 0;
  uint64_t lost_marks_ = 0, lost_only_marks_ = 0, lost_second_marks_ = 0, lost_exempted_ = 0;
};

bool Bench::Fail(const std::string& what) {
  std::printf("lq_test: cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
  return false;
}

void Bench::Tick() {
  dut_->clk_i = 0;
  dut_->eval();
  dut_->clk_i = 1;
  dut_->eval();
}

void Bench::Reset() {
  dut_->clk_i  = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  for (int i = 0; i < 2; i++) Tick();
  dut_->clk_i  = 0;
  dut_->rst_ni = 1;
  dut_->eval();
}

int Bench::OldestFrom(const std::vector<bool>& candidates) const {
  Pos pos = head_;
  for (unsigned i = 0; i < Used(); i++) {
    if (candidates[pos.idx]) return pos.idx;
    pos = pos.Next(kEntries);
  }
  return -1;
}

Writeback Bench::MakeWriteback(unsigned idx) {
  Writeback wb;
  wb.valid = true;
  wb.lq    = PosOf(idx);
  const unsigned roll = Pick(100);
  wb.outcome = roll < 45 ? kDone : roll < 90 ? kPark : kFault;
  wb.size    = static_cast<uint8_t>(Pick(4));
  wb.sign    = Chance(0.5);
  wb.va      = rng_() & 0xffffffffffffull;
  const unsigned offset = Pick(8) & ~((1u << wb.size) - 1) & 7;
  wb.pa      = (lines_[Pick(lines_.size())] << 6) | (Pick(2) << 3) | offset;
  wb.pa_valid = wb.outcome == kDone || Chance(0.7);
  wb.xlat    = rng_() & ((1ull << kXlatW) - 1);
  wb.inv_hit  = Chance(0.02);
  wb.viol_hit = Chance(0.02);
  wb.wake    = static_cast<uint8_t>(Pick(kWakeCount));
  switch (wb.wake) {
    case kWakeWalk: wb.tag = Chance(0.2) ? kTagAny : static_cast<uint8_t>(Pick(8)); break;
    case kWakeFill: wb.tag = static_cast<uint8_t>(Pick(4)); wb.pa_valid = true; break;
    case kWakeStoreData:
    case kWakeStoreAddr: wb.tag = static_cast<uint8_t>(Pick(4)); break;
    default: wb.tag = static_cast<uint8_t>(Pick(64)); break;
  }
  wb.pass_mask = SizeMask(wb.size, offset);
  wb.held      = rng_();

  // A split load writes back its first pass as a held half or a park, never
  // as a result. Its second pass ends like any load, on the word after.
  const Entry& entry = entries_[idx];
  wb.split  = entry.split;
  wb.second = entry.half;
  if (entry.split && !entry.half) {
    const unsigned low = 1 + Pick(7);
    wb.pass_mask = static_cast<uint8_t>(0xff << low);
    if (wb.outcome == kDone) {
      wb.outcome   = kPark;
      wb.half_done = Chance(0.8);
      wb.wake      = kWakeNext;
      wb.pa_valid  = true;
    }
  } else if (entry.split) {
    wb.pass_mask = static_cast<uint8_t>((1u << (1 + Pick(7))) - 1);
  }
  return wb;
}

// One cycle: drive inputs, check combinational outputs, update the model,
// clock the design and check the registered outputs.
void Bench::Step() {
  // --------------------------------------------------------------------------
  // Core side: commit, flush, dispatch
  // --------------------------------------------------------------------------

  unsigned commit = 0;
  {
    Pos pos = head_;
    const unsigned limit = Chance(0.6) ? Pick(5) : 0;
    while (commit < limit && commit < Used()) {
      const Entry& entry = entries_[pos.idx];
      if (entry.state != kComplete || entry.complete_cycle >= cycle_) break;
      if (exp_squash_valid_ && pos == exp_squash_lq_) break;
      commit++;
      pos = pos.Next(kEntries);
    }
  }

  bool flush = false;
  Pos  flush_lq;
  const Pos committed_head = Advance(head_, commit, kEntries);
  if (exp_squash_valid_ && Chance(0.3)) {
    flush    = true;
    flush_lq = exp_squash_lq_;
  } else if (Used() == kEntries && Chance(0.1)) {
    // A flush at the tail of a full queue names the head index with the
    // other wrap bit and must free nothing
    flush    = true;
    flush_lq = tail_;
    full_tail_flushes_++;
  } else if (Chance(0.01)) {
    flush    = true;
    const unsigned span = Distance(committed_head, tail_, kEntries);
    flush_lq = Advance(committed_head, Pick(span + 1), kEntries);
  }
  if (flush &&
      Distance(committed_head, flush_lq, kEntries) > Distance(committed_head, tail_, kEntries)) {
    flush = false;
  }

  bool     disp_valid[kSlots] = {};
  uint8_t  disp_op[kSlots]    = {};
  uint8_t  disp_rob[kSlots]   = {};
  Pos      disp_sq[kSlots];
  Pos      sq = sq_tail_;
  const bool dispatching = exp_ready_ && Chance(0.7);
  const bool load_group  = Chance(0.3);
  for (int slot = 0; slot < kSlots; slot++) {
    disp_valid[slot] = dispatching && (load_group || Chance(0.7));
    disp_op[slot]    = load_group || Chance(0.6) ? kMopLoad : kMopStore;
    disp_rob[slot]   = next_rob_++;
    disp_sq[slot]    = sq;
    if (disp_valid[slot] && disp_op[slot] != kMopLoad) sq = sq.Next(kSqEntries);
  }

  // --------------------------------------------------------------------------
  // Events and squash sources
  // --------------------------------------------------------------------------

  Events ev;
  ev.walk       = Chance(0.1);
  ev.walk_slot  = static_cast<uint8_t>(Pick(8));
  ev.walk_xlat  = rng_() & ((1ull << kXlatW) - 1);
  ev.fill       = Chance(0.1);
  ev.fill_mshr  = static_cast<uint8_t>(Pick(4));
  ev.retire     = Chance(0.04);
  ev.wb_retire  = Chance(0.03);
  // The two data ports never carry one entry in a cycle, and the two address
  // writes never go to one entry
  for (int port = 0; port < kStorePipes; port++) {
    ev.std_valid[port]  = Chance(0.1);
    ev.std_idx[port]    = static_cast<uint8_t>(Pick(4));
    ev.addr_valid[port] = Chance(0.1);
    ev.addr_park[port]  = Chance(0.3);
    ev.addr_idx[port]   = static_cast<uint8_t>(Pick(4));
    if (port > 0) {
      while (ev.std_idx[port] == ev.std_idx[0]) ev.std_idx[port] = static_cast<uint8_t>(Pick(4));
      while (ev.addr_idx[port] == ev.addr_idx[0]) ev.addr_idx[port] = static_cast<uint8_t>(Pick(4));
    }
  }
  ev.drain      = Chance(0.05);
  ev.order_done = Chance(0.05);
  ev.scrub      = Chance(0.05);

  const bool     inv_valid = Chance(0.05);
  uint64_t       inv_line  = lines_[Pick(lines_.size())];
  // Aim some invalidations at the oldest load, where the exemption applies
  {
    const Entry& oldest = entries_[committed_head.idx];
    if (Used() > commit && oldest.exec && Chance(0.5)) inv_line = oldest.word >> 3;
  }

  // A lost way names its set alone, mostly a set that the loads use
  const bool lost_valid = Chance(0.01);
  uint64_t   lost_set   = Chance(0.8) ? lines_[Pick(lines_.size())] & kSetMask : Pick(1u << kSetW);
  {
    const Entry& oldest = entries_[committed_head.idx];
    if (Used() > commit && oldest.exec && Chance(0.3)) lost_set = (oldest.word >> 3) & kSetMask;
  }

  // Some cycles carry a search on both store pipes
  Violation viol[kStorePipes];
  const bool viol_both = Chance(0.015);
  for (int port = 0; port < kStorePipes; port++) {
    Violation& v = viol[port];
    v.valid   = (viol_both || Chance(0.02)) && Used() > 0;
    v.younger = Advance(head_, Pick(Used() + 1), kEntries);
    v.word    = (lines_[Pick(lines_.size())] << 3) | Pick(2);
    v.mask    = static_cast<uint8_t>(rng_() | 1);
    v.word2   = (lines_[Pick(lines_.size())] << 3) | Pick(2);
    v.mask2   = Chance(0.5) ? static_cast<uint8_t>(rng_()) : 0;
  }

  bool order_valid = Chance(0.5);
  Pos  order_sq;
  if (Used() > commit) {
    const Pos head_sq = entries_[committed_head.idx].sq_older;
    // A full SQ ahead of the load puts the operation at the same index with
    // the other wrap bit
    const unsigned roll = Pick(10);
    if (roll < 4) order_sq = {!head_sq.wrap, head_sq.idx};
    else if (roll < 6) order_sq = Back(head_sq, kSqEntries);
    else order_sq = head_sq;
  } else {
    order_valid = false;
  }

  // --------------------------------------------------------------------------
  // Load pipes: writebacks due now, then new issues
  // --------------------------------------------------------------------------

  Writeback wb[kPipes];
  for (int pipe = 0; pipe < kPipes; pipe++) {
    auto due = schedule_[pipe].find(cycle_);
    if (due != schedule_[pipe].end()) {
      const Pos lq = due->second;
      schedule_[pipe].erase(due);
      wb[pipe]    = MakeWriteback(lq.idx);
      wb[pipe].lq = lq;
    }
  }

  Pos info_idx[kPipes];
  for (int pipe = 0; pipe < kPipes; pipe++) {
    info_idx[pipe] = Used() ? Advance(head_, Pick(Used()), kEntries) : head_;
  }

  // --------------------------------------------------------------------------
  // Drive
  // --------------------------------------------------------------------------

  {
    uint8_t valid = 0;
    Bits disp(kSlots * kDispW);
    Bits sq_pos(kSlots * kPosW);
    for (int slot = 0; slot < kSlots; slot++) {
      valid |= disp_valid[slot] << slot;
      Packer packer(&disp, (slot + 1) * kDispW);
      packer.Put(14, 0);
      packer.Put(3, disp_op[slot]);
      packer.Put(4, 0);
      packer.Put(1, 0);
      packer.Put(1, 0);
      packer.Put(8, disp_rob[slot]);
      packer.Put(16, 0);
      sq_pos.Set(slot * kPosW, kPosW, disp_sq[slot].Raw(kPosW));
    }
    dut_->core_lq_disp_valid_i = valid;
    lgh::Drive(&dut_->core_lq_disp_i, disp);
    lgh::Drive(&dut_->sq_lq_disp_pos_i, sq_pos);
  }

  dut_->core_lq_commit_i      = static_cast<uint8_t>((commit << 3) | Pick(4));
  dut_->core_lq_flush_valid_i = flush;
  dut_->core_lq_flush_i       = static_cast<uint16_t>((flush_lq.Raw(kPosW) << kPosW) | Pick(128));

  {
    Bits idx(kPipes * kPosW);
    for (int pipe = 0; pipe < kPipes; pipe++)
      idx.Set(pipe * kPosW, kPosW, info_idx[pipe].Raw(kPosW));
    lgh::Drive(&dut_->lp_lq_info_idx_la_i, idx);
  }

  {
    Bits bits(kPipes * kWbW);
    for (int pipe = 0; pipe < kPipes; pipe++) {
      const Writeback& w = wb[pipe];
      Packer packer(&bits, (pipe + 1) * kWbW);
      packer.Put(1, w.valid);
      packer.Put(kPosW, w.lq.Raw(kPosW));
      packer.Put(2, w.outcome);
      packer.Put(4, w.wake);
      packer.Put(6, w.tag);
      packer.Put(64, w.va);
      packer.Put(kSizeW, w.size);
      packer.Put(1, w.sign);
      packer.Put(1, w.pa_valid);
      packer.Put(56, w.pa);
      packer.Put(kXlatW, w.xlat);
      packer.Put(1, w.inv_hit);
      packer.Put(1, w.viol_hit);
      packer.Put(8, w.pass_mask);
      packer.Put(1, w.split);
      packer.Put(1, w.second);
      packer.Put(1, w.half_done);
      packer.Put(64, w.held);
    }
    lgh::Drive(&dut_->lp_lq_wb_le_i, bits);
  }

  dut_->up_lq_inv_u4_i  = (static_cast<uint64_t>(inv_valid) << 50) | inv_line;
  dut_->up_lq_lost_u4_i = static_cast<uint8_t>((lost_valid << kSetW) | lost_set);

  {
    Bits bits(kStorePipes * kViolW);
    for (int port = 0; port < kStorePipes; port++) {
      const Violation& v = viol[port];
      Packer packer(&bits, (port + 1) * kViolW);
      packer.Put(1, v.valid);
      packer.Put(kPosW, Pick(128));
      packer.Put(kPosW, v.younger.Raw(kPosW));
      packer.Put(53, v.word);
      packer.Put(8, v.mask);
      packer.Put(53, v.word2);
      packer.Put(8, v.mask2);
    }
    lgh::Drive(&dut_->sp_lq_viol_sm_i, bits);
  }

  {
    Bits bits(kStorePipes * kAddrW);
    for (int port = 0; port < kStorePipes; port++) {
      Packer packer(&bits, (port + 1) * kAddrW);
      packer.Put(1, ev.addr_valid[port]);
      packer.Put(kPosW, (Pick(2) << 6) | ev.addr_idx[port]);
      packer.Put(64, rng_());
      packer.Put(56, rng_());
      packer.Put(kSizeW, Pick(4));
      packer.Put(8, Pick(256));
      packer.Put(1, Pick(2));
      packer.Put(4, Pick(16));
      packer.Put(64, rng_());
      packer.Put(1, ev.addr_park[port]);
      packer.Put(1, ev.addr_park[port] && Pick(2));
      packer.Put(3, Pick(8));
      packer.Put(1, Pick(2));
      packer.Put(1, Pick(2));
      packer.Put(1, Pick(2));
      packer.Put(53, rng_());
      packer.Put(8, Pick(256));
    }
    lgh::Drive(&dut_->sp_lq_addr_sm_i, bits);
  }

  {
    Bits bits(kStorePipes * kStdW);
    uint8_t valid = 0;
    for (int port = 0; port < kStorePipes; port++) {
      Packer packer(&bits, (port + 1) * kStdW);
      packer.Put(kPosW, (Pick(2) << 6) | ev.std_idx[port]);
      packer.Put(64, rng_());
      valid |= ev.std_valid[port] << port;
    }
    dut_->core_lq_std_valid_i = valid;
    lgh::Drive(&dut_->core_lq_std_i, bits);
  }

  {
    Bits bits(kWakeW);
    Packer packer(&bits, kWakeW);
    packer.Put(1, ev.walk);
    packer.Put(3, ev.walk_slot);
    packer.Put(kXlatW, ev.walk_xlat);
    lgh::Drive(&dut_->tlb_lq_wake_i, bits);
  }

  dut_->up_lq_installed_u4_i  = MshrEvent(ev.fill, ev.fill_mshr, rng_());
  dut_->mshr_lq_retire_i      = MshrEvent(ev.retire, Pick(16), rng_());
  dut_->coh_lq_wb_retire_i    = ev.wb_retire;
  dut_->up_lq_drain_done_u4_i = static_cast<uint8_t>((ev.drain << 4) | Pick(16));
  dut_->sq_lq_order_i         = static_cast<uint8_t>((order_valid << 7) | order_sq.Raw(kPosW));
  dut_->sq_lq_ord_done_i      = ev.order_done;
  dut_->up_lq_scrub_done_u4_i = ev.scrub;

  dut_->clk_i = 0;
  dut_->eval();

  // --------------------------------------------------------------------------
  // Freed entries and replay picks
  // --------------------------------------------------------------------------

  std::vector<bool> freed(kEntries, false);
  {
    Pos pos = head_;
    for (unsigned i = 0; i < Used(); i++) {
      if (i < commit) freed[pos.idx] = true;
      if (i < commit && entries_[pos.idx].wb_mark) {
        Fail("load committed with a squash mark from its writeback");
        std::exit(1);
      }
      if (flush && i >= Distance(head_, flush_lq, kEntries)) freed[pos.idx] = true;
      pos = pos.Next(kEntries);
    }
  }

  int pick[kPipes];
  for (int pipe = 0; pipe < kPipes; pipe++) {
    std::vector<bool> candidates(kEntries, false);
    for (int idx = pipe; idx < kEntries; idx += kPipes) {
      candidates[idx] = entries_[idx].valid && entries_[idx].state == kWoken;
    }
    pick[pipe] = OldestFrom(candidates);
    if (pick[pipe] >= 0 && freed[pick[pipe]]) pick[pipe] = -1;
  }

  // --------------------------------------------------------------------------
  // Combinational checks
  // --------------------------------------------------------------------------

  {
    const Bits pos = lgh::Sample(dut_->lq_disp_pos_o, kSlots * kPosW);
    Pos expected = tail_;
    for (int slot = 0; slot < kSlots; slot++) {
      if (Pos::FromRaw(pos.Get(slot * kPosW, kPosW), kPosW) != expected) {
        Fail("lq_disp_pos_o slot " + std::to_string(slot));
        std::exit(1);
      }
      if (disp_valid[slot] && disp_op[slot] == kMopLoad) expected = expected.Next(kEntries);
    }
  }

  for (int pipe = 0; pipe < kPipes; pipe++) {
    const bool soon = (dut_->lq_lp_replay_soon_o >> pipe) & 1;
    if (soon != (pick[pipe] >= 0)) {
      Fail("lq_lp_replay_soon_o pipe " + std::to_string(pipe) + " expected " +
           std::to_string(pick[pipe]));
      std::exit(1);
    }
  }

  {
    const Bits info = lgh::Sample(dut_->lq_lp_info_la_o, kPipes * kInfoW);
    for (int pipe = 0; pipe < kPipes; pipe++) {
      if (!Used()) continue;
      const Entry& entry = entries_[info_idx[pipe].idx];
      Unpacker unpacker(info, (pipe + 1) * kInfoW);
      const uint8_t rob_id = static_cast<uint8_t>(unpacker.Take(8));
      const Pos sq_older   = Pos::FromRaw(unpacker.Take(kPosW), kPosW);
      if (rob_id != entry.rob_id || sq_older != entry.sq_older) {
        Fail("lq_lp_info_la_o pipe " + std::to_string(pipe));
        std::exit(1);
      }
    }
  }

  // --------------------------------------------------------------------------
  // Model update
  // --------------------------------------------------------------------------

  // The oldest load left after this cycle's commits is exempt from the
  // invalidation squash while no older ordering operation is incomplete
  const bool oldest_live = Used() > commit;
  const Pos oldest_sq = entries_[committed_head.idx].sq_older;
  const bool order_older = Distance(order_sq, oldest_sq, kSqEntries) > 0 &&
                           Distance(order_sq, oldest_sq, kSqEntries) <= kSqEntries;
  const bool oldest_exempt = oldest_live && !(order_valid && order_older);
  auto exempt = [&](unsigned idx) { return oldest_exempt && idx == committed_head.idx; };

  // Squash request from the marks held now, less the entries freed now. The
  // marks of this cycle's writebacks are added below.
  std::vector<bool> marked(kEntries, false);
  for (int idx = 0; idx < kEntries; idx++) {
    marked[idx] = entries_[idx].valid && entries_[idx].mark && !freed[idx];
  }

  // New marks, judged on the state at the start of the cycle. Each store
  // pipe's marks also go to the predictor, freed entries included.
  std::vector<bool> new_mark(kEntries, false);
  std::vector<bool> port_marks[kStorePipes];
  for (int port = 0; port < kStorePipes; port++) port_marks[port].assign(kEntries, false);
  for (int idx = 0; idx < kEntries; idx++) {
    const Entry& entry = entries_[idx];
    if (!entry.valid || !entry.exec) continue;
    const uint64_t line = entry.word >> 3;
    if (inv_valid && line == inv_line && idx == committed_head.idx && order_valid &&
        order_sq.idx == oldest_sq.idx && order_sq.wrap != oldest_sq.wrap && !entry.mark &&
        !freed[idx]) {
      lap_denials_++;
    }
    // A split load's second word counts once its half has read, by a result
    // or by the install of the fill it waits for
    const bool second_read = entry.second_seen && (entry.second_done || entry.fill);
    const bool second_inv  = inv_valid && second_read && (entry.word2 >> 3) == inv_line;
    if (inv_valid && (line == inv_line || second_inv)) {
      if (exempt(idx)) exempted_++;
      else new_mark[idx] = true;
      if (second_inv && !exempt(idx)) second_marks_++;
    }

    // A lost way counts as an eviction of every line of its set
    const bool lost_first  = lost_valid && (line & kSetMask) == lost_set;
    const bool lost_second = lost_valid && second_read && ((entry.word2 >> 3) & kSetMask) == lost_set;
    if (lost_first || lost_second) {
      if (exempt(idx)) {
        lost_exempted_++;
      } else {
        if (!new_mark[idx] && !entry.mark && !freed[idx]) lost_only_marks_++;
        new_mark[idx] = true;
        lost_marks_++;
        if (lost_second && !lost_first) lost_second_marks_++;
      }
    }
    for (int port = 0; port < kStorePipes; port++) {
      const Violation& v = viol[port];
      const bool viol_first  = entry.word == v.word && (entry.bytes & v.mask);
      const bool viol_second = (entry.word == v.word2 && (entry.bytes & v.mask2)) ||
                               (second_read && entry.word2 == v.word && (entry.bytes2 & v.mask)) ||
                               (second_read && entry.word2 == v.word2 && (entry.bytes2 & v.mask2));
      const bool younger =
          Distance(head_, PosOf(idx), kEntries) >= Distance(head_, v.younger, kEntries);
      if (v.valid && younger && (viol_first || viol_second)) {
        new_mark[idx] = true;
        port_marks[port][idx] = true;
        if (viol_second) second_marks_++;
      }
    }
  }

  // Writebacks
  bool wb_hit[kEntries] = {};
  uint64_t release_mask = 0;
  for (int pipe = 0; pipe < kPipes; pipe++) {
    if (!wb[pipe].valid) continue;
    Writeback w = wb[pipe];
    Entry& entry = entries_[w.lq.idx];
    if (!entry.valid || entry.wrap != w.lq.wrap) continue;

    // Broadcasts of the writeback's own cycle count as met in LW
    const uint64_t w_line = w.pa >> 6;
    const bool inv_now = (inv_valid && w_line == inv_line) ||
                         (lost_valid && (w_line & kSetMask) == lost_set);
    bool viol_now = false;
    for (int port = 0; port < kStorePipes; port++) {
      const Violation& v = viol[port];
      const bool hit =
          v.valid && Distance(head_, w.lq, kEntries) >= Distance(head_, v.younger, kEntries) &&
          (((w.pa >> 3) == v.word && (w.pass_mask & v.mask)) ||
           ((w.pa >> 3) == v.word2 && (w.pass_mask & v.mask2)));
      if (hit && w.outcome == kDone) port_marks[port][w.lq.idx] = true;
      viol_now = viol_now || hit;
    }
    if (freed[w.lq.idx]) continue;
    wb_hit[w.lq.idx] = true;
    w.inv_hit   = w.inv_hit || inv_now;
    w.viol_hit  = w.viol_hit || viol_now;
    if (w.half_done && (inv_now || viol_now)) late_halves_++;
    w.half_done = w.half_done && !inv_now && !viol_now;
    if (w.outcome == kDone && (inv_now || viol_now)) late_marks_++;
    if (w.outcome == kDone && (w.viol_hit || (w.inv_hit && !exempt(w.lq.idx)))) {
      new_mark[w.lq.idx] = true;
      marked[w.lq.idx]   = true;
      entry.wb_mark      = true;
    }
    if (w.pa_valid && !w.second) {
      entry.pa_known = true;
      entry.word     = w.pa >> 3;
      entry.bytes    = w.pass_mask;
    }
    if (w.pa_valid && w.second) {
      entry.second_seen = true;
      entry.word2       = w.pa >> 3;
      entry.bytes2      = w.pass_mask;
    }
    if (w.half_done) {
      if (entry.fill) release_mask |= 1ull << w.lq.idx;
      entry.state = kWoken;
      entry.wake  = w.wake;
      entry.tag   = w.tag;
      entry.va    = w.va;
      entry.size  = w.size;
      entry.sign  = w.sign;
      entry.xlat  = w.xlat;
      entry.half  = true;
      entry.held  = w.held;
      entry.fill  = false;
      entry.exec  = true;
      halves_++;
    } else if (w.outcome == kDone) {
      if (w.second) {
        entry.second_done = true;
        split_done_++;
      }
      if (entry.fill) release_mask |= 1ull << w.lq.idx;
      entry.state = kComplete;
      entry.exec  = true;
      entry.complete_cycle = cycle_;
    } else if (w.outcome == kFault) {
      if (entry.fill) release_mask |= 1ull << w.lq.idx;
      entry.state = kComplete;
      entry.exec  = false;
      entry.complete_cycle = cycle_;
    } else {
      const bool woken = WakeHit(w.wake, w.tag, ev) || WakeHit(w.wake, w.tag, walk_last_) ||
                         WakeHit(w.wake, w.tag, recent_[0]) ||
                         WakeHit(w.wake, w.tag, recent_[1]) || WakeHit(w.wake, w.tag, recent_[2]);
      if (kStorePipes > 1 && w.wake == kWakeStoreData && StoreDataHit(w.tag, ev, kLastPipe)) {
        park_data_port1_++;
      }
      if (kStorePipes > 1 && w.wake == kWakeStoreAddr && StoreAddrHit(w.tag, ev, kLastPipe)) {
        park_addr_port1_++;
      }
      const bool fill  = FillHit(w.wake, w.tag, ev);
      entry.state = woken ? kWoken : kWaiting;
      entry.wake  = w.wake;
      entry.tag   = w.tag;
      entry.va    = w.va;
      entry.size  = w.size;
      entry.sign  = w.sign;
      entry.xlat  = WalkKeep(w.wake, w.tag, walk_last_) ? walk_last_.walk_xlat
                    : WalkKeep(w.wake, w.tag, ev)       ? ev.walk_xlat
                                                        : w.xlat;
      // A load that parks after reading its fill gives the fill up and
      // releases its MSHR, and replays as a new execution
      if (entry.fill) {
        release_mask |= 1ull << w.lq.idx;
        entry.fill = false;
      } else if (fill) {
        entry.fill = true;
        entry.mshr = ev.fill_mshr;
      }
      entry.exec = entry.fill || entry.half;
    }
  }

  // Predictor marks of each store pipe, and cycles in which both pipes mark
  {
    const Bits got = lgh::Sample(dut_->lq_ssp_viol_o, kStorePipes * kEntries);
    unsigned marking = 0;
    for (int port = 0; port < kStorePipes; port++) {
      bool any = false;
      for (int idx = 0; idx < kEntries; idx++) {
        if (got.Get(port * kEntries + idx, 1) != port_marks[port][idx]) {
          Fail("lq_ssp_viol_o pipe " + std::to_string(port) + " entry " + std::to_string(idx));
          std::exit(1);
        }
        any = any || port_marks[port][idx];
      }
      if (any) marking++;
    }
    if (marking > 1) dual_marks_++;
  }

  {
    const int oldest = OldestFrom(marked);
    exp_squash_valid_ = oldest >= 0;
    if (oldest >= 0) {
      exp_squash_lq_  = PosOf(oldest);
      exp_squash_rob_ = entries_[oldest].rob_id;
    }
  }

  // Replays leave from the state at the start of the cycle
  Replay next_replay[kPipes];
  for (int pipe = 0; pipe < kPipes; pipe++) {
    if (pick[pipe] < 0) continue;
    Entry& entry = entries_[pick[pipe]];
    Replay& replay  = next_replay[pipe];
    replay.valid    = true;
    replay.lq       = PosOf(pick[pipe]);
    replay.sq_older = entry.sq_older;
    replay.va       = entry.va;
    replay.size     = entry.size;
    replay.sign     = entry.sign;
    replay.xlat     = entry.xlat;
    replay.fill     = entry.fill;
    replay.mshr     = entry.mshr;
    replay.second   = entry.half;
    replay.held     = entry.held;
    entry.state     = kInFlight;
    replays_++;
    if (entry.half) second_replays_++;
    if (entry.fill) fill_replays_++;
  }

  // Events on waiting entries
  for (int idx = 0; idx < kEntries; idx++) {
    Entry& entry = entries_[idx];
    if (!entry.valid || wb_hit[idx] || entry.state != kWaiting) continue;
    if (WakeHit(entry.wake, entry.tag, ev)) {
      entry.state = kWoken;
      if (kStorePipes > 1 && entry.wake == kWakeStoreData) {
        if (StoreDataHit(entry.tag, ev, kLastPipe)) data_port1_wakes_++;
        if (StoreDataHit(entry.tag, ev, 0) && ev.std_valid[kLastPipe]) data_port0_busy_wakes_++;
      }
      if (kStorePipes > 1 && entry.wake == kWakeStoreAddr &&
          StoreAddrHit(entry.tag, ev, kLastPipe)) {
        addr_port1_wakes_++;
      }
    }
    if (FillHit(entry.wake, entry.tag, ev)) {
      entry.exec = true;
      entry.fill = true;
      entry.mshr = ev.fill_mshr;
    }
    if (WalkKeep(entry.wake, entry.tag, ev)) entry.xlat = ev.walk_xlat;
  }

  for (int idx = 0; idx < kEntries; idx++) {
    if (new_mark[idx] && !freed[idx] && !entries_[idx].mark) {
      entries_[idx].mark = true;
      marks_++;
    }
  }

  // Free, then allocate
  uint64_t free_mask = 0;
  for (int idx = 0; idx < kEntries; idx++) {
    if (freed[idx]) {
      free_mask |= 1ull << idx;
      entries_[idx] = Entry();
    }
  }
  commits_ += commit;
  head_ = committed_head;
  if (flush) {
    flushes_++;
    tail_ = flush_lq;
    for (int pipe = 0; pipe < kPipes; pipe++) {
      for (auto it = schedule_[pipe].begin(); it != schedule_[pipe].end();) {
        if (freed[it->second.idx]) it = schedule_[pipe].erase(it);
        else ++it;
      }
    }
  } else {
    for (int slot = 0; slot < kSlots; slot++) {
      if (!disp_valid[slot]) continue;
      if (disp_op[slot] != kMopLoad) continue;
      Entry& entry   = entries_[tail_.idx];
      entry          = Entry();
      entry.valid    = true;
      entry.wrap     = tail_.wrap;
      entry.rob_id   = disp_rob[slot];
      entry.sq_older = disp_sq[slot];
      entry.split    = Chance(0.25);
      tail_ = tail_.Next(kEntries);
    }
    sq_tail_ = sq;
  }
  exp_ready_ = Used() <= kReadyLimit;
  if (!exp_ready_) full_cycles_++;
  exp_free_  = free_mask | release_mask;

  // Load pipes: a replay presented now writes back kPipeDepth cycles later,
  // and a pipe with no replay may take a new load from the core
  for (int pipe = 0; pipe < kPipes; pipe++) {
    if (exp_replay_[pipe].valid) {
      if (!freed[exp_replay_[pipe].lq.idx]) {
        schedule_[pipe][cycle_ + kPipeDepth] = exp_replay_[pipe].lq;
      }
    } else if (Chance(0.6) && Used() > 0) {
      const unsigned start = Pick(Used());
      for (unsigned i = 0; i < Used(); i++) {
        const Pos pos = Advance(head_, (start + i) % Used(), kEntries);
        Entry& entry  = entries_[pos.idx];
        if (entry.state == kIdle && !entry.issued) {
          entry.issued = true;
          schedule_[pipe][cycle_ + kPipeDepth] = pos;
          break;
        }
      }
    }
  }
  for (int pipe = 0; pipe < kPipes; pipe++) exp_replay_[pipe] = next_replay[pipe];
  recent_[2]      = recent_[1];
  recent_[1]      = recent_[0];
  recent_[0]      = ev;
  recent_[0].walk = false;
  recent_[0].fill = false;
  walk_last_           = Events();
  walk_last_.walk      = ev.walk;
  walk_last_.walk_slot = ev.walk_slot;
  walk_last_.walk_xlat = ev.walk_xlat;

  // --------------------------------------------------------------------------
  // Clock and registered checks
  // --------------------------------------------------------------------------

  dut_->clk_i = 1;
  dut_->eval();
  cycle_++;

  if (dut_->lq_disp_ready_o != exp_ready_) {
    Fail("lq_disp_ready_o");
    std::exit(1);
  }
  if (dut_->lq_mshr_free_o != exp_free_) {
    Fail("lq_mshr_free_o");
    std::exit(1);
  }

  {
    const Bits bits = lgh::Sample(dut_->lq_lp_replay_la_o, kPipes * kReplayW);
    for (int pipe = 0; pipe < kPipes; pipe++) {
      Unpacker unpacker(bits, (pipe + 1) * kReplayW);
      Replay got;
      got.valid    = unpacker.Take(1);
      got.lq       = Pos::FromRaw(unpacker.Take(kPosW), kPosW);
      got.sq_older = Pos::FromRaw(unpacker.Take(kPosW), kPosW);
      got.va       = unpacker.Take(64);
      got.size     = static_cast<uint8_t>(unpacker.Take(kSizeW));
      got.sign     = unpacker.Take(1);
      got.xlat     = unpacker.Take(kXlatW);
      got.fill     = unpacker.Take(1);
      got.mshr     = static_cast<uint8_t>(unpacker.Take(4));
      got.second   = unpacker.Take(1);
      got.held     = unpacker.Take(64);
      if (!(got == exp_replay_[pipe])) {
        Fail("lq_lp_replay_la_o pipe " + std::to_string(pipe) + " got entry " +
             std::to_string(got.valid ? got.lq.idx : -1) + " expected " +
             std::to_string(exp_replay_[pipe].valid ? exp_replay_[pipe].lq.idx : -1));
        const Replay& want = exp_replay_[pipe];
        std::printf("  got  sq %llx va %llx size %d sign %d xlat %llx fill %d mshr %d\n",
                    (unsigned long long)got.sq_older.Raw(kPosW), (unsigned long long)got.va, got.size,
                    got.sign, (unsigned long long)got.xlat, got.fill, got.mshr);
        std::printf("  want sq %llx va %llx size %d sign %d xlat %llx fill %d mshr %d\n",
                    (unsigned long long)want.sq_older.Raw(kPosW), (unsigned long long)want.va,
                    want.size, want.sign, (unsigned long long)want.xlat, want.fill, want.mshr);
        std::exit(1);
      }
    }
  }

  {
    const bool valid = dut_->lq_core_squash_valid_o;
    const uint8_t rob_id = static_cast<uint8_t>(dut_->lq_core_squash_o >> kPosW);
    const Pos lq = Pos::FromRaw(dut_->lq_core_squash_o & 0x7f, kPosW);
    if (valid != exp_squash_valid_ ||
        (valid && (rob_id != exp_squash_rob_ || lq != exp_squash_lq_))) {
      Fail("lq_core_squash_o");
      std::exit(1);
    }
    if (valid) squashes_++;
  }
}

int Bench::Run() {
  Reset();
  if (!dut_->lq_disp_ready_o || dut_->lq_core_squash_valid_o || dut_->lq_lp_replay_soon_o) {
    Fail("outputs after reset");
    return 1;
  }
  for (int i = 0; i < kCycles; i++) Step();

  std::printf(
      "lq_test: %llu cycles, %llu commits, %llu flushes, %llu replays (%llu from fills), "
      "%llu marks, %llu exempt, %llu denied by a full SQ, %llu squash cycles, %llu full cycles, "
      "%llu tail flushes, %llu halves held, %llu second-half replays, %llu split results, "
      "%llu second-half marks, %llu lost-set marks (%llu new, %llu by the second half, %llu exempt), "
      "%llu writebacks hit in their own cycle, %llu halves run again\n",
      static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(commits_),
      static_cast<unsigned long long>(flushes_), static_cast<unsigned long long>(replays_),
      static_cast<unsigned long long>(fill_replays_), static_cast<unsigned long long>(marks_),
      static_cast<unsigned long long>(exempted_), static_cast<unsigned long long>(lap_denials_),
      static_cast<unsigned long long>(squashes_),
      static_cast<unsigned long long>(full_cycles_),
      static_cast<unsigned long long>(full_tail_flushes_), static_cast<unsigned long long>(halves_),
      static_cast<unsigned long long>(second_replays_), static_cast<unsigned long long>(split_done_),
      static_cast<unsigned long long>(second_marks_), static_cast<unsigned long long>(lost_marks_),
      static_cast<unsigned long long>(lost_only_marks_),
      static_cast<unsigned long long>(lost_second_marks_),
      static_cast<unsigned long long>(lost_exempted_), static_cast<unsigned long long>(late_marks_),
      static_cast<unsigned long long>(late_halves_));
  if (kStorePipes > 1) {
    std::printf(
        "lq_test: %llu cycles marked by both store pipes, %llu data wakes on port 1, "
        "%llu on port 0 with port 1 busy, %llu address wakes on pipe 1, "
        "%llu parks meeting data on port 1, %llu parks meeting an address on pipe 1\n",
        static_cast<unsigned long long>(dual_marks_),
        static_cast<unsigned long long>(data_port1_wakes_),
        static_cast<unsigned long long>(data_port0_busy_wakes_),
        static_cast<unsigned long long>(addr_port1_wakes_),
        static_cast<unsigned long long>(park_data_port1_),
        static_cast<unsigned long long>(park_addr_port1_));
    if (dual_marks_ < 10 || data_port1_wakes_ < 20 || data_port0_busy_wakes_ < 5 ||
        addr_port1_wakes_ < 20 || park_data_port1_ < 5 || park_addr_port1_ < 5) {
      Fail("too little activity on the second store pipe");
      return 1;
    }
  }

  // A run that never reaches these cases has checked little
  if (commits_ < 1000 || flushes_ < 50 || replays_ < 1000 || fill_replays_ < 50 || marks_ < 50 ||
      exempted_ < 10 || squashes_ < 50 || full_cycles_ < 100 ||
      full_tail_flushes_ < 5 || lap_denials_ < 5 || halves_ < 100 || second_replays_ < 100 ||
      split_done_ < 50 || second_marks_ < 10 || lost_marks_ < 50 || lost_only_marks_ < 20 ||
      lost_second_marks_ < 5 || lost_exempted_ < 5 || late_marks_ < 20 || late_halves_ < 5) {
    Fail("too little activity");
    return 1;
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = argc > 1 ? static_cast<unsigned>(std::stoul(argv[1])) : 1;
  Bench bench(seed);
  const int result = bench.Run();
  std::printf("lq_test: seed %u %s\n", seed, result ? "FAILED" : "passed");
  return result;
}
