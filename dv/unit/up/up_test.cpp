// ----------------------------------------------------------------------------
// up_test.cpp
// Random update pipe and array test against a line model
// ----------------------------------------------------------------------------

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <utility>
#include <vector>

#include "Vlgh_up_tb.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr int kStateI = 0;
constexpr int kStateS = 1;
constexpr int kStateE = 2;
constexpr int kStateM = 3;

constexpr int kSnpInv     = 0;
constexpr int kSnpFwdGetS = 1;
constexpr int kSnpFwdGetM = 2;

constexpr int kRspInvAck    = 0;
constexpr int kRspSnoopAck  = 1;
constexpr int kRspSnoopData = 2;

constexpr int kAtomAmo = 0;
constexpr int kAtomLr  = 1;
constexpr int kAtomSc  = 2;

constexpr int kMopAmo = 2;
constexpr int kMopLr  = 3;
constexpr int kMopSc  = 4;

constexpr int kSizeB = 0;
constexpr int kSizeH = 1;
constexpr int kSizeW = 2;
constexpr int kSizeD = 3;
constexpr int kSizeQ = 4;

constexpr int kAmoCas = 9;

constexpr int kKindSnoop   = 0;
constexpr int kKindAtom    = 1;
constexpr int kKindInstall = 2;
constexpr int kKindDrain   = 3;
constexpr int kKindPrefetch = 5;

constexpr int kReqGetS    = 0;
constexpr int kReqGetM    = 1;
constexpr int kReqUpgrade = 2;

constexpr int kWays       = 8;
constexpr int kWords      = 8;
constexpr int kWbEntries  = 8;
constexpr int kSbEntries  = 16;
constexpr int kSetW       = 6;
constexpr int kSetMask    = (1 << kSetW) - 1;
constexpr int kPoolSets   = 3;
constexpr int kPoolTags   = 12;
constexpr uint64_t kCycles = 60000;
constexpr uint64_t kTagMask = (1ull << 44) - 1;

using Line = std::array<uint64_t, kWords>;

// ----------------------------------------------------------------------------
// Reference pieces
// ----------------------------------------------------------------------------

struct CacheLine {
  int state = kStateI;
  Line data{};
};

struct Protect {
  std::vector<uint64_t> hard;
  bool head_valid = false;
  uint64_t head = 0;
};

struct Op {
  int kind = 0;
  uint64_t cycle = 0;
  uint64_t line = 0;
  int snp_idx = 0;
  int snp_msg = 0;
  int akind = 0;
  int aop = 0;
  int asize = 0;
  uint64_t apa = 0;
  uint64_t adata = 0;
  uint64_t adata_hi = 0;
  uint64_t acmp = 0;
  uint64_t acmp_hi = 0;
  int mshr = 0;
  int grant = 0;
  bool upgrade = false;
  bool sb_head = false;
  bool amo_flag = false;
  bool wb_held = false;
  int wb = 0;
  int sb_idx = 0;
  uint64_t mask = 0;
  Line sdata{};
  Line fill{};
  bool pf_probe = false;
  bool pf_write = false;
  uint64_t utag = 0;
  // Predictions
  int state = kStateI;
  Line old{};
  bool cancelled = false;
  bool perform = false;
  bool fail = false;
  bool evict = false;
  bool head_store = false;
  bool atom_perform = false;
  bool atom_store = false;
  uint64_t atom_ret = 0;
  uint64_t atom_ret_hi = 0;
  bool cas_equal = false;
  uint64_t store_mask = 0;
  Line result{};
  int result_state = kStateI;
  bool wb_hit = false;
  int wb_idx = 0;
  bool pf_ask = false;
  int pf_msg = 0;
};

struct SbEntry {
  uint64_t line = 0;
  uint64_t mask = 0;
  Line data{};
};

struct WbEntry {
  int status = 0;  // 0 free, 1 reserved, 2 holding
  uint64_t line = 0;
  uint64_t free_at = 0;
};

int size_bytes(int size) { return 1 << size; }

uint64_t width_mask(int bytes) { return bytes >= 8 ? ~0ull : (1ull << (8 * bytes)) - 1; }

// Sign extension from the top bit of a value of the given width
uint64_t sign_extend(uint64_t value, int bytes) {
  if (bytes >= 8) return value;
  const int bits = 8 * bytes;
  value &= width_mask(bytes);
  const uint64_t sign = 1ull << (bits - 1);
  return (value ^ sign) - sign;
}

// Little-endian bytes of a line, at most eight at a time
uint64_t read_bytes(const Line& line, int offset, int count) {
  uint64_t value = 0;
  for (int idx = count - 1; idx >= 0; idx--) {
    const int byte = offset + idx;
    value = (value << 8) | ((line[byte / 8] >> (8 * (byte % 8))) & 0xff);
  }
  return value;
}

void write_bytes(Line& line, int offset, int count, uint64_t value) {
  for (int idx = 0; idx < count; idx++) {
    const int byte = offset + idx;
    const int shift = 8 * (byte % 8);
    line[byte / 8] = (line[byte / 8] & ~(0xffull << shift)) | (((value >> (8 * idx)) & 0xff) << shift);
  }
}

// Atomic arithmetic at the access width, written from the A extension and
// Zabha and not from the RTL. Signed values are compared after sign
// extension, unsigned ones after masking.
uint64_t amo_compute(int op, int bytes, uint64_t mem, uint64_t src) {
  const uint64_t mask = width_mask(bytes);
  const uint64_t a = mem & mask;
  const uint64_t b = src & mask;
  const int64_t sa = static_cast<int64_t>(sign_extend(a, bytes));
  const int64_t sb = static_cast<int64_t>(sign_extend(b, bytes));
  uint64_t r = b;
  switch (op) {
    case 0: r = b; break;
    case 1: r = a + b; break;
    case 2: r = a ^ b; break;
    case 3: r = a & b; break;
    case 4: r = a | b; break;
    case 5: r = sa < sb ? a : b; break;
    case 6: r = sa < sb ? b : a; break;
    case 7: r = a < b ? a : b; break;
    case 8: r = a < b ? b : a; break;
    default: break;
  }
  return r & mask;
}

void merge_bytes(Line& line, uint64_t mask, const Line& data) {
  for (int byte = 0; byte < 64; byte++) {
    if (!((mask >> byte) & 1)) continue;
    int word = byte / 8;
    int shift = (byte % 8) * 8;
    uint64_t keep = ~(0xffull << shift);
    line[word] = (line[word] & keep) | (data[word] & (0xffull << shift));
  }
}

