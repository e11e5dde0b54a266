// ----------------------------------------------------------------------------
// ecc_test.cpp
// Directed error-correction cases of the update pipe
// ----------------------------------------------------------------------------

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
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

constexpr int kArrayData  = 0;
constexpr int kArrayTagUp = 1;
constexpr int kArrayTagLp = 2;

constexpr int kWays      = 8;
constexpr int kWords     = 8;
constexpr int kSetW      = 6;
constexpr int kTagW      = 44;
constexpr int kWaitLimit = 40;

constexpr int kMopAmo  = 2;
constexpr int kAmoAdd  = 1;
constexpr int kAmoMaxu = 8;
constexpr int kAmoCas  = 9;
constexpr int kSizeB   = 0;
constexpr int kSizeH   = 1;
constexpr int kSizeW   = 2;
constexpr int kSizeD   = 3;
constexpr int kSizeQ   = 4;

// Two flipped tag bits, which the code detects and cannot correct
constexpr uint64_t kLostFlip = 0x5ull << 8;

using Line = std::array<uint64_t, kWords>;

// ----------------------------------------------------------------------------
// Reference code, extended Hamming as the specification gives it
// ----------------------------------------------------------------------------

int Position(int data_bit) {
  int position = 2;
  int count = -1;
  while (count < data_bit) {
    position++;
    if (position & (position - 1)) count++;
  }
  return position;
}

int HammingBits(int data_w) { return data_w == 64 ? 7 : 6; }

uint32_t Encode(uint64_t data, int data_w) {
  const int hamming = HammingBits(data_w);
  uint32_t check = 0;
  for (int bit = 0; bit < data_w; bit++) {
    if ((data >> bit) & 1) check ^= static_cast<uint32_t>(Position(bit));
  }
  int parity = __builtin_popcountll(data) + __builtin_popcount(check);
  return check | (static_cast<uint32_t>(parity & 1) << hamming);
}

// Syndrome as ECC_INFO reports it: position in the low bits, parity in bit 7
uint32_t Syndrome(uint64_t data, uint32_t check, int data_w) {
  const int hamming = HammingBits(data_w);
  const uint32_t low_mask = (1u << hamming) - 1;
  uint32_t low = (Encode(data, data_w) ^ check) & low_mask;
  int parity = (__builtin_popcountll(data) + __builtin_popcount(check)) & 1;
  return low | (static_cast<uint32_t>(parity) << 7);
}

// ----------------------------------------------------------------------------
// Reference tree pseudo-LRU, one bit a node and node 0 at the root
// ----------------------------------------------------------------------------

class PlruTree {
 public:
  // A set bit sends the victim search to the upper half of the node
  void Touch(int way) {
    int node = 0;
    for (int level = 2; level >= 0; level--) {
      const int upper = (way >> level) & 1;
      bits_[node] = !upper;
      node = 2 * node + 1 + upper;
    }
  }

  int Victim() const {
    int node = 0;
    while (node < kWays - 1) node = 2 * node + 1 + (bits_[node] ? 1 : 0);
    return node - (kWays - 1);
  }

 private:
  std::array<bool, kWays - 1> bits_{};
};

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------

struct Seen {
  bool scrub_done = false;
  int scrub_count = 0;
  bool event = false;
  bool corrected = false;
  bool uncorrectable = false;
  bool tag = false;
  bool poisoned = false;
  int array = 0;
  int way = 0;
  uint32_t syndrome = 0;
  uint64_t addr = 0;
  int event_count = 0;
  bool rsp = false;
  int rsp_msg = 0;
  bool rsp_dirty = false;
  bool rsp_poison = false;
  Line rsp_data{};
  bool evict = false;
  int evict_state = 0;
  uint64_t evict_line = 0;
  bool evict_poison = false;
  bool inv = false;
  uint64_t inv_line = 0;
  bool inj_used = false;
  bool done = false;
  bool amo_rsp = false;
  bool amo_poison = false;
  int lost_count = 0;
  int lost_set = 0;
  uint64_t lost_cycle = 0;
  uint64_t event_cycle = 0;
  uint64_t rsp_cycle = 0;
  bool fail = false;
  bool fail_shared = false;
  bool victim = false;
  uint64_t victim_line = 0;
  uint64_t victim_cycle = 0;
  bool release = false;
  int release_wb = 0;
  uint64_t release_cycle = 0;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : seed_(seed) {}

  int Run() {
    struct Case {
      const char* name;
      void (Bench::*body)();
    };
    const Case cases[] = {
        {"data_single_scrub", &Bench::DataSingleScrub},
        {"data_single_snoop", &Bench::DataSingleSnoop},
        {"data_single_drain", &Bench::DataSingleDrain},
        {"data_double_m", &Bench::DataDoubleM},
        {"data_double_e", &Bench::DataDoubleE},
        {"tag_near_fwdgetm", &Bench::TagNearFwdGetM},
        {"tag_near_fwdgets", &Bench::TagNearFwdGetS},
        {"tag_double_lost", &Bench::TagDoubleLost},
        {"tag_lp_copy", &Bench::TagLpCopy},
        {"tag_lp_copy_double", &Bench::TagLpCopyDouble},
        {"tag_lp_copy_beyond", &Bench::TagLpCopyBeyond},
        {"poison_fill", &Bench::PoisonFill},
        {"poison_amo", &Bench::PoisonAmo},
        {"scrub_coalesce", &Bench::ScrubCoalesce},
        {"scrub_disabled", &Bench::ScrubDisabled},
        {"lost_inv", &Bench::LostInv},
        {"lost_fwdgetm", &Bench::LostFwdGetM},
        {"lost_drain_install", &Bench::LostDrainInstall},
        {"lost_install_free", &Bench::LostInstallFree},
        {"victim_order", &Bench::VictimOrder},
        {"scrub_clean_kept", &Bench::ScrubCleanKept},
        {"scrub_barred_kept", &Bench::ScrubBarredKept},
        {"cas_fail_corrected", &Bench::CasFailCorrected},
        {"cas_fail_check_bit", &Bench::CasFailCheckBit},
        {"cas_q_fail_corrected", &Bench::CasQFailCorrected},
        {"cas_q_swap_corrected", &Bench::CasQSwapCorrected},
        {"amo_byte_corrected", &Bench::AmoByteCorrected},
        {"cas_q_bank_claim", &Bench::CasQBankClaim},
    };
    for (const Case& test : cases) {
      const int before = errors_;
      Reset();
      (this->*test.body)();
      std::printf("  %-20s %s\n", test.name, errors_ == before ? "pass" : "FAIL");
    }
    dut_.final();
    std::printf("%s: %lu checks, %d errors\n", errors_ == 0 ? "PASS" : "FAIL", checks_, errors_);
    return errors_ == 0 ? 0 : 1;
  }

