// ----------------------------------------------------------------------------
// sb_test.cpp
// Random store buffer unit test against a reference model
// ----------------------------------------------------------------------------

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vlgh_sb.h"
#include "lgh_tb_bits.h"
#include "verilated.h"

namespace {

using lgh::Bits;
using lgh::Packer;
using lgh::Unpacker;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr int kPipes       = 2;
constexpr int kCycles      = 30000;
constexpr int kDrainCycles = 2000;
constexpr int kBursts      = 400;
constexpr int kBurstCycles = 200;
constexpr int kWakeWindow  = 40;
constexpr int kLineBytes   = 64;
constexpr int kFullEntries = LGH_SB_N;
constexpr int kSqSbW       = 2 * (53 + 61 + 8 + 64) + 1;
constexpr int kFwdLtW      = 1 + 7 + 7 + 61 + 8;
constexpr int kFwdLmW      = 1 + 53;
constexpr int kFwdRspW     = 8 + 64 + 1 + 4 + 6;
constexpr int kDrainW      = 4 + 50 + 64 + 512;
constexpr uint64_t kAliasVa   = 0x2aaull;
constexpr uint64_t kCanonVa   = 0x155ull;
constexpr uint8_t  kWakeDrain = 6;
constexpr int      kUtagW     = 9;
constexpr uint64_t kUtagMask  = (1ull << kUtagW) - 1;
constexpr uint64_t kLineMask  = (1ull << 50) - 1;

// µtag hash of a virtual address: VA[47:12] folded by XOR into eight bits
uint64_t UtagHash(uint64_t va) {
  uint64_t hash = 0;
  for (int bit = 0; bit < 36; bit++) hash ^= ((va >> (12 + bit)) & 1) << (bit % 8);
  return hash;
}

// Valid µtag of the VA line that this bench gives every store of a PA line
uint64_t LineUtag(uint64_t line) { return (1ull << 8) | UtagHash((line ^ kCanonVa) << 6); }

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------

struct Store {
  uint64_t line = 0;
  unsigned word = 0;
  uint8_t  mask = 0;
  uint64_t data = 0;
  bool     pair_older = false;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle   = UINT64_MAX;
};

// One hand-off from the SQ: a store, or a pair of stores in one line
struct Offer {
  Store older;
  bool  pair = false;
  Store younger;
};

struct LineImage {
  uint8_t bytes[kLineBytes] = {};
};

struct Drain {
  unsigned idx = 0;
  uint64_t line = 0;
  uint64_t mask = 0;
  std::vector<uint8_t> data;
  uint64_t accept_cycle = 0;
  bool     cancelled = false;
};

struct Search {
  bool     valid = false;
  uint64_t line  = 0;
  bool     alias = false;
  unsigned word  = 0;
  uint8_t  mask  = 0;
  uint64_t cycle = 0;
};

Drain ReadDrain(const Bits& bits) {
  Unpacker unpacker(bits, kDrainW);
  Drain drain;
  drain.idx  = static_cast<unsigned>(unpacker.Take(4));
  drain.line = unpacker.Take(50);
  drain.mask = unpacker.Take(64);
  drain.data.resize(kLineBytes);
  for (int byte = kLineBytes - 1; byte >= 0; byte--) {
    drain.data[byte] = static_cast<uint8_t>(unpacker.Take(8));
  }
  return drain;
}

// ----------------------------------------------------------------------------
// Test bench
// ----------------------------------------------------------------------------

class Bench {
 public:
  explicit Bench(unsigned seed) : rng_(seed), dut_(new Vlgh_sb) {
    for (int line = 0; line < 5; line++) lines_.push_back((rng_() & 0xffffffffull) << 2);
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  int Run();

 private:
  bool Chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  unsigned Pick(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  [[noreturn]] void Fail(const std::string& what) {
    std::printf("sb_test: cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    std::exit(1);
  }
  void Reset();
  void Step();
  void Perform(const Drain& drain);
  bool Visible(const Store& store, uint64_t lt_cycle) const {
    return store.accept_cycle < lt_cycle &&
           (store.done_cycle == UINT64_MAX || store.done_cycle + 1 >= lt_cycle);
  }
  int Youngest(uint64_t line, unsigned word, unsigned byte, uint64_t lt_cycle,
               bool include_now) const;
  uint64_t FreshData();
  Store RandomStore(uint64_t line);
  Offer RandomOffer(uint64_t line);
  void Burst(unsigned count);
  void StepUntilEmpty(const std::string& what);
  void DrainRace();
  void FullBuffer();

  std::mt19937_64 rng_;
  Vlgh_sb*        dut_;
  uint64_t        cycle_ = 0;
  std::vector<uint64_t> lines_;

  // Every senior store in program order, and the number already performed
  std::vector<Store> stores_;
  size_t performed_ = 0;
  std::map<uint64_t, LineImage> memory_;
  std::map<uint64_t, LineImage> reference_;

  // Store or pair waiting at the SQ head
  bool     offer_valid_ = false;
  bool     draining_ = false;
  bool     hold_drains_ = false;
  uint64_t sequence_ = 0;
  Offer offer_;
  std::deque<Offer> burst_;

  // A pair offered to the line of the entry that is being presented for drain
  bool     race_armed_ = false;
  uint64_t race_line_ = 0;

  // Update pipe: drains by the cycle they entered U0
  std::deque<Drain> pipe_;
  std::map<uint64_t, bool> present_;

  // Ownership
  bool     own_pending_ = false;
  uint64_t own_done_cycle_ = 0;

  Search lt_[kPipes];

  uint64_t drains_ = 0, fails_ = 0, installs_ = 0, forwards_ = 0, replays_ = 0;
  uint64_t refusals_ = 0, fails_behind_ = 0;
  uint64_t bursts_ = 0, burst_stores_ = 0;
  uint64_t pairs_ = 0, pair_overlaps_ = 0, races_ = 0, races_taken_ = 0;
  uint64_t full_merges_ = 0, full_refusals_ = 0;
  uint64_t probes_ = 0, probes_this_head_ = 0;

  // A refusal met by a retirement in its own cycle, with later retirements held off
  uint64_t wake_from_ = 0, wake_due_ = 0;
  uint64_t retire_refusals_ = 0;
};

void Bench::Reset() {
  dut_->clk_i  = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  for (int i = 0; i < 2; i++) {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }
  dut_->rst_ni = 1;
  dut_->eval();
}

int Bench::Youngest(uint64_t line, unsigned word, unsigned byte, uint64_t lt_cycle,
                    bool include_now) const {
  for (int index = static_cast<int>(stores_.size()) - 1; index >= 0; index--) {
    const Store& store = stores_[index];
    // Stores are performed in order, so every older one is gone as well
    if (store.done_cycle != UINT64_MAX && store.done_cycle + 1 < lt_cycle) break;
    const bool visible =
        Visible(store, lt_cycle) || (include_now && store.accept_cycle == lt_cycle);
    if (visible && store.line == line && store.word == word && ((store.mask >> byte) & 1)) {
      return index;
    }
  }
  return -1;
}

// Write a drain into the memory image, then find the longest run of
// unperformed stores in program order that explains the new line image
void Bench::Perform(const Drain& drain) {
  LineImage& image = memory_[drain.line];
  for (int byte = 0; byte < kLineBytes; byte++) {
    if ((drain.mask >> byte) & 1) image.bytes[byte] = drain.data[byte];
  }
  size_t last = performed_;
  while (last < stores_.size() && stores_[last].line == drain.line &&
         stores_[last].accept_cycle < cycle_) {
    last++;
  }
  for (size_t count = last; count > performed_; count--) {
    uint64_t written = 0;
    for (size_t index = performed_; index < count; index++) {
      written |= static_cast<uint64_t>(stores_[index].mask) << (8 * stores_[index].word);
    }
    if (written != drain.mask) continue;
    if (stores_[count - 1].pair_older) continue;
    LineImage trial = reference_[drain.line];
    for (size_t index = performed_; index < count; index++) {
      const Store& store = stores_[index];
      for (int byte = 0; byte < 8; byte++) {
        if ((store.mask >> byte) & 1) {
          trial.bytes[store.word * 8 + byte] = (store.data >> (8 * byte)) & 0xff;
        }
      }
    }
    bool same = true;
    for (int byte = 0; byte < kLineBytes; byte++) {
      if (trial.bytes[byte] != image.bytes[byte]) same = false;
    }
    if (!same) continue;
    reference_[drain.line] = trial;
    for (size_t index = performed_; index < count; index++) stores_[index].done_cycle = cycle_;
    performed_ = count;
    return;
  }
  Fail("line image after a drain is not the next stores in program order");
}

void Bench::Step() {
  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  if (!offer_valid_ && !burst_.empty()) {
    offer_valid_ = true;
    offer_ = burst_.front();
    burst_.pop_front();
  } else if (!offer_valid_ && !draining_ && Chance(0.45)) {
    offer_valid_ = true;
    offer_ = RandomOffer(lines_[Pick(lines_.size())]);
  }

  // The drain offer depends on registered state alone, so it can be read
  // before the intake is driven
  bool race_now = false;
  if (race_armed_ && !offer_valid_) {
    dut_->clk_i = 0;
    dut_->eval();
    if (dut_->sb_up_drain_valid_o &&
        ReadDrain(lgh::Sample(dut_->sb_up_drain_o, kDrainW)).line == race_line_) {
      offer_valid_ = true;
      offer_ = RandomOffer(race_line_);
      offer_.pair = true;
      offer_.younger = RandomStore(race_line_);
      race_now = true;
      race_armed_ = false;
    }
  }

  {
    Bits bits(kSqSbW);
    Packer packer(&bits, kSqSbW);
    const Store& older = offer_.older;
    const Store& younger = offer_.younger;
    packer.Put(53, (older.line << 3) | older.word);
    packer.Put(61, ((older.line ^ kCanonVa) << 3) | older.word);
    packer.Put(8, older.mask);
    packer.Put(64, older.data);
    packer.Put(1, offer_.pair);
    packer.Put(53, offer_.pair ? ((younger.line << 3) | younger.word) : 0);
    packer.Put(61, offer_.pair ? (((younger.line ^ kCanonVa) << 3) | younger.word) : 0);
    packer.Put(8, offer_.pair ? younger.mask : 0);
    packer.Put(64, offer_.pair ? younger.data : 0);
    dut_->sq_sb_valid_i = offer_valid_;
    lgh::Drive(&dut_->sq_sb_i, bits);
  }

  Search lt[kPipes];
  {
    Bits bits(kPipes * kFwdLtW);
    for (int pipe = 0; pipe < kPipes; pipe++) {
      Search& search = lt[pipe];
      search.valid = Chance(0.6);
      search.line  = lines_[Pick(lines_.size())];
      search.alias = Chance(0.15);
      search.word  = Pick(8);
      search.mask  = static_cast<uint8_t>(rng_() | 1);
      search.cycle = cycle_;
      const uint64_t va_line = search.line ^ (search.alias ? kAliasVa : kCanonVa);
      Packer packer(&bits, (pipe + 1) * kFwdLtW);
      packer.Put(1, search.valid);
      packer.Put(7, Pick(128));
      packer.Put(7, Pick(128));
      packer.Put(61, (va_line << 3) | search.word);
      packer.Put(8, search.mask);
    }
    lgh::Drive(&dut_->lp_sb_fwd_lt_i, bits);
  }

  bool lm_valid[kPipes];
  {
    Bits bits(kPipes * kFwdLmW);
    for (int pipe = 0; pipe < kPipes; pipe++) {
      lm_valid[pipe] = lt_[pipe].valid && Chance(0.95);
      Packer packer(&bits, (pipe + 1) * kFwdLmW);
      packer.Put(1, lm_valid[pipe]);
      packer.Put(53, (lt_[pipe].line << 3) | lt_[pipe].word);
    }
    lgh::Drive(&dut_->lp_sb_fwd_lm_i, bits);
  }

  // Update pipe outcomes: U2 decides on the drain that entered U0 two
  // cycles ago, U4 writes the one that entered four cycles ago
  bool     fail_valid = false;
  unsigned fail_idx = 0;
  bool     fail_shared = false;
  bool     done_valid = false;
  unsigned done_idx = 0;
  bool     install_now = own_pending_ && cycle_ >= own_done_cycle_;
  Drain    done_drain;
  bool     done_is_drain = false;
  bool     cancel_now = false;

  for (auto& drain : pipe_) {
    if (drain.cancelled) continue;
    if (drain.accept_cycle + 2 == cycle_ && !present_[drain.line]) {
      fail_valid  = true;
      fail_idx    = drain.idx;
      fail_shared = Chance(0.5);
      drain.cancelled = true;
      for (auto& other : pipe_) {
        if (other.accept_cycle > drain.accept_cycle) other.cancelled = true;
        if (other.accept_cycle < drain.accept_cycle && !other.cancelled) fails_behind_++;
      }
      cancel_now = true;
      fails_++;
      break;
    }
  }
  for (auto& drain : pipe_) {
    if (!drain.cancelled && drain.accept_cycle + 4 == cycle_) {
      done_valid    = true;
      done_idx      = drain.idx;
      done_drain    = drain;
      done_is_drain = true;
    }
  }
  if (install_now && done_valid) install_now = false;
  if (install_now) {
    const Drain head = ReadDrain(lgh::Sample(dut_->sb_up_head_o, kDrainW));
    if (!dut_->sb_up_head_valid_o) Fail("install with no head");
    done_valid  = true;
    done_idx    = head.idx;
    done_drain  = head;
    own_pending_ = false;
    present_[head.line] = true;
    installs_++;
  }

  dut_->up_sb_fail_u2_i  = static_cast<uint8_t>((fail_valid << 5) | (fail_idx << 1) | fail_shared);
  dut_->up_sb_done_u4_i  = static_cast<uint8_t>((done_valid << 4) | done_idx);
  const bool drain_ready = Chance(0.7) && !install_now && !hold_drains_;
  dut_->up_sb_drain_ready_i = drain_ready;
  const bool mshr_ready  = Chance(0.5);
  dut_->mshr_sb_req_ready_i = mshr_ready;
  const bool probe_ready = Chance(0.6);
  dut_->up_sb_probe_ready_i = probe_ready;
  const bool retire      = Chance(0.1) && cycle_ >= wake_due_;
  dut_->mshr_sb_retire_valid_i = retire;

  dut_->clk_i = 0;
  dut_->eval();

  // --------------------------------------------------------------------------
  // Checks before the edge
  // --------------------------------------------------------------------------

  // The retirement of the refusal cycle must be enough to wake the head
  if (wake_due_ != 0 && cycle_ >= wake_from_) {
    if (dut_->sb_up_drain_valid_o || dut_->sb_mshr_req_valid_o) {
      wake_due_ = 0;
    } else if (cycle_ >= wake_due_) {
      Fail("refused head not woken by the retirement in its refusal cycle");
    }
  }

  if (done_valid) {
    Perform(done_drain);
    if (done_is_drain) drains_++;
  }

  {
    bool any_live = false;
    for (size_t index = 0; index < stores_.size(); index++) {
      if (stores_[index].accept_cycle < cycle_ &&
          (stores_[index].done_cycle == UINT64_MAX || stores_[index].done_cycle + 2 > cycle_)) {
        any_live = true;
      }
    }
    if (dut_->sb_sq_empty_o == any_live) Fail("sb_sq_empty_o");
  }

  const Bits rsp = lgh::Sample(dut_->sb_lp_fwd_lm_o, kPipes * kFwdRspW);
  for (int pipe = 0; pipe < kPipes; pipe++) {
    const Search& search = lt_[pipe];
    Unpacker unpacker(rsp, (pipe + 1) * kFwdRspW);
    const uint8_t  mask   = static_cast<uint8_t>(unpacker.Take(8));
    const uint64_t data   = unpacker.Take(64);
    const bool     replay = unpacker.Take(1);
    const uint8_t  wake   = static_cast<uint8_t>(unpacker.Take(4));
    if (!search.valid || !lm_valid[pipe]) {
      if (mask || replay) Fail("response without a search");
      continue;
    }
    bool covered = false;
    for (unsigned byte = 0; byte < 8; byte++) {
      if (((search.mask >> byte) & 1) &&
          Youngest(search.line, search.word, byte, search.cycle, false) >= 0) {
        covered = true;
      }
    }
    if (search.alias) {
      if (replay != covered) Fail("alias search replay " + std::to_string(replay));
      if (!replay && mask) Fail("alias search forwarded");
      if (replay && wake != kWakeDrain) Fail("replay cause");
      if (replay) replays_++;
      continue;
    }
    if (replay) Fail("replay on a plain search");
    for (unsigned byte = 0; byte < 8; byte++) {
      const bool wanted = (search.mask >> byte) & 1;
      const int older = wanted ? Youngest(search.line, search.word, byte, search.cycle, false) : -1;
      const int newer = wanted ? Youngest(search.line, search.word, byte, search.cycle, true) : -1;
      const bool got = (mask >> byte) & 1;
      if (got != (older >= 0)) Fail("forward mask byte " + std::to_string(byte));
      if (!got) continue;
      const uint8_t value = (data >> (8 * byte)) & 0xff;
      const uint8_t old_value = (stores_[older].data >> (8 * byte)) & 0xff;
      const uint8_t new_value = (stores_[newer].data >> (8 * byte)) & 0xff;
      if (value != old_value && value != new_value) {
        Fail("forward data byte " + std::to_string(byte));
      }
      forwards_++;
    }
  }

  // --------------------------------------------------------------------------
  // Handshakes at the edge
  // --------------------------------------------------------------------------

  if (race_now) {
    races_++;
    if (drain_ready) races_taken_++;
  }

  if (offer_valid_ && dut_->sb_sq_ready_o) {
    offer_.older.accept_cycle = cycle_;
    offer_.older.pair_older   = offer_.pair;
    stores_.push_back(offer_.older);
    if (offer_.pair) {
      offer_.younger.accept_cycle = cycle_;
      stores_.push_back(offer_.younger);
      pairs_++;
      if (offer_.older.word == offer_.younger.word && (offer_.older.mask & offer_.younger.mask)) {
        pair_overlaps_++;
      }
    }
    offer_valid_ = false;
  }

  if (dut_->sb_up_drain_valid_o && drain_ready) {
    Drain drain = ReadDrain(lgh::Sample(dut_->sb_up_drain_o, kDrainW));
    drain.accept_cycle = cycle_;
    drain.cancelled    = cancel_now;
    pipe_.push_back(drain);
  }
  while (!pipe_.empty() && pipe_.front().accept_cycle + 4 <= cycle_) pipe_.pop_front();

  if (dut_->sb_mshr_req_valid_o) {
    // sb_mshr_req_t: line, upgrade, head, utag
    const uint64_t request = dut_->sb_mshr_req_o;
    const uint64_t line = (request >> (kUtagW + 2)) & kLineMask;
    const bool head = (request >> kUtagW) & 1;
    if ((request & kUtagMask) != LineUtag(line)) Fail("ownership request without the µtag of its VA");
    if (!mshr_ready) {
      refusals_++;
      if (retire && wake_due_ == 0) {
        wake_from_ = cycle_ + 1;
        wake_due_  = cycle_ + kWakeWindow;
        retire_refusals_++;
      }
    } else if (head) {
      if (own_pending_) Fail("second head request");
      own_pending_ = true;
      own_done_cycle_ = cycle_ + 3 + Pick(8);
    } else {
      Fail("ownership request not for the head");
    }
  }

  // Probes go out only while the head waits, for lines the buffer holds,
  // and at most one for each of the eight entries behind the head
  if (dut_->sb_up_probe_valid_o) {
    if (dut_->sb_up_drain_valid_o) Fail("probe while a drain is presented");
    // pf_req_t: line, write, utag
    const uint64_t probe = dut_->sb_up_probe_o;
    const uint64_t line = (probe >> (kUtagW + 1)) & kLineMask;
    if (!((probe >> kUtagW) & 1)) Fail("probe that does not ask for ownership");
    if ((probe & kUtagMask) != LineUtag(line)) Fail("probe without the µtag of its VA");
    bool held = false;
    for (size_t index = performed_; index < stores_.size(); index++) {
      if (stores_[index].accept_cycle < cycle_ && stores_[index].line == line) held = true;
    }
    if (!held) Fail("probe for a line with no store in the buffer");
    if (probe_ready) {
      probes_++;
      if (++probes_this_head_ > 8) Fail("more than eight probes for one waiting head");
    }
  }
  if (done_valid) probes_this_head_ = 0;

  // Lines come and go
  if (!draining_ && Chance(0.04)) present_[lines_[Pick(lines_.size())]] = false;

  dut_->clk_i = 1;
  dut_->eval();
  cycle_++;
  for (int pipe = 0; pipe < kPipes; pipe++) lt_[pipe] = lt[pipe];
}

// Every byte position gets a value that no store within the last 256 has, so
// a line image names the stores that produced it
uint64_t Bench::FreshData() {
  uint64_t data = 0;
  for (int byte = 0; byte < 8; byte++) {
    data |= static_cast<uint64_t>((sequence_ * 7 + byte * 37) & 0xff) << (8 * byte);
  }
  sequence_++;
  return data;
}

Store Bench::RandomStore(uint64_t line) {
  Store store;
  store.line = line;
  store.word = Pick(8);
  const unsigned size = Pick(4);
  const unsigned offset = Pick(8) & ~((1u << size) - 1) & 7;
  store.mask = static_cast<uint8_t>((((1u << (1u << size)) - 1) << offset) & 0xff);
  store.data = FreshData();
  return store;
}

// A third of the offers are pairs, and a third of those write the same word
Offer Bench::RandomOffer(uint64_t line) {
  Offer offer;
  offer.older = RandomStore(line);
  offer.pair  = Chance(0.35);
  if (offer.pair) {
    offer.younger = RandomStore(line);
    if (Chance(0.35)) offer.younger.word = offer.older.word;
  }
  return offer;
}

void Bench::StepUntilEmpty(const std::string& what) {
  for (int i = 0; i < kDrainCycles && (offer_valid_ || !burst_.empty() || performed_ < stores_.size());
       i++) {
    Step();
  }
  if (offer_valid_ || !burst_.empty() || performed_ != stores_.size()) Fail(what + " not drained");
  for (int i = 0; i < 3; i++) Step();
}

// Stores and pairs to one line offered on consecutive cycles to an empty
// buffer must coalesce into its youngest entry and leave as exactly one drain
void Bench::Burst(unsigned count) {
  const uint64_t line = lines_[Pick(lines_.size())];
  size_t store_count = 0;
  for (unsigned offer = 0; offer < count; offer++) {
    Offer next;
    next.older = RandomStore(line);
    next.older.mask = static_cast<uint8_t>(rng_() | 1);
    next.pair = Chance(0.5);
    if (next.pair) {
      next.younger = RandomStore(line);
      next.younger.mask = static_cast<uint8_t>(rng_() | 1);
    }
    store_count += next.pair ? 2 : 1;
    burst_.push_back(next);
  }

  const uint64_t drains_before = drains_;
  const uint64_t first_accept  = cycle_;
  const size_t   stores_before = stores_.size();
  for (int i = 0; i < kBurstCycles && (!burst_.empty() || offer_valid_ || performed_ < stores_.size());
       i++) {
    Step();
  }
  if (!burst_.empty() || offer_valid_ || performed_ != stores_.size()) {
    Fail("burst of " + std::to_string(count) + " offers not drained");
  }
  if (stores_.size() != stores_before + store_count ||
      stores_.back().accept_cycle != first_accept + count - 1) {
    Fail("burst offers were not accepted on consecutive cycles");
  }
  if (drains_ - drains_before != 1) {
    Fail("burst of " + std::to_string(count) + " offers to one line left as " +
         std::to_string(drains_ - drains_before) + " drains");
  }
  bursts_++;
  burst_stores_ += store_count;
  for (int i = 0; i < 3; i++) Step();
}

// A single store to an empty buffer, then a pair to its line in the cycle
// that its entry is presented for drain. The pair must take a new entry.
void Bench::DrainRace() {
  const uint64_t line = lines_[Pick(lines_.size())];
  present_[line] = true;
  burst_.push_back(Offer{RandomStore(line), false, Store{}});
  Step();
  race_line_  = line;
  race_armed_ = true;
  for (int i = 0; i < kBurstCycles && race_armed_; i++) Step();
  if (race_armed_) Fail("entry of the race line never presented for drain");
  const uint64_t drains_before = drains_;
  StepUntilEmpty("drain race");
  if (drains_ - drains_before != 2) Fail("pair at a drain offer did not take its own entry");
}

// With every entry written and drains held, a pair to the youngest entry's
// line still merges and a pair to any other line waits
void Bench::FullBuffer() {
  const uint64_t first  = lines_[0];
  const uint64_t second = lines_[1];
  const uint64_t other  = lines_[2];
  for (auto& line : lines_) present_[line] = true;
  hold_drains_ = true;
  for (int entry = 0; entry < kFullEntries; entry++) {
    burst_.push_back(RandomOffer(entry % 2 ? second : first));
  }
  for (int i = 0; i < kBurstCycles && (!burst_.empty() || offer_valid_); i++) Step();
  if (!burst_.empty() || offer_valid_) Fail("buffer not filled");
  if (dut_->sb_sq_empty_o) Fail("full buffer reports empty");

  const uint64_t young = (kFullEntries - 1) % 2 ? second : first;
  burst_.push_back(RandomOffer(young));
  burst_.back().pair = true;
  burst_.back().younger = RandomStore(young);
  Step();
  if (offer_valid_) Fail("pair to the youngest line refused by a full buffer");
  full_merges_++;

  burst_.push_back(RandomOffer(other));
  burst_.back().pair = true;
  burst_.back().younger = RandomStore(other);
  for (int i = 0; i < 20; i++) {
    Step();
    if (!offer_valid_) Fail("pair to a new line accepted by a full buffer");
  }
  full_refusals_++;

  hold_drains_ = false;
  StepUntilEmpty("full buffer");
}

int Bench::Run() {
  Reset();
  if (!dut_->sb_sq_empty_o || dut_->sb_up_drain_valid_o || dut_->sb_mshr_req_valid_o) {
    Fail("outputs after reset");
  }
  for (int i = 0; i < kCycles; i++) Step();

  // The SQ goes quiet and every line stays present for the final drain. A
  // store already offered is still handed over, because valid is not withdrawn.
  draining_ = true;
  for (auto& line : lines_) present_[line] = true;
  for (int i = 0; i < kDrainCycles && (offer_valid_ || performed_ < stores_.size()); i++) Step();
  if (offer_valid_ || performed_ != stores_.size()) Fail("stores left in the buffer");

  for (int burst = 0; burst < kBursts; burst++) Burst(2 + Pick(7));

  draining_ = true;
  for (int race = 0; race < 100; race++) DrainRace();
  for (int fill = 0; fill < 20; fill++) FullBuffer();

  std::printf(
      "sb_test: %llu cycles, %zu stores, %llu drains, %llu fails, %llu installs, "
      "%llu fails behind older drains, %llu refusals, %llu forwarded bytes, "
      "%llu replays, %llu refusals with a retirement, %llu bursts of %llu stores coalesced, "
      "%llu probes, %llu pairs, %llu pairs overlapping, %llu pairs at a drain offer "
      "(%llu taken), %llu full-buffer merges and refusals\n",
      static_cast<unsigned long long>(cycle_), stores_.size(),
      static_cast<unsigned long long>(drains_), static_cast<unsigned long long>(fails_),
      static_cast<unsigned long long>(installs_), static_cast<unsigned long long>(fails_behind_),
      static_cast<unsigned long long>(refusals_), static_cast<unsigned long long>(forwards_),
      static_cast<unsigned long long>(replays_), static_cast<unsigned long long>(retire_refusals_),
      static_cast<unsigned long long>(bursts_), static_cast<unsigned long long>(burst_stores_),
      static_cast<unsigned long long>(probes_), static_cast<unsigned long long>(pairs_),
      static_cast<unsigned long long>(pair_overlaps_), static_cast<unsigned long long>(races_),
      static_cast<unsigned long long>(races_taken_),
      static_cast<unsigned long long>(full_merges_ + full_refusals_));

  // A run that never reaches these cases has checked little
  if (stores_.size() < 5000 || drains_ < 1000 || fails_ < 100 || installs_ < 50 ||
      fails_behind_ < 50 || refusals_ < 50 || forwards_ < 1000 ||
      replays_ < 100 || retire_refusals_ < 3 || probes_ < 100 || pairs_ < 1000 ||
      pair_overlaps_ < 100 || races_taken_ < 20 || full_refusals_ < 20) {
    Fail("too little activity");
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = argc > 1 ? static_cast<unsigned>(std::stoul(argv[1])) : 1;
  Bench bench(seed);
  const int result = bench.Run();
  std::printf("sb_test: seed %u %s\n", seed, result ? "FAILED" : "passed");
  return result;
}
