// ----------------------------------------------------------------------------
// coh_env.h
// Neighbours of the coherence controller and MSHR file
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vlgh_coh_tb.h"
#include "coh_bits.h"

namespace coh {

// ----------------------------------------------------------------------------
// Encodings and sizes
// ----------------------------------------------------------------------------

constexpr int kStateI = 0;
constexpr int kStateS = 1;
constexpr int kStateE = 2;
constexpr int kStateM = 3;

constexpr int kGetS    = 0;
constexpr int kGetM    = 1;
constexpr int kUpgrade = 2;
constexpr int kPutM    = 4;
constexpr int kPutE    = 5;
constexpr int kPutS    = 6;

constexpr int kInv     = 0;
constexpr int kFwdGetS = 1;
constexpr int kFwdGetM = 2;

constexpr int kData       = 0;
constexpr int kUpgradeAck = 1;
constexpr int kPutAck     = 2;

constexpr int kInvAck    = 0;
constexpr int kSnoopAck  = 1;
constexpr int kSnoopData = 2;
constexpr int kCompAck   = 3;
constexpr int kWbData    = 4;

constexpr int kClassGet     = 0;
constexpr int kClassPut     = 1;
constexpr int kClassSnoop   = 0;
constexpr int kClassCompAck = 1;
constexpr int kClassWb      = 2;

constexpr int kLineW      = 50;
constexpr int kSetW       = 6;
constexpr int kWays       = 8;
constexpr int kMshrs      = 16;
constexpr int kWbEntries  = 8;
constexpr int kSnpEntries = 4;
constexpr int kRspiDepth  = 8;
constexpr int kLqEntries  = 64;
constexpr int kMergeMax   = 8;
constexpr int kCompAckMax = 8;
constexpr int kSnoopBound = 48;
constexpr int kLrHoldMax  = 32;
constexpr int kHarts      = 4;

// ----------------------------------------------------------------------------
// Test settings
// ----------------------------------------------------------------------------

struct Config {
  std::string name;
  uint64_t cycles = 20000;
  uint64_t watchdog = 0;

  // Line pool
  int sets = 4;
  int tags = 20;
  int first_set = 0;

  // Home latencies in cycles
  int get_lat_min = 1;
  int get_lat_max = 12;
  int put_lat_min = 1;
  int put_lat_max = 12;
  int credit_lat_min = 1;
  int credit_lat_max = 6;
  int starve_every = 0;
  int starve_len = 0;
  int rspi_rate = 70;

  // Home buffer depths, returned as credits after reset
  int depth_get = 4;
  int depth_put = 2;
  int depth_snoop_rsp = 4;
  int depth_compack = 2;
  int depth_wb = 2;

  // Stimulus rates in percent per cycle
  int load_rate = 20;
  int store_rate = 10;
  int prefetch_rate = 20;
  int amo_rate = 2;
  int lr_rate = 1;
  int remote_rate = 6;
  int probe_rate = 3;
  int flush_rate = 3;
  int install_rate = 80;
  int evict_poison_rate = 3;
  int grant_poison_rate = 3;
  int sb_limit = 8;
  int pf_rate = 0;