 private:
  // --------------------------------------------------------------------------
  // Clocking and observation
  // --------------------------------------------------------------------------

  void Check(bool ok, const std::string& what) {
    checks_++;
    if (!ok) {
      errors_++;
      std::printf("ERROR cycle %lu: %s\n", cycle_, what.c_str());
    }
  }

  void Observe() {
    if (dut_.scrub_done_o) {
      seen_.scrub_done = true;
      seen_.scrub_count++;
    }
    const bool event = dut_.event_corrected_o || dut_.event_uncorrectable_o || dut_.event_tag_o ||
                       dut_.event_poisoned_o;
    if (event) {
      if (!seen_.event) {
        seen_.array = dut_.event_array_o;
        seen_.way = dut_.event_way_o;
        seen_.syndrome = dut_.event_syndrome_o;
        seen_.addr = dut_.event_addr_o;
        seen_.event_cycle = cycle_;
      }
      seen_.event = true;
      seen_.event_count++;
      seen_.corrected |= dut_.event_corrected_o;
      seen_.uncorrectable |= dut_.event_uncorrectable_o;
      seen_.tag |= dut_.event_tag_o;
      seen_.poisoned |= dut_.event_poisoned_o;
    }
    if (dut_.rsp_valid_o) {
      seen_.rsp = true;
      seen_.rsp_cycle = cycle_;
      seen_.rsp_msg = dut_.rsp_msg_o;
      seen_.rsp_dirty = dut_.rsp_dirty_o;
      seen_.rsp_poison = dut_.rsp_poison_o;
      for (int word = 0; word < kWords; word++) {
        seen_.rsp_data[word] = static_cast<uint64_t>(dut_.rsp_data_o[2 * word]) |
                               (static_cast<uint64_t>(dut_.rsp_data_o[2 * word + 1]) << 32);
      }
    }
    if (dut_.evict_valid_o) {
      seen_.evict = true;
      seen_.evict_state = dut_.evict_state_o;
      seen_.evict_line = dut_.evict_line_o;
      seen_.evict_poison = dut_.evict_poison_o;
    }
    if (dut_.inv_valid_o) {
      seen_.inv = true;
      seen_.inv_line = dut_.inv_line_o;
    }
    if (dut_.lost_valid_o) {
      if (seen_.lost_count == 0) {
        seen_.lost_set = dut_.lost_set_o;
        seen_.lost_cycle = cycle_;
      }
      seen_.lost_count++;
    }
    if (dut_.fail_valid_o) {
      seen_.fail = true;
      seen_.fail_shared = dut_.fail_shared_o;
    }
    if (dut_.victim_valid_o) {
      seen_.victim = true;
      seen_.victim_line = dut_.victim_line_o;
      seen_.victim_cycle = cycle_;
    }
    if (dut_.release_valid_o) {
      seen_.release = true;
      seen_.release_wb = dut_.release_wb_o;
      seen_.release_cycle = cycle_;
    }
    if (dut_.inj_used_o) seen_.inj_used = true;
    if (dut_.done_valid_o) seen_.done = true;
    if (dut_.amo_rsp_valid_o) {
      seen_.amo_rsp = true;
      seen_.amo_poison = dut_.amo_rsp_poison_o;
    }
  }

  void Tick() {
    dut_.eval();
    Observe();
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
    cycle_++;
  }

  void Idle(int cycles) {
    for (int cycle = 0; cycle < cycles; cycle++) Tick();
  }

  void Reset() {
    dut_.clk_i = 0;
    dut_.rst_ni = 0;
    dut_.reserve_granted_i = 1;
    dut_.reserve_wb_i = 0;
    dut_.amo_mshr_ready_i = 1;
    dut_.scrub_en_i = 1;
    dut_.eval();
    Idle(3);
    dut_.rst_ni = 1;
    Idle(2);
    seen_ = Seen{};
    drain_idx_ = 0;
  }

  template <typename Ready>
  void WaitFor(Ready ready, const char* what) {
    for (int cycle = 0; cycle < kWaitLimit; cycle++) {
      dut_.eval();
      if (ready()) {
        Tick();
        return;
      }
      Tick();
    }
    Check(false, std::string("timeout on ") + what);
  }

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------

  static uint64_t LineOf(uint64_t tag, int set) { return (tag << kSetW) | static_cast<uint64_t>(set); }

  Line MakeLine(uint64_t base) {
    Line line{};
    for (int word = 0; word < kWords; word++) line[word] = base * 0x9e3779b97f4a7c15ull + word;
    return line;
  }

  void Arm(int array, uint64_t flip, uint32_t check_flip) {
    dut_.inj_arm_i = 1;
    dut_.inj_array_i = array;
    dut_.inj_flip_i = flip;
    dut_.inj_check_i = check_flip;
  }

  void Install(uint64_t line, int grant, const Line& data, bool poison = false) {
    dut_.inst_valid_i = 1;
    dut_.inst_mshr_i = 1;
    dut_.inst_line_i = line;
    dut_.inst_grant_i = grant;
    dut_.inst_upgrade_i = 0;
    dut_.inst_sb_head_i = 0;
    dut_.inst_amo_i = 0;
    dut_.inst_poison_i = poison;
    for (int word = 0; word < kWords; word++) {
      dut_.inst_data_i[2 * word] = static_cast<uint32_t>(data[word]);
      dut_.inst_data_i[2 * word + 1] = static_cast<uint32_t>(data[word] >> 32);
    }
    WaitFor([this] { return dut_.inst_ready_o; }, "install");
    dut_.inst_valid_i = 0;
    dut_.inst_poison_i = 0;
    Idle(6);
    dut_.inj_arm_i = 0;
  }

  void Snoop(uint64_t line, int msg) {
    dut_.snp_valid_i = 1;
    dut_.snp_idx_i = 2;
    dut_.snp_msg_i = msg;
    dut_.snp_line_i = line;
    WaitFor([this] { return dut_.snp_ready_o; }, "snoop");
    dut_.snp_valid_i = 0;
    Idle(8);
  }

  void Drain(uint64_t line, uint64_t mask, const Line& data) {
    dut_.drain_valid_i = 1;
    dut_.drain_idx_i = drain_idx_++ & 15;
    dut_.drain_line_i = line;
    dut_.drain_mask_i = mask;
    for (int word = 0; word < kWords; word++) {
      dut_.drain_data_i[2 * word] = static_cast<uint32_t>(data[word]);
      dut_.drain_data_i[2 * word + 1] = static_cast<uint32_t>(data[word] >> 32);
    }
    WaitFor([this] { return dut_.drain_ready_o; }, "drain");
    dut_.drain_valid_i = 0;
    Idle(8);
    dut_.inj_arm_i = 0;
  }

