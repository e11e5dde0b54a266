// ----------------------------------------------------------------------------
// ssp_test.cpp
// Store-set predictor test against a table model
// ----------------------------------------------------------------------------

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vlgh_ssp_tb.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr int kSlots    = 4;
constexpr int kPipes    = 2;
constexpr int kStorePipes = 2;
constexpr int kLq       = 64;
constexpr int kSq       = 48;
constexpr int kSsit     = 1024;
constexpr int kLfst     = 64;
constexpr int kRows     = 64;
constexpr int kRowW     = 6;
constexpr int kPosW     = 7;
constexpr int kIdxMask  = 63;
constexpr int kCycles   = 30000;
constexpr int kLoadToLw = 3;
constexpr uint32_t kIntervalReset = 0x100000;

constexpr int kOpLoad  = 0;
constexpr int kOpStore = 1;
constexpr int kOpAmo   = 2;
constexpr int kOpFence = 5;

// Store and load PCs; 5 and 69 share an SSIT row, and 0x0c07 folds onto 0x0004
const std::vector<uint16_t> kStorePcs = {5, 17, 0x0c07, 33};
const std::vector<uint16_t> kLoadPcs  = {69, 18, 4, 40, 41};

// ----------------------------------------------------------------------------
// Positions
// ----------------------------------------------------------------------------

struct Pos {
  int  idx  = 0;
  bool wrap = false;

  unsigned Raw() const { return (static_cast<unsigned>(wrap) << (kPosW - 1)) | idx; }
  static Pos FromRaw(unsigned raw) { return {static_cast<int>(raw & kIdxMask), ((raw >> (kPosW - 1)) & 1) != 0}; }
  bool operator==(const Pos& other) const { return idx == other.idx && wrap == other.wrap; }
  bool operator!=(const Pos& other) const { return !(*this == other); }
};

Pos Advance(Pos pos, int size) {
  if (++pos.idx == size) {
    pos.idx  = 0;
    pos.wrap = !pos.wrap;
  }
  return pos;
}

bool AtOrAfter(Pos pos, Pos limit) {
  return pos.wrap == limit.wrap ? pos.idx >= limit.idx : pos.idx < limit.idx;
}

bool Older(Pos first, Pos second) {
  return first.wrap == second.wrap ? first.idx < second.idx : first.idx > second.idx;
}

// Store in SM as the violation search sees it
struct Store {
  bool     valid = false;
  Pos      younger;
  uint64_t pa          = 0;
  uint8_t  mask        = 0;
  uint64_t second_pa   = 0;
  uint8_t  second_mask = 0;
};

uint8_t LoadMask(int size, uint64_t pa) {
  const unsigned base = size == 0 ? 0x01 : size == 1 ? 0x03 : size == 2 ? 0x0f : 0xff;
  return static_cast<uint8_t>(base << (pa & 7));
}


int Index(uint16_t pc) { return (pc & 0x3ff) ^ (pc >> 10); }

// ----------------------------------------------------------------------------
// Inputs of one cycle
// ----------------------------------------------------------------------------

struct Slot {
  bool     valid = false;
  int      op    = kOpLoad;
  uint16_t pc    = 0;
  Pos      lq;
  Pos      sq;
};

struct Inputs {
  Slot     slot[kSlots];
  bool     ready       = true;
  bool     flush       = false;
  Pos      flush_sq;
  bool     addr[kStorePipes]             = {};
  bool     addr_park[kStorePipes]        = {};
  Pos      addr_sq[kStorePipes];
  bool     viol[kStorePipes]             = {};
  Pos      viol_sq[kStorePipes];
  Pos      viol_younger[kStorePipes];
  uint64_t marks[kStorePipes]            = {};
  uint64_t viol_pa[kStorePipes]          = {};
  uint8_t  viol_mask[kStorePipes]        = {};
  uint64_t viol_second_pa[kStorePipes]   = {};
  uint8_t  viol_second_mask[kStorePipes] = {};
  bool     wb_valid[kPipes]              = {};
  bool     wb_hit[kPipes]                = {};
  Pos      wb_lq[kPipes];
  int      wb_size[kPipes]               = {};
  uint64_t wb_pa[kPipes]                 = {};
  Pos      la[kPipes];
  Pos      st[kStorePipes];
  bool     enable      = true;
  uint32_t interval    = kIntervalReset;

  // Address written into the SQ by either pipe in this cycle
  bool Written(const Pos& sq) const {
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      if (addr[pipe] && !addr_park[pipe] && addr_sq[pipe] == sq) return true;
    }
    return false;
  }
  bool IdxWritten(int idx) const {
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      if (addr[pipe] && !addr_park[pipe] && addr_sq[pipe].idx == idx) return true;
    }
    return false;
  }
};

bool WordHits(uint64_t pa, uint8_t mask, const Inputs& in, int pipe) {
  return (in.wb_pa[pipe] >> 3) == (pa >> 3) && (LoadMask(in.wb_size[pipe], in.wb_pa[pipe]) & mask) != 0;
}

// A load leaving LW that overlaps either word of the store and is younger than it
bool StoreHits(const Store& store, const Inputs& in, int pipe) {
  return store.valid && AtOrAfter(in.wb_lq[pipe], store.younger) &&
         (WordHits(store.pa, store.mask, in, pipe) ||
          WordHits(store.second_pa, store.second_mask, in, pipe));
}

bool SecondWordOnly(const Store& store, const Inputs& in, int pipe) {
  return StoreHits(store, in, pipe) && !WordHits(store.pa, store.mask, in, pipe);
}

Store StoreOf(const Inputs& in, int pipe) {
  return {in.viol[pipe],      in.viol_younger[pipe],   in.viol_pa[pipe],
          in.viol_mask[pipe], in.viol_second_pa[pipe], in.viol_second_mask[pipe]};
}

struct Wait {
  bool valid = false;
  Pos  sq;
};

struct Outputs {
  Wait     wait[kPipes];
  int      violations = 0;
  bool     hold[kStorePipes] = {};
  uint64_t store_wait = 0;
  bool     train      = false;
  Pos      train_lq;
  Pos      train_sq;
};