  // Cycles in percent in which load pipe 0 presents nothing, so that pipe 1
  // presents alone
  int pipe0_idle_rate = 0;
};

// ----------------------------------------------------------------------------
// Model records
// ----------------------------------------------------------------------------

struct CacheLine {
  int state = kStateI;
  Line data{};
  bool poison = false;
};

enum class Requester { kLoad, kHead, kPrefetch, kAmo };

struct MshrEntry {
  uint64_t line = 0;
  int index = -1;
  Requester first = Requester::kLoad;
  bool upgrade_req = false;
  bool sb_head = false;
  bool amo = false;
  bool read = false;
  bool nonbinding = false;
  uint64_t utag = 0;  // of the request that allocated the entry
  uint64_t alloc_cycle = 0;
  bool get_seen = false;
  int get_msg = -1;
  bool inv_seen = false;
  bool granted = false;
  int grant = kStateI;
  bool upgrade_ack = false;
  Line grant_data{};
  bool grant_poison = false;
  bool install_accepted = false;
  uint64_t install_cycle = 0;
  bool installed = false;
  uint64_t installed_cycle = 0;
  bool compack_sent = false;
  uint64_t compack_sent_cycle = 0;
  uint64_t quiet_since = 0;
  uint64_t inv_cycle = 0;
  uint64_t free_since = 0;
  Line fill{};
  std::set<int> lq;
  int primary_lq = -1;
  int merged = 0;
};

enum class WbState { kFree, kReserved, kVictim, kFilled };

struct WbEntry {
  WbState state = WbState::kFree;
  uint64_t line = 0;
  int evicted = kStateI;
  int answer = kStateI;  // state used for snoop answers, II_A after a forward
  Line data{};
  bool poison = false;
  bool put_seen = false;
  int wbdata_beats = 0;
  bool acked = false;
  uint64_t done_cycle = 0;
};

struct Snoop {
  int tag = 0;
  int msg = kInv;
  uint64_t line = 0;
  int remote = 0;  // requesting hart, 0 for a probe
  uint64_t arrival = 0;
  bool accepted = false;
  uint64_t accept_cycle = 0;
  bool expected = false;
  int expect_msg = 0;
  bool expect_dirty = false;
  Line expect_data{};
  bool expect_poison = false;
  bool answered = false;
  uint64_t answer_cycle = 0;
};

struct HomeGet {
  int hart = 0;
  int msg = kGetS;
  int txn = 0;
  uint64_t ready = 0;
};

struct DirLine {
  int owner = -1;
  unsigned sharers = 0;
  Line mem{};
  bool busy = false;
  std::deque<HomeGet> queue;
};

struct RspiMsg {
  int msg = kData;
  int txn = 0;
  int grant = kStateI;
  Line data{};
  bool poison[2] = {false, false};
  int beats_sent = 0;
  uint64_t ready = 0;
};

struct Put {
  int msg = kPutS;
  uint64_t line = 0;
  int wb = 0;
  uint64_t arrival = 0;
};

struct RspoProgress {
  bool active = false;
  int msg = 0;
  int tag = 0;
  uint64_t line = 0;
  Line data{};
  bool poison[2] = {false, false};
  bool dirty = false;
};

enum class OpKind { kSnoop, kInstall, kDrain, kAmo };

// What the U2 writeback search must return, checked from its U3 register
enum class WbLookup { kNone, kMiss, kEntry, kAcked };

struct PipeOp {
  OpKind kind = OpKind::kSnoop;
  uint64_t accept = 0;
  uint64_t line = 0;
  int snp_idx = 0;
  int snp_msg = 0;
  int snp_tag = -1;
  int mshr = 0;
  int grant = kStateI;
  bool upgrade = false;
  bool sb_head = false;
  bool amo = false;
  bool poison = false;
  uint64_t utag = 0;
  Line data{};
  int wb = -1;
  bool evict = false;
  uint64_t victim = 0;
  int victim_state = kStateI;
  Line victim_data{};
  bool victim_poison = false;
  bool release = false;
  bool inv = false;
  uint64_t inv_line = 0;
  bool store = false;
  uint64_t store_mask = 0;
  Line store_data{};
  bool rsp = false;
  int rsp_msg = 0;
  bool rsp_dirty = false;
  bool rsp_poison = false;
  bool from_wb = false;
  int rsp_wb = 0;
  Line rsp_data{};
  WbLookup wb_lookup = WbLookup::kNone;
  int wb_expect = -1;
  bool wb_acked = false;
};

struct Store {
  uint64_t line = 0;
  int word = 0;
  uint8_t bytes = 0;
  uint64_t data = 0;
  bool prefetched = false;
};

enum class HeadState { kIdle, kDrain, kWait };
enum class AtomState { kIdle, kHoldWait, kInPipe, kRequest, kWait, kLr };
enum class LqState { kFree, kRetry, kFill, kReplay, kDone };

struct LqEntry {
  LqState state = LqState::kFree;
  uint64_t line = 0;
  int mshr = 0;
  uint64_t next = 0;
  int reads = 0;
  bool wrap = false;
  bool forced = false;
  uint64_t wake_mark = 0;
  uint64_t claimed = ~0ull;
};

struct Stats {
  uint64_t cycles = 0;
  uint64_t snoops[3] = {0, 0, 0};
  uint64_t snoops_from_wb = 0;
  uint64_t snoop_max_latency = 0;
  uint64_t gets[3] = {0, 0, 0};
  uint64_t puts[3] = {0, 0, 0};
  uint64_t stale_puts = 0;
  uint64_t installs = 0;
  uint64_t upgrade_installs = 0;
  uint64_t evictions = 0;
  uint64_t drains = 0;
  uint64_t drain_fails = 0;
  uint64_t loads = 0;
  uint64_t load_merges = 0;
  uint64_t load_refusals = 0;
  uint64_t fill_reads = 0;
  uint64_t upgrade_refusals = 0;
  uint64_t sm_a_lost = 0;
  uint64_t amos = 0;
  uint64_t lr_holds = 0;
  uint64_t lr_snoop_waits = 0;
  uint64_t lr_hold_worst = 0;
  uint64_t retires = 0;
  uint64_t wb_retires = 0;
  uint64_t resets = 0;
  uint64_t mshr_full_cycles = 0;
  uint64_t head_at_last_entry = 0;
  uint64_t get_after_put = 0;
  uint64_t forced_requests = 0;
  uint64_t compack_full_refusals = 0;
  uint64_t compack_wait_max = 0;
  uint64_t requests_on_owed_line = 0;
  uint64_t allocs_with_compack_owed = 0;
  uint64_t head_retries = 0;
  uint64_t pf_offers = 0;
  uint64_t pf_accepts = 0;
  uint64_t pf_refusals = 0;
  uint64_t pf_reserve_refusals = 0;
  uint64_t pf_gets = 0;
  uint64_t pf_low_credit_cycles = 0;
};

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------

class Env {
 public:
  Env(const Config& config, uint32_t seed, int argc, char** argv);
  ~Env();