  void ScrubRequest(int set, int way, bool tag_error = false, uint32_t syndrome = 0) {
    dut_.scrub_valid_i = 1;
    dut_.scrub_set_i = set;
    dut_.scrub_way_i = way;
    dut_.scrub_tag_error_i = tag_error;
    dut_.scrub_syndrome_i = syndrome;
    Tick();
    dut_.scrub_valid_i = 0;
  }

  // Array read through load pipe 0: the word of one bank and the matching way
  struct Read {
    bool hit = false;
    int way = 0;
    int state = 0;
    uint64_t word = 0;
    uint32_t check = 0;
    bool poison = false;
    uint64_t stored_tag = 0;
    uint32_t tag_check = 0;
    int matches = 0;
    uint32_t states = 0;
  };

  Read Load(uint64_t line, int bank) {
    dut_.ld_valid_i = 1;
    dut_.ld_line0_i = line;
    dut_.ld_bank0_i = bank;
    dut_.ld_lq0_i = 0;
    dut_.eval();
    Check(dut_.ld_gnt_o & 1, "load bank granted");
    Tick();
    dut_.ld_valid_i = 0;
    dut_.eval();
    Read read;
    read.hit = dut_.ld_matches0_o == 1;
    read.state = dut_.ld_state0_o;
    read.word = dut_.ld_word0_o;
    read.check = dut_.ld_check0_o;
    read.poison = dut_.ld_poison0_o;
    read.matches = dut_.ld_matches0_o;
    read.states = dut_.ld_states0_o;
    for (int way = 0; way < kWays; way++) {
      const uint64_t tag = TagOf(way);
      const int state = (dut_.ld_states0_o >> (2 * way)) & 3;
      if (state != kStateI && LineOf(tag, static_cast<int>(line & 63)) == line) {
        read.way = way;
        read.stored_tag = tag;
        read.tag_check = static_cast<uint32_t>((dut_.ld_tag_checks0_o >> (7 * way)) & 0x7f);
      }
    }
    Tick();
    return read;
  }

  uint64_t TagOf(int way) {
    uint64_t tag = 0;
    for (int bit = 0; bit < kTagW; bit++) {
      const int index = way * kTagW + bit;
      tag |= static_cast<uint64_t>((dut_.ld_tags0_o[index / 32] >> (index % 32)) & 1) << bit;
    }
    return tag;
  }

  // Way of a line from the load-pipe copy, which the test keeps clean
  int WayOf(uint64_t line) {
    Read read = Load(line, 0);
    Check(read.hit, "line present");
    return read.way;
  }

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // A single flipped data bit, found by a load, is rewritten by the scrub
  void DataSingleScrub() {
    const uint64_t line = LineOf(0x123456, 5);
    const Line data = MakeLine(1);
    Arm(kArrayData, 1ull << 17, 0);
    Install(line, kStateM, data);
    Check(seen_.inj_used, "injection taken by the install");

    Read bad = Load(line, 0);
    Check(bad.word == (data[0] ^ (1ull << 17)), "flipped bit stored");
    Check(bad.check == Encode(data[0], 64), "check bits of the clean word");
    const uint32_t expect = Syndrome(bad.word, bad.check, 64);
    Check(expect == (0x80u | static_cast<uint32_t>(Position(17))), "reference syndrome");

    seen_ = Seen{};
    ScrubRequest(5, bad.way);
    Idle(10);
    Check(seen_.scrub_count == 1, "one scrub done");
    Check(seen_.corrected && !seen_.uncorrectable, "corrected event");
    Check(seen_.event_count == 1, "one event");
    Check(seen_.array == kArrayData, "data array logged");
    Check(seen_.way == bad.way, "way logged");
    Check(seen_.syndrome == expect, "syndrome logged");
    Check(seen_.addr == (line << 6), "word address logged");
    Check(!seen_.victim && seen_.release && !seen_.evict, "M line kept and its entry released");

    Read good = Load(line, 0);
    Check(good.word == data[0] && Syndrome(good.word, good.check, 64) == 0, "word clean after scrub");
    Check(good.state == kStateM, "line still in M");

    seen_ = Seen{};
    ScrubRequest(5, bad.way);
    Idle(10);
    Check(seen_.scrub_count == 1 && !seen_.event, "second scrub finds nothing");
  }

  // A snoop corrects in line, and the answer carries the right data
  void DataSingleSnoop() {
    const uint64_t line = LineOf(0x0badc0, 9);
    const Line data = MakeLine(2);
    Arm(kArrayData, 0, 0x04);
    Install(line, kStateM, data);
    Read bad = Load(line, 0);
    Check(bad.check == (Encode(data[0], 64) ^ 0x04), "check bit flipped");

    seen_ = Seen{};
    Snoop(line, kSnpFwdGetS);
    Check(seen_.rsp && seen_.rsp_msg == kRspSnoopData && seen_.rsp_dirty, "dirty SnoopData");
    Check(seen_.rsp_data == data, "corrected answer data");
    Check(!seen_.rsp_poison, "no poison");
    Check(seen_.corrected && seen_.syndrome == 0x84, "corrected check bit logged");

    Read good = Load(line, 0);
    Check(good.state == kStateS, "downgraded to S");
    Check(Syndrome(good.word, good.check, 64) == 0, "word written back clean");
  }

  // A byte store merges into the corrected word and writes it whole
  void DataSingleDrain() {
    const uint64_t line = LineOf(0x00cafe, 12);
    const Line data = MakeLine(3);
    Install(line, kStateM, data);
    Line store{};
    store[2] = 0xabull << 8;
    Arm(kArrayData, 1ull << 40, 0);
    Drain(line, 1ull << (2 * 8 + 1), store);
    Check(seen_.inj_used && seen_.done, "drain written with the injection");
    Read bad = Load(line, 2);
    const uint64_t merged = (data[2] & ~(0xffull << 8)) | store[2];
    Check(bad.word == (merged ^ (1ull << 40)), "merged word with the flip");

    seen_ = Seen{};
    store[2] = 0x5aull << 16;
    Drain(line, 1ull << (2 * 8 + 2), store);
    const uint64_t merged2 = (merged & ~(0xffull << 16)) | store[2];
    Read good = Load(line, 2);
    Check(good.word == merged2, "second store merged into the corrected word");
    Check(Syndrome(good.word, good.check, 64) == 0, "word clean");
    Check(seen_.corrected && seen_.addr == ((line << 6) | 16), "drain logged the word");
  }

  // Two flipped bits in an M line poison it, and the snoop carries the poison
  void DataDoubleM() {
    const uint64_t line = LineOf(0x777777, 20);
    const Line data = MakeLine(4);
    Arm(kArrayData, 0x3ull << 5, 0);
    Install(line, kStateM, data);
    const int way = WayOf(line);

    seen_ = Seen{};
    ScrubRequest(20, way);
    Idle(10);
    Check(seen_.uncorrectable && seen_.poisoned && !seen_.tag, "uncorrectable and poisoned");
    Check(!seen_.evict, "M line kept");
    Read read = Load(line, 0);
    Check(read.hit && read.state == kStateM && read.poison, "line poisoned in M");

    seen_ = Seen{};
    Snoop(line, kSnpFwdGetM);
    Check(seen_.rsp && seen_.rsp_msg == kRspSnoopData && seen_.rsp_dirty && seen_.rsp_poison,
          "poisoned dirty SnoopData");
  }

