// ----------------------------------------------------------------------------
// dtlb_test.cpp
// Random DTLB unit test against a reference model
// ----------------------------------------------------------------------------

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "Vlgh_dtlb_tb.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

// Two load ports, then one store port per store pipe
#ifndef DTLB_STORE_PIPES
#define DTLB_STORE_PIPES 2
#endif
constexpr int kStoreFirst = 2;
constexpr int kPorts      = kStoreFirst + DTLB_STORE_PIPES;
constexpr int kPortsMax   = 4;
constexpr int kSlots      = 8;
constexpr int kEntries    = 48;
constexpr uint64_t kVpnMask = (1ull << 36) - 1;
constexpr uint64_t kPaMask  = (1ull << 56) - 1;

constexpr int kPageSize4K = 0;
constexpr int kPageSize2M = 1;
constexpr int kPageSize1G = 2;

constexpr int kResultOk          = 0;
constexpr int kResultPageFault   = 1;
constexpr int kResultAccessFault = 2;

constexpr int kPrivU = 0;
constexpr int kPrivS = 1;
constexpr int kPrivM = 3;

constexpr int kCauseLoadPage  = 13;
constexpr int kCauseStorePage = 15;

// PTE permission bits, packed d a g u x w r from the top
constexpr uint8_t kPermR = 1 << 0;
constexpr uint8_t kPermW = 1 << 1;
constexpr uint8_t kPermX = 1 << 2;
constexpr uint8_t kPermU = 1 << 3;
constexpr uint8_t kPermG = 1 << 4;
constexpr uint8_t kPermA = 1 << 5;
constexpr uint8_t kPermD = 1 << 6;

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------

struct Entry {
  uint64_t vpn;
  int size;
  uint32_t asid;
  uint64_t ppn;
  uint8_t perm;
};

struct Waiter {
  int port;
  uint64_t vpn;
  uint32_t asid;
  uint64_t cycle;
};

struct Slot {
  bool busy = false;
  bool sent = false;
  bool stale = false;
  bool foreign = false;
  uint64_t vpn = 0;
  uint32_t asid = 0;
  std::vector<Waiter> waiters;
};

struct Response {
  int slot;
  int result;
  int size;
  uint64_t ppn;
  uint8_t perm;
};

struct Wake {
  bool valid = false;
  bool stale = false;
  bool foreign = false;
  Response rsp{};
};

struct Context {
  int priv;
  bool sum;
  bool mxr;
  bool sv48;
  uint32_t asid;
};

uint64_t page_mask(int size) {
  if (size == kPageSize1G) return kVpnMask & ~0x3ffffull;
  if (size == kPageSize2M) return kVpnMask & ~0x1ffull;
  return kVpnMask;
}

// A page of the given size based at page holds vpn
bool page_holds(uint64_t page, int size, uint64_t vpn) {
  return ((page ^ vpn) & page_mask(size)) == 0;
}

bool is_global(const Entry& entry) { return (entry.perm & kPermG) != 0; }

uint64_t compose(uint64_t ppn, int size, uint64_t va) {
  uint64_t offset_mask = 0xfff;
  if (size == kPageSize2M) offset_mask = (1ull << 21) - 1;
  if (size == kPageSize1G) offset_mask = (1ull << 30) - 1;
  return (((ppn << 12) & ~offset_mask) | (va & offset_mask)) & kPaMask;
}

// Fault of a leaf under the privileged specification
bool leaf_faults(uint8_t perm, bool store, const Context& ctx) {
  bool readable = (perm & kPermR) || (ctx.mxr && (perm & kPermX));
  if (!(perm & kPermA)) return true;
  if (!readable) return true;
  if (store && (!(perm & kPermW) || !(perm & kPermD))) return true;
  if (ctx.priv == kPrivU && !(perm & kPermU)) return true;
  if (ctx.priv == kPrivS && (perm & kPermU) && !ctx.sum) return true;
  return false;
}

class Model {
 public:
  std::vector<Entry> entries;
  Slot slots[kSlots];
  Wake wake;
  bool sfence_last = false;

  void reset() {
    entries.clear();
    for (auto& slot : slots) slot = Slot();
    wake = Wake();
    sfence_last = false;
  }