// ----------------------------------------------------------------------------
// Table model
// ----------------------------------------------------------------------------

struct Entry {
  bool valid = false;
  int  ssid  = 0;
  bool operator==(const Entry& other) const {
    return valid == other.valid && (!valid || ssid == other.ssid);
  }
};

struct Train {
  bool  load_write  = false;
  int   load_idx    = 0;
  bool  store_write = false;
  int   store_idx   = 0;
  Entry entry;
};

class Model {
 public:
  uint64_t trainings      = 0;
  uint64_t interval_sweeps = 0;
  uint64_t predictions    = 0;
  uint64_t store_predictions = 0;
  uint64_t released_by_other = 0;
  uint64_t current_hits      = 0;
  uint64_t previous_hits     = 0;
  uint64_t second_word_hits  = 0;

  uint64_t double_violations = 0;
  uint64_t younger_pipe_wins = 0;

  Outputs Evaluate(const Inputs& in) const {
    Outputs out;
    for (int pipe = 0; pipe < kPipes; pipe++) {
      const int entry = in.la[pipe].idx;
      out.wait[pipe].valid = in.enable && wait_valid_[entry] && !in.IdxWritten(wait_sq_[entry].idx);
      out.wait[pipe].sq = wait_sq_[entry];
    }
    out.violations = viol_counted_;
    out.train      = chosen_;
    out.train_lq   = chosen_lq_;
    out.train_sq   = chosen_sq_;
    for (int pipe = 0; pipe < kStorePipes; pipe++) out.hold[pipe] = in.enable && hold_[pipe];
    for (int entry = 0; entry < kSq; entry++) {
      if (in.enable && store_wait_valid_[entry]) out.store_wait |= 1ull << entry;
    }
    return out;
  }

  void Step(const Inputs& in) {
    const bool sweep_now = sweep_;

    // Interval
    const bool changed = in.interval != interval_prev_;
    const bool due = !sweep_ && !changed && in.interval != 0 && count_ + 1 >= in.interval;

    // SSIT write requested in this cycle, which reaches the table a cycle later
    bool  write       = false;
    int   write_row   = 0;
    bool  write_lane[16] = {};
    Entry write_entry;
    Train left = train_;
    if (sweep_) {
      write     = true;
      write_row = sweep_row_;
      for (bool& lane : write_lane) lane = true;
    } else if (train_.load_write) {
      write                                 = true;
      write_row                             = train_.load_idx % kRows;
      write_entry                           = train_.entry;
      write_lane[train_.load_idx / kRows]   = true;
      if (train_.store_write && train_.store_idx % kRows == write_row) {
        write_lane[train_.store_idx / kRows] = true;
        left.store_write                     = false;
      }
      left.load_write = false;
    } else if (train_.store_write) {
      write                                = true;
      write_row                            = train_.store_idx % kRows;
      write_entry                          = train_.entry;
      write_lane[train_.store_idx / kRows] = true;
      left.store_write                     = false;
    }

    // Violation of the previous cycle chosen for training, the one with the
    // older load and pipe 0 on a tie
    // A load leaving LW now that hit in LM is given to the store of the
    // previous cycle, unless the store now in SM of that pipe explains it
    int chosen = -1;
    int found  = 0;
    Pos found_load[kStorePipes];
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      bool previous = false;
      Pos  previous_pos;
      for (int load = kPipes - 1; load >= 0; load--) {
        if (in.wb_valid[load] && in.wb_hit[load] && !StoreHits(StoreOf(in, pipe), in, load) &&
            StoreHits(viol_record_[pipe], in, load)) {
          previous     = true;
          previous_pos = in.wb_lq[load];
          if (SecondWordOnly(viol_record_[pipe], in, load)) second_word_hits++;
        }
      }
      if (!viol_store_[pipe] || !(viol_found_[pipe] || previous)) continue;
      if (!viol_found_[pipe]) previous_hits++;
      found_load[pipe] = viol_found_[pipe] ? viol_load_[pipe] : previous_pos;
      found++;
      if (chosen < 0 || Older(found_load[pipe], found_load[chosen])) chosen = pipe;
    }
    if (found == kStorePipes) {
      double_violations++;
      if (chosen > 0) younger_pipe_wins++;
    }
    viol_counted_ = found;
    chosen_       = chosen >= 0;
    chosen_lq_    = chosen >= 0 ? found_load[chosen] : Pos();
    chosen_sq_    = chosen >= 0 ? viol_sq_[chosen] : Pos();

    // Training request from the chosen violation
    Train request;
    if (chosen >= 0 && sq_store_[chosen_sq_.idx]) {
      const Entry load  = lq_entry_[chosen_lq_.idx];
      const Entry store = sq_entry_[chosen_sq_.idx];
      request.load_idx  = lq_index_[chosen_lq_.idx];
      request.store_idx = sq_index_[chosen_sq_.idx];
      if (!load.valid && !store.valid) {
        request.load_write  = true;
        request.store_write = true;
        request.entry = {true, (request.store_idx & 63) ^ (request.store_idx >> kRowW)};
      } else if (load.valid && !store.valid) {
        request.store_write = true;
        request.entry       = load;
      } else if (!load.valid && store.valid) {
        request.load_write = true;
        request.entry      = store;
      } else {
        const int smaller   = std::min(load.ssid, store.ssid);
        request.load_write  = load.ssid != smaller;
        request.store_write = store.ssid != smaller;
        request.entry       = {true, smaller};
      }
    }
    if (sweep_) {
      train_ = Train();
    } else if (!left.load_write && !left.store_write &&
               (request.load_write || request.store_write)) {
      train_ = request;
      trainings++;
    } else {
      train_ = left;
    }

