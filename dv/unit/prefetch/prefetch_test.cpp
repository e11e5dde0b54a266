// ----------------------------------------------------------------------------
// prefetch_test.cpp
// Stride prefetcher against a stream model
// ----------------------------------------------------------------------------

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vlgh_prefetch.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr int      kStreams     = 16;
constexpr int      kUsefulN     = 16;
constexpr int      kPageLines   = 64;
constexpr int      kLineW       = 50;
constexpr int      kUtagW       = 9;
constexpr int      kAccessW     = kLineW + 2 + kUtagW;
constexpr int      kU2ReqW      = kLineW + 6 + kUtagW;
constexpr int      kLoadPipes   = 2;
constexpr int      kStorePipes  = 2;
constexpr int      kSources     = kLoadPipes + kStorePipes;
constexpr int      kStorePipe1  = kLoadPipes + 1;
constexpr int      kWindow      = 40;
constexpr int      kWindows     = 4000;
constexpr uint64_t kLineMask    = (1ull << kLineW) - 1;
constexpr uint64_t kUtagMask    = (1ull << kUtagW) - 1;
constexpr uint64_t kUtagValid   = 1ull << (kUtagW - 1);
constexpr int      kReqGetS     = 0;
constexpr int      kReqGetM     = 1;
constexpr int      kReqUpgrade  = 2;

// ----------------------------------------------------------------------------
// Reference model, written from the specification
// ----------------------------------------------------------------------------

struct Stream {
  bool     valid     = false;
  uint64_t page      = 0;
  int      last      = 0;
  int      stride    = 0;
  bool     confirmed = false;
  bool     write     = false;
  bool     next_ok   = false;
  int      next      = 0;
  int      lead      = 0;
  int      plan      = 0;
  uint64_t utag      = 0;
};

// A prefetch carries the µtag of its stream's latest training access that
// had a valid one, or the first access's when none had
struct Request {
  uint64_t line  = 0;
  bool     write = false;
  uint64_t utag  = 0;
  bool operator==(const Request& other) const {
    return line == other.line && write == other.write && utag == other.utag;
  }
};

// A demand access that trains the prefetcher
struct Access {
  uint64_t line  = 0;
  bool     store = false;
  uint64_t utag  = 0;
};

class Model {
 public:
  void Configure(int distance, int degree) {
    distance_ = distance;
    degree_   = degree;
  }

  void Train(uint64_t line, bool store, uint64_t utag) {
    const uint64_t page  = line / kPageLines;
    const int      index = static_cast<int>(line % kPageLines);
    Stream*        found = nullptr;
    for (auto& stream : streams_)
      if (stream.valid && stream.page == page) found = &stream;
    if (!found) {
      Stream& fresh = streams_[replace_];
      fresh         = Stream{};
      fresh.valid   = true;
      fresh.page    = page;
      fresh.last    = index;
      fresh.write   = store;
      fresh.utag    = utag;
      replace_      = (replace_ + 1) % kStreams;
      return;
    }
    Stream& stream = *found;
    const int delta = index - stream.last;
    if (delta != 0) {
      if (delta == stream.stride) {
        stream.confirmed = true;
        stream.plan      = degree_;
        stream.lead      = stream.lead > 0 ? stream.lead - 1 : 0;
        if (stream.lead == 0) {
          stream.next    = index + stream.stride;
          stream.next_ok = stream.next >= 0 && stream.next < kPageLines;
        }
      } else {
        stream.stride    = delta;
        stream.confirmed = false;
        stream.plan      = 0;
        stream.lead      = 0;
        stream.next_ok   = false;
      }
      stream.last = index;
    }
    stream.write = stream.write || store;
    if (utag & kUtagValid) stream.utag = utag;
  }

  // Every prefetch the streams offer before the next access, lowest stream first
  std::vector<Request> Drain() {
    std::vector<Request> out;
    if (distance_ == 0 || degree_ == 0) return out;
    for (;;) {
      int pick = -1;
      for (int index = kStreams - 1; index >= 0; index--) {
        const Stream& stream = streams_[index];
        if (stream.valid && stream.confirmed && stream.next_ok && stream.plan > 0 &&
            stream.lead < distance_)
          pick = index;
      }
      if (pick < 0) return out;
      Stream& stream = streams_[pick];
      out.push_back({stream.page * kPageLines + static_cast<uint64_t>(stream.next), stream.write, stream.utag});
      stream.next += stream.stride;
      stream.next_ok = stream.next >= 0 && stream.next < kPageLines;
      stream.lead++;
      stream.plan--;
    }
  }

 private:
  Stream streams_[kStreams];
  int    replace_  = 0;
  int    distance_ = 4;
  int    degree_   = 2;
};