  // Two flipped bits in an E line drop it with PutE
  void DataDoubleE() {
    const uint64_t line = LineOf(0x2468ac, 33);
    const Line data = MakeLine(5);
    Arm(kArrayData, 0, 0x81);
    Install(line, kStateE, data);
    const int way = WayOf(line);

    seen_ = Seen{};
    dut_.reserve_wb_i = 5;
    ScrubRequest(33, way);
    Idle(10);
    Check(seen_.uncorrectable && !seen_.poisoned, "uncorrectable logged");
    Check(seen_.evict && seen_.evict_state == kStateE && seen_.evict_line == line, "PutE eviction");
    Check(seen_.victim && seen_.victim_line == line, "victim named to the writeback buffer");
    Check(!seen_.release, "writeback entry kept for the eviction");
    Check(seen_.inv && seen_.inv_line == line, "invalidation broadcast");
    Read read = Load(line, 0);
    Check(!read.hit, "line dropped");
  }

  // A scrub of a clean line names it as a victim in U2 and gives the entry
  // back in U3 when every word corrects
  void ScrubCleanKept() {
    const uint64_t line = LineOf(0x3579bd, 35);
    const Line data = MakeLine(9);
    Arm(kArrayData, 1ull << 40, 0);
    Install(line, kStateE, data);
    const int way = WayOf(line);

    seen_ = Seen{};
    dut_.reserve_wb_i = 6;
    ScrubRequest(35, way);
    Idle(10);
    Check(seen_.corrected && !seen_.uncorrectable, "corrected event");
    Check(seen_.victim && seen_.victim_line == line, "line named in U2");
    Check(seen_.release && seen_.release_wb == 6, "entry released");
    Check(seen_.release_cycle == seen_.victim_cycle + 1, "release in the cycle after the naming");
    Check(!seen_.evict && !seen_.inv, "no eviction");
    Read read = Load(line, 0);
    Check(read.hit && read.state == kStateE && read.word == data[0], "line kept in E and corrected");
  }

  // A clean line barred by an Upgrade is never named, and the scrub keeps it
  void ScrubBarredKept() {
    const uint64_t line = LineOf(0x13579b, 36);
    const Line data = MakeLine(10);
    Arm(kArrayData, 0, 0x81);
    Install(line, kStateS, data);
    const int way = WayOf(line);

    seen_ = Seen{};
    dut_.reserve_wb_i = 7;
    dut_.barred_valid_i = 1;
    dut_.barred_line0_i = line;
    ScrubRequest(36, way);
    Idle(10);
    dut_.barred_valid_i = 0;
    Check(seen_.uncorrectable, "uncorrectable logged");
    Check(!seen_.victim, "barred line not named");
    Check(seen_.release && seen_.release_wb == 7, "entry released");
    Check(!seen_.evict && !seen_.inv, "no eviction");
    Read read = Load(line, 0);
    Check(read.hit && read.state == kStateS, "line kept in S");
  }

  // One flipped bit in the update pipe's tag of an M line: FwdGetM still hits
  void TagNearFwdGetM() {
    const uint64_t line = LineOf(0x0f0f0f, 40);
    const Line data = MakeLine(6);
    Arm(kArrayTagUp, 1ull << 30, 0);
    Install(line, kStateM, data);
    Check(seen_.inj_used, "tag injection taken");

    seen_ = Seen{};
    Snoop(line, kSnpFwdGetM);
    Check(seen_.rsp && seen_.rsp_msg == kRspSnoopData && seen_.rsp_dirty, "FwdGetM answered dirty");
    Check(seen_.rsp_data == data, "dirty data sent");
    Read read = Load(line, 0);
    Check(!read.hit, "line invalidated");
  }

  // FwdGetS hits through the flip, and the scrub it asks for rewrites the tag
  void TagNearFwdGetS() {
    const uint64_t line = LineOf(0x1f1f1f, 41);
    const Line data = MakeLine(7);
    Arm(kArrayTagUp, 0, 0x10);
    Install(line, kStateM, data);

    seen_ = Seen{};
    Snoop(line, kSnpFwdGetS);
    Idle(10);
    Check(seen_.rsp && seen_.rsp_msg == kRspSnoopData, "FwdGetS answered with data");
    Check(seen_.scrub_count == 1, "scrub asked for and done");
    Check(seen_.corrected && seen_.array == kArrayTagUp && seen_.syndrome == 0x90,
          "tag error logged by the scrub");

    seen_ = Seen{};
    Snoop(line, kSnpInv);
    Idle(10);
    Check(seen_.scrub_count == 0 && !seen_.event, "tag clean after the scrub");
  }

  // Two flipped bits in the update pipe's tag: the way is lost
  void TagDoubleLost() {
    const uint64_t line = LineOf(0x3c3c3c, 50);
    const Line data = MakeLine(8);
    Arm(kArrayTagUp, 0x5ull << 8, 0);
    Install(line, kStateM, data);
    const int way = WayOf(line);

    seen_ = Seen{};
    Snoop(line, kSnpFwdGetS);
    Idle(10);
    Check(seen_.rsp && seen_.rsp_msg == kRspSnoopAck, "snoop misses the lost line");
    Check(seen_.scrub_count == 1, "scrub asked for the bad way");
    Check(seen_.uncorrectable && seen_.tag, "way loss logged");
    Check(seen_.way == way && seen_.array == kArrayTagUp, "way and array logged");
    Check(!seen_.evict, "no Put");
    Read read = Load(line, 0);
    Check(!read.hit, "way invalidated in the load copy");

    seen_ = Seen{};
    Snoop(line, kSnpFwdGetM);
    Check(seen_.rsp && seen_.rsp_msg == kRspSnoopAck, "later FwdGetM answers SnoopAck");
  }

  // Way and syndrome of load pipe 0's copy of a line stored with flipped bits
  void LpCopyError(uint64_t line, uint64_t flip, int* way, uint32_t* syndrome) {
    Read bad = Load(line, 0);
    Check(!bad.hit, "exact compare misses the flipped copy");
    *way = -1;
    *syndrome = 0;
    for (int candidate = 0; candidate < kWays; candidate++) {
      const int state = (dut_.ld_states0_o >> (2 * candidate)) & 3;
      if (state == kStateI) continue;
      const uint64_t tag = TagOf(candidate);
      if (tag != ((line >> kSetW) ^ flip)) continue;
      const uint32_t check = static_cast<uint32_t>((dut_.ld_tag_checks0_o >> (7 * candidate)) & 0x7f);
      *way = candidate;
      *syndrome = Syndrome(tag, check, kTagW);
    }
  }