    // D1: predictions and LFST
    const bool update = !in.flush && !sweep_;
    Entry entry[kSlots];
    Wait  wait[kSlots];
    bool  live_store[kSlots];
    for (int slot = 0; slot < kSlots; slot++) {
      entry[slot]       = d1_read_[slot];
      entry[slot].valid = entry[slot].valid && !d1_sweep_;
      live_store[slot]  = d1_store_[slot] && !in.Written(d1_sq_[slot]);
    }
    for (int slot = 0; slot < kSlots; slot++) {
      const int set = entry[slot].ssid;
      wait[slot].valid = lfst_valid_[set] && !in.Written(lfst_sq_[set]);
      wait[slot].sq    = lfst_sq_[set];
      for (int older = 0; older < slot; older++) {
        if (live_store[older] && entry[older].valid && entry[older].ssid == set) {
          wait[slot] = {true, d1_sq_[older]};
        }
      }
      wait[slot].valid = wait[slot].valid && entry[slot].valid;
    }
    for (int slot = 0; slot < kSlots; slot++) {
      if (d1_load_[slot]) lq_entry_[d1_lq_[slot].idx] = entry[slot];
      if (d1_store_[slot]) sq_entry_[d1_sq_[slot].idx] = entry[slot];
    }
    for (int set = 0; set < kLfst; set++) {
      if (sweep_ || in.Written(lfst_sq_[set]) ||
          (in.flush && AtOrAfter(lfst_sq_[set], in.flush_sq))) {
        lfst_valid_[set] = false;
      }
    }
    for (int slot = 0; slot < kSlots; slot++) {
      if (update && live_store[slot] && entry[slot].valid) {
        lfst_valid_[entry[slot].ssid] = true;
        lfst_sq_[entry[slot].ssid]    = d1_sq_[slot];
      }
    }

    // D0: reads, with the row being written forwarded or lost
    bool  accept[kSlots];
    bool  load[kSlots];
    bool  store[kSlots];
    Entry read[kSlots];
    for (int slot = 0; slot < kSlots; slot++) {
      const Slot& disp = in.slot[slot];
      accept[slot]     = disp.valid && in.ready && !in.flush;
      load[slot]       = accept[slot] && disp.op == kOpLoad;
      store[slot]      = accept[slot] && disp.op == kOpStore;
      const int index  = Index(disp.pc);
      if (wr_valid_ && wr_row_ == index % kRows) {
        read[slot] = wr_lane_[index / kRows] ? wr_entry_ : Entry();
      } else {
        read[slot] = ssit_[index];
      }
    }

    // Waits, alloc first
    bool alloc[kLq] = {};
    bool set_wait[kLq] = {};
    Wait new_wait[kLq];
    for (int slot = 0; slot < kSlots; slot++) {
      if (load[slot]) alloc[in.slot[slot].lq.idx] = true;
      if (update && d1_load_[slot]) {
        set_wait[d1_lq_[slot].idx] = true;
        new_wait[d1_lq_[slot].idx] = wait[slot];
        if (wait[slot].valid) predictions++;
      }
    }
    for (int entry_idx = 0; entry_idx < kLq; entry_idx++) {
      if (alloc[entry_idx]) {
        wait_valid_[entry_idx] = false;
      } else if (set_wait[entry_idx]) {
        wait_valid_[entry_idx] = new_wait[entry_idx].valid;
      } else if (in.IdxWritten(wait_sq_[entry_idx].idx)) {
        wait_valid_[entry_idx] = false;
      }
      if (set_wait[entry_idx]) wait_sq_[entry_idx] = new_wait[entry_idx].sq;
    }

    // Records
    for (int slot = 0; slot < kSlots; slot++) {
      const Slot& disp = in.slot[slot];
      if (load[slot]) lq_index_[disp.lq.idx] = Index(disp.pc);
      if (accept[slot] && disp.op != kOpLoad) {
        sq_index_[disp.sq.idx] = Index(disp.pc);
        sq_store_[disp.sq.idx] = store[slot];
      }
    }

