// ----------------------------------------------------------------------------
// sq_test.cpp
// Store queue forwarding and hand-off against a byte model
// ----------------------------------------------------------------------------

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vlgh_sq_tb.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr unsigned kEntries     = 48;
constexpr unsigned kSlots       = 4;
constexpr unsigned kPipes       = 2;
constexpr unsigned kStorePipes  = 2;
#ifdef SQ_ONE_PIPE
constexpr bool     kTwoPipes    = false;
#else
constexpr bool     kTwoPipes    = true;
#endif
constexpr unsigned kWalkSlots   = 8;
constexpr unsigned kCycles      = 40000;
constexpr unsigned kWords       = 6;
constexpr unsigned kAllWords    = 9;
constexpr uint64_t kVaBase      = 0x0000'1234'5670'0000ull;
constexpr uint64_t kPaBase      = 0x0000'0089'abc0'0000ull;
constexpr uint64_t kPpnMask     = (1ull << 44) - 1;

// Valid µtag of a VA: VA[47:12] folded by XOR into eight bits
uint64_t AmoUtag(uint64_t va) {
  uint64_t hash = 0;
  for (int bit = 0; bit < 36; bit++) hash ^= ((va >> (12 + bit)) & 1) << (bit % 8);
  return (1ull << 8) | hash;
}

enum Op : uint8_t { kLoad = 0, kStore = 1, kAmo = 2, kFence = 5, kSfence = 6, kCasOperand = 7 };
constexpr unsigned kAmoCas  = 9;
constexpr unsigned kSizeQ   = 4;
enum Wake : uint8_t { kWakeNext = 0, kWakeStoreData = 4, kWakeDrain = 6, kWakeOrder = 8 };

// Words are counted from kVaBase and kPaBase, and stores take words 0 to 5.
// Translation keeps the page offset, so a synonym sits at the same offset in
// another VA page. Loads also read word 7, a synonym of word 0, and word 8, a
// synonym of word 6, which holds only second halves of stores that start in
// word 5, so the PA confirm must catch both.
constexpr uint64_t kPageWords = 512;
constexpr std::array<uint64_t, kAllWords> kVaWordOf = {0, 1, 2, 3, 4, 5, 6, kPageWords, kPageWords + 6};

uint64_t PaWordOf(uint64_t va_word) { return va_word >= kPageWords ? va_word - kPageWords : va_word; }

// A far store moves by whole pages, outside every word above
constexpr uint64_t kFarBytes = 0x10'0000;

// ----------------------------------------------------------------------------
// Positions
// ----------------------------------------------------------------------------

struct Pos {
  bool     wrap = false;
  unsigned idx  = 0;

  unsigned Raw() const { return (wrap ? 64u : 0u) | idx; }
  bool operator==(const Pos& other) const { return wrap == other.wrap && idx == other.idx; }
  bool operator!=(const Pos& other) const { return !(*this == other); }
  Pos Add(unsigned count) const {
    Pos next = *this;
    next.idx += count;
    if (next.idx >= kEntries) {
      next.idx -= kEntries;
      next.wrap = !next.wrap;
    }
    return next;
  }
  Pos Back() const {
    Pos prev = *this;
    if (prev.idx == 0) {
      prev.idx  = kEntries - 1;
      prev.wrap = !prev.wrap;
    } else {
      prev.idx--;
    }
    return prev;
  }
};

bool Older(const Pos& a, const Pos& b) { return a.wrap == b.wrap ? a.idx < b.idx : a.idx > b.idx; }

unsigned Distance(const Pos& younger, const Pos& older) {
  return younger.wrap == older.wrap ? younger.idx - older.idx : younger.idx + kEntries - older.idx;
}

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------

struct Entry {
  bool     valid      = false;
  Pos      pos;
  uint8_t  op         = kLoad;
  uint8_t  amo        = 0;
  bool     cas        = false;
  unsigned operands   = 0;
  uint8_t  rob        = 0;
  unsigned lq_younger = 0;
  bool     sfence_va   = false;
  bool     sfence_asid = false;
  bool     addr_known = false;
  bool     parked     = false;
  bool     held       = false;
  bool     waiting    = false;
  bool     pending    = false;
  bool     replayed   = false;
  unsigned walk       = 0;
  bool     xlat_valid = false;
  uint64_t ppn        = 0;
  uint64_t va         = 0;
  unsigned size       = 0;
  uint64_t pa         = 0;
  uint8_t  mask       = 0;
  bool     data_known = false;
  uint64_t data       = 0;
  bool     split      = false;
  bool     two_pass   = false;
  bool     second     = false;
  uint64_t pa2        = 0;
  uint8_t  mask2      = 0;
  bool     late_data  = false;
};

// Stores and atomics take part in forwarding; SFENCE.VMA uses its address and
// data only when its operands are named. The operand entries of an AMOCAS
// hold data alone.
bool Forwards(uint8_t op) { return op == kStore || op == kAmo; }
bool NeedsAddr(const Entry& entry) { return Forwards(entry.op) || (entry.op == kSfence && entry.sfence_va); }
bool NeedsData(const Entry& entry) {
  return Forwards(entry.op) || entry.op == kCasOperand || (entry.op == kSfence && entry.sfence_asid);
}
bool Quad(const Entry& entry) { return entry.op == kAmo && entry.size == kSizeQ; }
unsigned Span(const Entry& entry) { return entry.cas ? 1 + entry.operands : 1; }

// Byte i of the data sits in lane (offset + i) mod 8, for both halves
uint8_t ByteLane(const Entry& entry, unsigned lane) {
  const unsigned offset = entry.va & 7;
  return static_cast<uint8_t>(entry.data >> (8 * ((lane - offset) & 7)));
}

// Store address written in SM by one store pipe
struct AddrWrite {
  bool     valid   = false;
  unsigned idx     = 0;
  bool     again   = false;
  unsigned size    = 0;
  uint64_t va      = 0;
  uint64_t pa      = 0;
  uint8_t  mask    = 0;
  uint8_t  mask2   = 0;
  bool     split   = false;
  bool     two     = false;
  bool     second  = false;
  bool     park    = false;
  bool     hold    = false;
  bool     pending = false;
  uint64_t pa2     = 0;
  unsigned walk    = 0;
};

// Store data written by one port
struct DataWrite {
  bool     valid = false;
  unsigned idx   = 0;
  uint64_t data  = 0;
};

// One load in LT, with the answer the rule gives from the entries it saw
struct Search {
  bool                    valid    = false;
  bool                    skip     = false;
  Pos                     sq_older;
  uint64_t                va_word  = 0;
  uint64_t                pa_word  = 0;
  uint8_t                 mask     = 0;
  std::array<int, 8>      pick{};
  bool                    disagree = false;
  std::vector<unsigned>   atomics;
};

// Reports expected on the ordering completion port
struct Report {
  uint8_t  rob     = 0;
  Pos      pos;
  uint64_t data    = 0;
  bool     refetch = false;
};