template <typename Wide>
void put_line(Wide& wide, const Line& line) {
  for (int word = 0; word < kWords; word++) {
    wide[2 * word] = static_cast<uint32_t>(line[word]);
    wide[2 * word + 1] = static_cast<uint32_t>(line[word] >> 32);
  }
}

template <typename Wide>
Line get_line(const Wide& wide) {
  Line line{};
  for (int word = 0; word < kWords; word++) {
    line[word] = static_cast<uint64_t>(wide[2 * word]) |
                 (static_cast<uint64_t>(wide[2 * word + 1]) << 32);
  }
  return line;
}

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

class Test {
 public:
  explicit Test(uint32_t seed) : rng_(seed) {
    for (int set = 0; set < kPoolSets; set++) {
      uint64_t set_idx = (set * 23 + 5) & kSetMask;
      for (int tag = 0; tag < kPoolTags; tag++) {
        pool_.push_back(((rng_() & kTagMask) << kSetW) | set_idx);
      }
    }
  }

  int run() {
    dut_.clk_i = 0;
    dut_.rst_ni = 0;
    dut_.eval();
    for (int cycle = 0; cycle < 4; cycle++) tick();
    dut_.rst_ni = 1;

    for (cycle_ = 0; cycle_ < kCycles + 40; cycle_++) {
      quiet_ = cycle_ >= kCycles;
      drive();
      dut_.eval();
      respond();
      dut_.eval();
      observe();
      tick();
      if (errors_ > 20) break;
    }

    std::printf("  loads checked   %8lu\n", count_loads_);
    std::printf("  collisions      %8lu\n", count_collide_);
    std::printf("  evictions       %8lu\n", count_evict_);
    std::printf("  drain writes    %8lu\n", count_drain_);
    std::printf("  drain fails     %8lu\n", count_fail_);
    std::printf("  drain cancels   %8lu\n", count_cancel_);
    std::printf("  utag installs   %8lu\n", count_wp_);
    std::printf("  utag ways seen  %8lu\n", count_wp_way_);
    std::printf("  head installs   %8lu\n", count_head_);
    std::printf("  atomics done    %8lu\n", count_atom_);
    std::printf("  upgrades        %8lu\n", count_upgrade_);
    std::printf("  snoop data      %8lu\n", count_snoop_data_);
    std::printf("  writeback hits  %8lu\n", count_wb_hit_);
    std::printf("  holds expired   %8lu\n", count_expire_);
    std::printf("  SC success      %8lu\n", count_sc_[0]);
    std::printf("  SC failure      %8lu\n", count_sc_[1]);
    std::printf("  prefetch GetS   %8lu\n", count_pf_gets_);
    std::printf("  prefetch GetM   %8lu\n", count_pf_getm_);
    std::printf("  prefetch held   %8lu\n", count_pf_held_);
    std::printf("  probe GetM      %8lu\n", count_probe_getm_);
    std::printf("  probe Upgrade   %8lu\n", count_probe_upgrade_);
    std::printf("  probe held      %8lu\n", count_probe_held_);
    std::printf("  AMO B, H        %8lu %8lu\n", count_amo_[kSizeB], count_amo_[kSizeH]);
    std::printf("  AMO W, D        %8lu %8lu\n", count_amo_[kSizeW], count_amo_[kSizeD]);
    const char* size_names[] = {"B", "H", "W", "D", "Q"};
    for (int size = kSizeB; size <= kSizeQ; size++) {
      std::printf("  AMOCAS.%s equal  %8lu, differ %8lu\n", size_names[size], count_cas_[size][0],
                  count_cas_[size][1]);
    }
    std::printf("  AMOCAS gaps     %8lu\n", count_opnd_gap_);
    std::vector<uint64_t> counts = {count_loads_, count_collide_, count_evict_, count_drain_,
                                    count_fail_, count_cancel_, count_head_, count_atom_,
                                    count_upgrade_, count_snoop_data_, count_wb_hit_,
                                    count_expire_, count_sc_[0], count_sc_[1],
                                    count_pf_gets_, count_pf_getm_, count_pf_held_,
                                    count_probe_getm_, count_probe_upgrade_, count_probe_held_,
                                    count_opnd_gap_, count_wp_, count_wp_way_};
    for (int size = kSizeB; size <= kSizeD; size++) counts.push_back(count_amo_[size]);
    for (int size = kSizeB; size <= kSizeQ; size++) {
      counts.push_back(count_cas_[size][0]);
      counts.push_back(count_cas_[size][1]);
    }
    for (uint64_t count : counts) {
      if (count == 0) error("coverage hole");
    }
    dut_.final();
    std::printf("%s: %lu checks, %d errors\n", errors_ == 0 ? "PASS" : "FAIL", checks_, errors_);
    return errors_ == 0 ? 0 : 1;
  }

 private:
  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int pick(int n) { return static_cast<int>(rng_() % static_cast<uint32_t>(n)); }
  uint64_t random64() { return (static_cast<uint64_t>(rng_()) << 32) | rng_(); }

  // µtag of a request, mixed from the cycle and the source so that the random
  // stream of the stimulus stays as it was
  uint64_t utag_for(uint64_t source) const {
    return (((cycle_ << 3 | source) * 0x9e3779b97f4a7c15ull) >> 40) & 0x1ff;
  }

  void error(const char* what) {
    errors_++;
    std::printf("ERROR cycle %lu: %s\n", cycle_, what);
  }

  void check(bool ok, const char* what) {
    checks_++;
    if (!ok) error(what);
  }

  int state_of(uint64_t line) const {
    auto found = cache_.find(line);
    return found == cache_.end() ? kStateI : found->second.state;
  }

  int set_count(uint64_t line) const {
    int count = 0;
    for (const auto& entry : cache_) {
      if ((entry.first & kSetMask) == (line & kSetMask)) count++;
    }
    return count;
  }

  bool line_busy(uint64_t line) const {
    if (pending_.count(line)) return true;
    for (const auto& entry : wb_) {
      if (entry.status == 2 && entry.line == line) return true;
    }
    return false;
  }

  uint64_t pool_line() { return pool_[pick(static_cast<int>(pool_.size()))]; }

  uint64_t present_line() {
    for (int tries = 0; tries < 8; tries++) {
      uint64_t line = pool_line();
      if (state_of(line) != kStateI) return line;
    }
    return pool_line();
  }

  void tick() {
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
  }