    // Violation records of both pipes, each with its oldest marked load
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      viol_store_[pipe] = in.viol[pipe];
      viol_sq_[pipe]    = in.viol_sq[pipe];
      viol_record_[pipe] = StoreOf(in, pipe);
      viol_found_[pipe]  = in.viol[pipe] && in.marks[pipe] != 0;
      bool current = false;
      for (int load = kPipes - 1; load >= 0; load--) {
        if (in.wb_valid[load] && in.wb_hit[load] && StoreHits(StoreOf(in, pipe), in, load)) {
          current = true;
          if (!viol_found_[pipe]) viol_load_[pipe] = in.wb_lq[load];
          if (SecondWordOnly(StoreOf(in, pipe), in, load)) second_word_hits++;
        }
      }
      if (current && !viol_found_[pipe]) current_hits++;
      viol_found_[pipe] = viol_found_[pipe] || current;
      if (in.viol[pipe] && in.marks[pipe] != 0) {
        int low = -1;
        int upper = -1;
        for (int entry_idx = kLq - 1; entry_idx >= 0; entry_idx--) {
          if (!((in.marks[pipe] >> entry_idx) & 1)) continue;
          low = entry_idx;
          if (entry_idx >= in.viol_younger[pipe].idx) upper = entry_idx;
        }
        viol_load_[pipe].idx  = upper >= 0 ? upper : low;
        viol_load_[pipe].wrap = in.viol_younger[pipe].wrap ^ (upper < 0);
      }
    }

    // Store waits and the hold of each store in ST
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      const int st = in.st[pipe].idx;
      hold_[pipe] = !sweep_ && store_wait_valid_[st] && !in.IdxWritten(store_wait_sq_[st].idx);
      if (store_wait_valid_[st] && !sweep_) {
        for (int other = 0; other < kStorePipes; other++) {
          if (other != pipe && in.addr[other] && !in.addr_park[other] &&
              in.addr_sq[other].idx == store_wait_sq_[st].idx) {
            released_by_other++;
          }
        }
      }
    }
    bool store_alloc[kSq] = {};
    bool store_set[kSq]   = {};
    Wait store_new[kSq];
    for (int slot = 0; slot < kSlots; slot++) {
      if (accept[slot] && in.slot[slot].op != kOpLoad) store_alloc[in.slot[slot].sq.idx] = true;
      if (update && d1_store_[slot]) {
        store_set[d1_sq_[slot].idx] = true;
        store_new[d1_sq_[slot].idx] = wait[slot];
      }
    }
    for (int entry_idx = 0; entry_idx < kSq; entry_idx++) {
      if (store_alloc[entry_idx] || sweep_) {
        store_wait_valid_[entry_idx] = false;
      } else if (store_set[entry_idx]) {
        store_wait_valid_[entry_idx] = store_new[entry_idx].valid;
        if (store_new[entry_idx].valid) store_predictions++;
      } else if (in.IdxWritten(store_wait_sq_[entry_idx].idx)) {
        store_wait_valid_[entry_idx] = false;
      }
      if (store_set[entry_idx]) store_wait_sq_[entry_idx] = store_new[entry_idx].sq;
    }

    // SSIT contents, from the write registered in the previous cycle
    if (wr_valid_) {
      for (int lane = 0; lane < 16; lane++) {
        if (wr_lane_[lane]) ssit_[lane * kRows + wr_row_] = wr_entry_;
      }
    }
    wr_valid_ = write;
    wr_row_   = write_row;
    wr_entry_ = write_entry;
    for (int lane = 0; lane < 16; lane++) wr_lane_[lane] = write_lane[lane];

    // Sweep and interval
    interval_prev_ = in.interval;
    if (sweep_) {
      sweep_ = sweep_row_ != kRows - 1;
      sweep_row_ = (sweep_row_ + 1) % kRows;
      count_ = 0;
    } else if (due) {
      sweep_     = true;
      sweep_row_ = 0;
      count_     = 0;
      interval_sweeps++;
    } else if (changed) {
      count_ = 0;
    } else {
      count_++;
    }

    // D1 registers
    for (int slot = 0; slot < kSlots; slot++) {
      d1_load_[slot]  = load[slot];
      d1_store_[slot] = store[slot];
      d1_lq_[slot]    = in.slot[slot].lq;
      d1_sq_[slot]    = in.slot[slot].sq;
      d1_read_[slot]  = read[slot];
    }
    d1_sweep_ = sweep_now;
  }

 private:
  Entry    ssit_[kSsit];
  bool     sweep_         = true;
  int      sweep_row_     = 0;
  uint32_t interval_prev_ = kIntervalReset;
  uint32_t count_         = 0;
  bool     lfst_valid_[kLfst] = {};
  Pos      lfst_sq_[kLfst];
  bool     wait_valid_[kLq] = {};
  Pos      wait_sq_[kLq];
  int      lq_index_[kLq] = {};
  Entry    lq_entry_[kLq];
  int      sq_index_[kSq] = {};
  Entry    sq_entry_[kSq];
  bool     sq_store_[kSq] = {};
  bool     d1_load_[kSlots]  = {};
  bool     d1_store_[kSlots] = {};
  Pos      d1_lq_[kSlots];
  Pos      d1_sq_[kSlots];
  Entry    d1_read_[kSlots];
  bool     d1_sweep_ = true;
  bool     viol_store_[kStorePipes] = {};
  bool     viol_found_[kStorePipes] = {};
  int      viol_counted_ = 0;
  Pos      viol_sq_[kStorePipes];
  Pos      viol_load_[kStorePipes];
  Store    viol_record_[kStorePipes];
  bool     chosen_ = false;
  Pos      chosen_lq_;
  Pos      chosen_sq_;
  Train    train_;
  bool     wr_valid_     = false;
  int      wr_row_       = 0;
  bool     wr_lane_[16]  = {};
  Entry    wr_entry_;
  bool     store_wait_valid_[kSq] = {};
  Pos      store_wait_sq_[kSq];
  bool     hold_[kStorePipes] = {};
};

// ----------------------------------------------------------------------------
// Stimulus: a ROB of loads and SQ operations
// ----------------------------------------------------------------------------

