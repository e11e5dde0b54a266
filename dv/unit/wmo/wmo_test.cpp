// ----------------------------------------------------------------------------
// wmo_test.cpp
// Random RVWMO squash decision test against a pairwise model
// ----------------------------------------------------------------------------

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "Vlgh_wmo_tb.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr int kLq      = 64;
constexpr int kSq      = 48;
constexpr int kHalves  = 2;
constexpr int kPosW    = 7;
constexpr int kOpW     = 3;
constexpr int kFmW     = 4;
constexpr int kCycles  = 20000;
constexpr int kFmTso   = 8;

constexpr int kOpStore  = 1;
constexpr int kOpAmo    = 2;
constexpr int kOpLr     = 3;
constexpr int kOpSc     = 4;
constexpr int kOpFence  = 5;
constexpr int kOpSfence = 6;

// ----------------------------------------------------------------------------
// Store queue positions, counted 0 to 2 * kSq - 1 with the wrap bit on top
// ----------------------------------------------------------------------------

int PosIdx(int pos) { return pos % kSq; }
int PosWrap(int pos) { return pos / kSq; }
int PosRaw(int pos) { return (PosWrap(pos) << (kPosW - 1)) | PosIdx(pos); }
int PosWrapAdd(int pos, int count) { return ((pos + count) % (2 * kSq) + 2 * kSq) % (2 * kSq); }

// An operation is older than a limit when the limit lies 1 to kSq positions
// after it
bool SqOlder(int operation, int limit) {
  const int distance = ((limit - operation) % (2 * kSq) + 2 * kSq) % (2 * kSq);
  return distance >= 1 && distance <= kSq;
}

// ----------------------------------------------------------------------------
// Inputs of one cycle
// ----------------------------------------------------------------------------

struct Load {
  bool valid    = false;
  bool commit   = false;
  bool armed[kHalves] = {};
  bool value    = false;
  bool pa_known = false;
  int  sq_older = 0;
  bool line[kHalves] = {};
  bool set[kHalves]  = {};
};

struct SqOp {
  bool valid      = false;
  bool incomplete = false;
  int  op         = kOpStore;
  bool succ_r     = false;
  int  fm         = 0;
  bool aq         = false;
};

struct Inputs {
  bool rvwmo   = true;
  int  lq_head = 0;
  Load load[kLq];
  int  sq_head = 0;
  int  sq_head_pos = 0;
  int  sq_count = 0;
  SqOp sq[kSq];
};

struct Order {
  bool valid = false;
  int  pos   = 0;
  int  op    = kOpStore;
  bool tso   = false;
};