  Op* op_at(uint64_t cycle) {
    for (auto& op : ops_) {
      if (op.cycle == cycle) return &op;
    }
    return nullptr;
  }

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  void drive() {
    // Snoops wait while the atomics unit holds their line
    if (!snp_valid_ && !quiet_ && chance(0.08)) {
      snp_valid_ = true;
      snp_line_ = chance(0.7) ? present_line() : pool_line();
      if (resv_valid_ && chance(0.3)) snp_line_ = resv_line_;
      snp_msg_ = pick(3);
      snp_idx_ = (snp_idx_ + 1) & 3;
      snp_wait_ = 0;
      snp_wait_lr_ = 0;
    }
    snp_held_ = snp_valid_ && dut_.hold_valid_o && dut_.hold_line_o == snp_line_;
    if (snp_held_) {
      snp_wait_++;
      if (dut_.hold_lr_o) snp_wait_lr_++;
      check(snp_wait_lr_ <= 32, "snoop held by a reservation for more than 32 cycles");
      check(snp_wait_ <= 40, "snoop held for more than 40 cycles");
    }
    dut_.snp_wait_valid_i = snp_held_;
    dut_.snp_wait_line_i = snp_line_;
    dut_.snp_valid_i = snp_valid_ && !snp_held_;
    dut_.snp_line_i = snp_line_;
    dut_.snp_msg_i = snp_msg_;
    dut_.snp_idx_i = snp_idx_;

    // Atomics at the SQ head, with an SC often following its LR. AMOs are
    // B to D and AMOCAS B to Q; LR and SC stay W and D.
    if (sq_phase_ == 0 && !quiet_ && sq_delay_ == 0 && chance(0.05)) {
      sq_phase_ = 1;
      sq_amo_ = pick(9);
      if (last_lr_ && chance(0.7)) {
        sq_op_ = kMopSc;
      } else {
        uint64_t line = chance(0.6) ? present_line() : pool_line();
        sq_op_ = chance(0.7) ? kMopAmo : (chance(0.7) ? kMopLr : kMopSc);
        if (sq_op_ == kMopAmo && chance(0.5)) sq_amo_ = kAmoCas;
        if (sq_op_ != kMopAmo) {
          sq_size_ = chance(0.5) ? kSizeW : kSizeD;
        } else if (sq_amo_ == kAmoCas) {
          sq_size_ = pick(5);
        } else {
          sq_size_ = pick(4);
        }
        const int bytes = size_bytes(sq_size_);
        sq_pa_ = (line << 6) | static_cast<uint64_t>(pick(64 / bytes) * bytes);
      }
      sq_data_ = random64();
      sq_data_hi_ = random64();
      sq_cmp_ = random64();
      sq_cmp_hi_ = random64();
      sq_pos_ = (sq_pos_ + 1) & 0x7f;
      sq_utag_ = utag_for(0);
      last_lr_ = false;

      // The compare value often matches the line as it is now, in part or in
      // whole, so that both outcomes are frequent. The bytes above a narrow
      // value are left random, because the unit must ignore them.
      const uint64_t cas_line = sq_pa_ >> 6;
      opnd_.clear();
      if (sq_op_ == kMopAmo && sq_amo_ == kAmoCas) {
        const int bytes = size_bytes(sq_size_);
        const int offset = static_cast<int>(sq_pa_ & 63);
        if (state_of(cas_line) != kStateI && chance(0.6)) {
          const Line& now = cache_[cas_line].data;
          const uint64_t mask = width_mask(bytes);
          sq_cmp_ = (sq_cmp_ & ~mask) | read_bytes(now, offset, std::min(bytes, 8));
          if (bytes == 16) sq_cmp_hi_ = read_bytes(now, offset + 8, 8);
          if (chance(0.2)) {
            if (bytes == 16 && chance(0.5)) {
              sq_cmp_hi_ ^= 1ull << pick(64);
            } else {
              sq_cmp_ ^= 1ull << pick(8 * std::min(bytes, 8));
            }
          }
        }
        if (bytes == 16) {
          opnd_.push_back({0, sq_data_hi_});
          opnd_.push_back({1, sq_cmp_});
          opnd_.push_back({2, sq_cmp_hi_});
        } else {
          opnd_.push_back({0, sq_cmp_});
        }
        opnd_gap_ = pick(3);
      }
    }
    if (sq_delay_ > 0) sq_delay_--;
    dut_.sq_valid_i = sq_phase_ == 1;
    dut_.sq_op_i = sq_op_;
    dut_.sq_amo_i = sq_amo_;
    dut_.sq_size_i = sq_size_;
    dut_.sq_pa_i = sq_pa_;
    dut_.sq_data_i = sq_data_;
    dut_.sq_pos_i = sq_pos_;
    dut_.sq_utag_i = sq_utag_;

    // Operand entries after the hand-over, one a cycle with gaps
    dut_.opnd_valid_i = 0;
    dut_.opnd_slot_i = pick(4);
    dut_.opnd_data_i = random64();
    if (sq_phase_ == 2 && !opnd_.empty()) {
      if (opnd_gap_ > 0) {
        opnd_gap_--;
        count_opnd_gap_++;
      } else {
        dut_.opnd_valid_i = 1;
        dut_.opnd_slot_i = opnd_.front().first;
        dut_.opnd_data_i = opnd_.front().second;
        opnd_.pop_front();
        opnd_last_ = cycle_;
        opnd_gap_ = chance(0.3) ? pick(3) : 0;
      }
    }

    // Ownership request of the atomics unit, refused while the line is busy
    dut_.amo_mshr_ready_i = 0;
    if (dut_.amo_mshr_valid_o) check(dut_.amo_mshr_utag_o == sq_utag_, "atomic ownership request utag");
    if (dut_.amo_mshr_valid_o && !inst_valid_ && !line_busy(dut_.amo_mshr_line_o) && chance(0.7)) {
      dut_.amo_mshr_ready_i = 1;
      Op next;
      next.mshr = pick(16);
      next.utag = utag_for(1);
      for (auto& word : next.fill) word = random64();
      next.line = dut_.amo_mshr_line_o;
      next.amo_flag = true;
      next.upgrade = dut_.amo_mshr_upgrade_o && state_of(next.line) == kStateS;
      next.grant = kStateM;
      if (next.upgrade) count_upgrade_++;
      pending_.insert(next.line);
      inst_ = next;
      inst_valid_ = true;
    }

    // Fills and ownership installs
    if (!inst_valid_ && !quiet_) start_install();
    dut_.inst_valid_i = inst_valid_;
    dut_.inst_mshr_i = inst_.mshr;
    dut_.inst_line_i = inst_.line;
    dut_.inst_grant_i = inst_.grant;
    dut_.inst_upgrade_i = inst_.upgrade;
    dut_.inst_sb_head_i = inst_.sb_head;
    dut_.inst_amo_i = inst_.amo_flag;
    dut_.inst_utag_i = inst_.utag;
    put_line(dut_.inst_data_i, inst_.fill);

    // Lines with an Upgrade outstanding
    dut_.barred_valid_i = 0;
    protect_[cycle_] = Protect{};
    if (inst_valid_ && inst_.upgrade) {
      dut_.barred_valid_i = 1;
      dut_.barred_line0_i = inst_.line;
      protect_[cycle_].hard.push_back(inst_.line);
    }

    if (dut_.hold_valid_o) protect_[cycle_].hard.push_back(dut_.hold_line_o);

    // Store buffer
    if (sb_.size() < kSbEntries && !quiet_ && chance(0.12)) {
      SbEntry entry;
      entry.line = chance(0.8) ? present_line() : pool_line();
      int first = pick(64);
      int length = 1 + pick(16);
      for (int byte = first; byte < 64 && byte < first + length; byte++) {
        entry.mask |= 1ull << byte;
      }
      for (auto& word : entry.data) word = random64();
      sb_.push_back(entry);
    }
    bool drain = !sb_owning_ && sb_send_ < sb_.size();
    dut_.drain_valid_i = drain;
    if (drain) {
      const SbEntry& entry = sb_[sb_send_];
      dut_.drain_idx_i = (sb_head_idx_ + sb_send_) % kSbEntries;
      dut_.drain_line_i = entry.line;
      dut_.drain_mask_i = entry.mask;
      put_line(dut_.drain_data_i, entry.data);
    }
    dut_.head_valid_i = !sb_.empty();
    if (!sb_.empty()) {
      dut_.head_idx_i = sb_head_idx_;
      dut_.head_line_i = sb_.front().line;
      dut_.head_mask_i = sb_.front().mask;
      put_line(dut_.head_data_i, sb_.front().data);
      protect_[cycle_].head_valid = true;
      protect_[cycle_].head = sb_.front().line;
    }

    // Prefetches and probes, sometimes withdrawn before they are taken
    if (!probe_valid_ && !quiet_ && chance(0.05)) {
      probe_valid_ = true;
      probe_line_ = chance(0.7) ? present_line() : pool_line();
      probe_utag_ = utag_for(2);
    } else if (probe_valid_ && chance(0.02)) {
      probe_valid_ = false;
    }
    if (!pf_valid_ && !quiet_ && chance(0.05)) {
      pf_valid_ = true;
      pf_line_ = chance(0.7) ? present_line() : pool_line();
      pf_write_ = chance(0.5);
      pf_utag_ = utag_for(3);
    } else if (pf_valid_ && chance(0.02)) {
      pf_valid_ = false;
    }
    dut_.probe_valid_i = probe_valid_;
    dut_.probe_line_i = probe_line_;
    dut_.probe_utag_i = probe_utag_;
    dut_.pf_valid_i = pf_valid_;
    dut_.pf_line_i = pf_line_;
    dut_.pf_write_i = pf_write_;
    dut_.pf_utag_i = pf_utag_;

    // Writeback entries retire after their PutAck
    for (auto& entry : wb_) {
      if (entry.status == 2 && entry.free_at <= cycle_) entry.status = 0;
    }

    // Loads see the array as written by U4 before this cycle
    for (int pipe = 0; pipe < 2; pipe++) {
      load_[pipe].valid = chance(0.6);
      load_[pipe].line = present_line();
      load_[pipe].bank = pick(8);
      load_[pipe].state = state_of(load_[pipe].line);
      if (load_[pipe].state != kStateI) {
        load_[pipe].word = cache_[load_[pipe].line].data[load_[pipe].bank];
      }
    }
    dut_.ld_valid_i = (load_[0].valid ? 1 : 0) | (load_[1].valid ? 2 : 0);
    dut_.ld_line0_i = load_[0].line;
    dut_.ld_line1_i = load_[1].line;
    dut_.ld_bank0_i = load_[0].bank;
    dut_.ld_bank1_i = load_[1].bank;
    dut_.ld_lq0_i = pick(128);
    dut_.ld_lq1_i = pick(128);

    dut_.reserve_granted_i = 0;
    dut_.reserve_wb_i = 0;
    dut_.wb_hit_i = 0;
    dut_.wb_idx_i = 0;
  }