  // Run control
  void reset(int cycles);
  void async_reset(int cycles);
  void step();
  bool run(uint64_t cycles);
  bool drain_out(uint64_t limit);
  bool failed() const { return failed_; }
  uint64_t now() const { return now_; }
  const Stats& stats() const { return stats_; }
  void fail(const char* format, ...);
  void trace(const char* format, ...);

  // Stimulus switches
  bool random_stimulus = true;
  bool stall_installs = false;
  bool stall_puts = false;
  bool stall_get_credits = false;
  bool request_at_victim = false;

  // The home serves an Upgrade from a recorded sharer as a GetM with Data,
  // as it must for a block that may have lost the line to a tag error
  bool upgrade_data = false;

  // Directed stimulus
  uint64_t line_of(int set, int tag) const;
  void push_store(uint64_t line);
  void remote_get(int hart, uint64_t line, int msg, int latency);
  void probe(uint64_t line, int msg);
  bool issue_load(uint64_t line);
  int array_state(uint64_t line) const;
  bool has_mshr(uint64_t line) const { return mshrs_.count(line) != 0; }
  bool in_wb(uint64_t line) const;
  bool sb_empty() const { return sb_.empty(); }
  bool quiet() const;
  int pending_snoops() const;
  uint64_t upgrade_lost() const { return stats_.sm_a_lost; }
  bool lose_way(uint64_t line);
  uint64_t first_snoop_delay() const { return first_snoop_delay_; }
  bool home_saw_get(uint64_t line) const;
  bool grant_delivered(uint64_t line) const;
  bool request_amo(uint64_t line);
  int mshr_count() const { return live_entries(); }
  std::vector<uint64_t> victim_lines;
  std::map<uint64_t, uint64_t> compack_cycle;
  std::map<uint64_t, uint64_t> compack_push_cycle;
  std::map<uint64_t, uint64_t> snoop_cycle;
  std::map<uint64_t, uint64_t> put_ack_cycle;
  std::map<uint64_t, uint64_t> amo_accept_cycle;
  std::map<uint64_t, bool> install_amo;
  bool force_sb_request = false;
  uint64_t force_sb_line = 0;
  bool force_sb_upgrade = false;
  bool force_sb_head = true;
  int force_sb_left_ = 0;