bool OrdersReads(const SqOp& entry) {
  switch (entry.op) {
    case kOpFence: return entry.succ_r || entry.fm == kFmTso;
    case kOpAmo:
    case kOpLr:
    case kOpSc:    return entry.aq;
    default:       return false;
  }
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  // Load sq_older positions are drawn around the SQ of the previous cycle,
  // whose oldest ordering operation the decision sees in this one
  Inputs Next(int prev_sq_pos, int prev_sq_count) {
    Inputs in;
    in.rvwmo = Chance(0.85);

    // Store queue
    in.sq_head_pos = Below(2 * kSq);
    in.sq_head     = PosIdx(in.sq_head_pos);
    in.sq_count    = Below(kSq + 1);
    const double order_rate = Pick({0.0, 0.05, 0.3});
    for (int entry = 0; entry < kSq; entry++) {
      SqOp& op = in.sq[entry];
      op.op         = Chance(order_rate) ? Pick({kOpAmo, kOpLr, kOpSc, kOpFence, kOpFence}) :
                                           Pick({kOpStore, kOpStore, kOpStore, kOpSfence});
      op.succ_r     = Chance(0.5);
      op.fm         = Pick({0, 0, kFmTso, 3});
      op.aq         = Chance(0.5);
      op.incomplete = Chance(0.9);
    }
    for (int offset = 0; offset < in.sq_count; offset++) {
      in.sq[PosIdx(PosWrapAdd(in.sq_head_pos, offset))].valid = true;
    }

    // Load queue
    in.lq_head       = Below(kLq);
    const int count  = Pick({Below(4), Below(16), Below(kLq + 1)});
    const int commit = Below(4);
    const double value_rate = Pick({0.5, 0.8, 0.95});
    const double known_rate = Pick({0.7, 0.95});
    const double line_rate  = Pick({0.1, 0.3});
    const double set_rate   = Pick({0.1, 0.3});
    const bool inv  = Chance(0.7);
    const bool lost = Chance(0.3);
    int sq_older    = PosWrapAdd(prev_sq_pos, -Below(3));
    const int limit = PosWrapAdd(prev_sq_pos, prev_sq_count + 1);
    for (int offset = 0; offset < kLq; offset++) {
      Load& load = in.load[(in.lq_head + offset) % kLq];
      if (offset >= count) {
        load = Garbage();
        continue;
      }
      load.valid    = true;
      load.commit   = offset < commit;
      load.value    = Chance(value_rate) || (load.commit && Chance(0.9));
      load.pa_known = load.value || Chance(known_rate);
      const bool split = Chance(0.2);
      for (int half = 0; half < kHalves; half++) {
        if (half == 1 && !split) continue;
        const bool placed = load.pa_known || Chance(0.5);
        load.armed[half] = placed && (load.value ? Chance(0.9) : Chance(0.3));
        load.line[half]  = placed && inv && Chance(line_rate);
        load.set[half]   = placed && lost && Chance(set_rate);
      }
      if (sq_older != limit && Chance(0.3)) sq_older = PosWrapAdd(sq_older, 1);
      load.sq_older = sq_older;
    }
    return in;
  }

 private:
  std::mt19937_64 rng_;

  bool Chance(double rate) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < rate; }
  int  Below(int limit) { return static_cast<int>(rng_() % static_cast<uint64_t>(limit)); }

  template <typename T>
  T Pick(std::initializer_list<T> values) {
    return *(values.begin() + Below(static_cast<int>(values.size())));
  }

  // An entry outside the queue carries random state
  Load Garbage() {
    Load load;
    load.commit   = Chance(0.5);
    load.value    = Chance(0.5);
    load.pa_known = Chance(0.5);
    load.sq_older = Below(2 * kSq);
    for (int half = 0; half < kHalves; half++) {
      load.armed[half] = Chance(0.5);
      load.line[half]  = Chance(0.5);
      load.set[half]   = Chance(0.5);
    }
    return load;
  }
};

// ----------------------------------------------------------------------------
// Pairwise model
// ----------------------------------------------------------------------------

Order OldestOrder(const Inputs& in) {
  Order order;
  for (int offset = 0; offset < kSq && !order.valid; offset++) {
    const SqOp& entry = in.sq[(in.sq_head + offset) % kSq];
    if (entry.valid && entry.incomplete && OrdersReads(entry)) {
      order.valid = true;
      order.pos   = PosWrapAdd(in.sq_head_pos, offset);
      order.op    = entry.op;
      order.tso   = entry.op == kOpFence && entry.fm == kFmTso;
    }
  }
  return order;
}

int Age(int entry, int head) { return (entry - head + kLq) % kLq; }

struct Decision {
  bool hit     = false;
  bool squash  = false;
  bool tso     = false;
  bool unknown = false;
  bool line    = false;
  bool set     = false;
  bool order   = false;
  bool passed  = false;  // an older load without its value on another known line
};