  void start_install() {
    // A line that became writable meanwhile needs no ownership request
    if (sb_owning_ && !sb_request_sent_ && !sb_.empty() &&
        state_of(sb_.front().line) >= kStateE) {
      sb_owning_ = false;
    }

    Op next;
    next.mshr = pick(16);
    next.utag = utag_for(1);
    for (auto& word : next.fill) word = random64();
    if (sb_owning_ && !sb_request_sent_ && !sb_.empty() && !line_busy(sb_.front().line)) {
      next.line = sb_.front().line;
      next.sb_head = true;
      next.upgrade = state_of(next.line) == kStateS;
      next.grant = kStateM;
      sb_request_sent_ = true;
    } else if (chance(0.1)) {
      next.line = pool_line();
      if (state_of(next.line) != kStateI || line_busy(next.line)) return;
      int roll = pick(3);
      next.grant = roll == 0 ? kStateS : (roll == 1 ? kStateE : kStateM);
    } else {
      return;
    }
    if (next.upgrade) count_upgrade_++;
    pending_.insert(next.line);
    inst_ = next;
    inst_valid_ = true;
  }

  // --------------------------------------------------------------------------
  // Combinational answers
  // --------------------------------------------------------------------------

  void respond() {
    if (dut_.reserve_wb_o) {
      for (int entry = 0; entry < kWbEntries; entry++) {
        if (wb_[entry].status == 0) {
          dut_.reserve_granted_i = chance(0.85);
          dut_.reserve_wb_i = entry;
          break;
        }
      }
    } else if (dut_.reserve_compack_o) {
      dut_.reserve_granted_i = chance(0.9);
    }

    if (dut_.wb_lookup_valid_o) {
      for (int entry = 0; entry < kWbEntries; entry++) {
        if (wb_[entry].status == 2 && wb_[entry].line == dut_.wb_lookup_line_o) {
          dut_.wb_hit_i = 1;
          dut_.wb_idx_i = entry;
        }
      }
    }
  }

  // --------------------------------------------------------------------------
  // Acceptance and prediction
  // --------------------------------------------------------------------------