  // An error in a load pipe's copy is repaired from the update pipe's copy
  void TagLpCopy() {
    const uint64_t line = LineOf(0x4d4d4d, 60);
    const Line data = MakeLine(9);
    Arm(kArrayTagLp, 1ull << 3, 0);
    Install(line, kStateE, data);
    int way = -1;
    uint32_t syndrome = 0;
    LpCopyError(line, 1ull << 3, &way, &syndrome);
    Check(way >= 0 && syndrome == (0x80u | static_cast<uint32_t>(Position(3))), "copy flipped");

    seen_ = Seen{};
    ScrubRequest(60, way < 0 ? 0 : way, true, syndrome);
    Idle(10);
    Check(seen_.corrected && seen_.array == kArrayTagLp && seen_.syndrome == syndrome,
          "load copy error logged");
    Check(seen_.event_count == 1 && !seen_.uncorrectable && !seen_.tag && !seen_.poisoned,
          "one corrected event");
    Check(seen_.way == way && seen_.addr == (line << 6), "way and line address logged");
    Read good = Load(line, 0);
    Check(good.hit && Syndrome(good.stored_tag, good.tag_check, kTagW) == 0, "copy rewritten");
  }

  // An uncorrectable syndrome reported for a load pipe's copy is logged as
  // uncorrectable, and the scrub still rewrites the copy and keeps the line
  void LpCopyUncorrectable(uint64_t line, uint64_t flip, uint32_t expect) {
    const Line data = MakeLine(10);
    Arm(kArrayTagLp, flip, 0);
    Install(line, kStateE, data);
    const int set = static_cast<int>(line & 63);
    int way = -1;
    uint32_t syndrome = 0;
    LpCopyError(line, flip, &way, &syndrome);
    Check(way >= 0 && syndrome == expect, "copy flipped");

    seen_ = Seen{};
    ScrubRequest(set, way < 0 ? 0 : way, true, syndrome);
    Idle(10);
    Check(seen_.scrub_count == 1, "one scrub done");
    Check(seen_.uncorrectable && !seen_.corrected, "uncorrectable event");
    Check(seen_.event_count == 1 && !seen_.tag && !seen_.poisoned, "one event, no way lost");
    Check(seen_.array == kArrayTagLp && seen_.syndrome == syndrome, "array and syndrome logged");
    Check(seen_.way == way && seen_.addr == (line << 6), "way and line address logged");
    Check(!seen_.evict && seen_.lost_count == 0, "line kept");
    Read good = Load(line, 0);
    Check(good.hit && good.state == kStateE, "line still held");
    Check(Syndrome(good.stored_tag, good.tag_check, kTagW) == 0, "copy rewritten");
  }

  // Two flipped bits: bit 7 clear and low bits not 0
  void TagLpCopyDouble() {
    const uint64_t flip = (1ull << 5) | (1ull << 30);
    LpCopyUncorrectable(LineOf(0x5e5e5e, 61), flip,
                        static_cast<uint32_t>(Position(5) ^ Position(30)));
  }

  // Three flipped bits whose positions combine beyond position 50
  void TagLpCopyBeyond() {
    const uint64_t flip = (1ull << 0) | (1ull << 1) | (1ull << 42);
    const uint32_t low = static_cast<uint32_t>(Position(0) ^ Position(1) ^ Position(42));
    Check(low > static_cast<uint32_t>(kTagW + HammingBits(kTagW)), "positions combine out of range");
    LpCopyUncorrectable(LineOf(0x6f6f6f, 62), flip, 0x80u | low);
  }

  // A poisoned fill is kept poisoned and answered with poison
  void PoisonFill() {
    const uint64_t line = LineOf(0x5e5e5e, 7);
    Install(line, kStateM, MakeLine(10), true);
    Check(seen_.poisoned && !seen_.corrected && !seen_.uncorrectable, "poisoned fill logged");
    Check(seen_.addr == (line << 6) && seen_.syndrome == 0, "fill address logged");
    Read read = Load(line, 0);
    Check(read.hit && read.poison, "line poisoned");

    seen_ = Seen{};
    Snoop(line, kSnpFwdGetS);
    Check(seen_.rsp && seen_.rsp_poison && seen_.rsp_msg == kRspSnoopData, "poisoned SnoopData");

    const uint64_t clean = LineOf(0x5e5e5f, 7);
    Install(clean, kStateM, MakeLine(11));
    Check(!Load(clean, 0).poison, "clean fill not poisoned");
  }

  // An AMO on a poisoned line faults and writes nothing
  void PoisonAmo() {
    const uint64_t line = LineOf(0x6a6a6a, 8);
    const Line data = MakeLine(12);
    Install(line, kStateM, data, true);
    seen_ = Seen{};
    dut_.sq_valid_i = 1;
    dut_.sq_op_i = 2;
    dut_.sq_amo_i = 1;
    dut_.sq_size_i = 3;
    dut_.sq_pa_i = (line << 6) | 8;
    dut_.sq_data_i = 5;
    dut_.sq_pos_i = 1;
    WaitFor([this] { return dut_.sq_ready_o; }, "atomic accepted");
    dut_.sq_valid_i = 0;
    bool done = false;
    bool fault = false;
    for (int cycle = 0; cycle < kWaitLimit && !done; cycle++) {
      dut_.eval();
      if (dut_.sq_done_valid_o) {
        done = true;
        fault = dut_.sq_done_exc_o;
      }
      Tick();
    }
    Check(done && fault, "AMO faults");
    Check(seen_.amo_rsp && seen_.amo_poison, "poison answered");
    Check(Load(line, 1).word == data[1], "nothing written");
  }

  // Requests for one way merge into one scrub
  void ScrubCoalesce() {
    const uint64_t line = LineOf(0x7b7b7b, 15);
    Install(line, kStateS, MakeLine(13));
    const int way = WayOf(line);
    dut_.scrub_en_i = 0;
    seen_ = Seen{};
    for (int repeat = 0; repeat < 3; repeat++) ScrubRequest(15, way);
    ScrubRequest(15, (way + 1) % kWays);
    ScrubRequest(15, way);
    Idle(10);
    Check(seen_.scrub_count == 0, "no scrub while disabled");
    dut_.scrub_en_i = 1;
    Idle(20);
    Check(seen_.scrub_count == 2, "two scrubs for two ways");
  }