// Lines of the last 16 issued prefetches, in issue order
class UsefulList {
 public:
  void Issue(uint64_t line) {
    valid_[pointer_] = true;
    line_[pointer_]  = line;
    pointer_         = (pointer_ + 1) % kUsefulN;
  }
  unsigned Match(const std::vector<uint64_t>& lines) {
    unsigned count = 0;
    for (int entry = 0; entry < kUsefulN; entry++) {
      if (!valid_[entry]) continue;
      for (uint64_t line : lines) {
        if (line == line_[entry]) {
          valid_[entry] = false;
          count++;
          break;
        }
      }
    }
    return count > 3 ? 3 : count;
  }
  void Invalidate(uint64_t line) {
    for (int entry = 0; entry < kUsefulN; entry++)
      if (valid_[entry] && line_[entry] == line) valid_[entry] = false;
  }
  bool Pick(std::mt19937_64& rng, uint64_t* line) const {
    std::vector<uint64_t> live;
    for (int entry = 0; entry < kUsefulN; entry++)
      if (valid_[entry]) live.push_back(line_[entry]);
    if (live.empty()) return false;
    *line = live[rng() % live.size()];
    return true;
  }

 private:
  bool     valid_[kUsefulN] = {};
  uint64_t line_[kUsefulN]  = {};
  int      pointer_         = 0;
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------

struct Pattern {
  uint64_t page   = 0;
  int      index  = 0;
  int      stride = 1;
  bool     store  = false;
};

class Bench {
 public:
  explicit Bench(unsigned seed) : rng_(seed), dut_(new Vlgh_prefetch) {}
  ~Bench() {
    dut_->final();
    delete dut_;
  }
  int Run();