struct Op {
  int      kind;
  uint16_t pc;
  Pos      lq;      // own position for a load
  Pos      sq;      // own position for an SQ operation
  Pos      lq_at;   // LQ tail at dispatch, the lq_younger of a store
  uint64_t dispatched = 0;
  bool     addr_known = false;
};

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : random_(seed) {}

  bool Chance(double p) { return std::uniform_real_distribution<double>(0, 1)(random_) < p; }
  int Range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(random_); }

  Inputs Next(uint64_t cycle) {
    Inputs in;
    in.enable   = enable_;
    in.interval = interval_;
    if (Chance(0.002)) enable_ = !enable_ || Chance(0.5);
    if (Chance(0.0005)) interval_ = Chance(0.5) ? static_cast<uint32_t>(Range(70, 400)) : 0;

    // Commit from the head
    while (!rob_.empty() && Chance(0.3)) {
      const Op& head = rob_.front();
      if (head.kind != kOpLoad && head.kind != kOpFence && !head.addr_known) break;
      rob_.pop_front();
    }

    // Store addresses, up to one a pipe, sometimes a DTLB park, sometimes
    // with a violation. Both pipes often find a violation in one cycle.
    std::vector<size_t> pending;
    for (size_t i = 0; i < rob_.size(); i++) {
      if ((rob_[i].kind == kOpStore || rob_[i].kind == kOpAmo) && !rob_[i].addr_known) {
        pending.push_back(i);
      }
    }
    const bool both_violate = Chance(0.05);
    size_t picked[kStorePipes] = {};
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      if (pending.empty() || !(both_violate || Chance(0.25))) continue;
      const size_t choice = Chance(0.6) ? 0 : Range(0, static_cast<int>(pending.size()) - 1);
      const size_t pick   = pending[choice];
      pending.erase(pending.begin() + static_cast<long>(choice));
      picked[pipe]        = pick;
      Op& op              = rob_[pick];
      in.addr[pipe]       = true;
      in.addr_sq[pipe]    = op.sq;
      in.addr_park[pipe]  = !both_violate && Chance(0.1);
      if (!in.addr_park[pipe]) op.addr_known = true;
      if (!in.addr_park[pipe] && (both_violate || Chance(0.35))) {
        std::vector<size_t> younger;
        for (size_t i = pick + 1; i < rob_.size(); i++) {
          if (rob_[i].kind == kOpLoad) younger.push_back(i);
        }
        in.viol_sq[pipe]      = op.sq;
        in.viol_younger[pipe] = op.lq_at;
        StoreShape(in, pipe);
        for (size_t i : younger) {
          if (rob_[i].dispatched + kLoadToLw < cycle) younger_[pipe].push_back(rob_[i].lq);
        }
        if (!younger.empty()) {
          // Some searches mark nothing in the LQ and find loads in LW only
          in.viol[pipe]   = true;
          const int marks = Chance(0.3) ? 0 : Range(1, 2);
          for (int m = 0; m < marks; m++) {
            in.marks[pipe] |= 1ull << rob_[younger[Range(0, static_cast<int>(younger.size()) - 1)]].lq.idx;
          }
        } else {
          in.viol[pipe] = Chance(0.2);
        }
      }
    }

    // Flush from a random operation, never in the cycle of a store address
    if (!in.addr[0] && !in.addr[1] && !rob_.empty() && Chance(0.01)) {
      const size_t from = Range(0, static_cast<int>(rob_.size()) - 1);
      in.flush    = true;
      in.flush_sq = sq_tail_;
      Pos lq      = lq_tail_;
      for (size_t i = rob_.size(); i-- > from;) {
        if (rob_[i].kind == kOpLoad) lq = rob_[i].lq;
        else in.flush_sq = rob_[i].sq;
      }
      rob_.erase(rob_.begin() + from, rob_.end());
      lq_tail_ = lq;
      sq_tail_ = in.flush_sq;
    }

    // Dispatch
    int lq_used = 0;
    int sq_used = 0;
    for (const Op& op : rob_) (op.kind == kOpLoad ? lq_used : sq_used)++;
    in.ready = lq_used <= kLq - kSlots && sq_used <= kSq - kSlots;
    if (!in.flush && in.ready && cycle > 2 && Chance(0.7)) {
      for (int slot = 0; slot < kSlots; slot++) {
        Slot& disp = in.slot[slot];
        disp.lq    = lq_tail_;
        disp.sq    = sq_tail_;
        if (!Chance(0.75)) continue;
        const int roll = Range(0, 99);
        disp.valid     = true;
        disp.op        = roll < 50 ? kOpLoad : roll < 90 ? kOpStore : roll < 95 ? kOpAmo : kOpFence;
        if (disp.op == kOpLoad) {
          disp.pc  = kLoadPcs[Range(0, static_cast<int>(kLoadPcs.size()) - 1)];
          rob_.push_back({kOpLoad, disp.pc, lq_tail_, sq_tail_, lq_tail_, cycle});
          lq_tail_ = Advance(lq_tail_, kLq);
        } else {
          disp.pc = kStorePcs[Range(0, static_cast<int>(kStorePcs.size()) - 1)];
          rob_.push_back({disp.op, disp.pc, lq_tail_, sq_tail_, lq_tail_, cycle});
          sq_tail_ = Advance(sq_tail_, kSq);
        }
      }
    } else if ((in.flush || !in.ready) && Chance(0.3)) {
      // Slots presented while dispatch is refused must be ignored, also where
      // their positions run past the tail onto the oldest entries
      Pos lq = lq_tail_;
      Pos sq = sq_tail_;
      for (int slot = 0; slot < kSlots; slot++) {
        Slot& disp = in.slot[slot];
        disp.valid = true;
        disp.op    = Chance(0.5) ? kOpLoad : kOpStore;
        disp.pc    = disp.op == kOpLoad ? kLoadPcs[Range(0, static_cast<int>(kLoadPcs.size()) - 1)]
                                        : kStorePcs[Range(0, static_cast<int>(kStorePcs.size()) - 1)];
        disp.lq    = lq;
        disp.sq    = sq;
        if (disp.op == kOpLoad) lq = Advance(lq, kLq);
        else sq = Advance(sq, kSq);
      }
    }

    // Loads leaving LW, often younger than a store in SM now or in the
    // previous cycle and on its word. A load reaches LW some cycles after its
    // dispatch, so that its SSIT entry has been recorded.
    std::vector<Pos> issued;
    for (const Op& op : rob_) {
      if (op.kind == kOpLoad && op.dispatched + kLoadToLw < cycle) issued.push_back(op.lq);
    }
    for (int load = 0; load < kPipes; load++) {
      in.wb_valid[load] = !issued.empty() && Chance(0.5);
      if (!issued.empty()) in.wb_lq[load] = issued[Range(0, static_cast<int>(issued.size()) - 1)];
      in.wb_hit[load]   = Chance(0.7);
      in.wb_size[load]  = Range(0, 3);
      in.wb_pa[load]    = (static_cast<uint64_t>(Range(0, 3)) << 3) | Range(0, 7);
      const int store   = Range(0, kStorePipes - 1);
      const bool now    = Chance(0.5);
      const Inputs& source = now ? in : last_;
      if (source.viol[store] && Chance(0.7)) {
        const bool second = source.viol_second_mask[store] != 0 && Chance(0.5);
        const uint64_t word = second ? source.viol_second_pa[store] : source.viol_pa[store];
        in.wb_pa[load] = (word & ~7ull) | (in.wb_pa[load] & 7);
        const std::vector<Pos>& younger = now ? younger_[store] : last_younger_[store];
        if (!younger.empty()) in.wb_lq[load] = younger[Range(0, static_cast<int>(younger.size()) - 1)];
      }
    }
    last_ = in;
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      last_younger_[pipe] = younger_[pipe];
      younger_[pipe].clear();
    }

    // Loads presented in LA, issued after their dispatch cycle
    std::vector<size_t> loads;
    for (size_t i = 0; i < rob_.size(); i++) {
      if (rob_[i].kind == kOpLoad && rob_[i].dispatched < cycle) loads.push_back(i);
    }
    for (int pipe = 0; pipe < kPipes; pipe++) {
      in.la[pipe] = loads.empty() ? Pos() : rob_[loads[Range(0, static_cast<int>(loads.size()) - 1)]].lq;
    }

    // Store in ST, issued after its dispatch cycle
    std::vector<size_t> stores;
    for (size_t i = 0; i < rob_.size(); i++) {
      if (rob_[i].kind != kOpLoad && rob_[i].dispatched + 1 < cycle) stores.push_back(i);
    }
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      in.st[pipe] = stores.empty() ? Pos() : rob_[stores[Range(0, static_cast<int>(stores.size()) - 1)]].sq;
    }

    // Often a store in ST behind the store whose address the other pipe
    // writes, with the same pc, so that the write releases its hold
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      const int other = 1 - pipe;
      if (!in.addr[other] || in.addr_park[other] || !Chance(0.5)) continue;
      const size_t writer = picked[other];
      if (writer >= rob_.size() || rob_[writer].sq != in.addr_sq[other]) continue;
      for (size_t i = writer + 1; i < rob_.size(); i++) {
        if (rob_[i].kind == kOpStore && rob_[i].pc == rob_[writer].pc &&
            rob_[i].dispatched + 1 < cycle) {
          in.st[pipe] = rob_[i].sq;
          break;
        }
      }
    }
    return in;
  }

  // Word and bytes of a store in SM. The second word is always the next one
  // and carries no bytes for a store within one word. A split store holds the
  // bytes past its first word there, and an AMOCAS.Q its upper doubleword.
  void StoreShape(Inputs& in, int pipe) {
    const uint64_t word = static_cast<uint64_t>(Range(0, 3));
    const int      roll = Range(0, 99);
    in.viol_pa[pipe]        = word << 3;
    in.viol_second_pa[pipe] = (word + 1) << 3;
    if (roll < 60) {
      in.viol_mask[pipe] = static_cast<uint8_t>(Range(1, 255));
    } else if (roll < 85) {
      const int bytes           = 1 << Range(1, 3);
      const int offset          = Range(9 - bytes, 7);
      in.viol_mask[pipe]        = static_cast<uint8_t>(0xff << offset);
      in.viol_second_mask[pipe] = static_cast<uint8_t>((1 << (offset + bytes - 8)) - 1);
    } else {
      in.viol_pa[pipe]          = (word & ~1ull) << 3;
      in.viol_second_pa[pipe]   = (word | 1) << 3;
      in.viol_mask[pipe]        = 0xff;
      in.viol_second_mask[pipe] = 0xff;
    }
  }

  // A wait must name an older plain store whose address is not known
  std::string CheckWait(const Pos& lq, const Wait& wait) const {
    int load = -1;
    for (size_t i = 0; i < rob_.size(); i++) {
      if (rob_[i].kind == kOpLoad && rob_[i].lq == lq) load = static_cast<int>(i);
    }
    if (load < 0) return "";
    for (int i = 0; i < load; i++) {
      const Op& op = rob_[i];
      if (op.kind == kOpLoad || op.sq != wait.sq) continue;
      if (op.kind != kOpStore) return "names an SQ operation that is not a store";
      if (op.addr_known) return "names a store whose address is known";
      return "";
    }
    return "names no older store in the queue (sq " + std::to_string(wait.sq.Raw()) + ")";
  }

 private:
  std::mt19937_64 random_;
  std::deque<Op>  rob_;
  Pos             lq_tail_;
  Pos             sq_tail_;
  bool            enable_   = true;
  uint32_t        interval_ = kIntervalReset;
  Inputs          last_;
  std::vector<Pos> younger_[kStorePipes];
  std::vector<Pos> last_younger_[kStorePipes];
};