  // While scrubs are disabled the error stays in the array
  void ScrubDisabled() {
    const uint64_t line = LineOf(0x0c0c0c, 16);
    const Line data = MakeLine(14);
    Arm(kArrayData, 1ull << 63, 0);
    Install(line, kStateM, data);
    const int way = WayOf(line);
    dut_.scrub_en_i = 0;
    seen_ = Seen{};
    ScrubRequest(16, way);
    Idle(20);
    Check(!seen_.scrub_done && !seen_.event, "nothing while disabled");
    Check(Load(line, 0).word == (data[0] ^ (1ull << 63)), "error still stored");
    dut_.scrub_en_i = 1;
    Idle(10);
    Check(seen_.scrub_count == 1 && seen_.corrected, "scrub runs once enabled");
    Check(Load(line, 0).word == data[0], "word corrected");
  }

  // --------------------------------------------------------------------------
  // Ways lost to an uncorrectable update-pipe tag, with scrubs off
  // --------------------------------------------------------------------------

  // Only the update pipe's copy takes the flips, so the loads still hit
  int InstallLost(uint64_t line, int grant, const Line& data) {
    Arm(kArrayTagUp, kLostFlip, 0);
    Install(line, grant, data);
    Check(seen_.inj_used, "injection taken by the install");
    dut_.scrub_en_i = 0;
    Read read = Load(line, 0);
    Check(read.hit && read.state == grant, "load copy still hits");
    seen_ = Seen{};
    return read.way;
  }

  // The operation that found the loss broadcasts the set and logs the stored
  // tag bits, both in its U4
  void CheckLossLogged(uint64_t line, int way) {
    const uint64_t tag = line >> kSetW;
    const int set = static_cast<int>(line & ((1u << kSetW) - 1));
    Check(seen_.lost_count == 1 && seen_.lost_set == set, "loss broadcast once for the set");
    Check(seen_.event_count == 1 && seen_.uncorrectable && seen_.tag, "loss logged once");
    Check(seen_.event_cycle == seen_.lost_cycle, "logged in the broadcast cycle");
    Check(seen_.array == kArrayTagUp && seen_.way == way, "array and way logged");
    Check(seen_.syndrome == Syndrome(tag ^ kLostFlip, Encode(tag, kTagW), kTagW), "syndrome logged");
    Check(seen_.addr == (LineOf(tag ^ kLostFlip, set) << 6), "stored tag bits logged");
    Check(!seen_.evict, "no Put");
    Check(!seen_.scrub_done, "no scrub ran");
  }

  // The same operation also invalidates the way
  void CheckLoss(uint64_t line, int way) {
    CheckLossLogged(line, way);
    Read read = Load(line, 0);
    Check(!read.hit && read.matches == 0, "no way matches in the load copy");
    Check(((read.states >> (2 * way)) & 3) == kStateI, "lost way invalid");
  }

  void LostInv() {
    const uint64_t line = LineOf(0x2a2a2a, 21);
    const int way = InstallLost(line, kStateS, MakeLine(15));
    Snoop(line, kSnpInv);
    Check(seen_.rsp && seen_.rsp_msg == kRspInvAck, "InvAck");
    Check(seen_.rsp_cycle == seen_.lost_cycle + 1, "answer leaves the cycle after the broadcast");
    CheckLoss(line, way);
  }

  void LostFwdGetM() {
    const uint64_t line = LineOf(0x1b1b1b, 33);
    const int way = InstallLost(line, kStateM, MakeLine(16));
    Snoop(line, kSnpFwdGetM);
    Check(seen_.rsp && seen_.rsp_msg == kRspSnoopAck && !seen_.rsp_dirty, "SnoopAck");
    Check(seen_.rsp_cycle == seen_.lost_cycle + 1, "answer leaves the cycle after the broadcast");
    CheckLoss(line, way);
  }

  // A store to a shared line whose way is lost, then the install of its GetM
  void LostDrainInstall() {
    const uint64_t line = LineOf(0x0d0d0d, 42);
    const Line old_data = MakeLine(17);
    const int way = InstallLost(line, kStateS, old_data);
    const int word = 3;
    Line store{};
    store[word] = 0x1234567800000000ull;
    Drain(line, 0xffull << (word * 8), store);
    Check(seen_.fail && !seen_.fail_shared && !seen_.done, "drain fails as a miss");
    CheckLoss(line, way);

    Line fill = old_data;
    fill[word] = store[word];
    seen_ = Seen{};
    Install(line, kStateM, fill);
    Check(seen_.lost_count == 0 && !seen_.event, "install finds nothing lost");
    Read read = Load(line, word);
    Check(read.hit && read.matches == 1, "one valid way holds the line");
    Check(read.state == kStateM && read.word == store[word], "load reads its own store");
  }

  // In a full set the lost way is the only way an install may take without an
  // eviction, so the install writes its line there. The lookup register keeps
  // the loss after the install leaves U3, and the way must stay valid through
  // the idle cycles that follow.
  void LostInstallFree() {
    const int set = 44;
    std::array<uint64_t, kWays - 1> kept{};
    for (int fill = 0; fill < kWays - 1; fill++) {
      kept[fill] = LineOf(0x330000 + fill, set);
      Install(kept[fill], kStateS, MakeLine(0x60 + fill));
    }
    const uint64_t lost = LineOf(0x330007, set);
    const int way = InstallLost(lost, kStateM, MakeLine(0x67));

    const uint64_t line = LineOf(0x340000, set);
    const Line data = MakeLine(0x68);
    Install(line, kStateE, data);
    CheckLossLogged(lost, way);
    Check(!seen_.inv, "no invalidation broadcast");
    Check(!seen_.corrected && !seen_.poisoned, "nothing else logged");

    Read read = Load(line, 0);
    Check(read.hit && read.matches == 1 && read.way == way, "install placed in the lost way");
    Check(read.state == kStateE && read.word == data[0] && !read.poison, "installed line readable");
    Idle(20);
    Check(!Load(lost, 0).hit, "lost line gone");
    for (int fill = 0; fill < kWays - 1; fill++) {
      Check(Load(kept[fill], 0).hit, "line " + std::to_string(fill) + " of the set kept");
    }
    for (int word = 0; word < kWords; word++) {
      read = Load(line, word);
      Check(read.hit && read.way == way && read.state == kStateE && read.word == data[word],
            "word " + std::to_string(word) + " of the installed line after the idle cycles");
    }
    Check(seen_.lost_count == 1 && seen_.event_count == 1, "loss found once");
  }

  // --------------------------------------------------------------------------
  // Atomics on corrected words
  // --------------------------------------------------------------------------

  struct AtomicResult {
    bool done = false;
    bool fault = false;
    uint64_t data = 0;
    uint64_t data_hi = 0;
    int u1_grants = -1;
  };