 private:
  bool Chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int Range(int low, int high) { return low + static_cast<int>(rng_() % (high - low + 1)); }
  [[noreturn]] void Fail(const std::string& what) {
    std::printf("prefetch_test: cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    std::exit(1);
  }

  void ClearInputs();
  void SetAccess(int source, const Access& access);
  void SetU2(bool valid, bool probe, bool ask, int msg, uint64_t line, uint64_t utag);
  uint64_t RandomUtag() { return (Chance(0.85) ? kUtagValid : 0) | (rng_() & (kUtagValid - 1)); }
  void Step();
  void Window(const std::vector<Access>& accesses, int source);
  void StorePipe1Stream();

  std::mt19937_64 rng_;
  Vlgh_prefetch*  dut_;
  uint64_t        cycle_ = 0;

  Model      model_;
  UsefulList useful_list_;
  bool       enabled_ = true;

  // Requests accepted by the update pipe, reaching U2 two cycles later
  std::deque<std::pair<uint64_t, Request>> pipe_;
  std::vector<Request>                     seen_;
  std::vector<uint64_t>                    access_lines_;
  std::vector<uint64_t>                    last_lines_;

  uint64_t model_issued_ = 0, model_dropped_ = 0, model_useful_ = 0;
  uint64_t dut_issued_ = 0, dut_dropped_ = 0, dut_useful_ = 0;
  uint64_t requests_ = 0, probes_ = 0, invalidations_ = 0, disabled_windows_ = 0;
};

void Bench::ClearInputs() {
  for (int word = 0; word < (kSources * kAccessW + 31) / 32; word++) dut_->lsu_pf_access_i[word] = 0;
  dut_->up_pf_req_ready_i   = 0;
  SetU2(false, false, false, 0, 0, 0);
  dut_->mshr_up_pf_ready_i  = 0;
  dut_->up_pf_inv_u4_i      = 0;
}

// pf_access_t: valid, store, line, utag
void Bench::SetAccess(int source, const Access& access) {
  const uint64_t value = (1ull << (kLineW + 1 + kUtagW)) |
                         (static_cast<uint64_t>(access.store) << (kLineW + kUtagW)) |
                         ((access.line & kLineMask) << kUtagW) | (access.utag & kUtagMask);
  for (int bit = 0; bit < kAccessW; bit++) {
    const int at = source * kAccessW + bit;
    if ((value >> bit) & 1) dut_->lsu_pf_access_i[at / 32] |= 1u << (at % 32);
  }
  access_lines_.push_back(access.line & kLineMask);
}

// pf_mshr_req_t: valid, probe, ask, msg, line, utag
void Bench::SetU2(bool valid, bool probe, bool ask, int msg, uint64_t line, uint64_t utag) {
  const uint64_t low = ((line & kLineMask) << kUtagW) | (utag & kUtagMask);
  const uint64_t high = (static_cast<uint64_t>(valid) << 5) | (static_cast<uint64_t>(probe) << 4) |
                        (static_cast<uint64_t>(ask) << 3) | static_cast<uint64_t>(msg & 7);
  const uint64_t top = high >> (64 - kLineW - kUtagW);
  const uint64_t words[3] = {low | (high << (kLineW + kUtagW)), top, 0};
  for (int word = 0; word < (kU2ReqW + 31) / 32; word++) {
    dut_->up_mshr_pf_req_u2_i[word] = static_cast<uint32_t>(words[word / 2] >> (32 * (word % 2)));
  }
}

// One cycle: drive U2 outcomes, take the offered request, then clock
void Bench::Step() {
  // The accesses of the last cycle are compared with the list as it stood
  // after that cycle, before this cycle's issue and invalidation
  model_useful_ += useful_list_.Match(last_lines_);
  last_lines_ = access_lines_;
  access_lines_.clear();

  // Invalidations of listed lines, which an issue in the same cycle overrides
  uint64_t victim = 0;
  if (Chance(0.03) && useful_list_.Pick(rng_, &victim)) {
    dut_->up_pf_inv_u4_i = (1ull << kLineW) | victim;
    useful_list_.Invalidate(victim);
    invalidations_++;
  }

  // U2: a prefetch accepted two cycles ago, or now and then a probe
  bool u2_prefetch = false;
  bool u2_issue    = false;
  if (!pipe_.empty() && pipe_.front().first + 2 == cycle_) {
    const Request request = pipe_.front().second;
    pipe_.pop_front();
    const bool ask   = Chance(0.7);
    const bool ready = ask && Chance(0.6);
    const int  msg   = request.write ? (Chance(0.5) ? kReqGetM : kReqUpgrade) : kReqGetS;
    SetU2(true, false, ask, msg, request.line, request.utag);
    dut_->mshr_up_pf_ready_i  = ready;
    u2_prefetch = true;
    u2_issue    = ready;
  } else if (Chance(0.1)) {
    const bool ready = Chance(0.5);
    SetU2(true, true, true, kReqGetM, rng_() & kLineMask, RandomUtag());
    dut_->mshr_up_pf_ready_i  = ready;
    probes_++;
  }
  if (u2_prefetch) {
    if (u2_issue) {
      model_issued_++;
      useful_list_.Issue((dut_->up_mshr_pf_req_u2_i[0] >> kUtagW |
                          static_cast<uint64_t>(dut_->up_mshr_pf_req_u2_i[1]) << (32 - kUtagW)) &
                         kLineMask);
    } else {
      model_dropped_++;
    }
  }


  // The update pipe takes a request only while one is presented
  const bool ready = dut_->pf_up_req_valid_o && Chance(0.7);
  dut_->up_pf_req_ready_i = ready;
  dut_->clk_i = 0;
  dut_->eval();

  if (dut_->pf_up_req_valid_o && ready) {
    Request request;
    // pf_req_t: line, write, utag
    request.line  = (dut_->pf_up_req_o >> (kUtagW + 1)) & kLineMask;
    request.write = (dut_->pf_up_req_o >> kUtagW) & 1;
    request.utag  = dut_->pf_up_req_o & kUtagMask;
    pipe_.push_back({cycle_, request});
    seen_.push_back(request);
    requests_++;
  }

  // Counter events, registered one cycle after their cause
  const uint8_t stat = dut_->pf_regs_stat_o;
  dut_issued_  += (stat >> 4) & 3;
  dut_dropped_ += (stat >> 2) & 3;
  dut_useful_  += stat & 3;


  dut_->clk_i = 1;
  dut_->eval();
  cycle_++;
  ClearInputs();
}

// Accesses, one a cycle from the given source, then the prefetches they cause
void Bench::Window(const std::vector<Access>& accesses, int source) {
  seen_.clear();
  std::vector<Request> expected;
  for (const Access& access : accesses) {
    SetAccess(source, access);
    if (enabled_) {
      model_.Train(access.line, access.store, access.utag);
      auto more = model_.Drain();
      expected.insert(expected.end(), more.begin(), more.end());
    }
    Step();
    // The next access waits for the prefetches of this one
    for (int cycle = 0; cycle < kWindow; cycle++) Step();
  }
  if (seen_.size() != expected.size()) {
    Fail("window expected " + std::to_string(expected.size()) + " prefetches, saw " +
         std::to_string(seen_.size()));
  }
  for (size_t index = 0; index < seen_.size(); index++) {
    if (!(seen_[index] == expected[index])) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "prefetch %zu is line %llx write %d utag %03llx, expected line %llx write %d utag %03llx",
                    index, static_cast<unsigned long long>(seen_[index].line), seen_[index].write,
                    static_cast<unsigned long long>(seen_[index].utag),
                    static_cast<unsigned long long>(expected[index].line), expected[index].write,
                    static_cast<unsigned long long>(expected[index].utag));
      Fail(text);
    }
  }
  if (dut_->pf_up_req_valid_o) Fail("request left waiting at the end of a window");
  if (dut_issued_ != model_issued_) Fail("PF_ISSUED events differ from the model");
  if (dut_dropped_ != model_dropped_) Fail("PF_DROPPED events differ from the model");
  if (dut_useful_ != model_useful_) Fail("PF_USEFUL events differ from the model");
}