  // Prefetch or probe offered at U2 in the next cycle
  void offer_prefetch(uint64_t line, int msg, bool ask, bool probe);
  std::map<uint64_t, uint64_t> pf_accept_cycle;
  std::map<uint64_t, uint64_t> pf_refuse_cycle;

 private:
  // Clocking
  void eval();
  void clear_inputs();
  void sample();
  void check_reset_outputs();
  void reset_models();

  // Home node
  void home_drive();
  void home_process();
  void home_receive_request();
  void home_receive_rspo();
  void home_grant(uint64_t line, DirLine& dir, const HomeGet& get);
  void home_remote(uint64_t line, DirLine& dir, const HomeGet& get);
  void home_snoop_answered(Snoop& snoop);
  void home_put(Put& put);
  void schedule_credit(int channel, int cls, int latency_min, int latency_max);
  int credit_latency(int low, int high);
  bool starving() const;
  void send_snoop(uint64_t line, int msg, int remote);

  // Update pipe
  void pipe_late();
  void pipe_u2();
  void pipe_snoop_u3(PipeOp& op);
  void pipe_u0();
  void pipe_snoop_u2(PipeOp& op);
  void pipe_install_u2(PipeOp& op);
  void pipe_drain_u2(PipeOp& op);
  void pipe_amo_u2(PipeOp& op);
  bool set_busy(uint64_t line) const;
  bool evictable(uint64_t line, bool use_head) const;
  void write_store(PipeOp& op, uint64_t line, int word, uint8_t bytes, uint64_t data);
  void fill_update(uint64_t line, uint64_t mask, const Line& data);

  // Requesters
  void requesters_drive();
  void requesters_sample();
  void lq_drive();
  void sb_drive();
  void pf_drive();
  void pf_sample();
  void atom_drive();
  bool hold_allowed(uint64_t line) const;
  int sm_a_in_set(uint64_t line, std::set<uint64_t>& lines) const;
  void accept_request(uint64_t line, Requester who, bool upgrade, uint64_t utag);
  // µtag of a request, mixed from the cycle and the requester so that the
  // random stream of the stimulus stays as it was
  uint64_t random_utag(uint64_t requester) const {
    uint64_t mix = (now_ << 3 | requester) * 0x9e3779b97f4a7c15ull;
    return (mix >> 40) & 0x1ff;
  }
  MshrEntry* entry_by_index(int index);
  int live_entries() const { return static_cast<int>(mshrs_.size()); }
  int wb_in_use() const;

  // Checks
  void check_outputs();
  void check_snoop_buffer();
  void check_wb_lines();
  void check_barred();
  void check_liveness();
  void check_wb_retire();
  void check_install(const PipeOp& op);
  void check_refusals();
  bool compack_owed(uint64_t line) const;
  int barred_in_set(uint64_t line) const;

  // Random helpers
  int rand_range(int low, int high);
  bool chance(int percent);
  uint64_t rand64();
  uint64_t random_line();

  Config config_;
  uint32_t seed_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlgh_coh_tb> top_;
  uint64_t now_ = 0;
  uint64_t reset_end_ = 0;
  bool in_reset_ = false;
  bool failed_ = false;
  Stats stats_;
  std::deque<std::string> trace_;