  // One atomic from the SQ side: the hand-over, then its operand entries one
  // a cycle. With a probe line, both load pipes ask for the two given banks of
  // that line in the cycle the atomic is in U1.
  AtomicResult Atomic(int size, int amo, uint64_t address, uint64_t value,
                      const std::vector<uint64_t>& operands, const uint64_t* probe_line = nullptr,
                      int probe_bank = 0) {
    AtomicResult result;
    dut_.sq_valid_i = 1;
    dut_.sq_op_i = kMopAmo;
    dut_.sq_amo_i = amo;
    dut_.sq_size_i = size;
    dut_.sq_pa_i = address;
    dut_.sq_data_i = value;
    dut_.sq_pos_i = 2;
    WaitFor([this] { return dut_.sq_ready_o; }, "atomic accepted");
    dut_.sq_valid_i = 0;
    for (size_t slot = 0; slot < operands.size(); slot++) {
      dut_.opnd_valid_i = 1;
      dut_.opnd_slot_i = static_cast<uint32_t>(slot);
      dut_.opnd_data_i = operands[slot];
      dut_.eval();
      Check(!dut_.amo_req_valid_o, "no request before the operands are in");
      Tick();
    }
    dut_.opnd_valid_i = 0;

    bool probe_now = false;
    for (int cycle = 0; cycle < kWaitLimit && !result.done; cycle++) {
      if (probe_now) DriveProbe(*probe_line, probe_bank);
      dut_.eval();
      if (probe_now) result.u1_grants = static_cast<int>(dut_.ld_gnt_o);
      probe_now = probe_line != nullptr && dut_.amo_ready_o && result.u1_grants < 0;
      if (dut_.sq_done_valid_o) {
        result.done = true;
        result.fault = dut_.sq_done_exc_o;
        result.data = dut_.sq_done_data_o;
        result.data_hi = dut_.sq_done_data_hi_o;
      }
      Tick();
      dut_.ld_valid_i = 0;
    }
    Check(result.done, "atomic done");
    Idle(4);
    return result;
  }

  void DriveProbe(uint64_t line, int bank) {
    dut_.ld_valid_i = 3;
    dut_.ld_line0_i = line;
    dut_.ld_line1_i = line;
    dut_.ld_bank0_i = bank;
    dut_.ld_bank1_i = bank + 1;
    dut_.ld_lq0_i = 0;
    dut_.ld_lq1_i = 1;
  }

  void CheckClean(uint64_t line, int word, uint64_t value, const std::string& what) {
    Read read = Load(line, word);
    Check(read.hit && read.state == kStateM, what + ": line in M");
    Check(read.word == value, what + ": value");
    Check(read.check == Encode(value, 64), what + ": check bits");
  }

  // A failing AMOCAS.D on a word with a flipped data bit writes no new value
  // but rewrites the corrected word
  void CasFailCorrected() {
    const uint64_t line = LineOf(0x4a4a4a, 22);
    const Line data = MakeLine(20);
    Arm(kArrayData, 1ull << 9, 0);
    Install(line, kStateM, data);
    Check(seen_.inj_used, "injection taken by the install");
    Check(Load(line, 0).word == (data[0] ^ (1ull << 9)), "flipped bit stored");

    seen_ = Seen{};
    const AtomicResult result =
        Atomic(kSizeD, kAmoCas, line << 6, 0x1111222233334444ull, {data[0] ^ (1ull << 32)});
    Check(!result.fault && result.data == data[0] && result.data_hi == 0, "corrected value loaded");
    Check(seen_.corrected && !seen_.uncorrectable, "corrected event");
    Check(seen_.addr == (line << 6) && seen_.syndrome == (0x80u | static_cast<uint32_t>(Position(9))),
          "word and syndrome logged");
    CheckClean(line, 0, data[0], "failed AMOCAS word");
    for (int word = 1; word < kWords; word++) {
      CheckClean(line, word, data[word], "word " + std::to_string(word));
    }
  }