// ----------------------------------------------------------------------------
// Design under test
// ----------------------------------------------------------------------------

void Apply(Vlgh_ssp_tb* dut, const Inputs& in) {
  uint8_t  valid = 0;
  uint16_t ops   = 0;
  uint64_t pcs   = 0;
  uint32_t lqs   = 0;
  uint32_t sqs   = 0;
  for (int slot = 0; slot < kSlots; slot++) {
    const Slot& disp = in.slot[slot];
    valid |= static_cast<uint8_t>(disp.valid) << slot;
    ops |= static_cast<uint16_t>(disp.op & 7) << (3 * slot);
    pcs |= static_cast<uint64_t>(disp.pc) << (16 * slot);
    lqs |= disp.lq.Raw() << (kPosW * slot);
    sqs |= disp.sq.Raw() << (kPosW * slot);
  }
  dut->disp_valid_i       = valid;
  dut->disp_op_i          = ops;
  dut->disp_pc_i          = pcs;
  dut->disp_ready_i       = in.ready;
  dut->disp_lq_i          = lqs;
  dut->disp_sq_i          = sqs;
  dut->flush_valid_i      = in.flush;
  dut->flush_sq_i         = in.flush_sq.Raw();
  dut->addr_valid_i       = in.addr[0] | (in.addr[1] << 1);
  dut->addr_park_i        = in.addr_park[0] | (in.addr_park[1] << 1);
  dut->addr_sq_i          = in.addr_sq[0].Raw() | (in.addr_sq[1].Raw() << kPosW);
  dut->viol_valid_i       = in.viol[0] | (in.viol[1] << 1);
  dut->viol_sq_i          = in.viol_sq[0].Raw() | (in.viol_sq[1].Raw() << kPosW);
  dut->viol_lq_younger_i  = in.viol_younger[0].Raw() | (in.viol_younger[1].Raw() << kPosW);
  dut->viol_marks0_i      = in.marks[0];
  dut->viol_marks1_i      = in.marks[1];
  dut->viol_pa0_i         = in.viol_pa[0];
  dut->viol_pa1_i         = in.viol_pa[1];
  dut->viol_mask_i        = in.viol_mask[0] | (in.viol_mask[1] << 8);
  dut->viol_second_pa0_i  = in.viol_second_pa[0];
  dut->viol_second_pa1_i  = in.viol_second_pa[1];
  dut->viol_second_mask_i = in.viol_second_mask[0] | (in.viol_second_mask[1] << 8);
  dut->wb_valid_i         = in.wb_valid[0] | (in.wb_valid[1] << 1);
  dut->wb_hit_i           = in.wb_hit[0] | (in.wb_hit[1] << 1);
  dut->wb_lq_i            = in.wb_lq[0].Raw() | (in.wb_lq[1].Raw() << kPosW);
  dut->wb_size_i          = in.wb_size[0] | (in.wb_size[1] << 3);
  dut->wb_pa0_i           = in.wb_pa[0];
  dut->wb_pa1_i           = in.wb_pa[1];
  dut->la_lq_i            = in.la[0].Raw() | (in.la[1].Raw() << kPosW);
  dut->st_sq_i            = in.st[0].Raw() | (in.st[1].Raw() << kPosW);
  dut->enable_i           = in.enable;
  dut->interval_i         = in.interval;
}