struct Counters {
  unsigned checks     = 0;
  unsigned forwarded  = 0;
  unsigned multi      = 0;
  unsigned store_data = 0;
  unsigned next       = 0;
  unsigned drain      = 0;
  unsigned handoffs   = 0;
  unsigned fences     = 0;
  unsigned amos       = 0;
  unsigned sfences    = 0;
  unsigned order      = 0;
  unsigned replays    = 0;
  unsigned flushes    = 0;
  unsigned full       = 0;
  unsigned second_forwarded = 0;
  unsigned split_handoffs   = 0;
  unsigned second_replays   = 0;
  unsigned hold_releases    = 0;
  unsigned cas_words        = 0;
  unsigned cas_quads        = 0;
  unsigned operand_reports  = 0;
  unsigned late_group_data  = 0;
  unsigned quad_replays     = 0;
  unsigned group_full       = 0;
  unsigned two_addr_writes  = 0;
  unsigned two_data_writes  = 0;
  unsigned far_stores       = 0;
  unsigned pairs            = 0;
  unsigned pair_overlaps    = 0;
  unsigned refused_commit   = 0;
  unsigned refused_op       = 0;
  unsigned refused_split    = 0;
  unsigned refused_data     = 0;
  unsigned refused_pa_line  = 0;
  unsigned refused_va_line  = 0;
};

class Test {
 public:
  explicit Test(unsigned seed) : rng_(seed), seed_(seed) { dut_.reset(new Vlgh_sq_tb); }

  int Run();

 private:
  bool Chance(unsigned percent) { return rng_() % 100 < percent; }
  unsigned Pick(unsigned limit) { return limit ? rng_() % limit : 0; }
  void Fail(const char* what, uint64_t got, uint64_t expected);
  void Tick();
  void Cycle(unsigned cycle);
  Search StartSearch(uint64_t va_word, uint64_t pa_word, uint8_t mask, Pos sq_older) const;
  void CheckSearch(unsigned pipe, const Search& search, const std::array<DataWrite, kStorePipes>& data_ports);
  AddrWrite PickWrite(const std::vector<unsigned>& candidates);
  void ApplyWrite(const AddrWrite& wr, bool wake_valid, unsigned wake_slot, bool wake_xlat, uint64_t wake_ppn);
  bool CheckPair(const Entry& head, bool expect_sb);
  bool Paired() const;

  std::unique_ptr<Vlgh_sq_tb> dut_;
  std::mt19937                rng_;
  unsigned                    seed_;
  unsigned                    errors_ = 0;
  unsigned                    cycle_  = 0;
  Counters                    count_;

  std::array<Entry, kEntries> entry_{};
  Pos                         head_;
  Pos                         tail_;
  Pos                         commit_;
  uint8_t                     rob_next_ = 0;

  // Registered outputs expected in the next cycle, then the reports of
  // operand entries, one a cycle, and the operand port
  bool     ord_done_valid_ = false;
  Report   ord_done_;
  std::deque<Report> operand_reports_;
  std::deque<std::pair<unsigned, uint64_t>> operand_port_;
  bool     sfence_wait_    = false;
  unsigned sfence_delay_   = 0;
  bool     amo_wait_       = false;
  bool     sb_empty_       = true;
  unsigned amo_delay_      = 0;
  bool     replay_valid_   = false;
  unsigned replay_idx_     = 0;
  bool     head_half_      = false;

  std::array<Search, kPipes> in_lm_{};
};

void Test::Fail(const char* what, uint64_t got, uint64_t expected) {
  if (errors_ < 20) {
    std::printf("seed %u cycle %u: %s got %llx expected %llx\n", seed_, cycle_, what,
                static_cast<unsigned long long>(got), static_cast<unsigned long long>(expected));
  }
  errors_++;
}

void Test::Tick() {
  dut_->clk_i = 1;
  dut_->eval();
  dut_->clk_i = 0;
  dut_->eval();
}

// Per byte, the youngest store older than sq_older whose address covers it
Search Test::StartSearch(uint64_t va_word, uint64_t pa_word, uint8_t mask, Pos sq_older) const {
  Search search;
  search.valid    = true;
  search.sq_older = sq_older;
  search.va_word  = va_word;
  search.pa_word  = pa_word;
  search.mask     = mask;
  search.pick.fill(-1);
  for (unsigned distance = 0; distance < Distance(sq_older, head_); distance++) {
    const Entry& entry = entry_[head_.Add(distance).idx];
    if (!entry.valid || !Forwards(entry.op) || !entry.addr_known) continue;
    // A 16-byte atomic is tested with the half of its mask that the load's
    // address bit 3 picks, and matched on PA[55:4]
    if (entry.op == kAmo) {
      const uint8_t half     = (Quad(entry) && (va_word & 1)) ? entry.mask2 : entry.mask;
      const bool    pa_match = Quad(entry) ? (entry.pa >> 4) == (pa_word >> 1) : (entry.pa >> 3) == pa_word;
      if ((half & mask) != 0 && pa_match) {
        search.atomics.push_back(entry.pos.idx);
      }
      continue;
    }
    if ((entry.mask & mask) == 0) continue;
    const bool va_match = (entry.va >> 3) == va_word;
    const bool pa_match = (entry.pa >> 3) == pa_word;
    if (va_match != pa_match) search.disagree = true;
  }

  // Second halves, checked the same way on the word after the store's own
  for (unsigned distance = 0; distance < Distance(sq_older, head_); distance++) {
    const Entry& entry = entry_[head_.Add(distance).idx];
    if (!entry.valid || entry.op != kStore || !entry.addr_known || !entry.split) continue;
    if ((entry.mask2 & mask) == 0) continue;
    const bool va_match = (entry.va >> 3) + 1 == va_word;
    const bool pa_match = entry.pa2 == pa_word;
    if (va_match != pa_match) search.disagree = true;
  }
  // Per byte, the youngest store that covers it with either half
  for (unsigned distance = 0; distance < Distance(sq_older, head_); distance++) {
    const Entry& entry = entry_[head_.Add(distance).idx];
    if (!entry.valid || entry.op != kStore || !entry.addr_known) continue;
    for (unsigned lane = 0; lane < 8; lane++) {
      const bool first  = (entry.va >> 3) == va_word && ((entry.mask >> lane) & 1);
      const bool second = entry.split && (entry.va >> 3) + 1 == va_word && ((entry.mask2 >> lane) & 1);
      if ((first || second) && ((mask >> lane) & 1)) search.pick[lane] = static_cast<int>(entry.pos.idx);
    }
  }
  return search;
}