  void accept() {
    Op op;
    op.cycle = cycle_;
    int accepted = 0;
    if (dut_.snp_ready_o) {
      accepted++;
      op.kind = kKindSnoop;
      op.line = snp_line_;
      op.snp_idx = snp_idx_;
      op.snp_msg = snp_msg_;
      snp_valid_ = false;
    }
    if (dut_.amo_ready_o) {
      accepted++;
      op.kind = kKindAtom;
      fill_atom(op);
      check(opnd_.empty() && opnd_last_ < cycle_, "AMOCAS taken before its operands were in");
      op.line = op.apa >> 6;
      inflight_ = op.akind == kAtomAmo;
      if (op.akind == kAtomSc) {
        check(sc_wait_pipe_, "SC entered the pipe without a reservation");
        sc_wait_pipe_ = false;
      }
    }
    if (dut_.inst_ready_o) {
      accepted++;
      op = inst_;
      op.cycle = cycle_;
      op.kind = kKindInstall;
      op.wb_held = dut_.reserve_wb_o;
      op.wb = dut_.reserve_wb_i;
      if (op.amo_flag) fill_atom(op);
      if (op.sb_head) {
        op.sb_idx = sb_head_idx_;
        op.mask = sb_.front().mask;
        op.sdata = sb_.front().data;
      }
      if (op.wb_held) wb_[op.wb].status = 1;
      inst_valid_ = false;
    }
    if (dut_.drain_ready_o) {
      accepted++;
      const SbEntry& entry = sb_[sb_send_];
      op.kind = kKindDrain;
      op.line = entry.line;
      op.sb_idx = (sb_head_idx_ + sb_send_) % kSbEntries;
      op.mask = entry.mask;
      op.sdata = entry.data;
      sb_send_++;
    }
    // Lowest priority, and a probe before a prefetch
    bool others = dut_.snp_valid_i || dut_.amo_req_valid_o || dut_.inst_valid_i ||
                  (dut_.drain_valid_i && !dut_.fail_valid_o);
    if (dut_.probe_ready_o) {
      accepted++;
      check(probe_valid_, "probe taken while not offered");
      check(!others, "probe taken while another source waits");
      op.kind = kKindPrefetch;
      op.line = probe_line_;
      op.pf_probe = true;
      op.pf_write = true;
      op.utag = probe_utag_;
      probe_valid_ = false;
    }
    if (dut_.pf_ready_o) {
      accepted++;
      check(pf_valid_, "prefetch taken while not offered");
      check(!others, "prefetch taken while another source waits");
      check(!probe_valid_ && !dut_.probe_ready_o, "prefetch taken ahead of a probe");
      op.kind = kKindPrefetch;
      op.line = pf_line_;
      op.pf_write = pf_write_;
      op.utag = pf_utag_;
      pf_valid_ = false;
    }
    check(accepted <= 1, "two sources accepted in one cycle");
    if (accepted == 0) return;
    predict(op);
    ops_.push_back(op);
  }

  // The operands come from the bench's own copy, and the request must match it
  void fill_atom(Op& op) {
    op.akind = sq_op_ == kMopLr ? kAtomLr : (sq_op_ == kMopSc ? kAtomSc : kAtomAmo);
    op.aop = sq_amo_;
    op.asize = sq_size_;
    op.apa = sq_pa_;
    op.adata = sq_data_;
    op.adata_hi = sq_data_hi_;
    op.acmp = sq_cmp_;
    op.acmp_hi = sq_cmp_hi_;
    check(dut_.amo_req_kind_o == op.akind && dut_.amo_req_op_o == op.aop &&
              dut_.amo_req_size_o == op.asize && dut_.amo_req_pa_o == op.apa &&
              dut_.amo_req_data_o == op.adata, "atomic request fields");
    if (op.akind == kAtomAmo && op.aop == kAmoCas) {
      const bool quad = op.asize == kSizeQ;
      check(dut_.amo_req_cmp_o == op.acmp, "AMOCAS compare value");
      check(!quad || (dut_.amo_req_data_hi_o == op.adata_hi && dut_.amo_req_cmp_hi_o == op.acmp_hi),
            "AMOCAS.Q high doublewords");
    }
  }

  void predict(Op& op) {
    op.state = state_of(op.line);
    if (op.state != kStateI) op.old = cache_[op.line].data;
    op.result = op.old;
    op.result_state = op.state;

    switch (op.kind) {
      case kKindSnoop:
        if (op.snp_msg == kSnpInv || op.snp_msg == kSnpFwdGetM) {
          op.result_state = kStateI;
        } else if (op.state == kStateM || op.state == kStateE) {
          op.result_state = kStateS;
        }
        break;
      case kKindAtom:
        op.perform = op.state == kStateM || op.state == kStateE;
        predict_atom(op, op.perform, op.old);
        if (op.perform) op.result_state = kStateM;
        break;
      case kKindInstall: {
        bool writable = op.upgrade || op.grant == kStateM || op.grant == kStateE;
        op.perform = !op.upgrade || op.state == kStateS;
        check(!op.upgrade || op.state == kStateS, "test issued an upgrade for a line not in S");
        op.head_store = op.sb_head && writable;
        if (!op.upgrade) op.result = op.fill;
        if (op.head_store) {
          merge_bytes(op.result, op.mask, op.sdata);
          op.store_mask |= op.mask;
        }
        if (op.amo_flag) predict_atom(op, writable, op.result);
        op.evict = !op.upgrade && op.state == kStateI && set_count(op.line) == kWays;
        op.result_state = (op.upgrade || op.head_store || op.atom_store) ? kStateM : op.grant;
        break;
      }
      case kKindDrain: {
        Op* previous = op_at(cycle_ - 1);
        op.cancelled = previous != nullptr && previous->kind == kKindDrain && previous->fail &&
                       !previous->cancelled;
        if (op.cancelled) {
          count_cancel_++;
          break;
        }
        op.perform = op.state == kStateM || op.state == kStateE;
        op.fail = !op.perform;
        if (op.perform) {
          merge_bytes(op.result, op.mask, op.sdata);
          op.store_mask = op.mask;
          op.result_state = kStateM;
        }
        break;
      }
      case kKindPrefetch:
        if (op.pf_write) {
          op.pf_ask = op.state == kStateI || op.state == kStateS;
          op.pf_msg = op.state == kStateS ? kReqUpgrade : kReqGetM;
        } else {
          op.pf_ask = op.state == kStateI;
          op.pf_msg = kReqGetS;
        }
        break;
      default:
        break;
    }
  }