Outputs Read(const Vlgh_ssp_tb* dut) {
  Outputs out;
  for (int pipe = 0; pipe < kPipes; pipe++) {
    out.wait[pipe].valid = (dut->wait_valid_o >> pipe) & 1;
    out.wait[pipe].sq    = Pos::FromRaw((dut->wait_sq_o >> (kPosW * pipe)) & 0x7f);
  }
  out.violations = dut->stat_violations_o;
  for (int pipe = 0; pipe < kStorePipes; pipe++) out.hold[pipe] = (dut->hold_o >> pipe) & 1;
  out.store_wait = dut->store_wait_o;
  out.train      = dut->train_valid_o;
  out.train_lq   = Pos::FromRaw(dut->train_lq_o);
  out.train_sq   = Pos::FromRaw(dut->train_sq_o);
  return out;
}

// Differences between the design and the model in one cycle
int Compare(uint64_t cycle, const Inputs& in, const Outputs& got, const Outputs& expect) {
  int failures = 0;
  for (int pipe = 0; pipe < kPipes; pipe++) {
    const Wait& g = got.wait[pipe];
    const Wait& e = expect.wait[pipe];
    if (g.valid != e.valid || (g.valid && g.sq != e.sq)) {
      std::printf("FAIL cycle %llu pipe %d lq %d: wait %d sq %u, model %d sq %u\n",
                  static_cast<unsigned long long>(cycle), pipe, in.la[pipe].idx, g.valid,
                  g.sq.Raw(), e.valid, e.sq.Raw());
      failures++;
    }
  }
  if (got.violations != expect.violations) {
    std::printf("FAIL cycle %llu: violations %d, model %d\n",
                static_cast<unsigned long long>(cycle), got.violations, expect.violations);
    failures++;
  }
  if (got.train != expect.train ||
      (got.train && (got.train_lq != expect.train_lq || got.train_sq != expect.train_sq))) {
    std::printf("FAIL cycle %llu: training %d lq %u sq %u, model %d lq %u sq %u\n",
                static_cast<unsigned long long>(cycle), got.train, got.train_lq.Raw(),
                got.train_sq.Raw(), expect.train, expect.train_lq.Raw(), expect.train_sq.Raw());
    failures++;
  }
  for (int pipe = 0; pipe < kStorePipes; pipe++) {
    if (got.hold[pipe] != expect.hold[pipe]) {
      std::printf("FAIL cycle %llu: pipe %d hold %d, model %d\n",
                  static_cast<unsigned long long>(cycle), pipe, got.hold[pipe],
                  expect.hold[pipe]);
      failures++;
    }
  }
  if (got.store_wait != expect.store_wait) {
    std::printf("FAIL cycle %llu: waits %012llx, model %012llx\n",
                static_cast<unsigned long long>(cycle),
                static_cast<unsigned long long>(got.store_wait),
                static_cast<unsigned long long>(expect.store_wait));
    failures++;
  }
  return failures;
}

void Reset(Vlgh_ssp_tb* dut) {
  dut->clk_i  = 0;
  dut->rst_ni = 0;
  Apply(dut, Inputs());
  dut->eval();
  dut->clk_i = 1;
  dut->eval();
  dut->clk_i = 0;
  dut->eval();
  dut->rst_ni = 1;
  dut->eval();
}

// ----------------------------------------------------------------------------
// Directed case: refused slots over a full SQ
// ----------------------------------------------------------------------------

enum class Refusal { kInvalid, kNotReady, kFlush };