Decision Decide(const Inputs& in, const Order& order, int entry) {
  Decision result;
  const Load& load = in.load[entry];
  const bool live  = load.valid && !load.commit;
  bool on_line = false;
  bool in_set  = false;
  for (int half = 0; half < kHalves; half++) {
    on_line = on_line || (load.armed[half] && load.line[half]);
    in_set  = in_set || (load.armed[half] && load.set[half]);
  }
  result.hit   = live && (on_line || in_set);
  result.order = order.valid && SqOlder(order.pos, load.sq_older);

  bool prior_live = false;
  for (int other = 0; other < kLq; other++) {
    const Load& older = in.load[other];
    if (Age(other, in.lq_head) >= Age(entry, in.lq_head)) continue;
    if (!older.valid || older.commit) continue;
    prior_live = true;
    if (older.value) continue;
    const bool older_line = older.line[0] || older.line[1];
    const bool older_set  = older.set[0] || older.set[1];
    if (!older.pa_known) result.unknown = true;
    if (older.pa_known && on_line && older_line) result.line = true;
    if (older.pa_known && in_set && older_set) result.set = true;
    if (older.pa_known && !(on_line && older_line) && !(in_set && older_set)) result.passed = true;
  }
  result.squash = in.rvwmo && result.hit &&
                  (result.order || result.unknown || result.line || result.set);
  result.tso = result.hit && (prior_live || result.order);
  return result;
}

// ----------------------------------------------------------------------------
// Port access
// ----------------------------------------------------------------------------

template <typename Wide>
void SetField(Wide& wide, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int at = lsb + bit;
    const uint32_t mask = 1u << (at % 32);
    if ((value >> bit) & 1u) wide[at / 32] |= mask;
    else wide[at / 32] &= ~mask;
  }
}

void Apply(Vlgh_wmo_tb* dut, const Inputs& in) {
  dut->rvwmo_i   = in.rvwmo;
  dut->lq_head_i = in.lq_head;
  uint64_t valid = 0, commit = 0, value = 0, known = 0;
  for (int entry = 0; entry < kLq; entry++) {
    const Load& load = in.load[entry];
    const uint64_t bit = 1ull << entry;
    if (load.valid) valid |= bit;
    if (load.commit) commit |= bit;
    if (load.value) value |= bit;
    if (load.pa_known) known |= bit;
    for (int half = 0; half < kHalves; half++) {
      SetField(dut->armed_i, entry * kHalves + half, 1, load.armed[half]);
      SetField(dut->line_hit_i, entry * kHalves + half, 1, load.line[half]);
      SetField(dut->set_hit_i, entry * kHalves + half, 1, load.set[half]);
    }
    SetField(dut->sq_older_i, entry * kPosW, kPosW, PosRaw(load.sq_older));
  }
  dut->valid_i    = valid;
  dut->commit_i   = commit;
  dut->value_i    = value;
  dut->pa_known_i = known;

  uint64_t sq_valid = 0, sq_wrap = 0, sq_incomplete = 0, sq_succ_r = 0, sq_aq = 0;
  for (int entry = 0; entry < kSq; entry++) {
    const SqOp& op = in.sq[entry];
    const uint64_t bit = 1ull << entry;
    // Entries before the head belong to the next lap
    const int wrap = PosWrap(in.sq_head_pos) ^ (entry < in.sq_head ? 1 : 0);
    if (op.valid) sq_valid |= bit;
    if (wrap) sq_wrap |= bit;
    if (op.incomplete) sq_incomplete |= bit;
    if (op.succ_r) sq_succ_r |= bit;
    if (op.aq) sq_aq |= bit;
    SetField(dut->sq_op_i, entry * kOpW, kOpW, op.op);
    SetField(dut->sq_fm_i, entry * kFmW, kFmW, op.fm);
  }
  dut->sq_valid_i      = sq_valid;
  dut->sq_wrap_i       = sq_wrap;
  dut->sq_incomplete_i = sq_incomplete;
  dut->sq_succ_r_i     = sq_succ_r;
  dut->sq_aq_i         = sq_aq;
  dut->sq_head_i       = in.sq_head;
}

}  // namespace

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