void Test::CheckSearch(unsigned pipe, const Search& search, const std::array<DataWrite, kStorePipes>& data_ports) {
  const bool     replay = pipe ? dut_->rsp1_replay_o : dut_->rsp0_replay_o;
  const unsigned wake   = pipe ? dut_->rsp1_wake_o : dut_->rsp0_wake_o;
  const unsigned tag    = pipe ? dut_->rsp1_tag_o : dut_->rsp0_tag_o;
  const uint8_t  mask   = pipe ? dut_->rsp1_mask_o : dut_->rsp0_mask_o;
  const uint64_t data   = pipe ? dut_->rsp1_data_o : dut_->rsp0_data_o;
  count_.checks++;

  if (search.disagree) {
    count_.drain++;
    if (!replay) Fail("drain replay", replay, 1);
    if (wake != kWakeDrain) Fail("drain wake", wake, kWakeDrain);
    return;
  }

  // An atomic that has completed has left the queue and no longer blocks
  bool order      = false;
  bool quad_upper = false;
  for (unsigned idx : search.atomics) {
    order |= entry_[idx].valid;
    quad_upper |= entry_[idx].valid && Quad(entry_[idx]) && (search.pa_word & 1);
  }
  if (order) {
    count_.order++;
    if (quad_upper) count_.quad_replays++;
    if (!replay) Fail("order replay", replay, 1);
    if (wake != kWakeOrder) Fail("order wake", wake, kWakeOrder);
    return;
  }

  std::vector<unsigned> missing;
  uint8_t               expect_mask = 0;
  int                   first_pick  = -1;
  bool                  two_stores  = false;
  for (unsigned lane = 0; lane < 8; lane++) {
    const int pick = search.pick[lane];
    if (pick < 0) continue;
    expect_mask |= 1u << lane;
    if (first_pick < 0) first_pick = pick;
    if (pick != first_pick) two_stores = true;
    if (!entry_[pick].data_known) missing.push_back(static_cast<unsigned>(pick));
  }

  if (!missing.empty()) {
    if (!replay) {
      Fail("data replay", replay, 1);
      return;
    }
    // The tag names the first byte's missing store, and a retry on the next
    // cycle is expected when that store's data is being written right now.
    bool written_now = false;
    bool tag_ok      = false;
    bool tag_written = false;
    for (unsigned idx : missing) {
      for (const DataWrite& port : data_ports) written_now |= port.valid && idx == port.idx;
      tag_ok |= idx == tag;
    }
    for (const DataWrite& port : data_ports) tag_written |= port.valid && port.idx == tag;
    const unsigned expect_wake = (wake == kWakeNext && written_now) ? kWakeNext : kWakeStoreData;
    if (wake != expect_wake) Fail("data replay wake", wake, expect_wake);
    if (expect_wake == kWakeStoreData && !tag_ok) Fail("data replay tag", tag, missing.front());
    if (expect_wake == kWakeStoreData && tag_written) Fail("data replay written", tag, 0);
    if (expect_wake == kWakeNext) count_.next++;
    else count_.store_data++;
    return;
  }

  if (replay) {
    Fail("unexpected replay", wake, 0);
    return;
  }
  if (mask != expect_mask) Fail("forward mask", mask, expect_mask);
  for (unsigned lane = 0; lane < 8; lane++) {
    if (search.pick[lane] < 0) continue;
    const uint8_t got = static_cast<uint8_t>(data >> (8 * lane));
    const uint8_t expected = ByteLane(entry_[search.pick[lane]], lane);
    if (got != expected) Fail("forward byte", got, expected);
  }
  if (expect_mask) count_.forwarded++;
  if (two_stores) count_.multi++;
  for (unsigned lane = 0; lane < 8; lane++) {
    const int pick = search.pick[lane];
    if (pick >= 0 && entry_[pick].split && (entry_[pick].va >> 3) + 1 == search.va_word) {
      count_.second_forwarded++;
      break;
    }
  }
}

// A store that comes back from the walker keeps its own address and size. A
// store may be misaligned, and one that crosses its word is split, now and
// then as if its second half were in another page, which takes a second pass
// through the store pipe. An AMOCAS.Q covers VA words 0 and 1, which are PA
// words 0 and 1, and shows its upper doubleword as an unsplit second half.
// A plain store that is written for good lies in another line now and then,
// by VA, by PA or by both, so that pairs are refused on either address.
AddrWrite Test::PickWrite(const std::vector<unsigned>& candidates) {
  AddrWrite wr;
  wr.valid            = !candidates.empty() && Chance(45);
  wr.idx              = wr.valid ? candidates[Pick(candidates.size())] : 0;
  const Entry& entry  = entry_[wr.idx];
  wr.again            = wr.valid && entry.replayed;
  const bool     odd  = !wr.again && entry.op == kStore && Chance(35);
  const bool     quad = wr.valid && entry.cas && entry.operands == 3;
  wr.size             = wr.again ? entry.size : quad ? kSizeQ : Pick(4);
  const uint64_t word = wr.again ? (entry.va - kVaBase) >> 3 : kVaWordOf[quad ? 0 : Pick(kWords)];
  const unsigned off  = wr.again ? static_cast<unsigned>(entry.va & 7)
                        : odd    ? Pick(8)
                                 : (Pick(8 >> wr.size) << wr.size) & 7;
  wr.va               = kVaBase + 8 * word + off;
  wr.pa               = kPaBase + 8 * PaWordOf(word) + off;
  const uint16_t span = static_cast<uint16_t>(((1u << (1u << wr.size)) - 1) << off);
  wr.mask             = static_cast<uint8_t>(span);
  wr.mask2            = static_cast<uint8_t>(span >> 8);
  wr.split            = wr.mask2 != 0 && wr.size != kSizeQ;
  wr.two              = wr.again ? entry.two_pass : wr.split && Chance(40);
  wr.second           = wr.valid && entry.second;
  wr.park             = wr.valid && (!wr.again || wr.second) && entry.op != kSfence && Chance(10);
  // A plain store is held now and then for an older store of its set, and
  // the predictor's wait for it is dropped at random later
  wr.hold             = wr.valid && !wr.park && entry.op == kStore && Chance(15);
  wr.pending          = wr.valid && wr.two && !wr.second && !wr.park && !wr.hold;
  wr.pa2              = (kPaBase >> 3) + PaWordOf(word + 1);
  wr.walk             = Pick(kWalkSlots);
  if (wr.valid && entry.op == kStore && !wr.again && !wr.split && !wr.park && !wr.hold && Chance(20)) {
    const unsigned far = Pick(3);
    if (far != 1) wr.va += kFarBytes;
    if (far != 2) wr.pa += kFarBytes;
    count_.far_stores++;
  }
  return wr;
}

void Test::ApplyWrite(const AddrWrite& wr, bool wake_valid, unsigned wake_slot, bool wake_xlat, uint64_t wake_ppn) {
  if (!wr.valid) return;
  Entry& entry   = entry_[wr.idx];
  entry.replayed = false;
  entry.va       = wr.va;
  entry.size     = wr.size;
  entry.two_pass = wr.two;
  if (wr.pending) {
    entry.pending    = true;
    entry.second     = true;
    entry.split      = true;
    entry.pa         = wr.pa;
    entry.xlat_valid = false;
  } else if (wr.hold) {
    entry.held       = true;
    entry.waiting    = true;
    entry.xlat_valid = false;
  } else if (wr.park) {
    // A walker answer in the same cycle wakes the entry at once
    const bool now   = wake_valid && wake_slot == wr.walk;
    entry.parked     = !now;
    entry.pending    = now;
    entry.walk       = wr.walk;
    entry.xlat_valid = now && wake_xlat;
    entry.ppn        = wake_ppn;
  } else {
    entry.addr_known = true;
    entry.second     = false;
    entry.pa         = wr.pa;
    entry.mask       = wr.mask;
    entry.split      = wr.split;
    entry.pa2        = wr.pa2;
    entry.mask2      = wr.mask2;
  }
}