  void predict_atom(Op& op, bool perform, const Line& base) {
    const int bytes = size_bytes(op.asize);
    const int low_bytes = std::min(bytes, 8);
    const int offset = static_cast<int>(op.apa & 63);
    const bool cas = op.akind == kAtomAmo && op.aop == kAmoCas;
    const uint64_t old_low = read_bytes(base, offset, low_bytes);
    const uint64_t old_high = bytes == 16 ? read_bytes(base, offset + 8, 8) : 0;
    op.atom_perform = perform;
    op.atom_ret = op.akind == kAtomSc ? 0 : sign_extend(old_low, low_bytes);
    op.atom_ret_hi = old_high;
    if (!perform || op.akind == kAtomLr) return;
    op.atom_store = true;

    uint64_t new_low = op.adata;
    uint64_t new_high = op.adata_hi;
    bool write = true;
    if (cas) {
      op.cas_equal = old_low == (op.acmp & width_mask(low_bytes)) &&
                     (bytes != 16 || old_high == op.acmp_hi);
      write = op.cas_equal;
    } else if (op.akind == kAtomAmo) {
      new_low = amo_compute(op.aop, bytes, old_low, op.adata);
    }
    if (!write) return;
    write_bytes(op.result, offset, low_bytes, new_low);
    if (bytes == 16) write_bytes(op.result, offset + 8, 8, new_high);
    const uint64_t mask = bytes == 16 ? 0xffffull : (1ull << bytes) - 1;
    op.store_mask |= mask << offset;
  }

  // --------------------------------------------------------------------------
  // Stage checks
  // --------------------------------------------------------------------------

  void observe() {
    check_hold();
    if (dut_.amo_req_valid_o && sq_phase_ == 2 && sq_op_ == kMopAmo && sq_amo_ == kAmoCas) {
      check(opnd_.empty() && opnd_last_ < cycle_, "AMOCAS requested before its operands were in");
    }
    check_u2(cycle_ >= 2 ? op_at(cycle_ - 2) : nullptr);
    check_u3(cycle_ >= 3 ? op_at(cycle_ - 3) : nullptr);
    check_u4(cycle_ >= 4 ? op_at(cycle_ - 4) : nullptr);
    check_u5(cycle_ >= 5 ? op_at(cycle_ - 5) : nullptr);
    check_loads();
    convert_lost_upgrade();
    update_reservation();
    check_sq();
    accept();
    while (!ops_.empty() && ops_.front().cycle + 6 < cycle_) ops_.pop_front();
    for (auto it = protect_.begin(); it != protect_.end();) {
      it = it->first + 4 < cycle_ ? protect_.erase(it) : std::next(it);
    }
  }

  void check_u2(Op* op) {
    bool live = op != nullptr && !op->cancelled;
    bool fail = live && op->kind == kKindDrain && op->fail;
    check(dut_.fail_valid_o == fail, "drain fail at U2");
    if (fail && dut_.fail_valid_o) {
      check(dut_.fail_idx_o == op->sb_idx, "drain fail index");
      check(dut_.fail_shared_o == (op->state == kStateS), "drain fail shared flag");
      count_fail_++;
      sb_send_ = (op->sb_idx - sb_head_idx_ + kSbEntries) % kSbEntries;
      if (op->sb_idx == sb_head_idx_) {
        sb_owning_ = true;
        sb_request_sent_ = false;
      }
    }

    bool snoop = live && op->kind == kKindSnoop;
    check(dut_.wb_lookup_valid_o == snoop, "writeback lookup at U2");
    if (snoop) {
      check(dut_.wb_lookup_line_o == op->line, "writeback lookup line");
      op->wb_hit = dut_.wb_hit_i;
      op->wb_idx = dut_.wb_idx_i;
    }

    // A prefetch or probe asks for a transaction only for a line not held well enough
    bool prefetch = live && op->kind == kKindPrefetch;
    check(dut_.pf_u2_valid_o == prefetch, "prefetch request at U2");
    if (prefetch && dut_.pf_u2_valid_o) {
      check(dut_.pf_u2_probe_o == op->pf_probe, "prefetch request probe flag");
      check(dut_.pf_u2_line_o == op->line, "prefetch request line");
      check(dut_.pf_u2_utag_o == op->utag, "prefetch request utag");
      check(dut_.pf_u2_ask_o == op->pf_ask, "prefetch request asked for a line held");
      if (op->pf_ask) check(dut_.pf_u2_msg_o == op->pf_msg, "prefetch request message");
      if (op->pf_probe) {
        if (!op->pf_ask) count_probe_held_++;
        else if (op->pf_msg == kReqUpgrade) count_probe_upgrade_++;
        else count_probe_getm_++;
      } else {
        if (!op->pf_ask) count_pf_held_++;
        else if (op->pf_msg == kReqGetS) count_pf_gets_++;
        else count_pf_getm_++;
      }
    }
  }

  void check_u3(Op* op) {
    bool live = op != nullptr && !op->cancelled;
    bool release = live && op->kind == kKindInstall && op->wb_held && !op->evict;
    check(dut_.release_valid_o == release, "writeback release at U3");
    if (release && dut_.release_valid_o) {
      check(dut_.release_wb_o == op->wb, "writeback release entry");
      wb_[op->wb].status = 0;
    }
  }