int main(int argc, char** argv) {
  const uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  Verilated::commandArgs(argc, argv);
  auto* dut = new Vlgh_wmo_tb;

  Stimulus stimulus(seed);
  Order    order;
  int      prev_sq_pos   = 0;
  int      prev_sq_count = 0;
  int      failures      = 0;

  uint64_t kept = 0, kept_passed = 0, squashed = 0, tso_mode_hits = 0;
  uint64_t by_unknown = 0, by_line = 0, by_set = 0;
  uint64_t by_fence = 0, by_fence_tso = 0, by_amo = 0, by_lr = 0, by_sc = 0;

  // Reset
  dut->clk_i  = 0;
  dut->rst_ni = 0;
  dut->eval();
  dut->clk_i = 1;
  dut->eval();
  dut->clk_i = 0;
  dut->eval();
  dut->rst_ni = 1;
  dut->eval();

  for (int cycle = 0; cycle < kCycles && failures < 10; cycle++) {
    const Inputs in = stimulus.Next(prev_sq_pos, prev_sq_count);
    Apply(dut, in);
    dut->eval();

    // Ordering operation registered from the previous cycle
    const bool got_valid = dut->order_valid_o;
    const int  got_raw   = dut->order_sq_o;
    if (got_valid != order.valid || (order.valid && got_raw != PosRaw(order.pos))) {
      std::printf("FAIL cycle %d: order %d at %02x, model %d at %02x\n", cycle, got_valid,
                  got_raw, order.valid, order.valid ? PosRaw(order.pos) : 0);
      failures++;
    }

    const uint64_t got = dut->squash_o;
    for (int entry = 0; entry < kLq; entry++) {
      const Decision expect = Decide(in, order, entry);
      const bool squash = (got >> entry) & 1;
      if (squash != expect.squash) {
        std::printf("FAIL cycle %d entry %d (head %d, %s): squash %d, model %d\n", cycle, entry,
                    in.lq_head, in.rvwmo ? "RVWMO" : "TSO", squash, expect.squash);
        failures++;
      }
      if (squash && !expect.tso) {
        std::printf("FAIL cycle %d entry %d: squash where TSO mode keeps the load\n", cycle,
                    entry);
        failures++;
      }
      if (!expect.hit) continue;
      if (!in.rvwmo) {
        tso_mode_hits++;
        continue;
      }
      if (!squash) {
        kept++;
        if (expect.passed) kept_passed++;
        continue;
      }
      squashed++;
      const int reasons = expect.unknown + expect.line + expect.set + expect.order;
      if (reasons != 1) continue;
      if (expect.unknown) by_unknown++;
      if (expect.line) by_line++;
      if (expect.set) by_set++;
      if (expect.order) {
        if (order.op == kOpFence && order.tso) by_fence_tso++;
        else if (order.op == kOpFence) by_fence++;
        else if (order.op == kOpAmo) by_amo++;
        else if (order.op == kOpLr) by_lr++;
        else if (order.op == kOpSc) by_sc++;
      }
    }

    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    order         = OldestOrder(in);
    prev_sq_pos   = in.sq_head_pos;
    prev_sq_count = in.sq_count;
  }

  // Every run must reach the cases below
  struct Goal {
    const char* name;
    uint64_t    reached;
    uint64_t    needed;
  };
  const Goal goals[] = {
      {"kept", kept, 1000},
      {"kept past a load", kept_passed, 200},
      {"squashed", squashed, 1000},
      {"older unknown", by_unknown, 50},
      {"older on line", by_line, 50},
      {"older in set", by_set, 50},
      {"fence succ r", by_fence, 20},
      {"fence.tso", by_fence_tso, 20},
      {"amo aq", by_amo, 20},
      {"lr aq", by_lr, 20},
      {"sc aq", by_sc, 20},
      {"tso mode hits", tso_mode_hits, 200},
  };
  for (const Goal& goal : goals) {
    std::printf("  %-18s %llu\n", goal.name, static_cast<unsigned long long>(goal.reached));
    if (goal.reached < goal.needed) {
      std::printf("FAIL %s: %llu, at least %llu needed\n", goal.name,
                  static_cast<unsigned long long>(goal.reached),
                  static_cast<unsigned long long>(goal.needed));
      failures++;
    }
  }

  dut->final();
  delete dut;
  std::printf("%s unit-wmo seed %llu\n", failures ? "FAIL" : "PASS",
              static_cast<unsigned long long>(seed));
  return failures ? 1 : 0;
}