// The head and the entry behind it leave together when both are committed
// plain stores, neither is split, both have their data, and both lie in one
// line by PA and by VA. A refusal is counted against the first condition that
// fails, the commit last, so that each count shows one condition alone.
bool Test::CheckPair(const Entry& head, bool expect_sb) {
  const Entry& behind = entry_[head_.Add(1).idx];
  const bool   plain  = expect_sb && !head.split && behind.valid;
  const bool   store  = behind.op == kStore;
  const bool   split  = behind.split;
  const bool   ready  = behind.addr_known && behind.data_known;
  const bool   pa     = (behind.pa >> 6) == (head.pa >> 6);
  const bool   va     = (behind.va >> 6) == (head.va >> 6);
  const bool   committed = Distance(commit_, head_) >= 2;
  const bool   expect = kTwoPipes && plain && store && !split && ready && pa && va && committed;
  if (plain && store && !split && ready && pa && va && !committed) count_.refused_commit++;
  if (plain && committed && !store) count_.refused_op++;
  if (plain && committed && store && split) count_.refused_split++;
  if (plain && committed && store && !split && !ready) count_.refused_data++;
  if (plain && committed && store && !split && ready && !pa) count_.refused_pa_line++;
  if (plain && committed && store && !split && ready && pa && !va) count_.refused_va_line++;

  if (!dut_->sb_valid_o || !expect_sb) return expect;
  if (dut_->sb_pair_o != expect) Fail("pair", dut_->sb_pair_o, expect);
  if (!expect || !dut_->sb_pair_o) return expect;
  if (dut_->sb_pair_pa_o != behind.pa >> 3) Fail("pair pa", dut_->sb_pair_pa_o, behind.pa >> 3);
  if (dut_->sb_pair_va_o != behind.va >> 3) Fail("pair va", dut_->sb_pair_va_o, behind.va >> 3);
  if (dut_->sb_pair_mask_o != behind.mask) Fail("pair mask", dut_->sb_pair_mask_o, behind.mask);
  for (unsigned lane = 0; lane < 8; lane++) {
    if (!((behind.mask >> lane) & 1)) continue;
    const uint8_t got = static_cast<uint8_t>(dut_->sb_pair_data_o >> (8 * lane));
    if (got != ByteLane(behind, lane)) Fail("pair byte", got, ByteLane(behind, lane));
  }
  return expect;
}