  void check_u4(Op* op) {
    inv_seen_ = false;
    bool live = op != nullptr && !op->cancelled;
    bool install = live && op->kind == kKindInstall;
    check(dut_.installed_valid_o == install, "installed at U4");
    if (install) check(dut_.installed_mshr_o == op->mshr, "installed MSHR");

    // An install that brings data writes the µtag of the way it fills, and an
    // UpgradeAck that keeps its line in place writes none
    bool wp = install && !op->upgrade;
    check(dut_.wp_valid_o == wp, "µtag install at U4");
    if (wp && dut_.wp_valid_o) {
      count_wp_++;
      check(dut_.wp_set_o == (op->line & kSetMask), "µtag install set");
      check(dut_.wp_utag_o == op->utag, "µtag install value");
      wp_way_[op->line] = dut_.wp_way_o;
    }

    // Victim
    check(dut_.evict_valid_o == (install && op->evict), "eviction at U4");
    uint64_t victim = dut_.evict_line_o;
    if (install && op->evict && dut_.evict_valid_o) {
      count_evict_++;
      check(op->wb_held && dut_.evict_wb_o == op->wb, "eviction entry");
      check((victim & kSetMask) == (op->line & kSetMask), "victim from another set");
      auto found = cache_.find(victim);
      if (found == cache_.end()) {
        error("victim not in the cache");
      } else {
        check(dut_.evict_state_o == found->second.state, "victim state");
        check(get_line(dut_.evict_data_o) == found->second.data, "victim data");
        const Protect& protect = protect_[op->cycle + 1];
        for (uint64_t line : protect.hard) check(victim != line, "protected victim");
        if (protect.head_valid && victim == protect.head) {
          int others = 0;
          for (const auto& entry : cache_) {
            if ((entry.first & kSetMask) != (victim & kSetMask) || entry.first == victim) continue;
            bool hard = false;
            for (uint64_t line : protect.hard) hard = hard || line == entry.first;
            if (!hard) others++;
          }
          check(others == 0, "SB head evicted while another way was free");
        }
        cache_.erase(found);
        wb_[op->wb].status = 2;
        wb_[op->wb].line = victim;
        wb_[op->wb].free_at = cycle_ + 3 + pick(40);
      }
    }

    // Invalidation broadcast, for every Inv and FwdGetM whether or not the
    // line is held (rule 1)
    bool kill = live && op->kind == kKindSnoop && op->snp_msg != kSnpFwdGetS;
    bool inv = kill || (install && op->evict);
    check(dut_.inv_valid_o == inv, "invalidation broadcast");
    if (inv && dut_.inv_valid_o) {
      check(dut_.inv_line_o == (kill ? op->line : victim), "invalidation line");
      inv_seen_ = true;
      inv_line_ = dut_.inv_line_o;
    }

    // Store completion
    bool done = live && ((op->kind == kKindDrain && op->perform) || (install && op->head_store));
    check(dut_.done_valid_o == done, "store done at U4");
    if (done && dut_.done_valid_o) {
      check(dut_.done_idx_o == op->sb_idx, "store done index");
      check(op->sb_idx == sb_head_idx_, "store done out of order");
      if (op->kind == kKindDrain) count_drain_++;
      if (install) {
        count_head_++;
        sb_owning_ = false;
      }
      sb_.pop_front();
      sb_head_idx_ = (sb_head_idx_ + 1) % kSbEntries;
      if (sb_send_ > 0) sb_send_--;
    }

    bool fill = live && op->store_mask != 0;
    check(dut_.fill_valid_o == fill, "fill update at U4");
    if (fill && dut_.fill_valid_o) {
      check(dut_.fill_line_o == op->line, "fill update line");
      check(dut_.fill_mask_o == op->store_mask, "fill update mask");
    }

    // Apply to the model
    if (!live) return;
    if (install) pending_.erase(op->line);
    if (op->result_state == kStateI) {
      cache_.erase(op->line);
    } else if (op->kind != kKindDrain || op->perform) {
      if (op->kind != kKindInstall || op->perform) {
        cache_[op->line].state = op->result_state;
        cache_[op->line].data = op->result;
      }
    }
  }

  void check_u5(Op* op) {
    bool live = op != nullptr && !op->cancelled;
    bool snoop = live && op->kind == kKindSnoop;
    check(dut_.rsp_valid_o == snoop, "snoop response at U5");
    if (snoop && dut_.rsp_valid_o) {
      bool owner = op->state == kStateM || op->state == kStateE;
      bool from_wb = op->state == kStateI && op->wb_hit;
      int msg = kRspSnoopAck;
      if (op->snp_msg == kSnpInv) {
        msg = kRspInvAck;
      } else if (owner || from_wb) {
        msg = kRspSnoopData;
      }
      check(dut_.rsp_idx_o == op->snp_idx, "snoop response index");
      check(dut_.rsp_msg_o == msg, "snoop response message");
      check(dut_.rsp_from_wb_o == from_wb, "snoop response from writeback");
      if (from_wb) {
        count_wb_hit_++;
        check(dut_.rsp_wb_o == op->wb_idx, "snoop response writeback entry");
      }
      if (owner && op->snp_msg != kSnpInv) {
        count_snoop_data_++;
        check(dut_.rsp_dirty_o == (op->state == kStateM), "snoop response dirty flag");
        check(get_line(dut_.rsp_data_o) == op->old, "snoop response data");
      }
    }

    bool install = live && op->kind == kKindInstall;
    check(dut_.compack_valid_o == install, "CompAck at U5");
    if (install) check(dut_.compack_mshr_o == op->mshr, "CompAck MSHR");

    bool atom = live && (op->kind == kKindAtom || (install && op->amo_flag));
    check(dut_.amo_rsp_valid_o == atom, "atomic response at U5");
    if (atom && dut_.amo_rsp_valid_o) {
      check(dut_.amo_rsp_performed_o == op->atom_perform, "atomic performed flag");
      if (op->kind == kKindAtom) {
        check(dut_.amo_rsp_shared_o == (op->state == kStateS), "atomic shared flag");
      }
      if (op->atom_perform) {
        count_atom_++;
        check(dut_.amo_rsp_data_o == op->atom_ret, "atomic old value");
        check(dut_.amo_rsp_data_hi_o == op->atom_ret_hi, "atomic old high doubleword");
        if (op->akind == kAtomAmo && op->aop == kAmoCas) {
          count_cas_[op->asize][op->cas_equal ? 0 : 1]++;
        } else if (op->akind == kAtomAmo) {
          count_amo_[op->asize]++;
        }
      }
      if (op->kind == kKindAtom) inflight_ = false;
      if (op->akind == kAtomSc) {
        resv_valid_ = false;
        sq_expect_ = op->atom_perform ? 0 : 1;
        sq_expect_hi_ = 0;
      } else if (op->atom_perform) {
        sq_expect_ = op->atom_ret;
        sq_expect_hi_ = op->atom_ret_hi;
        if (op->akind == kAtomLr && !(snp_held_ && snp_line_ == op->line)) {
          resv_valid_ = true;
          resv_line_ = op->line;
          resv_count_ = 0;
        }
      }
    }
  }

  void check_loads() {
    for (int pipe = 0; pipe < 2; pipe++) {
      if (last_load_[pipe].valid && last_gnt_[pipe]) {
        bool collide = (dut_.ld_collide_o >> pipe) & 1;
        if (collide) {
          count_collide_++;
        } else {
          count_loads_++;
          int matches = pipe == 0 ? dut_.ld_matches0_o : dut_.ld_matches1_o;
          int state = pipe == 0 ? dut_.ld_state0_o : dut_.ld_state1_o;
          uint64_t word = pipe == 0 ? dut_.ld_word0_o : dut_.ld_word1_o;
          check(matches == (last_load_[pipe].state == kStateI ? 0 : 1), "load tag matches");
          if (matches == 1 && last_load_[pipe].state != kStateI) {
            check(state == last_load_[pipe].state, "load state");
            check(word == last_load_[pipe].word, "load data");
            // The line sits in the way that its install named to the predictor
            auto named = wp_way_.find(last_load_[pipe].line);
            if (named != wp_way_.end()) {
              count_wp_way_++;
              check((pipe == 0 ? dut_.ld_way0_o : dut_.ld_way1_o) == named->second, "µtag install way");
            }
          }
        }
      }
      last_load_[pipe] = load_[pipe];
      last_gnt_[pipe] = (dut_.ld_gnt_o >> pipe) & 1;
    }
  }