// Stores of the second store pipe to lines 0, 1 and 2 of a page, with
// distance 4 and degree 2, prefetch lines 3 and 4 for write, and the store
// to line 3 adds lines 5 and 6
void Bench::StorePipe1Stream() {
  const uint64_t      page = (rng_() >> 20) & ((1ull << (kLineW - 6)) - 1);
  std::vector<Access> stores;
  for (int index = 0; index < 4; index++)
    stores.push_back({page * kPageLines + index, true, kUtagValid | (rng_() & (kUtagValid - 1))});
  Window(stores, kStorePipe1);

  const std::vector<Request> expected = {{page * kPageLines + 3, true, stores[2].utag},
                                         {page * kPageLines + 4, true, stores[2].utag},
                                         {page * kPageLines + 5, true, stores[3].utag},
                                         {page * kPageLines + 6, true, stores[3].utag}};
  if (seen_ != expected) Fail("stores of the second store pipe did not prefetch lines 3 to 6");
}

int Bench::Run() {
  ClearInputs();
  dut_->clk_i            = 0;
  dut_->rst_ni           = 0;
  dut_->regs_pf_enable_i = 1;
  dut_->regs_pf_cfg_i    = static_cast<uint8_t>((4 << 3) | 2);
  model_.Configure(4, 2);
  dut_->eval();
  dut_->clk_i = 1;
  dut_->eval();
  dut_->rst_ni = 1;
  dut_->eval();

  StorePipe1Stream();

  // Random settings from here on
  const int distance = Range(1, 15);
  const int degree   = Range(1, 7);
  dut_->regs_pf_cfg_i = static_cast<uint8_t>((distance << 3) | degree);
  model_.Configure(distance, degree);

  std::vector<Pattern> patterns(24);
  for (auto& pattern : patterns) {
    pattern.page   = (rng_() >> 20) & ((1ull << (kLineW - 6)) - 1);
    pattern.stride = Range(1, 6) * (Chance(0.3) ? -1 : 1);
    pattern.index  = pattern.stride > 0 ? Range(0, 20) : Range(43, 63);
    pattern.store  = Chance(0.3);
  }

  uint64_t accesses = 0;
  for (int window = 0; window < kWindows; window++) {
    // The enable is changed only between windows
    if (Chance(0.02)) {
      enabled_ = !enabled_;
      dut_->regs_pf_enable_i = enabled_;
    }
    if (!enabled_) disabled_windows_++;

    std::vector<Access> batch;
    Pattern& pattern = patterns[Range(0, static_cast<int>(patterns.size()) - 1)];
    const int length = Range(1, 4);
    for (int step = 0; step < length; step++) {
      if (Chance(0.08)) {
        // A line off the stride breaks the stream
        batch.push_back({pattern.page * kPageLines + Range(0, 63), pattern.store, RandomUtag()});
      } else if (Chance(0.05)) {
        batch.push_back({pattern.page * kPageLines + pattern.index, pattern.store, RandomUtag()});
      } else {
        pattern.index += pattern.stride;
        if (pattern.index < 0 || pattern.index >= kPageLines) {
          pattern.page  = (rng_() >> 20) & ((1ull << (kLineW - 6)) - 1);
          pattern.index = pattern.stride > 0 ? Range(0, 20) : Range(43, 63);
        }
        batch.push_back(
            {pattern.page * kPageLines + pattern.index, pattern.store || Chance(0.02), RandomUtag()});
      }
    }
    // Demand accesses to recently prefetched lines
    if (!seen_.empty() && Chance(0.3)) {
      batch.push_back({seen_[rng_() % seen_.size()].line, false, RandomUtag()});
    }
    accesses += batch.size();
    Window(batch, Range(0, kSources - 1));
  }

  std::printf("prefetch_test: distance %d degree %d, %llu accesses, %llu requests, %llu issued, "
              "%llu dropped, %llu useful, %llu probes, %llu invalidations, %llu disabled windows\n",
              distance, degree, static_cast<unsigned long long>(accesses),
              static_cast<unsigned long long>(requests_), static_cast<unsigned long long>(model_issued_),
              static_cast<unsigned long long>(model_dropped_), static_cast<unsigned long long>(model_useful_),
              static_cast<unsigned long long>(probes_), static_cast<unsigned long long>(invalidations_),
              static_cast<unsigned long long>(disabled_windows_));
  if (requests_ < 500 || model_issued_ < 100 || model_dropped_ < 100 || model_useful_ < 50 ||
      invalidations_ < 20 || disabled_windows_ < 10) {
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
  std::printf("prefetch_test: seed %u %s\n", seed, result ? "FAILED" : "passed");
  return result;
}