void Test::Cycle(unsigned cycle) {
  cycle_ = cycle;
  const unsigned in_use = Distance(tail_, head_);
  if (in_use == kEntries) count_.full++;
  if (in_use >= kEntries - kSlots) {
    for (unsigned distance = 0; distance < in_use; distance++) {
      if (entry_[head_.Add(distance).idx].op == kCasOperand) {
        count_.group_full++;
        break;
      }
    }
  }

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  const bool flush = in_use && Chance(1) && Chance(40);
  Pos        flush_pos;
  // A flush never splits an AMOCAS group
  if (flush) {
    flush_pos = commit_.Add(Pick(Distance(tail_, commit_) + 1));
    while (flush_pos != tail_ && entry_[flush_pos.idx].valid && entry_[flush_pos.idx].op == kCasOperand) {
      flush_pos = flush_pos.Back();
    }
  }

  const bool ready = in_use <= kEntries - kSlots;
  std::array<bool, kSlots>    disp_valid{};
  std::array<uint8_t, kSlots> disp_op{};
  std::array<uint8_t, kSlots> disp_amo{};
  std::array<bool, kSlots>    disp_sfence_va{};
  std::array<bool, kSlots>    disp_sfence_asid{};
  std::array<unsigned, kSlots> disp_lq{};
  if (ready && Chance(60)) {
    const unsigned slots = 1 + Pick(kSlots);
    for (unsigned slot = 0; slot < slots; slot++) {
      disp_valid[slot] = Chance(85);
      const unsigned kind = Pick(100);
      disp_op[slot] = kind < 55 ? kStore : kind < 86 ? kLoad : kind < 91 ? kFence : kind < 97 ? kAmo : kSfence;
      disp_amo[slot]         = static_cast<uint8_t>(Pick(kAmoCas));
      disp_sfence_va[slot]   = Chance(50);
      disp_sfence_asid[slot] = Chance(50);
      disp_lq[slot]          = Pick(128);
    }
    // An AMOCAS with its operand entries in the following slots, three for
    // Q and one for the other sizes
    if (Chance(15)) {
      const bool     quad  = Chance(40);
      const unsigned first = quad ? 0 : Pick(kSlots - 1);
      const unsigned count = quad ? 3 : 1;
      disp_valid[first] = true;
      disp_op[first]    = kAmo;
      disp_amo[first]   = kAmoCas;
      for (unsigned slot = first + 1; slot <= first + count; slot++) {
        disp_valid[slot] = true;
        disp_op[slot]    = kCasOperand;
      }
    }
  }

  // Commit finished operations in order. An AMOCAS group commits as one
  // once its address is known, and its data may come after the commit, as
  // does the data of a store marked for it.
  std::vector<unsigned> commit_points = {0};
  {
    unsigned ready_to_commit = 0;
    Pos      pos             = commit_;
    while (pos != tail_) {
      const Entry&   entry = entry_[pos.idx];
      const unsigned span  = Span(entry);
      const bool     early = entry.cas || entry.late_data;
      const bool     done  = early ? entry.addr_known
                                   : !((NeedsAddr(entry) && !entry.addr_known) ||
                                       (NeedsData(entry) && !entry.data_known));
      if (!done || ready_to_commit + span > kSlots) break;
      ready_to_commit += span;
      if (flush && ready_to_commit > Distance(flush_pos, commit_)) break;
      commit_points.push_back(ready_to_commit);
      pos = pos.Add(span);
    }
  }
  const unsigned commit_count = Chance(50) ? commit_points[Pick(commit_points.size())] : 0;

  // Store data for a random entry still waiting for it
  std::vector<unsigned> need_data;
  std::vector<unsigned> need_addr;
  std::vector<unsigned> parked;
  for (unsigned idx = 0; idx < kEntries; idx++) {
    const Entry& entry = entry_[idx];
    if (!entry.valid) continue;
    if (NeedsData(entry) && !entry.data_known && !(entry.late_data && !Older(entry.pos, commit_))) {
      need_data.push_back(idx);
    }
    if (NeedsAddr(entry) && !entry.addr_known &&
        ((!entry.parked && !entry.held && !entry.pending) || entry.replayed)) {
      need_addr.push_back(idx);
    }
    if (entry.parked) parked.push_back(idx);
  }
  // Store data on both ports, never for one entry on both
  std::array<DataWrite, kStorePipes> data_wr{};
  for (unsigned port = 0; port < kStorePipes; port++) {
    std::vector<unsigned> open;
    for (unsigned idx : need_data) {
      if (port == 0 || !data_wr[0].valid || idx != data_wr[0].idx) open.push_back(idx);
    }
    data_wr[port].valid = (port == 0 || kTwoPipes) && !open.empty() && Chance(45);
    data_wr[port].idx   = data_wr[port].valid ? open[Pick(open.size())] : 0;
    data_wr[port].data  = (static_cast<uint64_t>(rng_()) << 32) | rng_();
  }
  if (data_wr[0].valid && data_wr[1].valid) count_.two_data_writes++;

  // Store addresses on both pipes, to different entries. Replays enter pipe
  // 0 alone, so pipe 1 writes first passes only.
  std::array<AddrWrite, kStorePipes> wr{};
  wr[0] = PickWrite(need_addr);
  {
    std::vector<unsigned> fresh;
    for (unsigned idx : need_addr) {
      if (!entry_[idx].replayed && !(wr[0].valid && idx == wr[0].idx)) fresh.push_back(idx);
    }
    wr[1] = PickWrite(kTwoPipes ? fresh : std::vector<unsigned>{});
  }
  if (wr[0].valid && wr[1].valid) count_.two_addr_writes++;

  // Predictor waits of held entries, and noise on every other entry
  uint64_t ssp_wait = 0;
  for (unsigned idx = 0; idx < kEntries; idx++) {
    const Entry& entry = entry_[idx];
    if (entry.held ? entry.waiting : Chance(50)) ssp_wait |= 1ull << idx;
  }

  // Walker response, usually for a slot that has waiters
  const bool     wake_valid = Chance(8);
  const unsigned wake_slot  = (!parked.empty() && Chance(80)) ? entry_[parked[Pick(parked.size())]].walk
                                                              : Pick(kWalkSlots);
  const bool     wake_xlat  = Chance(60);
  const uint64_t wake_ppn   = ((static_cast<uint64_t>(rng_()) << 32) | rng_()) & kPpnMask;

  const bool     sb_ready  = Chance(70);
  const bool     amo_ready = Chance(60);
  const bool     amo_done  = amo_wait_ && amo_delay_ == 0;
  const bool     sfence_done = sfence_wait_ && sfence_delay_ == 0;
  const unsigned info_raw  = (Pick(2) << 6) | Pick(kEntries);
  const unsigned info1_raw = (Pick(2) << 6) | Pick(kEntries);
  const uint64_t amo_data  = (static_cast<uint64_t>(rng_()) << 32) | rng_();
  const uint64_t amo_data_hi = (static_cast<uint64_t>(rng_()) << 32) | rng_();
  // The store buffer fills only from the queue and drains at its own pace
  if (!sb_empty_ && Chance(25)) sb_empty_ = true;
  const bool sb_empty = sb_empty_;

  // New searches, with sq_older anywhere between the head and the tail, and
  // often at the tail of a full queue where the wrap bit alone tells age
  std::array<Search, kPipes> in_lt{};
  std::array<uint64_t, kPipes> lt_va{};
  std::array<unsigned, kPipes> lt_size{};
  for (unsigned pipe = 0; pipe < kPipes; pipe++) {
    if (!Chance(75)) continue;
    // Besides aligned loads, any run of lanes, as a pass of a split load has
    const unsigned size  = Pick(4);
    const unsigned word  = Pick(kAllWords);
    const unsigned off   = Pick(8 >> size) << size;
    const unsigned low   = Pick(8);
    const unsigned high  = low + Pick(8 - low);
    const uint8_t  run   = static_cast<uint8_t>(((2u << high) - 1) & ~((1u << low) - 1));
    const uint8_t  mask  = Chance(30) ? run : static_cast<uint8_t>(((1u << (1u << size)) - 1) << off);
    const Pos      older = (in_use == kEntries && Chance(50)) ? tail_ : head_.Add(Pick(in_use + 1));
    lt_va[pipe] = kVaBase + 8 * kVaWordOf[word] + off;
    in_lt[pipe] = StartSearch(lt_va[pipe] >> 3, (kPaBase >> 3) + PaWordOf(kVaWordOf[word]), mask, older);
  }

  // --------------------------------------------------------------------------
  // Drive
  // --------------------------------------------------------------------------

  uint16_t disp_valid_bits = 0;
  uint16_t disp_op_bits    = 0;
  uint16_t disp_amo_bits   = 0;
  uint32_t disp_rob_bits   = 0;
  uint8_t  disp_va_bits    = 0;
  uint8_t  disp_asid_bits  = 0;
  uint32_t disp_lq_bits    = 0;
  for (unsigned slot = 0; slot < kSlots; slot++) {
    disp_valid_bits |= static_cast<uint16_t>(disp_valid[slot]) << slot;
    disp_op_bits |= static_cast<uint16_t>(disp_op[slot] & 7) << (3 * slot);
    disp_amo_bits |= static_cast<uint16_t>(disp_amo[slot] & 15) << (4 * slot);
    disp_rob_bits |= static_cast<uint32_t>(static_cast<uint8_t>(rob_next_ + slot)) << (8 * slot);
    disp_va_bits |= static_cast<uint8_t>(disp_sfence_va[slot] << slot);
    disp_asid_bits |= static_cast<uint8_t>(disp_sfence_asid[slot] << slot);
    disp_lq_bits |= static_cast<uint32_t>(disp_lq[slot]) << (7 * slot);
  }
  dut_->disp_valid_i   = disp_valid_bits;
  dut_->disp_op_i      = disp_op_bits;
  dut_->disp_amo_i     = disp_amo_bits;
  dut_->disp_rob_i     = disp_rob_bits;
  dut_->disp_sfence_va_i   = disp_va_bits;
  dut_->disp_sfence_asid_i = disp_asid_bits;
  dut_->disp_lq_i      = disp_lq_bits;
  dut_->info_sq_i      = info_raw;
  dut_->info1_sq_i     = info1_raw;
  dut_->sfence_done_i  = sfence_done;
  dut_->commit_count_i = commit_count;
  dut_->flush_valid_i  = flush;
  dut_->flush_sq_i     = flush_pos.Raw();
  dut_->std_valid_i    = data_wr[0].valid;
  dut_->std_sq_i       = entry_[data_wr[0].idx].pos.Raw();
  dut_->std_data_i     = data_wr[0].data;
  dut_->std1_valid_i   = data_wr[1].valid;
  dut_->std1_sq_i      = entry_[data_wr[1].idx].pos.Raw();
  dut_->std1_data_i    = data_wr[1].data;
  dut_->wr_valid_i     = wr[0].valid;
  dut_->wr_sq_i        = entry_[wr[0].idx].pos.Raw();
  dut_->wr_va_i        = wr[0].va;
  dut_->wr_pa_i        = wr[0].pa;
  dut_->wr_size_i      = wr[0].size;
  dut_->wr_mask_i      = wr[0].mask;
  dut_->wr_exc_i       = 0;
  dut_->wr_park_i      = wr[0].park || wr[0].hold;
  dut_->wr_hold_i      = wr[0].hold;
  dut_->ssp_wait_i     = ssp_wait;
  dut_->wr_walk_i      = wr[0].walk;
  dut_->wr_split_i     = wr[0].split;
  dut_->wr_second_i    = wr[0].second;
  dut_->wr_second_pending_i = wr[0].pending;
  dut_->wr_second_pa_i = wr[0].pa2;
  dut_->wr_second_mask_i = wr[0].mask2;
  dut_->wr1_valid_i    = wr[1].valid;
  dut_->wr1_sq_i       = entry_[wr[1].idx].pos.Raw();
  dut_->wr1_va_i       = wr[1].va;
  dut_->wr1_pa_i       = wr[1].pa;
  dut_->wr1_size_i     = wr[1].size;
  dut_->wr1_mask_i     = wr[1].mask;
  dut_->wr1_park_i     = wr[1].park || wr[1].hold;
  dut_->wr1_hold_i     = wr[1].hold;
  dut_->wr1_walk_i     = wr[1].walk;
  dut_->wr1_split_i    = wr[1].split;
  dut_->wr1_second_pending_i = wr[1].pending;
  dut_->wr1_second_pa_i = wr[1].pa2;
  dut_->wr1_second_mask_i = wr[1].mask2;
  dut_->wake_valid_i   = wake_valid;
  dut_->wake_slot_i    = wake_slot;
  dut_->wake_xlat_valid_i = wake_xlat;
  dut_->wake_ppn_i     = wake_ppn;
  dut_->sb_ready_i     = sb_ready;
  dut_->sb_empty_i     = sb_empty;
  dut_->amo_ready_i    = amo_ready;
  dut_->amo_done_valid_i = amo_done;
  dut_->amo_done_sq_i  = head_.Raw();
  dut_->amo_done_data_i = amo_data;
  dut_->amo_done_data_hi_i = amo_data_hi;
  dut_->lt0_valid_i    = in_lt[0].valid;
  dut_->lt0_sq_older_i = in_lt[0].sq_older.Raw();
  dut_->lt0_va_i       = lt_va[0] >> 3;
  dut_->lt0_mask_i     = in_lt[0].mask;
  dut_->lt1_valid_i    = in_lt[1].valid;
  dut_->lt1_sq_older_i = in_lt[1].sq_older.Raw();
  dut_->lt1_va_i       = lt_va[1] >> 3;
  dut_->lt1_mask_i     = in_lt[1].mask;
  dut_->lm0_valid_i    = in_lm_[0].valid;
  dut_->lm0_pa_i       = in_lm_[0].pa_word;
  dut_->lm1_valid_i    = in_lm_[1].valid;
  dut_->lm1_pa_i       = in_lm_[1].pa_word;
  dut_->eval();

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------

  if (dut_->disp_ready_o != ready) Fail("dispatch ready", dut_->disp_ready_o, ready);

  {
    Pos pos = tail_;
    for (unsigned slot = 0; slot < kSlots; slot++) {
      const unsigned got = (dut_->disp_pos_o >> (7 * slot)) & 0x7f;
      if (got != pos.Raw()) Fail("dispatch position", got, pos.Raw());
      if (disp_valid[slot] && disp_op[slot] != kLoad) pos = pos.Add(1);
    }
  }

  // Hand-off of the head
  const Entry& head = entry_[head_.idx];
  const bool   head_committed = head.valid && head_ != commit_;
  const bool   expect_sb = head_committed && head.op == kStore && head.addr_known && head.data_known;
  if (dut_->sb_valid_o != expect_sb) Fail("store buffer valid", dut_->sb_valid_o, expect_sb);
  const bool   expect_pair = CheckPair(head, expect_sb);
  // A split store hands its first half, then its second half
  const bool     sb_second = head.split && head_half_;
  const uint64_t sb_pa     = sb_second ? head.pa2 : head.pa >> 3;
  const uint64_t sb_va     = (head.va >> 3) + (sb_second ? 1 : 0);
  const uint8_t  sb_mask   = sb_second ? head.mask2 : head.mask;
  if (expect_sb && dut_->sb_valid_o) {
    if (dut_->sb_pa_o != sb_pa) Fail("store buffer pa", dut_->sb_pa_o, sb_pa);
    if (dut_->sb_va_o != sb_va) Fail("store buffer va", dut_->sb_va_o, sb_va);
    if (dut_->sb_mask_o != sb_mask) Fail("store buffer mask", dut_->sb_mask_o, sb_mask);
    for (unsigned lane = 0; lane < 8; lane++) {
      if (!((sb_mask >> lane) & 1)) continue;
      const uint8_t got = static_cast<uint8_t>(dut_->sb_data_o >> (8 * lane));
      if (got != ByteLane(head, lane)) Fail("store buffer byte", got, ByteLane(head, lane));
    }
  }
  // Operand entries of a completed AMOCAS report before the next ordering
  // operation may complete
  const bool reporting  = !operand_reports_.empty();
  const bool fence_done = head_committed && head.op == kFence && sb_empty && !reporting;

  // Atomic at the head, an AMOCAS only with every entry of its group holding
  // data
  bool group_data = true;
  for (unsigned slot = 0; head.cas && slot < head.operands; slot++) {
    group_data = group_data && entry_[head_.Add(1 + slot).idx].data_known;
  }
  const bool expect_amo = head_committed && head.op == kAmo && head.addr_known && head.data_known && group_data &&
                          sb_empty && !amo_wait_ && !reporting;
  if (dut_->amo_valid_o != expect_amo) Fail("amo valid", dut_->amo_valid_o, expect_amo);
  if (expect_amo && dut_->amo_valid_o) {
    if (dut_->amo_sq_o != head.pos.Raw()) Fail("amo position", dut_->amo_sq_o, head.pos.Raw());
    if (dut_->amo_rob_o != head.rob) Fail("amo rob", dut_->amo_rob_o, head.rob);
    if (dut_->amo_pa_o != head.pa) Fail("amo pa", dut_->amo_pa_o, head.pa);
    if (dut_->amo_data_o != head.data) Fail("amo data", dut_->amo_data_o, head.data);
    if (dut_->amo_amo_o != head.amo) Fail("amo opcode", dut_->amo_amo_o, head.amo);
    if (dut_->amo_size_o != head.size) Fail("amo size", dut_->amo_size_o, head.size);
    if (dut_->amo_utag_o != AmoUtag(head.va)) Fail("amo utag", dut_->amo_utag_o, AmoUtag(head.va));
  }

  // Operand port, slot by slot after the hand-off
  const bool expect_operand = !operand_port_.empty();
  if (dut_->opnd_valid_o != expect_operand) Fail("operand valid", dut_->opnd_valid_o, expect_operand);
  if (expect_operand && dut_->opnd_valid_o) {
    if (dut_->opnd_slot_o != operand_port_.front().first) {
      Fail("operand slot", dut_->opnd_slot_o, operand_port_.front().first);
    }
    if (dut_->opnd_data_o != operand_port_.front().second) {
      Fail("operand data", dut_->opnd_data_o, operand_port_.front().second);
    }
  }

  // SFENCE.VMA at the head
  const bool sfence_operands = (!head.sfence_va || head.addr_known) && (!head.sfence_asid || head.data_known);
  const bool expect_sfence =
      head_committed && head.op == kSfence && sfence_operands && sb_empty && !sfence_wait_ && !reporting;
  if (dut_->sfence_valid_o != expect_sfence) Fail("sfence valid", dut_->sfence_valid_o, expect_sfence);
  if (expect_sfence && dut_->sfence_valid_o) {
    if (dut_->sfence_all_va_o != !head.sfence_va) Fail("sfence all va", dut_->sfence_all_va_o, !head.sfence_va);
    if (dut_->sfence_all_asid_o != !head.sfence_asid) {
      Fail("sfence all asid", dut_->sfence_all_asid_o, !head.sfence_asid);
    }
    const uint64_t vpn = (head.va >> 12) & ((1ull << 36) - 1);
    if (head.sfence_va && dut_->sfence_vpn_o != vpn) Fail("sfence vpn", dut_->sfence_vpn_o, vpn);
    if (head.sfence_asid && dut_->sfence_asid_o != (head.data & 0xffff)) {
      Fail("sfence asid", dut_->sfence_asid_o, head.data & 0xffff);
    }
  }

  // Store pipe info reads
  {
    const Entry& entry = entry_[info_raw & 63];
    if (dut_->info_rob_o != entry.rob) Fail("info rob", dut_->info_rob_o, entry.rob);
    if (dut_->info_lq_o != entry.lq_younger) Fail("info lq_younger", dut_->info_lq_o, entry.lq_younger);
    if (dut_->info_op_o != entry.op) Fail("info op", dut_->info_op_o, entry.op);
    const Entry& entry1 = entry_[info1_raw & 63];
    if (kTwoPipes && dut_->info1_rob_o != entry1.rob) Fail("info 1 rob", dut_->info1_rob_o, entry1.rob);
    if (kTwoPipes && dut_->info1_lq_o != entry1.lq_younger) Fail("info 1 lq_younger", dut_->info1_lq_o, entry1.lq_younger);
    if (kTwoPipes && dut_->info1_op_o != entry1.op) Fail("info 1 op", dut_->info1_op_o, entry1.op);
  }

  // Oldest fence
  bool expect_order = false;
  Pos  order_pos;
  for (unsigned distance = 0; distance < in_use; distance++) {
    const Entry& entry = entry_[head_.Add(distance).idx];
    if (entry.valid && (entry.op == kFence || entry.op == kAmo)) {
      expect_order = true;
      order_pos    = entry.pos;
      break;
    }
  }
  if (dut_->order_valid_o != expect_order) Fail("order valid", dut_->order_valid_o, expect_order);
  if (expect_order && dut_->order_sq_o != order_pos.Raw()) Fail("order position", dut_->order_sq_o, order_pos.Raw());

  // Ordering completion
  if (dut_->ord_done_valid_o != ord_done_valid_) Fail("ord done valid", dut_->ord_done_valid_o, ord_done_valid_);
  if (ord_done_valid_ && dut_->ord_done_valid_o) {
    if (dut_->ord_done_rob_o != ord_done_.rob) Fail("ord done rob", dut_->ord_done_rob_o, ord_done_.rob);
    if (dut_->ord_done_sq_o != ord_done_.pos.Raw()) Fail("ord done position", dut_->ord_done_sq_o, ord_done_.pos.Raw());
    if (dut_->ord_done_refetch_o != ord_done_.refetch) Fail("ord done refetch", dut_->ord_done_refetch_o, ord_done_.refetch);
    if (dut_->ord_done_data_o != ord_done_.data) Fail("ord done data", dut_->ord_done_data_o, ord_done_.data);
  }

  // Store pipe replay, oldest pending entry first
  int oldest_pending = -1;
  for (unsigned distance = 0; distance < in_use; distance++) {
    const Entry& entry = entry_[head_.Add(distance).idx];
    if (entry.valid && entry.pending) {
      oldest_pending = static_cast<int>(entry.pos.idx);
      break;
    }
  }
  if (dut_->replay_soon_o != (oldest_pending >= 0)) Fail("replay soon", dut_->replay_soon_o, oldest_pending >= 0);
  if (dut_->replay_valid_o != replay_valid_) Fail("replay valid", dut_->replay_valid_o, replay_valid_);
  if (replay_valid_ && dut_->replay_valid_o) {
    const Entry& entry = entry_[replay_idx_];
    count_.replays++;
    if (dut_->replay_sq_o != entry.pos.Raw()) Fail("replay position", dut_->replay_sq_o, entry.pos.Raw());
    if (dut_->replay_va_o != entry.va) Fail("replay va", dut_->replay_va_o, entry.va);
    if (dut_->replay_size_o != entry.size) Fail("replay size", dut_->replay_size_o, entry.size);
    if (dut_->replay_xlat_valid_o != entry.xlat_valid) Fail("replay xlat", dut_->replay_xlat_valid_o, entry.xlat_valid);
    if (entry.xlat_valid && dut_->replay_ppn_o != entry.ppn) Fail("replay ppn", dut_->replay_ppn_o, entry.ppn);
    if (dut_->replay_second_o != entry.second) Fail("replay second", dut_->replay_second_o, entry.second);
    if (entry.second) {
      count_.second_replays++;
      if (dut_->replay_first_pa_o != entry.pa) Fail("replay first pa", dut_->replay_first_pa_o, entry.pa);
    }
  }

  // Forwarding answers of the loads now in LM
  for (unsigned pipe = 0; pipe < kPipes; pipe++) {
    if (in_lm_[pipe].valid && !in_lm_[pipe].skip && !flush) CheckSearch(pipe, in_lm_[pipe], data_wr);
  }

  Tick();

  // --------------------------------------------------------------------------
  // Model update
  // --------------------------------------------------------------------------

  const bool store_handoff = expect_sb && sb_ready;
  const bool store_depart  = store_handoff && (!head.split || head_half_);
  if (store_handoff && head.split) {
    if (head_half_) count_.split_handoffs++;
    head_half_ = !head_half_;
  }
  ord_done_valid_ = fence_done || amo_done || sfence_done || reporting;
  if (fence_done || amo_done || sfence_done) {
    ord_done_.rob     = head.rob;
    ord_done_.pos     = head.pos;
    ord_done_.data    = amo_done ? amo_data : 0;
    ord_done_.refetch = sfence_done;
  } else if (reporting) {
    ord_done_ = operand_reports_.front();
    operand_reports_.pop_front();
    count_.operand_reports++;
  }
  // The group of a completed AMOCAS reports one operand entry a cycle, the
  // first of a Q with the upper doubleword of the loaded value
  if (amo_done && head.cas) {
    for (unsigned slot = 0; slot < head.operands; slot++) {
      const Entry& operand = entry_[head_.Add(1 + slot).idx];
      Report       report;
      report.rob  = operand.rob;
      report.pos  = operand.pos;
      report.data = (slot == 0 && Quad(head)) ? amo_data_hi : 0;
      operand_reports_.push_back(report);
    }
    if (Quad(head)) count_.cas_quads++;
    else count_.cas_words++;
  }
  if (expect_operand) operand_port_.pop_front();
  if (expect_amo && amo_ready && head.cas) {
    for (unsigned slot = 0; slot < head.operands; slot++) {
      operand_port_.emplace_back(slot, entry_[head_.Add(1 + slot).idx].data);
    }
  }
  if (sfence_done) count_.sfences++;
  if (sfence_wait_ && !sfence_done) sfence_delay_--;
  if (sfence_done) sfence_wait_ = false;
  if (expect_sfence) {
    sfence_wait_  = true;
    sfence_delay_ = Pick(4);
  }
  if (fence_done) count_.fences++;
  if (amo_done) count_.amos++;
  const bool pair_depart = store_depart && expect_pair;
  if (store_depart) {
    count_.handoffs++;
    sb_empty_ = false;
  }
  if (pair_depart) {
    const Entry& behind = entry_[head_.Add(1).idx];
    count_.pairs++;
    if ((behind.pa >> 3) == (head.pa >> 3) && (behind.mask & head.mask) != 0) count_.pair_overlaps++;
  }
  if (amo_wait_ && !amo_done) amo_delay_--;
  if (amo_done) amo_wait_ = false;
  // The atomics unit completes an AMOCAS only after its operands are in
  if (expect_amo && amo_ready) {
    amo_wait_  = true;
    amo_delay_ = (head.cas ? head.operands : 0) + Pick(4);
  }
  // An AMOCAS group leaves the queue as a whole
  if (store_depart || fence_done || amo_done || sfence_done) {
    const unsigned span = amo_done ? Span(head) : pair_depart ? 2 : 1;
    for (unsigned slot = 0; slot < span; slot++) entry_[head_.Add(slot).idx].valid = false;
    head_ = head_.Add(span);
  }
  commit_ = commit_.Add(commit_count);

  for (const AddrWrite& write : wr) ApplyWrite(write, wake_valid, wake_slot, wake_xlat, wake_ppn);
  for (const DataWrite& port : data_wr) {
    if (!port.valid) continue;
    const Entry& entry = entry_[port.idx];
    if ((entry.cas || entry.op == kCasOperand) && Older(entry.pos, commit_)) count_.late_group_data++;
    entry_[port.idx].data_known = true;
    entry_[port.idx].data       = port.data;
  }
  if (wake_valid) {
    for (Entry& entry : entry_) {
      if (!entry.valid || !entry.parked || entry.walk != wake_slot) continue;
      if ((wr[0].valid && &entry == &entry_[wr[0].idx]) || (wr[1].valid && &entry == &entry_[wr[1].idx])) continue;
      entry.parked     = false;
      entry.pending    = true;
      entry.xlat_valid = wake_xlat;
      entry.ppn        = wake_ppn;
    }
  }

  for (unsigned idx = 0; idx < kEntries; idx++) {
    Entry& entry = entry_[idx];
    if (!entry.valid || !entry.held || (wr[0].valid && idx == wr[0].idx) || (wr[1].valid && idx == wr[1].idx)) continue;
    if (!((ssp_wait >> idx) & 1)) {
      entry.held    = false;
      entry.pending = true;
      count_.hold_releases++;
    }
  }
  for (Entry& entry : entry_) {
    if (entry.waiting && Chance(10)) entry.waiting = false;
  }

  replay_valid_ = false;
  if (oldest_pending >= 0) {
    Entry& entry   = entry_[oldest_pending];
    entry.pending  = false;
    entry.replayed = true;
    replay_valid_  = !(flush && !Older(entry.pos, flush_pos));
    replay_idx_    = static_cast<unsigned>(oldest_pending);
  }

  if (flush) {
    count_.flushes++;
    for (Entry& entry : entry_) {
      if (entry.valid && !Older(entry.pos, flush_pos)) {
        entry.valid   = false;
        entry.pending = false;
        entry.parked  = false;
        entry.held    = false;
      }
    }
    tail_ = flush_pos;
  } else {
    for (unsigned slot = 0; slot < kSlots; slot++) {
      if (!disp_valid[slot] || disp_op[slot] == kLoad) continue;
      Entry& entry = entry_[tail_.idx];
      entry        = Entry{};
      entry.valid  = true;
      entry.pos    = tail_;
      entry.op     = disp_op[slot];
      entry.amo    = disp_amo[slot];
      entry.rob    = static_cast<uint8_t>(rob_next_ + slot);
      if (entry.op == kAmo && entry.amo == kAmoCas) {
        entry.cas = true;
        for (unsigned later = slot + 1; later < kSlots && disp_valid[later] && disp_op[later] == kCasOperand; later++) {
          entry.operands++;
        }
      }
      entry.late_data   = entry.op == kStore && Chance(20);
      entry.lq_younger  = disp_lq[slot];
      entry.sfence_va   = disp_sfence_va[slot];
      entry.sfence_asid = disp_sfence_asid[slot];
      tail_        = tail_.Add(1);
    }
  }
  rob_next_ = static_cast<uint8_t>(rob_next_ + kSlots);

  // Searches move to LM; one cut by a flush is not checked
  for (unsigned pipe = 0; pipe < kPipes; pipe++) {
    in_lm_[pipe] = in_lt[pipe];
    if (flush) in_lm_[pipe].skip = true;
  }
}