  // The same with a flipped check bit and an AMOCAS.W on the upper half
  void CasFailCheckBit() {
    const uint64_t line = LineOf(0x5b5b5b, 23);
    const Line data = MakeLine(21);
    Arm(kArrayData, 0, 0x10);
    Install(line, kStateM, data);
    Check(Load(line, 0).check == (Encode(data[0], 64) ^ 0x10), "check bit flipped");

    seen_ = Seen{};
    const uint64_t upper = data[0] >> 32;
    const AtomicResult result =
        Atomic(kSizeW, kAmoCas, (line << 6) | 4, 0xdeadbeefull, {(upper ^ 0x80) | (7ull << 32)});
    const uint64_t expect = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(upper)));
    Check(!result.fault && result.data == expect, "sign-extended word loaded");
    Check(seen_.corrected && seen_.syndrome == 0x90, "check bit error logged");
    CheckClean(line, 0, data[0], "failed AMOCAS.W word");
  }

  // A flipped bit in the high doubleword of an AMOCAS.Q that fails on it
  void CasQFailCorrected() {
    const uint64_t line = LineOf(0x6c6c6c, 24);
    const Line data = MakeLine(22);
    Install(line, kStateM, data);
    Line store{};
    store[1] = 0x0123456789abcdefull;
    Arm(kArrayData, 1ull << 50, 0);
    Drain(line, 0xffull << 8, store);
    Check(seen_.inj_used && Load(line, 1).word == (store[1] ^ (1ull << 50)), "high word flipped");

    seen_ = Seen{};
    const AtomicResult result =
        Atomic(kSizeQ, kAmoCas, line << 6, 0xaaaa, {0xbbbb, data[0], store[1] ^ 1});
    Check(!result.fault && result.data == data[0] && result.data_hi == store[1],
          "both doublewords loaded, high one corrected");
    Check(seen_.corrected && seen_.addr == ((line << 6) | 8), "high word logged");
    CheckClean(line, 0, data[0], "low word");
    CheckClean(line, 1, store[1], "high word");
  }

  // The same line state, and an AMOCAS.Q whose compare matches
  void CasQSwapCorrected() {
    const uint64_t line = LineOf(0x7d7d7d, 25);
    const Line data = MakeLine(23);
    Install(line, kStateM, data);
    Line store{};
    store[5] = 0xfedcba9876543210ull;
    Arm(kArrayData, 1ull << 3, 0);
    Drain(line, 0xffull << 40, store);

    seen_ = Seen{};
    const AtomicResult result = Atomic(kSizeQ, kAmoCas, (line << 6) | 32, 0x5555666677778888ull,
                                       {0x9999aaaabbbbccccull, data[4], store[5]});
    Check(!result.fault && result.data == data[4] && result.data_hi == store[5], "old value loaded");
    Check(seen_.corrected, "corrected event");
    CheckClean(line, 4, 0x5555666677778888ull, "swap low word");
    CheckClean(line, 5, 0x9999aaaabbbbccccull, "swap high word");
    CheckClean(line, 3, data[3], "word below");
    CheckClean(line, 6, data[6], "word above");
  }

  // Byte and halfword AMOs merge into a corrected word and encode it whole
  void AmoByteCorrected() {
    const uint64_t line = LineOf(0x1e1e1e, 26);
    Line data = MakeLine(24);
    data[0] = 0x80ff7f01fe10c3a5ull;
    Arm(kArrayData, 1ull << 61, 0);
    Install(line, kStateM, data);

    // Byte 2 holds 0x10; adding 0xf5 wraps within the byte
    seen_ = Seen{};
    AtomicResult result = Atomic(kSizeB, kAmoAdd, (line << 6) | 2, 0x12345678000000f5ull, {});
    Check(!result.fault && result.data == 0x10, "byte loaded");
    Check(seen_.corrected, "corrected event");
    uint64_t expect = (data[0] & ~(0xffull << 16)) | (0x05ull << 16);
    CheckClean(line, 0, expect, "byte add");

    // Halfword 3 holds 0x80ff, loaded sign-extended and kept by MAXU
    result = Atomic(kSizeH, kAmoMaxu, (line << 6) | 6, 0x7fff, {});
    Check(!result.fault && result.data == 0xffffffffffff80ffull, "halfword loaded sign-extended");
    CheckClean(line, 0, expect, "halfword MAXU keeps the larger value");

    // AMOCAS.H on halfword 1 succeeds and writes only its two bytes
    // The bytes above the halfword are ignored in the compare and the swap
    result = Atomic(kSizeH, kAmoCas, (line << 6) | 2, 0x77770000beefull, {0xabcd00000000fe04ull});
    Check(!result.fault && result.data == 0xfffffffffffffe05ull, "halfword loaded sign-extended");
    CheckClean(line, 0, expect, "AMOCAS.H differs and writes nothing");
    result = Atomic(kSizeH, kAmoCas, (line << 6) | 2, 0x77770000beefull, {0xabcd00000000fe05ull});
    Check(!result.fault && result.data == 0xfffffffffffffe05ull, "halfword loaded again");
    expect = (expect & ~(0xffffull << 16)) | (0xbeefull << 16);
    CheckClean(line, 0, expect, "AMOCAS.H equal");
  }

  // An AMOCAS.Q claims the banks of both doublewords in U1, so loads of
  // another set on those banks wait
  void CasQBankClaim() {
    const uint64_t line = LineOf(0x2f2f2f, 27);
    const uint64_t other = LineOf(0x2f2f30, 28);
    const Line data = MakeLine(25);
    Install(line, kStateM, data);
    Install(other, kStateE, MakeLine(26));

    DriveProbe(other, 2);
    dut_.eval();
    Check(dut_.ld_gnt_o == 3, "loads granted while the pipe is idle");
    Tick();
    dut_.ld_valid_i = 0;
    Idle(2);

    const AtomicResult result =
        Atomic(kSizeQ, kAmoCas, (line << 6) | 16, 0x1234, {0x5678, data[2], data[3]}, &other, 2);
    Check(result.u1_grants == 0, "both banks claimed by the AMOCAS.Q");
    Check(!result.fault && result.data == data[2] && result.data_hi == data[3], "old value loaded");
    CheckClean(line, 2, 0x1234, "low doubleword written");
    CheckClean(line, 3, 0x5678, "high doubleword written");
  }

  // --------------------------------------------------------------------------
  // Victim order
  // --------------------------------------------------------------------------

  // Atomic add of a doubleword, true when it is performed without a fault
  bool AtomicAdd(uint64_t address, uint64_t addend, uint64_t* old_value) {
    dut_.sq_valid_i = 1;
    dut_.sq_op_i = 2;
    dut_.sq_amo_i = 1;
    dut_.sq_size_i = 3;
    dut_.sq_pa_i = address;
    dut_.sq_data_i = addend;
    dut_.sq_pos_i = 1;
    WaitFor([this] { return dut_.sq_ready_o; }, "atomic accepted");
    dut_.sq_valid_i = 0;
    for (int cycle = 0; cycle < kWaitLimit; cycle++) {
      dut_.eval();
      if (dut_.sq_done_valid_o) {
        const bool fault = dut_.sq_done_exc_o;
        *old_value = dut_.sq_done_data_o;
        Tick();
        Idle(4);
        return !fault;
      }
      Tick();
    }
    Check(false, "timeout on atomic done");
    return false;
  }

  // Fills, a drain hit and an atomic hit touch their ways, and every later
  // install must evict the way the reference tree names
  void VictimOrder() {
    const int set = 27;
    PlruTree tree;
    std::array<uint64_t, kWays> held{};
    std::array<bool, kWays> used{};

    // Fill every way
    for (int fill = 0; fill < kWays; fill++) {
      const uint64_t line = LineOf(0x310000 + fill, set);
      seen_ = Seen{};
      Install(line, kStateM, MakeLine(0x40 + fill));
      Check(!seen_.evict, "fill into a free way evicts nothing");
      const int way = WayOf(line);
      Check(!used[way], "fill takes a free way");
      used[way] = true;
      held[way] = line;
      tree.Touch(way);
    }
    const int first = WayOf(LineOf(0x310000, set));

    // Drain hit on the first way
    Line store{};
    store[4] = 0x00000000c0ffee00ull;
    seen_ = Seen{};
    Drain(held[first], 0xffull << (4 * 8), store);
    Check(seen_.done && !seen_.fail, "drain hits the first way");
    tree.Touch(first);

    // Atomic hit on the sixth fill
    const uint64_t amo_line = LineOf(0x310005, set);
    const int amo_way = WayOf(amo_line);
    uint64_t old_value = 0;
    Check(AtomicAdd((amo_line << 6) | 8, 7, &old_value), "atomic performed");
    Check(old_value == MakeLine(0x45)[1], "atomic old value");
    Check(Load(amo_line, 1).word == MakeLine(0x45)[1] + 7, "atomic result stored");
    tree.Touch(amo_way);

    // Installs in the full set
    for (int fill = 0; fill < kWays; fill++) {
      const uint64_t line = LineOf(0x320000 + fill, set);
      const int victim = tree.Victim();
      seen_ = Seen{};
      Install(line, kStateE, MakeLine(0x50 + fill));
      Check(seen_.evict && seen_.evict_line == held[victim],
            "install " + std::to_string(fill) + " evicts the line of way " + std::to_string(victim));
      Check(Load(held[victim], 0).hit == false, "victim line gone");
      Check(WayOf(line) == victim, "install " + std::to_string(fill) + " placed in way " +
                                       std::to_string(victim));
      held[victim] = line;
      tree.Touch(victim);
    }
  }

  Vlgh_up_tb dut_;
  uint32_t seed_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  uint64_t checks_ = 0;
  int drain_idx_ = 0;
  Seen seen_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (argc > 1) seed = static_cast<uint32_t>(std::strtoul(argv[1], nullptr, 0));
  std::printf("Update pipe error-correction test\n");
  Bench bench(seed);
  return bench.Run();
}