  // The hold shows the reservation, or else an AMO in the pipe
  void check_hold() {
    bool valid = resv_valid_ || inflight_;
    check(dut_.hold_valid_o == valid, "hold valid");
    if (!valid || !dut_.hold_valid_o) return;
    check(dut_.hold_lr_o == resv_valid_, "hold kind");
    check(dut_.hold_line_o == (resv_valid_ ? resv_line_ : (sq_pa_ >> 6)), "hold line");
  }

  // An SC that has not entered the pipe when its reservation ends fails
  void update_reservation() {
    if (!resv_valid_) return;
    if (inv_seen_ && inv_line_ == resv_line_) {
      resv_valid_ = false;
    } else if (snp_held_ && snp_line_ == resv_line_) {
      if (++resv_count_ == 32) {
        resv_valid_ = false;
        count_expire_++;
      }
    }
    if (!resv_valid_ && sc_wait_pipe_) {
      sc_wait_pipe_ = false;
      sq_expect_ = 1;
      sq_expect_hi_ = 0;
    }
  }

  void check_sq() {
    if (dut_.sq_ready_o && sq_phase_ == 1) {
      sq_phase_ = 2;
      if (sq_op_ == kMopSc) {
        bool live = resv_valid_ && resv_line_ == (sq_pa_ >> 6);
        if (!live) {
          resv_valid_ = false;
          sq_expect_ = 1;
        }
        sq_expect_hi_ = 0;
        sc_wait_pipe_ = live;
      } else {
        resv_valid_ = false;
      }
    }
    if (!dut_.sq_done_valid_o) return;
    check(sq_phase_ == 2, "atomic done without an atomic");
    check(dut_.sq_done_pos_o == sq_pos_, "atomic done position");
    check(!dut_.sq_done_exc_o, "atomic fault");
    check(dut_.sq_done_data_o == sq_expect_, "atomic result");
    check(dut_.sq_done_data_hi_o == sq_expect_hi_, "atomic high result");
    check(opnd_.empty(), "atomic done before its operands were sent");
    if (sq_op_ == kMopSc) count_sc_[sq_expect_ == 0 ? 0 : 1]++;
    last_lr_ = sq_op_ == kMopLr;
    sq_delay_ = last_lr_ ? pick(50) : 0;
    sq_phase_ = 0;
  }

  // An Inv during SM_A turns the pending Upgrade into a request for data
  void convert_lost_upgrade() {
    if (inv_seen_ && inst_valid_ && inst_.upgrade && inst_.line == inv_line_) inst_.upgrade = false;
  }

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  struct Load {
    bool valid = false;
    uint64_t line = 0;
    int bank = 0;
    int state = kStateI;
    uint64_t word = 0;
  };

  Vlgh_up_tb dut_;
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
  bool quiet_ = false;
  int errors_ = 0;
  uint64_t checks_ = 0;

  std::vector<uint64_t> pool_;
  std::map<uint64_t, CacheLine> cache_;
  std::set<uint64_t> pending_;
  std::deque<Op> ops_;
  std::map<uint64_t, Protect> protect_;
  WbEntry wb_[kWbEntries];

  bool snp_valid_ = false;
  uint64_t snp_line_ = 0;
  int snp_msg_ = 0;
  int snp_idx_ = 0;

  int sq_phase_ = 0;
  int sq_op_ = 0;
  int sq_amo_ = 0;
  int sq_size_ = kSizeD;
  uint64_t sq_pa_ = 0;
  uint64_t sq_data_ = 0;
  uint64_t sq_data_hi_ = 0;
  uint64_t sq_cmp_ = 0;
  uint64_t sq_cmp_hi_ = 0;
  int sq_pos_ = 0;
  std::deque<std::pair<int, uint64_t>> opnd_;
  int opnd_gap_ = 0;
  uint64_t opnd_last_ = 0;
  uint64_t sq_expect_hi_ = 0;
  int sq_delay_ = 0;
  uint64_t sq_expect_ = 0;
  bool last_lr_ = false;
  bool inflight_ = false;
  bool sc_wait_pipe_ = false;

  bool resv_valid_ = false;
  uint64_t resv_line_ = 0;
  int resv_count_ = 0;
  bool snp_held_ = false;
  int snp_wait_ = 0;
  int snp_wait_lr_ = 0;

  bool inst_valid_ = false;
  Op inst_;

  std::deque<SbEntry> sb_;
  size_t sb_send_ = 0;
  int sb_head_idx_ = 0;
  bool sb_owning_ = false;
  bool sb_request_sent_ = false;

  bool inv_seen_ = false;
  uint64_t inv_line_ = 0;

  bool probe_valid_ = false;
  uint64_t probe_line_ = 0;
  bool pf_valid_ = false;
  uint64_t pf_line_ = 0;
  bool pf_write_ = false;

  Load load_[2];
  Load last_load_[2];
  bool last_gnt_[2] = {false, false};

  uint64_t count_loads_ = 0;
  uint64_t count_collide_ = 0;
  uint64_t count_evict_ = 0;
  uint64_t count_drain_ = 0;
  uint64_t count_fail_ = 0;
  uint64_t count_cancel_ = 0;
  uint64_t count_head_ = 0;
  uint64_t count_atom_ = 0;
  uint64_t count_upgrade_ = 0;
  uint64_t count_snoop_data_ = 0;
  uint64_t count_wb_hit_ = 0;
  uint64_t count_expire_ = 0;
  uint64_t count_sc_[2] = {0, 0};
  uint64_t count_pf_gets_ = 0;
  uint64_t count_pf_getm_ = 0;
  uint64_t count_pf_held_ = 0;
  uint64_t count_probe_getm_ = 0;
  uint64_t count_probe_upgrade_ = 0;
  uint64_t count_probe_held_ = 0;
  uint64_t count_amo_[4] = {0, 0, 0, 0};
  uint64_t count_cas_[5][2] = {};
  uint64_t count_opnd_gap_ = 0;
  uint64_t count_wp_ = 0;
  uint64_t count_wp_way_ = 0;
  uint64_t sq_utag_ = 0;
  uint64_t probe_utag_ = 0;
  uint64_t pf_utag_ = 0;
  std::map<uint64_t, int> wp_way_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (argc > 1) seed = static_cast<uint32_t>(std::strtoul(argv[1], nullptr, 0));
  std::printf("Update pipe unit test, seed %u\n", seed);
  Test test(seed);
  return test.run();
}