  std::vector<const Entry*> lookup(uint64_t vpn, uint32_t asid) const {
    std::vector<const Entry*> found;
    for (const auto& entry : entries) {
      if (page_holds(entry.vpn, entry.size, vpn) && (is_global(entry) || entry.asid == asid)) {
        found.push_back(&entry);
      }
    }
    return found;
  }

  // Returns the sizes of the entries the install removed
  std::vector<int> install(const Entry& fresh) {
    std::vector<int> removed;
    std::vector<Entry> kept;
    for (const auto& entry : entries) {
      int larger = entry.size > fresh.size ? entry.size : fresh.size;
      bool same_space = is_global(entry) || is_global(fresh) || entry.asid == fresh.asid;
      bool overlaps = page_holds(entry.vpn, larger, fresh.vpn) ||
                      page_holds(fresh.vpn, larger, entry.vpn);
      if (same_space && overlaps) {
        removed.push_back(entry.size);
      } else {
        kept.push_back(entry);
      }
    }
    kept.push_back(fresh);
    entries = kept;
    return removed;
  }

  void fence(bool all_va, bool all_asid, uint64_t vpn, uint32_t asid, int& kept_global) {
    std::vector<Entry> kept;
    for (const auto& entry : entries) {
      bool va_match = all_va || page_holds(entry.vpn, entry.size, vpn);
      bool asid_match = all_asid || (!is_global(entry) && entry.asid == asid);
      if (va_match && asid_match) continue;
      if (va_match && !all_asid && is_global(entry)) kept_global++;
      kept.push_back(entry);
    }
    entries = kept;
  }
};

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

struct Phase {
  const char* name;
  bool exact;
  int cycles;
  double miss_rate;
  double response_rate;
  double ready_rate;
  double sfence_rate;
};

struct Coverage {
  const char* name;
  long count;
};

enum CoverId {
  kCovHit4K,
  kCovHit2M,
  kCovHit1G,
  kCovPermFault,
  kCovBypass,
  kCovJoin,
  kCovJoinSameCycle,
  kCovRefused,
  kCovStoreShared,
  kCovWalkerFault,
  kCovReadyStall,
  kCovOverlapInstall,
  kCovStaleSameCycle,
  kCovStaleAtBroadcast,
  kCovStaleInFlight,
  kCovFenceAll,
  kCovFenceVa,
  kCovFenceAsid,
  kCovFenceBoth,
  kCovGlobalKept,
  kCovModelEvicted,
  kCovStorePairSamePage,
  kCovFourMissesNearlyFull,
  kCovJoinAtResponse,
  kCovMissAtBroadcast,
  kCovCount
};

class Test {
 public:
  explicit Test(uint32_t seed) : rng_(seed) {
    const char* names[kCovCount] = {
        "hit 4 KiB",        "hit 2 MiB",         "hit 1 GiB",          "permission fault",
        "bare or M bypass", "join walking slot", "join same cycle",    "refused load miss",
        "store shares walk", "walker fault",     "walker not ready",   "install removes overlap",
        "stale same cycle", "fence at broadcast", "stale in flight",  "fence all",
        "fence by VA",      "fence by ASID",     "fence VA and ASID", "global kept",
        "entry evicted",    "store pair one page", "four misses, few free",
        "join at response", "miss at broadcast"};
    for (int id = 0; id < kCovCount; id++) cover_[id] = {names[id], 0};
    for (int size = 0; size < 3; size++) {
      for (int old_size = 0; old_size < 3; old_size++) overlap_pairs_[size][old_size] = 0;
    }
  }

  int run() {
    const Phase phases[] = {
        {"exact, fast walker", true, 40000, 0.25, 0.30, 0.7, 0.010},
        {"exact, slow walker", true, 40000, 0.45, 0.04, 0.5, 0.005},
        {"exact, walker burst", true, 20000, 0.30, 0.60, 0.9, 0.030},
        {"capacity, mixed", false, 60000, 0.35, 0.15, 0.7, 0.004},
        {"exact, walker nearly full", true, 30000, 0.70, 0.08, 0.6, 0.002},
    };
    for (const auto& phase : phases) {
      phase_ = &phase;
      reset_dut();
      for (int cycle = 0; cycle < phase.cycles && errors_ < 20; cycle++) step();
    }
    report();
    dut_.final();
    return errors_ == 0 ? 0 : 1;
  }