int Test::Run() {
  dut_->clk_i  = 0;
  dut_->rst_ni = 0;
  dut_->eval();
  Tick();
  Tick();
  dut_->rst_ni = 1;
  dut_->eval();

  for (unsigned cycle = 0; cycle < kCycles; cycle++) Cycle(cycle);
  dut_->final();

  std::printf(
      "seed %u: %u searches, %u forwarded, %u from two stores, %u wait data, %u retry next, "
      "%u drain, %u order, %u hand-offs, %u fences, %u atomics, %u sfences, %u replays, %u flushes, %u full, "
      "%u from second halves, %u split hand-offs, %u second-pass replays, %u hold releases, "
      "%u AMOCAS B-D, %u AMOCAS Q, %u operand reports, %u late group data, %u upper-half Q replays, "
      "%u near full with groups, %u two address writes, %u two data writes, %u stores in other lines, "
      "%u pairs, %u overlapping pairs, pairs refused by commit %u, kind %u, split %u, data %u, PA line %u, "
      "VA line %u, %u errors\n",
      seed_, count_.checks, count_.forwarded, count_.multi, count_.store_data, count_.next, count_.drain,
      count_.order, count_.handoffs, count_.fences, count_.amos, count_.sfences, count_.replays, count_.flushes, count_.full,
      count_.second_forwarded, count_.split_handoffs, count_.second_replays, count_.hold_releases, count_.cas_words,
      count_.cas_quads, count_.operand_reports, count_.late_group_data, count_.quad_replays, count_.group_full,
      count_.two_addr_writes, count_.two_data_writes, count_.far_stores, count_.pairs, count_.pair_overlaps,
      count_.refused_commit, count_.refused_op, count_.refused_split, count_.refused_data, count_.refused_pa_line,
      count_.refused_va_line, errors_);

  // Every case must have been reached, or the run proves nothing about it
  const bool covered = count_.forwarded > 100 && count_.multi > 10 && count_.store_data > 10 && count_.next > 0 &&
                       count_.drain > 10 && count_.handoffs > 100 && count_.fences > 10 && count_.amos > 10 && count_.sfences > 10 &&
                       count_.order > 10 && count_.replays > 10 &&
                       count_.flushes > 2 && count_.full > 0 && count_.second_forwarded > 10 &&
                       count_.split_handoffs > 10 && count_.second_replays > 10 && count_.hold_releases > 10 &&
                       count_.cas_words > 10 && count_.cas_quads > 10 && count_.operand_reports > 40 &&
                       count_.late_group_data > 10 && count_.quad_replays > 10 && count_.group_full > 10 &&
                       (!kTwoPipes || Paired());
  if (!covered) std::printf("seed %u: a case was not reached\n", seed_);
  return (errors_ == 0 && covered) ? 0 : 1;
}

// Every pair and refusal case is reached with two pipes
bool Test::Paired() const {
  return count_.two_addr_writes > 100 && count_.two_data_writes > 100 && count_.pairs > 100 &&
         count_.pair_overlaps > 10 && count_.refused_commit > 5 && count_.refused_op > 10 &&
         count_.refused_split > 10 && count_.refused_data > 5 && count_.refused_pa_line > 10 &&
         count_.refused_va_line > 10;
}

}  // namespace

int main(int argc, char** argv) {
  const unsigned seed = argc > 1 ? static_cast<unsigned>(std::strtoul(argv[1], nullptr, 0)) : 1;
  Verilated::commandArgs(argc, argv);
  Test test(seed);
  const int status = test.Run();
  std::printf("%s\n", status ? "FAIL" : "PASS");
  return status;
}