// A store at the SQ head is trained after a cycle of refused slots whose SQ
// positions wrap onto it. The refused slots must leave its record alone, so
// the next dispatch of the same load and store pair predicts a wait.
int RefusedSlotsCase(Refusal refusal, const char* name) {
  auto*    dut = new Vlgh_ssp_tb;
  Model    model;
  uint64_t cycle     = 0;
  int      failures  = 0;
  int      predicted = 0;
  Pos      lq_tail;
  Pos      sq_tail;
  Pos      youngest_sq;
  int      sq_used = 0;

  const uint16_t store_pc = kStorePcs[1];
  const uint16_t load_pc  = kLoadPcs[1];
  const uint16_t fence_pc = 0x0200;

  auto ready = [&] { return sq_used <= kSq - kSlots; };
  auto take = [&](Slot& slot, int op, uint16_t pc) {
    slot = {true, op, pc, lq_tail, sq_tail};
    if (op == kOpLoad) {
      lq_tail = Advance(lq_tail, kLq);
    } else {
      youngest_sq = sq_tail;
      sq_tail     = Advance(sq_tail, kSq);
      sq_used++;
    }
  };
  auto next = [&] {
    Inputs in;
    in.ready = ready();
    return in;
  };
  auto step = [&](const Inputs& in) {
    Apply(dut, in);
    dut->eval();
    const Outputs expect = model.Evaluate(in);
    failures += Compare(cycle, in, Read(dut), expect);
    predicted += expect.wait[0].valid;
    dut->clk_i = 1;
    dut->eval();
    model.Step(in);
    dut->clk_i = 0;
    dut->eval();
    cycle++;
  };
  auto idle = [&](int cycles) {
    for (int i = 0; i < cycles; i++) step(next());
  };

  // Sweep after reset
  Reset(dut);
  idle(kRows + 6);

  // Store and younger load
  Inputs first = next();
  const Pos store_lq_at = lq_tail;
  take(first.slot[0], kOpStore, store_pc);
  take(first.slot[1], kOpLoad, load_pc);
  const Pos store_sq = first.slot[0].sq;
  const Pos load_lq  = first.slot[1].lq;
  step(first);

  // Fences up to a full SQ
  while (sq_used < kSq) {
    Inputs fill = next();
    const int room  = kSq - kSlots - sq_used;
    const int count = room > 0 ? std::min(kSlots, room) : kSlots;
    for (int slot = 0; slot < count; slot++) take(fill.slot[slot], kOpFence, fence_pc);
    step(fill);
  }
  idle(3);

  // Refused slots from the tail, the first one on the store
  Inputs refused = next();
  const int refused_ops[kSlots] = {kOpStore, kOpAmo, kOpFence, kOpStore};
  Pos sq = sq_tail;
  for (int slot = 0; slot < kSlots; slot++) {
    refused.slot[slot] = {refusal != Refusal::kInvalid, refused_ops[slot], store_pc, lq_tail, sq};
    sq = Advance(sq, kSq);
  }
  if (refusal == Refusal::kFlush) {
    refused.flush    = true;
    refused.flush_sq = youngest_sq;
    sq_tail          = youngest_sq;
    sq_used--;
  }
  step(refused);
  idle(2);

  // Violation of the store against the load
  Inputs violation = next();
  violation.addr[0]         = true;
  violation.addr_sq[0]      = store_sq;
  violation.viol[0]         = true;
  violation.viol_sq[0]      = store_sq;
  violation.viol_younger[0] = store_lq_at;
  violation.marks[0]        = 1ull << load_lq.idx;
  violation.viol_mask[0]    = 0xff;
  step(violation);
  idle(6);

  // Everything commits, and the pair is dispatched again
  sq_used = 0;
  Inputs again = next();
  take(again.slot[0], kOpStore, store_pc);
  take(again.slot[1], kOpLoad, load_pc);
  const Pos load_again = again.slot[1].lq;
  step(again);
  for (int i = 0; i < 4; i++) {
    Inputs issue = next();
    issue.la[0] = load_again;
    issue.la[1] = load_again;
    step(issue);
  }

  std::printf("  %-20s %d\n", name, predicted);
  if (predicted == 0) {
    std::printf("FAIL %s: no prediction\n", name);
    failures++;
  }
  dut->final();
  delete dut;
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  const uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  Verilated::commandArgs(argc, argv);
  auto* dut = new Vlgh_ssp_tb;

  Stimulus stimulus(seed);
  Model    model;
  int      failures = 0;
  uint64_t waits_seen = 0;
  uint64_t violations = 0;
  uint64_t holds      = 0;
  uint64_t holds_by_pipe[kStorePipes] = {};
  uint64_t addr_writes_by_pipe[kStorePipes] = {};
  uint64_t addr_pairs = 0;

  Reset(dut);

  for (uint64_t cycle = 0; cycle < kCycles && failures < 10; cycle++) {
    const Inputs in = stimulus.Next(cycle);
    Apply(dut, in);
    dut->eval();

    const Outputs got    = Read(dut);
    const Outputs expect = model.Evaluate(in);
    failures += Compare(cycle, in, got, expect);
    for (int pipe = 0; pipe < kPipes; pipe++) {
      if (!got.wait[pipe].valid) continue;
      waits_seen++;
      const std::string problem = stimulus.CheckWait(in.la[pipe], got.wait[pipe]);
      if (!problem.empty()) {
        std::printf("FAIL cycle %llu pipe %d lq %d: wait %s\n",
                    static_cast<unsigned long long>(cycle), pipe, in.la[pipe].idx,
                    problem.c_str());
        failures++;
      }
    }
    violations += got.violations;
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      holds += got.hold[pipe];
      holds_by_pipe[pipe] += got.hold[pipe];
    }
    for (int pipe = 0; pipe < kStorePipes; pipe++) {
      addr_writes_by_pipe[pipe] += in.addr[pipe] && !in.addr_park[pipe];
    }
    addr_pairs += in.addr[0] && !in.addr_park[0] && in.addr[1] && !in.addr_park[1];

    dut->clk_i = 1;
    dut->eval();
    model.Step(in);
    dut->clk_i = 0;
    dut->eval();
  }

  // Every run must reach the cases below
  struct Goal {
    const char* name;
    uint64_t    reached;
    uint64_t    needed;
  };
  const Goal goals[] = {
      {"waits presented", waits_seen, 200},
      {"predictions", model.predictions, 200},
      {"store predictions", model.store_predictions, 100},
      {"stores held", holds, 50},
      {"violations", violations, 100},
      {"trainings", model.trainings, 20},
      {"interval sweeps", model.interval_sweeps, 1},
      {"pipe 0 holds", holds_by_pipe[0], 20},
      {"pipe 1 holds", holds_by_pipe[1], 20},
      {"pipe 0 addresses", addr_writes_by_pipe[0], 1000},
      {"pipe 1 addresses", addr_writes_by_pipe[1], 1000},
      {"address pairs", addr_pairs, 200},
      {"other pipe releases", model.released_by_other, 20},
      {"double violations", model.double_violations, 50},
      {"pipe 1 trains", model.younger_pipe_wins, 10},
      {"current pipe hits", model.current_hits, 50},
      {"previous pipe hits", model.previous_hits, 50},
      {"second word hits", model.second_word_hits, 50},
  };
  for (const Goal& goal : goals) {
    std::printf("  %-20s %llu\n", goal.name, static_cast<unsigned long long>(goal.reached));
    if (goal.reached < goal.needed) {
      std::printf("FAIL %s: %llu, at least %llu needed\n", goal.name,
                  static_cast<unsigned long long>(goal.reached),
                  static_cast<unsigned long long>(goal.needed));
      failures++;
    }
  }

  dut->final();
  delete dut;

  failures += RefusedSlotsCase(Refusal::kInvalid, "refused invalid");
  failures += RefusedSlotsCase(Refusal::kNotReady, "refused not ready");
  failures += RefusedSlotsCase(Refusal::kFlush, "refused in flush");

  std::printf("%s unit-ssp seed %llu\n", failures ? "FAIL" : "PASS",
              static_cast<unsigned long long>(seed));
  return failures ? 1 : 0;
}