 private:
  std::mt19937_64 rng_;
  Vlgh_dtlb_tb dut_;
  Model model_;
  const Phase* phase_ = nullptr;
  Context ctx_{kPrivS, false, false, true, 1};
  bool quiet_next_ = true;
  std::vector<int> outstanding_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  Coverage cover_[kCovCount];
  long overlap_pairs_[3][3];

  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }

  uint64_t pick(uint64_t count) { return rng_() % count; }

  void fail(const std::string& what) {
    errors_++;
    std::printf("ERROR cycle %llu (%s): %s\n", static_cast<unsigned long long>(cycle_),
                phase_->name, what.c_str());
  }

  void expect(bool condition, const std::string& what) {
    if (!condition) fail(what);
  }

  // Pool of pages, small enough in the exact phases that the DTLB never fills
  uint64_t random_vpn() {
    uint64_t upper = phase_->exact ? 1 : 1 + pick(4);
    uint64_t middle = pick(phase_->exact ? 4 : 8);
    uint64_t lower = pick(phase_->exact ? 4 : 8);
    return (upper << 18) | (middle << 9) | lower;
  }

  uint32_t random_asid() { return 1 + static_cast<uint32_t>(pick(phase_->exact ? 2 : 3)); }

  uint8_t random_perm() {
    uint8_t perm = 0;
    if (chance(0.85)) perm |= kPermR;
    if (chance(0.60)) perm |= kPermW;
    if (chance(0.30)) perm |= kPermX;
    if (chance(0.40)) perm |= kPermU;
    if (chance(0.10)) perm |= kPermG;
    if (chance(0.90)) perm |= kPermA;
    if (chance(0.75)) perm |= kPermD;
    return perm;
  }

  void clock() {
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
    cycle_++;
  }

  void idle_inputs() {
    dut_.lookup_valid_i = 0;
    dut_.miss_valid_i = 0;
    dut_.rsp_valid_i = 0;
    dut_.sfence_valid_i = 0;
    dut_.req_ready_i = 0;
  }

  // The walker is reset with the block, so its queue empties too
  void reset_dut() {
    idle_inputs();
    dut_.clk_i = 0;
    dut_.rst_ni = 0;
    dut_.eval();
    for (int cycle = 0; cycle < 3; cycle++) {
      clock();
      expect(!dut_.req_valid_o && !dut_.wake_valid_o && !dut_.sfence_done_o,
             "outputs idle in reset");
    }
    dut_.rst_ni = 1;
    dut_.eval();
    model_.reset();
    outstanding_.clear();
    quiet_next_ = true;
  }

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  struct Stimulus {
    bool lookup_valid[kPortsMax];
    bool lookup_store[kPortsMax];
    uint64_t lookup_va[kPortsMax];
    bool miss_valid[kPortsMax];
    uint64_t miss_vpn[kPortsMax];
    bool ready;
    bool rsp_valid;
    Response rsp;
    bool sfence;
    bool sfence_all_va;
    bool sfence_all_asid;
    uint64_t sfence_vpn;
    uint32_t sfence_asid;
  };

  Stimulus make_stimulus() {
    Stimulus stim{};

    // The context changes only in a cycle without lookups or misses, as the
    // core port allows, and the DTLB sees it from the next cycle on
    bool quiet = quiet_next_ || chance(0.15);
    quiet_next_ = false;
    if (quiet) {
      uint64_t roll = pick(100);
      ctx_.priv = roll < 70 ? kPrivS : roll < 92 ? kPrivU : kPrivM;
      ctx_.sv48 = chance(0.93);
      ctx_.sum = chance(0.5);
      ctx_.mxr = chance(0.3);
      if (chance(0.13)) ctx_.asid = random_asid();
    }

    for (int port = 0; port < kPorts; port++) {
      stim.lookup_valid[port] = !quiet && chance(0.6);
      stim.lookup_store[port] = chance(0.5);
      uint64_t va = (random_vpn() << 12) | pick(4096);
      if (chance(0.05)) va |= rng_() << 48;
      stim.lookup_va[port] = va;
      stim.miss_valid[port] = !quiet && chance(phase_->miss_rate);
      stim.miss_vpn[port] = random_vpn();
    }

    // Pairs of misses to one page in one cycle
    if (chance(0.1)) stim.miss_vpn[1] = stim.miss_vpn[0];
    for (int port = kStoreFirst; port < kPorts; port++) {
      if (chance(0.1)) stim.miss_vpn[port] = stim.miss_vpn[pick(port)];
    }

    // A miss to the page whose walk is being broadcast
    if (model_.wake.valid && chance(0.3)) {
      stim.miss_vpn[pick(kPorts)] = model_.slots[model_.wake.rsp.slot].vpn;
    }

    stim.ready = chance(phase_->ready_rate);

    if (!outstanding_.empty() && chance(phase_->response_rate)) {
      size_t which = pick(outstanding_.size());
      stim.rsp_valid = true;
      stim.rsp.slot = outstanding_[which];
      outstanding_.erase(outstanding_.begin() + static_cast<long>(which));
      uint64_t result_roll = pick(100);
      stim.rsp.result = result_roll < 80   ? kResultOk
                        : result_roll < 92 ? kResultPageFault
                                           : kResultAccessFault;
      uint64_t size_roll = pick(100);
      stim.rsp.size = size_roll < 50 ? kPageSize4K : size_roll < 80 ? kPageSize2M : kPageSize1G;
      stim.rsp.ppn = rng_() & ((1ull << 44) - 1);
      stim.rsp.perm = random_perm();

      // A miss that joins the walk answered in this cycle
      if (chance(0.3)) stim.miss_vpn[pick(kPorts)] = model_.slots[stim.rsp.slot].vpn;
    }

    stim.sfence = chance(phase_->sfence_rate);
    stim.sfence_all_va = chance(0.5);
    stim.sfence_all_asid = chance(0.5);
    stim.sfence_vpn = random_vpn();
    stim.sfence_asid = random_asid();
    return stim;
  }

  void drive(const Stimulus& stim) {
    dut_.ctx_priv_i = static_cast<uint8_t>(ctx_.priv);
    dut_.ctx_sum_i = ctx_.sum;
    dut_.ctx_mxr_i = ctx_.mxr;
    dut_.ctx_sv48_i = ctx_.sv48;
    dut_.ctx_asid_i = static_cast<uint16_t>(ctx_.asid);

    uint8_t lookup_valid = 0;
    uint8_t lookup_store = 0;
    uint8_t miss_valid = 0;
    for (int port = 0; port < kPorts; port++) {
      lookup_valid |= static_cast<uint8_t>(stim.lookup_valid[port] << port);
      lookup_store |= static_cast<uint8_t>(stim.lookup_store[port] << port);
      miss_valid |= static_cast<uint8_t>(stim.miss_valid[port] << port);
    }
    dut_.lookup_valid_i = lookup_valid;
    dut_.lookup_store_i = lookup_store;
    dut_.lookup_va0_i = stim.lookup_va[0];
    dut_.lookup_va1_i = stim.lookup_va[1];
    dut_.lookup_va2_i = stim.lookup_va[2];
    dut_.lookup_va3_i = stim.lookup_va[3];
    dut_.miss_valid_i = miss_valid;
    dut_.miss_vpn0_i = stim.miss_vpn[0];
    dut_.miss_vpn1_i = stim.miss_vpn[1];
    dut_.miss_vpn2_i = stim.miss_vpn[2];
    dut_.miss_vpn3_i = stim.miss_vpn[3];

    dut_.req_ready_i = stim.ready;
    dut_.rsp_valid_i = stim.rsp_valid;
    dut_.rsp_slot_i = static_cast<uint8_t>(stim.rsp.slot);
    dut_.rsp_result_i = static_cast<uint8_t>(stim.rsp.result);
    dut_.rsp_size_i = static_cast<uint8_t>(stim.rsp.size);
    dut_.rsp_ppn_i = stim.rsp.ppn;
    dut_.rsp_perm_i = stim.rsp.perm;

    dut_.sfence_valid_i = stim.sfence;
    dut_.sfence_all_va_i = stim.sfence_all_va;
    dut_.sfence_all_asid_i = stim.sfence_all_asid;
    dut_.sfence_vpn_i = stim.sfence_vpn;
    dut_.sfence_asid_i = static_cast<uint16_t>(stim.sfence_asid);
    dut_.eval();
  }

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  void check_lookups(const Stimulus& stim) {
    const uint64_t pa_out[kPortsMax] = {dut_.result_pa0_o, dut_.result_pa1_o, dut_.result_pa2_o,
                                        dut_.result_pa3_o};
    const uint64_t tval_out[kPortsMax] = {dut_.result_tval0_o, dut_.result_tval1_o,
                                          dut_.result_tval2_o, dut_.result_tval3_o};
    bool translate = ctx_.sv48 && ctx_.priv != kPrivM;

    for (int port = 0; port < kPortsMax; port++) {
      bool hit = (dut_.result_hit_o >> port) & 1;
      bool miss = (dut_.result_miss_o >> port) & 1;
      bool exc = (dut_.result_exc_o >> port) & 1;
      int cause = (dut_.result_cause_o >> (4 * port)) & 0xf;
      uint64_t va = stim.lookup_va[port];
      std::string where = "lookup port " + std::to_string(port);

      if (!stim.lookup_valid[port]) {
        expect(!hit && !miss && !exc, where + ": result without a lookup");
        continue;
      }

      if (!translate) {
        cover_[kCovBypass].count++;
        expect(hit && !miss && !exc, where + ": bypass is a hit without fault");
        expect(pa_out[port] == (va & kPaMask), where + ": bypass PA");
        continue;
      }

      uint64_t vpn = (va >> 12) & kVpnMask;
      auto found = model_.lookup(vpn, ctx_.asid);
      if (found.size() > 1) {
        fail(where + ": model holds overlapping entries");
        continue;
      }

      if (found.empty()) {
        expect(!hit && miss && !exc, where + ": expected a miss");
        continue;
      }

      if (!hit && !phase_->exact) {
        cover_[kCovModelEvicted].count++;
        expect(miss && !exc, where + ": evicted entry must miss cleanly");
        continue;
      }

      const Entry& entry = *found[0];
      bool fault = leaf_faults(entry.perm, stim.lookup_store[port], ctx_);
      cover_[kCovHit4K + entry.size].count++;
      if (fault) cover_[kCovPermFault].count++;
      expect(hit && !miss, where + ": expected a hit");
      expect(pa_out[port] == compose(entry.ppn, entry.size, va), where + ": PA");
      expect(exc == fault, where + ": permission fault");
      if (fault) {
        int want = stim.lookup_store[port] ? kCauseStorePage : kCauseLoadPage;
        expect(cause == want, where + ": fault cause");
        expect(tval_out[port] == va, where + ": fault tval");
      }
    }
  }

  // Grants are checked for legality, then the model follows the choice made
  struct Grants {
    bool allocated[kSlots];
    bool shared[kSlots];
    uint64_t vpn[kSlots];
    std::vector<std::pair<int, Waiter>> waiters;
  };

  Grants check_grants(const Stimulus& stim) {
    Grants grants{};
    int fresh[kPortsMax];
    int broadcast = model_.wake.valid ? model_.wake.rsp.slot : -1;

    // Four misses to four pages with fewer free slots than misses
    int free_slots = 0;
    for (const auto& slot : model_.slots) free_slots += slot.busy ? 0 : 1;
    bool distinct = kPorts == 4;
    for (int port = 0; port < kPorts; port++) {
      distinct = distinct && stim.miss_valid[port];
      for (int lower = 0; lower < port; lower++) {
        distinct = distinct && stim.miss_vpn[lower] != stim.miss_vpn[port];
      }
    }
    if (distinct && free_slots > 0 && free_slots < kPorts) {
      cover_[kCovFourMissesNearlyFull].count++;
    }

    for (int port = 0; port < kPortsMax; port++) {
      fresh[port] = -1;
      bool granted = (dut_.miss_granted_o >> port) & 1;
      int slot = (dut_.miss_slot_o >> (3 * port)) & 0x7;
      std::string where = "miss port " + std::to_string(port);

      if (!stim.miss_valid[port]) {
        expect(!granted, where + ": grant without a miss");
        continue;
      }

      uint64_t vpn = stim.miss_vpn[port];
      bool joinable[kSlots] = {};
      bool any_joinable = false;
      bool same_cycle = false;
      for (int other = 0; other < kSlots; other++) {
        const Slot& candidate = model_.slots[other];
        if (candidate.busy && !candidate.stale && other != broadcast && candidate.vpn == vpn &&
            candidate.asid == ctx_.asid) {
          joinable[other] = any_joinable = true;
        }
      }
      for (int lower = 0; lower < port; lower++) {
        if (fresh[lower] >= 0 && stim.miss_vpn[lower] == vpn) {
          joinable[fresh[lower]] = any_joinable = same_cycle = true;
        }
      }

      bool any_free = false;
      for (int other = 0; other < kSlots; other++) {
        if (!model_.slots[other].busy && !grants.allocated[other]) any_free = true;
      }

      Waiter waiter{port, vpn, ctx_.asid, cycle_};

      if (any_joinable) {
        expect(granted && joinable[slot], where + ": must join the walk of its page");
        cover_[same_cycle && joinable[slot] ? kCovJoinSameCycle : kCovJoin].count++;
      } else if (any_free) {
        expect(granted, where + ": refused with a slot free");
        expect(!model_.slots[slot].busy && !grants.allocated[slot],
               where + ": allocated a busy slot");
        grants.allocated[slot] = true;
        grants.vpn[slot] = vpn;
        fresh[port] = slot;
      } else if (port >= kStoreFirst) {
        expect(granted, where + ": store miss refused");
        expect(slot != broadcast, where + ": store joined the broadcasting slot");
        grants.shared[slot] = true;
        cover_[kCovStoreShared].count++;
      } else {
        expect(!granted, where + ": granted with no slot free");
        cover_[kCovRefused].count++;
        continue;
      }

      expect(slot != broadcast, where + ": granted the slot being broadcast");
      if (broadcast >= 0 && model_.slots[broadcast].vpn == vpn) {
        cover_[kCovMissAtBroadcast].count++;
      }
      if (stim.rsp_valid && stim.rsp.slot == slot) cover_[kCovJoinAtResponse].count++;
      grants.waiters.push_back({slot, waiter});
    }

    // Both store pipes miss on one page
    if (kPorts == 4 && stim.miss_valid[2] && stim.miss_valid[3] &&
        stim.miss_vpn[2] == stim.miss_vpn[3]) {
      int slot2 = (dut_.miss_slot_o >> 6) & 0x7;
      int slot3 = (dut_.miss_slot_o >> 9) & 0x7;
      expect(slot2 == slot3, "store misses to one page given two slots");
      cover_[kCovStorePairSamePage].count++;
    }
    return grants;
  }

  bool check_request(const Stimulus& stim) {
    bool pending = false;
    for (const auto& slot : model_.slots) pending |= slot.busy && !slot.sent;
    expect(dut_.req_valid_o == pending, "walker request valid");
    if (!dut_.req_valid_o) return false;

    const Slot& slot = model_.slots[dut_.req_slot_o];
    expect(slot.busy && !slot.sent, "request for a slot not waiting to be sent");
    expect(dut_.req_vpn_o == slot.vpn && dut_.req_asid_o == slot.asid, "request key");
    if (!stim.ready) cover_[kCovReadyStall].count++;
    return stim.ready;
  }

  void check_wake(const Stimulus& stim) {
    const Wake& wake = model_.wake;
    expect(dut_.wake_valid_o == wake.valid, "wake valid");
    expect(dut_.sfence_done_o == model_.sfence_last, "SFENCE.VMA done one cycle later");
    if (!wake.valid || !dut_.wake_valid_o) return;

    bool xlat_valid = !wake.stale && !wake.foreign && !stim.sfence;
    expect(dut_.wake_slot_o == wake.rsp.slot, "wake slot");
    expect(dut_.wake_xlat_valid_o == xlat_valid, "wake translation valid");
    expect(dut_.wake_result_o == wake.rsp.result && dut_.wake_size_o == wake.rsp.size &&
               dut_.wake_ppn_o == wake.rsp.ppn && dut_.wake_perm_o == wake.rsp.perm,
           "wake payload");

    // A waiter may only take a translation of its own page
    const Slot& slot = model_.slots[wake.rsp.slot];
    for (const auto& waiter : slot.waiters) {
      expect(waiter.cycle < cycle_, "waiter woken in its grant cycle");
      if (xlat_valid) {
        expect(waiter.vpn == slot.vpn && waiter.asid == slot.asid,
               "waiter given the translation of another page");
      }
    }
    if (wake.stale && !stim.sfence) cover_[kCovStaleInFlight].count++;
    if (stim.sfence) cover_[kCovStaleAtBroadcast].count++;
    if (wake.rsp.result != kResultOk) cover_[kCovWalkerFault].count++;
  }

  // --------------------------------------------------------------------------
  // Model update at the clock edge
  // --------------------------------------------------------------------------

  void update(const Stimulus& stim, const Grants& grants, bool accepted) {
    Wake next_wake;

    // Broadcast of the previous response
    if (model_.wake.valid) {
      const Wake& wake = model_.wake;
      Slot& slot = model_.slots[wake.rsp.slot];
      if (wake.rsp.result == kResultOk && !wake.stale && !stim.sfence) {
        Entry entry{slot.vpn, wake.rsp.size, slot.asid, wake.rsp.ppn, wake.rsp.perm};
        for (int old_size : model_.install(entry)) {
          cover_[kCovOverlapInstall].count++;
          overlap_pairs_[entry.size][old_size]++;
        }
        if (phase_->exact && model_.entries.size() > static_cast<size_t>(kEntries)) {
          fail("exact phase exceeded the DTLB size");
        }
      }
      slot = Slot();
    }

    // Response captured this cycle
    if (stim.rsp_valid) {
      const Slot& slot = model_.slots[stim.rsp.slot];
      expect(slot.busy && slot.sent, "testbench answered an idle slot");
      next_wake.valid = true;
      next_wake.rsp = stim.rsp;
      next_wake.stale = slot.stale || stim.sfence;
      next_wake.foreign = slot.foreign || grants.shared[stim.rsp.slot];
      if (stim.sfence && !slot.stale) cover_[kCovStaleSameCycle].count++;
    }

    // Request accepted
    if (accepted) {
      model_.slots[dut_.req_slot_o].sent = true;
      outstanding_.push_back(dut_.req_slot_o);
    }

    // New walks, joins and shared walks
    for (int index = 0; index < kSlots; index++) {
      if (grants.allocated[index]) {
        Slot& slot = model_.slots[index];
        slot = Slot();
        slot.busy = true;
        slot.vpn = grants.vpn[index];
        slot.asid = ctx_.asid;
      }
      if (grants.shared[index]) model_.slots[index].foreign = true;
    }
    for (const auto& [index, waiter] : grants.waiters) {
      model_.slots[index].waiters.push_back(waiter);
    }

    // SFENCE.VMA
    if (stim.sfence) {
      int kept_global = 0;
      model_.fence(stim.sfence_all_va, stim.sfence_all_asid, stim.sfence_vpn, stim.sfence_asid,
                   kept_global);
      if (kept_global > 0) cover_[kCovGlobalKept].count++;
      cover_[kCovFenceAll + (stim.sfence_all_va ? 0 : 1) + (stim.sfence_all_asid ? 0 : 2)]
          .count++;
      for (auto& slot : model_.slots) {
        if (slot.busy) slot.stale = true;
      }
    }

    model_.wake = next_wake;
    model_.sfence_last = stim.sfence;
  }

  void step() {
    Stimulus stim = make_stimulus();
    drive(stim);
    check_lookups(stim);
    Grants grants = check_grants(stim);
    bool accepted = check_request(stim);
    check_wake(stim);
    update(stim, grants, accepted);
    clock();
  }

  void report() {
    int holes = 0;
    for (const auto& cover : cover_) {
      std::string name = cover.name;
      bool needed = name != "entry evicted" &&
                    (kPorts == 4 || (name != "store pair one page" && name != "four misses, few free"));
      std::printf("  %-26s %8ld\n", cover.name, cover.count);
      if (cover.count == 0 && needed) {
        std::printf("ERROR coverage hole: %s\n", cover.name);
        holes++;
      }
    }
    const char* sizes[3] = {"4 KiB", "2 MiB", "1 GiB"};
    for (int size = 0; size < 3; size++) {
      for (int old_size = 0; old_size < 3; old_size++) {
        std::printf("  %s install over %s %8ld\n", sizes[size], sizes[old_size],
                    overlap_pairs_[size][old_size]);
        if (overlap_pairs_[size][old_size] == 0) {
          std::printf("ERROR coverage hole: overlap %s over %s\n", sizes[size], sizes[old_size]);
          holes++;
        }
      }
    }
    errors_ += holes;
    std::printf("%s: %llu cycles, %d errors\n", errors_ == 0 ? "PASS" : "FAIL",
                static_cast<unsigned long long>(cycle_), errors_);
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (argc > 1) seed = static_cast<uint32_t>(std::strtoul(argv[1], nullptr, 0));
  std::printf("DTLB unit test, %d store pipes, seed %u\n", DTLB_STORE_PIPES, seed);
  Test test(seed);
  return test.run();
}