  // Home state
  std::map<uint64_t, DirLine> dir_;
  std::map<int, Snoop> snoops_;
  std::deque<int> snoop_send_;
  std::vector<Snoop> snoop_wait_;
  int next_tag_ = 0;
  std::deque<RspiMsg> rspi_queue_;
  std::vector<RspiMsg> rspi_active_;
  std::map<int, Put> puts_;
  std::map<int, Line> wbdata_;
  std::multimap<int, uint64_t> compack_wait_;
  std::multimap<uint64_t, std::pair<int, int>> credit_due_;
  int snp_credits_ = 0;
  int rspi_credits_ = 0;
  int req_credits_[2] = {0, 0};
  int rspo_credits_[3] = {0, 0, 0};
  int rspo_init_[3] = {0, 0, 0};
  uint64_t snp_returns_ = 0;
  uint64_t snp_rsp_post_init_ = 0;
  RspoProgress rspo_progress_[3];
  std::map<std::pair<int, uint64_t>, int> compack_done_;
  int compack_owed_ = 0;
  uint64_t first_snoop_delay_ = ~0ull;
  std::map<int, uint64_t> open_txn_;
  std::multiset<uint64_t> put_window_;

  // Update pipe and array
  std::map<uint64_t, CacheLine> array_;
  std::deque<PipeOp> pipe_;

  // Coherence controller view
  WbEntry wb_[kWbEntries];
  uint64_t wb_retire_pulses_ = 0;
  uint64_t wb_retire_falls_ = 0;

  // MSHR view
  std::map<uint64_t, MshrEntry> mshrs_;
  uint64_t retire_events_ = 0;
  uint64_t last_retired_line_ = ~0ull;
  uint64_t last_retired_cycle_ = 0;
  uint64_t last_progress_ = 0;
  int alloc_low_ = 0;
  int alloc_high_ = 0;

  // Busy lines and the CompAcks owed at the start of the cycle, and the SB
  // retry pulse expected in the next one
  std::set<uint64_t> busy_before_;
  bool retry_expected_ = false;

  // Load queue and store buffer
  LqEntry lq_[kLqEntries];
  uint64_t lq_free_now_ = 0;
  int load_req_[2] = {-1, -1};
  uint64_t load_utag_[2] = {0, 0};
  int fill_req_[2] = {-1, -1};
  int fill_bank_[2] = {0, 0};
  uint64_t fill_expect_[2] = {0, 0};
  std::deque<Store> sb_;
  HeadState head_ = HeadState::kIdle;
  bool sb_req_head_ = false;
  bool sb_req_upgrade_ = false;
  uint64_t sb_req_line_ = 0;
  uint64_t sb_req_utag_ = 0;
  int sb_req_store_ = -1;
  bool sb_req_driven_ = false;
  bool sb_req_forced_ = false;

  // Prefetches and probes
  bool pf_driven_ = false;
  bool pf_forced_ = false;
  bool pf_ask_ = false;
  bool pf_probe_ = false;
  int pf_msg_ = 0;
  uint64_t pf_line_ = 0;
  uint64_t pf_utag_ = 0;
  int entries_before_ = 0;
  bool get_two_seen_ = false;
  bool get_two_prev_ = false;
  int get_count_prev_ = 0;

  // Atomics
  AtomState atom_ = AtomState::kIdle;
  int atom_next_ = 0;
  uint64_t atom_line_ = 0;
  bool hold_valid_ = false;
  bool hold_lr_ = false;
  uint64_t hold_line_ = 0;
  bool prev_hold_valid_ = false;
  uint64_t prev_hold_line_ = 0;
  uint64_t hold_since_ = 0;
  uint64_t lr_until_ = 0;
  int lr_wait_limit_ = 0;
  int lr_waited_ = 0;
  bool amo_req_driven_ = false;
  bool amo_req_upgrade_ = false;
  uint64_t amo_req_utag_ = 0;
  bool amo_op_queued_ = false;
  bool drain_queued_ = false;

  // Previous-cycle view for slack checks
  bool prev_snp_wait_ = false;
  uint64_t prev_snp_wait_line_ = 0;
  bool prev_up_snp_valid_ = false;
  int prev_up_snp_idx_ = 0;
  std::set<uint64_t> prev_buffered_;
};

}  // namespace coh
