// ----------------------------------------------------------------------------
// coh_env.cpp
// Home node, update pipe and requester models
// ----------------------------------------------------------------------------

#include "coh_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace coh {

namespace {

int set_of(uint64_t line) { return static_cast<int>(line & ((1u << kSetW) - 1)); }

int req_class(int msg) { return (msg & 4) ? kClassPut : kClassGet; }

int rspo_class(int msg) {
  if (msg == kCompAck) return kClassCompAck;
  if (msg == kWbData) return kClassWb;
  return kClassSnoop;
}

const char* state_name(int state) {
  static const char* names[] = {"I", "S", "E", "M"};
  return names[state & 3];
}

}  // namespace

// ----------------------------------------------------------------------------
// Construction and clocking
// ----------------------------------------------------------------------------

Env::Env(const Config& config, uint32_t seed, int argc, char** argv)
    : config_(config), seed_(seed), rng_(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->randSeed(static_cast<int>(seed));
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
  top_ = std::make_unique<Vlgh_coh_tb>(context_.get());
  if (config_.watchdog == 0) config_.watchdog = 4000;

  // Memory starts with random contents, so a misplaced beat shows
  for (int set = 0; set < 8; set++) {
    for (int tag = 0; tag < 64; tag++) {
      Line& mem = dir_[line_of(set, tag)].mem;
      for (uint64_t& word : mem) word = rng_();
    }
  }
}

Env::~Env() { top_->final(); }

void Env::eval() {
  context_->timeInc(1);
  top_->eval();
}

void Env::fail(const char* format, ...) {
  if (failed_) return;
  failed_ = true;
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  for (const std::string& line : trace_) printf("  trace %s\n", line.c_str());
  printf("FAIL %s seed=%u cycle=%llu: %s\n", config_.name.c_str(), seed_,
         static_cast<unsigned long long>(now_), text);
}

void Env::trace(const char* format, ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  char stamped[300];
  snprintf(stamped, sizeof(stamped), "%6llu %s", static_cast<unsigned long long>(now_), text);
  trace_.emplace_back(stamped);
  if (trace_.size() > 48) trace_.pop_front();
}

int Env::rand_range(int low, int high) {
  if (high <= low) return low;
  return low + static_cast<int>(rng_() % static_cast<uint64_t>(high - low + 1));
}

bool Env::chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

uint64_t Env::rand64() { return rng_(); }

uint64_t Env::line_of(int set, int tag) const {
  return (static_cast<uint64_t>(tag + 1) << kSetW) | static_cast<uint64_t>(set);
}

uint64_t Env::random_line() {
  int set = config_.first_set + rand_range(0, config_.sets - 1);
  return line_of(set, rand_range(0, config_.tags - 1));
}

void Env::clear_inputs() {
  Vlgh_coh_tb& t = *top_;
  t.req_credit_i = 0;
  t.snp_valid_i = 0;
  t.snp_msg_i = 0;
  t.snp_line_i = 0;
  t.snp_tag_i = 0;
  t.rspi_valid_i = 0;
  t.rspi_msg_i = 0;
  t.rspi_txn_i = 0;
  t.rspi_grant_i = 0;
  t.rspi_beat_i = 0;
  t.rspi_poison_i = 0;
  clear_wide(t.rspi_data_i);
  t.rspo_credit_i = 0;
  t.lp_req_valid_i = 0;
  clear_wide(t.lp_req_line_i);
  t.lp_req_lq_i = 0;
  t.lp_req_utag_i = 0;
  t.lp_fill_valid_i = 0;
  t.lp_fill_mshr_i = 0;
  t.lp_fill_bank_i = 0;
  t.lq_free_i = 0;
  t.sb_req_valid_i = 0;
  t.sb_req_line_i = 0;
  t.sb_req_upgrade_i = 0;
  t.sb_req_head_i = 0;
  t.sb_req_utag_i = 0;
  t.sb_head_valid_i = 0;
  t.sb_head_line_i = 0;
  t.amo_req_valid_i = 0;
  t.amo_req_line_i = 0;
  t.amo_req_upgrade_i = 0;
  t.amo_req_head_i = 0;
  t.amo_req_utag_i = 0;
  t.hold_valid_i = 0;
  t.hold_line_i = 0;
  t.hold_lr_i = 0;
  t.pf_req_valid_i = 0;
  t.pf_req_probe_i = 0;
  t.pf_req_ask_i = 0;
  t.pf_req_msg_i = 0;
  t.pf_req_line_i = 0;
  t.pf_req_utag_i = 0;
  t.inst_ready_i = 0;
  t.installed_valid_i = 0;
  t.installed_mshr_i = 0;
  t.installed_line_i = 0;
  t.fill_upd_valid_i = 0;
  t.fill_upd_line_i = 0;
  t.fill_upd_mask_i = 0;
  clear_wide(t.fill_upd_data_i);
  t.inv_valid_i = 0;
  t.inv_line_i = 0;
  t.up_snp_ready_i = 0;
  t.snp_rsp_valid_i = 0;
  t.snp_rsp_idx_i = 0;
  t.snp_rsp_msg_i = 0;
  t.snp_rsp_dirty_i = 0;
  t.snp_rsp_poison_i = 0;
  t.snp_rsp_from_wb_i = 0;
  t.snp_rsp_wb_i = 0;
  clear_wide(t.snp_rsp_data_i);
  t.reserve_wb_i = 0;
  t.reserve_put_i = 0;
  t.reserve_compack_i = 0;
  t.wb_release_valid_i = 0;
  t.wb_release_wb_i = 0;
  t.evict_valid_i = 0;
  t.evict_wb_i = 0;
  t.evict_line_i = 0;
  t.evict_state_i = 0;
  t.evict_poison_i = 0;
  clear_wide(t.evict_data_i);
  t.compack_valid_i = 0;
  t.compack_mshr_i = 0;
  t.compack_line_i = 0;
  t.wb_lookup_valid_i = 0;
  t.wb_lookup_line_i = 0;
  t.victim_valid_i = 0;
  t.victim_line_i = 0;
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------

void Env::reset_models() {
  for (auto& item : dir_) {
    item.second.owner = -1;
    item.second.sharers = 0;
    item.second.busy = false;
    item.second.queue.clear();
  }
  snoops_.clear();
  snoop_send_.clear();
  rspi_queue_.clear();
  rspi_active_.clear();
  puts_.clear();
  wbdata_.clear();
  compack_wait_.clear();
  compack_done_.clear();
  compack_owed_ = 0;
  put_window_.clear();
  credit_due_.clear();
  open_txn_.clear();
  snp_credits_ = 0;
  rspi_credits_ = 0;
  snp_returns_ = 0;
  snp_rsp_post_init_ = 0;
  for (int cls = 0; cls < 2; cls++) req_credits_[cls] = 0;
  get_two_seen_ = false;
  get_two_prev_ = false;
  get_count_prev_ = 0;
  for (int cls = 0; cls < 3; cls++) {
    rspo_credits_[cls] = 0;
    rspo_progress_[cls] = RspoProgress{};
  }
  array_.clear();
  pipe_.clear();
  for (WbEntry& entry : wb_) entry = WbEntry{};
  wb_retire_pulses_ = 0;
  wb_retire_falls_ = 0;
  mshrs_.clear();
  busy_before_.clear();
  retry_expected_ = false;
  for (LqEntry& entry : lq_) entry = LqEntry{};
  sb_.clear();
  head_ = HeadState::kIdle;
  atom_ = AtomState::kIdle;
  atom_next_ = 0;
  hold_valid_ = false;
  prev_hold_valid_ = false;
  amo_op_queued_ = false;
  drain_queued_ = false;
  prev_snp_wait_ = false;
  prev_up_snp_valid_ = false;
  force_sb_request = false;
}

void Env::check_reset_outputs() {
  Vlgh_coh_tb& t = *top_;
  if (t.req_valid_o || t.snp_credit_o || t.rspi_credit_o || t.rspo_valid_o)
    fail("home-side valid or credit high during reset");
  if (t.up_snp_valid_o || t.inst_valid_o || t.retire_valid_o || t.wb_retire_o ||
      t.snp_wait_valid_o || t.sb_retry_o)
    fail("internal valid high during reset");
  if (t.wb_lines_valid_o || t.barred_valid_o) fail("writeback or barred list not empty in reset");
}

void Env::reset(int cycles) {
  // Falling edge first, so the asynchronous reset acts on random initial state
  if (now_ == 0) {
    clear_inputs();
    top_->clk_i = 0;
    top_->rst_ni = 1;
    eval();
  }
  top_->rst_ni = 0;
  for (int cycle = 0; cycle < cycles; cycle++) {
    clear_inputs();
    top_->clk_i = 0;
    eval();
    check_reset_outputs();
    top_->clk_i = 1;
    eval();
    now_++;
  }
  top_->clk_i = 0;
  clear_inputs();
  top_->rst_ni = 1;
  eval();
  reset_models();
  stats_.resets++;
  reset_end_ = now_;
  first_snoop_delay_ = ~0ull;

  // Home buffers return their depth, one credit per cycle
  int depths_req[2] = {config_.depth_get, config_.depth_put};
  int depths_rspo[3] = {config_.depth_snoop_rsp, config_.depth_compack, config_.depth_wb};
  for (int cls = 0; cls < 2; cls++) {
    for (int index = 0; index < depths_req[cls]; index++)
      credit_due_.emplace(now_ + index, std::make_pair(0, cls));
  }
  for (int cls = 0; cls < 3; cls++) {
    rspo_init_[cls] = depths_rspo[cls];
    for (int index = 0; index < depths_rspo[cls]; index++)
      credit_due_.emplace(now_ + index, std::make_pair(1, cls));
  }
  trace("reset released");
}

void Env::async_reset(int cycles) {
  // Assert in the middle of a low clock phase to exercise the asynchronous path
  top_->clk_i = 0;
  top_->rst_ni = 0;
  eval();
  check_reset_outputs();
  top_->clk_i = 1;
  eval();
  now_++;
  reset(cycles);
}

// ----------------------------------------------------------------------------
// One cycle
// ----------------------------------------------------------------------------

void Env::step() {
  if (failed_) return;
  top_->clk_i = 0;
  clear_inputs();
  home_drive();
  pipe_late();
  requesters_drive();
  eval();
  check_wb_retire();
  pipe_u2();
  eval();
  pipe_u0();
  eval();
  sample();
  top_->clk_i = 1;
  eval();
  if (context_->errorCount() > 0 && !failed_) fail("bound checker assertion failed (message above)");
  now_++;
  stats_.cycles++;
}

bool Env::run(uint64_t cycles) {
  for (uint64_t cycle = 0; cycle < cycles && !failed_; cycle++) step();
  return !failed_;
}

bool Env::quiet() const {
  if (!mshrs_.empty() || !pipe_.empty() || !sb_.empty()) return false;
  if (atom_ != AtomState::kIdle || hold_valid_) return false;
  for (const WbEntry& entry : wb_)
    if (entry.state != WbState::kFree) return false;
  for (const LqEntry& entry : lq_)
    if (entry.state != LqState::kFree) return false;
  if (!snoops_.empty() || !rspi_queue_.empty() || !rspi_active_.empty()) return false;
  if (!puts_.empty() || !compack_wait_.empty()) return false;
  for (const auto& item : dir_)
    if (item.second.busy || !item.second.queue.empty()) return false;
  if (snp_credits_ != kSnpEntries || rspi_credits_ != kRspiDepth) return false;
  return true;
}

bool Env::drain_out(uint64_t limit) {
  random_stimulus = false;
  stall_installs = false;
  stall_puts = false;
  stall_get_credits = false;
  request_at_victim = false;
  uint64_t start = now_;
  while (!failed_ && !quiet()) {
    if (now_ - start > limit) {
      fail("not quiet %llu cycles after stimulus stopped (mshrs=%zu sb=%zu snoops=%zu "
           "snp_credits=%d rspi_credits=%d)",
           static_cast<unsigned long long>(limit), mshrs_.size(), sb_.size(), snoops_.size(),
           snp_credits_, rspi_credits_);
      break;
    }
    step();
  }
  if (failed_) return false;
  run(4);
  if (top_->wb_lines_valid_o) fail("writeback list not empty when quiet");
  if (top_->barred_valid_o) fail("barred list not empty when quiet");
  if (wb_retire_pulses_ != wb_retire_falls_)
    fail("%llu writeback retire pulses for %llu retirements",
         static_cast<unsigned long long>(wb_retire_pulses_),
         static_cast<unsigned long long>(wb_retire_falls_));
  return !failed_;
}

int Env::array_state(uint64_t line) const {
  auto found = array_.find(line);
  return found == array_.end() ? kStateI : found->second.state;
}

// A shared way invalidated for an uncorrectable tag leaves no Put and no
// line event, so the MSHR file and the home are not told
bool Env::lose_way(uint64_t line) {
  auto found = array_.find(line);
  if (found == array_.end() || found->second.state != kStateS) return false;
  if (hold_valid_ && hold_line_ == line) return false;
  for (const PipeOp& op : pipe_)
    if (op.line == line || (op.evict && op.victim == line)) return false;
  array_.erase(found);
  trace("way of line %llx lost to a tag error", static_cast<unsigned long long>(line));
  return true;
}

bool Env::in_wb(uint64_t line) const {
  for (const WbEntry& entry : wb_) {
    if (entry.state == WbState::kFree || entry.state == WbState::kReserved) continue;
    if (entry.line == line) return true;
  }
  return false;
}

int Env::wb_in_use() const {
  int count = 0;
  for (const WbEntry& entry : wb_)
    if (entry.state != WbState::kFree && entry.state != WbState::kReserved) count++;
  return count;
}

bool Env::home_saw_get(uint64_t line) const {
  for (const auto& item : open_txn_)
    if (item.second == line) return true;
  return false;
}

bool Env::grant_delivered(uint64_t line) const {
  auto found = mshrs_.find(line);
  return found != mshrs_.end() && found->second.quiet_since != 0;
}

int Env::pending_snoops() const { return static_cast<int>(snoops_.size()); }

MshrEntry* Env::entry_by_index(int index) {
  for (auto& item : mshrs_)
    if (item.second.index == index) return &item.second;
  return nullptr;
}

// ----------------------------------------------------------------------------
// Home node: drive
// ----------------------------------------------------------------------------

bool Env::starving() const {
  if (config_.starve_every <= 0) return false;
  return (now_ % static_cast<uint64_t>(config_.starve_every)) <
         static_cast<uint64_t>(config_.starve_len);
}

int Env::credit_latency(int low, int high) { return rand_range(low, high); }

void Env::schedule_credit(int channel, int cls, int latency_min, int latency_max) {
  credit_due_.emplace(now_ + credit_latency(latency_min, latency_max), std::make_pair(channel, cls));
}

void Env::home_drive() {
  Vlgh_coh_tb& t = *top_;

  // Credit returns, one per class per cycle
  bool sent[2][3] = {{false, false, false}, {false, false, false}};
  bool initial = now_ < reset_end_ + 8;
  if (!starving() || initial) {
    for (auto it = credit_due_.begin(); it != credit_due_.end() && it->first <= now_;) {
      int channel = it->second.first;
      int cls = it->second.second;
      if (sent[channel][cls] || (channel == 0 && cls == kClassGet && stall_get_credits && !initial)) {
        ++it;
        continue;
      }
      sent[channel][cls] = true;
      if (channel == 0) {
        t.req_credit_i |= static_cast<uint8_t>(1u << cls);
        req_credits_[cls]++;
      } else {
        t.rspo_credit_i |= static_cast<uint8_t>(1u << cls);
        rspo_credits_[cls]++;
        if (cls == kClassSnoop) {
          if (rspo_init_[cls] > 0) {
            rspo_init_[cls]--;
          } else {
            snp_rsp_post_init_++;
          }
        }
      }
      it = credit_due_.erase(it);
    }
  }

  // Snoops
  if (!snoop_send_.empty() && snp_credits_ > 0) {
    Snoop& snoop = snoops_[snoop_send_.front()];
    snoop_send_.pop_front();
    snp_credits_--;
    snoop.arrival = now_;
    t.snp_valid_i = 1;
    t.snp_msg_i = static_cast<uint8_t>(snoop.msg);
    t.snp_line_i = snoop.line;
    t.snp_tag_i = static_cast<uint8_t>(snoop.tag);
    stats_.snoops[snoop.msg]++;
    snoop_cycle[snoop.line] = now_;
    if (first_snoop_delay_ == ~0ull) first_snoop_delay_ = now_ - reset_end_;
    trace("home snoop tag=%d msg=%d line=%llx", snoop.tag, snoop.msg,
          static_cast<unsigned long long>(snoop.line));
  }

  // Response in, beats of different transactions interleaved
  if (!chance(config_.rspi_rate)) return;
  std::vector<int> options;
  for (size_t index = 0; index < rspi_active_.size(); index++) options.push_back(static_cast<int>(index));
  int queued = -1;
  if (rspi_credits_ > 0 && rspi_active_.size() < 3) {
    for (size_t index = 0; index < rspi_queue_.size(); index++) {
      if (rspi_queue_[index].ready <= now_) {
        queued = static_cast<int>(index);
        break;
      }
    }
  }
  if (queued >= 0) options.push_back(-1);
  if (options.empty()) return;
  int pick = options[rand_range(0, static_cast<int>(options.size()) - 1)];
  RspiMsg message;
  int beat = 0;
  if (pick >= 0) {
    message = rspi_active_[pick];
    rspi_active_.erase(rspi_active_.begin() + pick);
    beat = 1;
  } else {
    message = rspi_queue_[queued];
    rspi_queue_.erase(rspi_queue_.begin() + queued);
    rspi_credits_--;
  }
  t.rspi_valid_i = 1;
  t.rspi_msg_i = static_cast<uint8_t>(message.msg);
  t.rspi_txn_i = static_cast<uint8_t>(message.txn);
  t.rspi_grant_i = static_cast<uint8_t>(message.grant);
  t.rspi_beat_i = static_cast<uint8_t>(beat);
  t.rspi_poison_i = message.poison[beat];
  if (message.msg == kData) {
    put_beat(t.rspi_data_i, beat, message.data);
  } else {
    for (int word = 0; word < 8; word++) t.rspi_data_i[word] = static_cast<uint32_t>(rand64());
  }
  bool last = message.msg != kData || beat == 1;
  if (!last) {
    rspi_active_.push_back(message);
    return;
  }
  if (message.msg == kPutAck) {
    WbEntry& entry = wb_[message.txn];
    entry.acked = true;
    entry.done_cycle = now_;
    put_ack_cycle[entry.line] = now_;
    auto window = put_window_.find(entry.line);
    if (window != put_window_.end()) put_window_.erase(window);
    trace("home PutAck wb=%d", message.txn);
  } else {
    MshrEntry* entry = entry_by_index(message.txn);
    if (entry) entry->quiet_since = now_;
    trace("home %s txn=%d grant=%s", message.msg == kData ? "Data" : "UpgradeAck", message.txn,
          state_name(message.grant));
  }
}

// ----------------------------------------------------------------------------
// Home node: receive
// ----------------------------------------------------------------------------

void Env::home_receive_request() {
  Vlgh_coh_tb& t = *top_;
  // The block's Get credit count in the cycle its MSHR file sent the request
  // seen now, which the request register delays by one cycle. Once the
  // count has reached two, a non-binding Get keeps one credit back.
  const int  sent_count = get_count_prev_;
  const bool sent_two   = get_two_prev_;
  const bool get_seen   = t.req_valid_o && req_class(t.req_msg_o) == kClassGet;
  get_count_prev_ = req_credits_[kClassGet] - static_cast<int>((t.req_credit_i >> kClassGet) & 1) -
                    static_cast<int>(get_seen);
  get_two_prev_ = get_two_seen_;
  if (get_count_prev_ >= 2) get_two_seen_ = true;
  if (!t.req_valid_o) return;
  int msg = t.req_msg_o;
  uint64_t line = t.req_line_o;
  int txn = t.req_txn_o;
  int cls = req_class(msg);
  if (msg == 3 || msg == 7) {
    fail("request with undefined message %d", msg);
    return;
  }
  if (req_credits_[cls] <= 0) {
    fail("%s request sent without a credit", cls == kClassGet ? "Get" : "Put");
    return;
  }
  req_credits_[cls]--;
  schedule_credit(0, cls, config_.credit_lat_min, config_.credit_lat_max);
  last_progress_ = now_;

  if (cls == kClassGet) {
    trace("req Get msg=%d line=%llx txn=%d", msg, static_cast<unsigned long long>(line), txn);
    stats_.gets[msg]++;
    auto found = mshrs_.find(line);
    if (found == mshrs_.end()) {
      fail("Get for line %llx with no accepted request", static_cast<unsigned long long>(line));
      return;
    }
    MshrEntry& entry = found->second;
    if (entry.index >= 0 && entry.index != txn) {
      fail("Get for line %llx carries txn %d, the entry is MSHR %d",
           static_cast<unsigned long long>(line), txn, entry.index);
      return;
    }
    if (entry.index < 0) {
      MshrEntry* other = entry_by_index(txn);
      if (other) {
        fail("Get txn %d already names the live entry of line %llx", txn,
             static_cast<unsigned long long>(other->line));
        return;
      }
      entry.index = txn;
    }
    if (entry.get_seen) {
      fail("second Get from MSHR %d for line %llx", txn, static_cast<unsigned long long>(line));
      return;
    }
    if (in_wb(line)) {
      fail("Get for line %llx while its writeback entry is live", static_cast<unsigned long long>(line));
      return;
    }
    entry.get_seen = true;
    entry.get_msg = msg;
    if (put_ack_cycle.count(line)) {
      stats_.get_after_put++;
      put_ack_cycle.erase(line);
    }
    if (entry.nonbinding) {
      stats_.pf_gets++;
      if (sent_count < (sent_two ? 2 : 1)) {
        fail("non-binding Get for line %llx sent with %d Get credits held",
             static_cast<unsigned long long>(line), sent_count);
        return;
      }
    }
    bool expect_ok = false;
    if (entry.first == Requester::kLoad || entry.read) {
      expect_ok = msg == kGetS;
    } else if (entry.upgrade_req) {
      expect_ok = msg == kUpgrade || (msg == kGetM && entry.inv_seen);
    } else {
      expect_ok = msg == kGetM;
    }
    if (!expect_ok) {
      fail("MSHR %d sent message %d for a %s request (upgrade=%d)", txn, msg,
           entry.first == Requester::kLoad ? "load" : "ownership", entry.upgrade_req);
      return;
    }
    if (open_txn_.count(txn)) {
      fail("Get txn %d reused before its grant", txn);
      return;
    }
    // A transaction lasts until the home has its CompAck
    for (const auto& item : compack_wait_) {
      if (item.first == txn) {
        fail("Get for line %llx carries txn %d before the CompAck of its grant to line %llx",
             static_cast<unsigned long long>(line), txn, static_cast<unsigned long long>(item.second));
        return;
      }
      if (item.second == line) {
        fail("Get txn %d for line %llx sent before the CompAck of the line's grant to txn %d", txn,
             static_cast<unsigned long long>(line), item.first);
        return;
      }
    }
    open_txn_[txn] = line;
    HomeGet get;
    get.hart = 0;
    get.msg = msg;
    get.txn = txn;
    get.ready = now_ + rand_range(config_.get_lat_min, config_.get_lat_max);
    dir_[line].queue.push_back(get);
    return;
  }

  trace("req Put msg=%d line=%llx wb=%d", msg, static_cast<unsigned long long>(line), txn);
  stats_.puts[msg - kPutM]++;
  if (txn >= kWbEntries) {
    fail("Put names writeback entry %d", txn);
    return;
  }
  WbEntry& entry = wb_[txn];
  if (entry.state != WbState::kFilled || entry.line != line) {
    fail("Put for line %llx names writeback entry %d, which holds no eviction of it",
         static_cast<unsigned long long>(line), txn);
    return;
  }
  if (entry.put_seen) {
    fail("second Put from writeback entry %d", txn);
    return;
  }
  int expect = entry.evicted == kStateM ? kPutM : entry.evicted == kStateE ? kPutE : kPutS;
  if (msg != expect) {
    fail("Put message %d for a line evicted in %s", msg, state_name(entry.evicted));
    return;
  }
  entry.put_seen = true;
  Put put;
  put.msg = msg;
  put.line = line;
  put.wb = txn;
  put.arrival = now_;
  puts_[txn] = put;
}

void Env::home_receive_rspo() {
  Vlgh_coh_tb& t = *top_;
  if (!t.rspo_valid_o) return;
  int msg = t.rspo_msg_o;
  if (msg > kWbData) {
    fail("response-out message %d is undefined", msg);
    return;
  }
  int cls = rspo_class(msg);
  int beat = t.rspo_beat_o;
  uint64_t line = t.rspo_line_o;
  int tag = t.rspo_tag_o;
  RspoProgress& progress = rspo_progress_[cls];
  bool two_beats = msg == kSnoopData || msg == kWbData;

  if (beat == 0) {
    if (progress.active) {
      fail("class %d starts message %d while beat 1 of message %d is owed", cls, msg, progress.msg);
      return;
    }
    if (rspo_credits_[cls] <= 0) {
      fail("response-out message %d sent without a class %d credit", msg, cls);
      return;
    }
    rspo_credits_[cls]--;
    progress = RspoProgress{};
    progress.msg = msg;
    progress.tag = tag;
    progress.line = line;
    progress.dirty = t.rspo_dirty_o;
    get_beat(t.rspo_data_o, 0, progress.data);
    progress.poison[0] = t.rspo_poison_o;
    if (cls == kClassSnoop) {
      auto found = snoops_.find(tag);
      if (found == snoops_.end() || found->second.arrival == 0 || found->second.answered) {
        fail("snoop answer with tag %d matches no open snoop", tag);
        return;
      }
      Snoop& snoop = found->second;
      uint64_t latency = now_ - snoop.arrival;
      stats_.snoop_max_latency = std::max(stats_.snoop_max_latency, latency);
      if (latency > kSnoopBound) {
        fail("snoop tag %d answered %llu cycles after arrival", tag,
             static_cast<unsigned long long>(latency));
        return;
      }
      snoop.answer_cycle = now_;
    }
    if (two_beats) {
      progress.active = true;
      return;
    }
  } else {
    if (!two_beats) {
      fail("single-beat message %d sent as beat 1", msg);
      return;
    }
    if (!progress.active || progress.msg != msg || progress.tag != tag || progress.line != line) {
      fail("beat 1 of message %d tag %d without its beat 0", msg, tag);
      return;
    }
    get_beat(t.rspo_data_o, 1, progress.data);
    progress.poison[1] = t.rspo_poison_o;
    if (t.rspo_dirty_o != progress.dirty) {
      fail("dirty flag differs between the beats of tag %d", tag);
      return;
    }
    progress.active = false;
  }
  last_progress_ = now_;

  // Message complete
  if (cls == kClassSnoop) {
    Snoop& snoop = snoops_[progress.tag];
    if (snoop.line != progress.line) {
      fail("snoop answer tag %d carries line %llx, the snoop was for %llx", progress.tag,
           static_cast<unsigned long long>(progress.line), static_cast<unsigned long long>(snoop.line));
      return;
    }
    if (!snoop.expected) {
      fail("snoop tag %d answered before its update-pipe operation", progress.tag);
      return;
    }
    if (progress.msg != snoop.expect_msg) {
      fail("snoop tag %d (msg %d, line %llx) answered with %d, expected %d", progress.tag, snoop.msg,
           static_cast<unsigned long long>(snoop.line), progress.msg, snoop.expect_msg);
      return;
    }
    if (progress.msg == kSnoopData) {
      if (progress.dirty != snoop.expect_dirty) {
        fail("SnoopData tag %d dirty=%d, expected %d", progress.tag, progress.dirty, snoop.expect_dirty);
        return;
      }
      if (progress.data != snoop.expect_data) {
        fail("SnoopData tag %d data differs from the line (word0 %llx, expected %llx)", progress.tag,
             static_cast<unsigned long long>(progress.data[0]),
             static_cast<unsigned long long>(snoop.expect_data[0]));
        return;
      }
      if (progress.poison[0] != snoop.expect_poison || progress.poison[1] != snoop.expect_poison) {
        fail("SnoopData tag %d poison %d%d, expected %d", progress.tag, progress.poison[1],
             progress.poison[0], snoop.expect_poison);
        return;
      }
    }
    snoop.answered = true;
    trace("rspo snoop answer tag=%d msg=%d", progress.tag, progress.msg);
    schedule_credit(1, kClassSnoop, config_.credit_lat_min, config_.credit_lat_max);
    home_snoop_answered(snoop);
    snoops_.erase(progress.tag);
    return;
  }

  if (cls == kClassCompAck) {
    trace("rspo CompAck tag=%d line=%llx", progress.tag, static_cast<unsigned long long>(progress.line));
    auto key = std::make_pair(progress.tag, progress.line);
    auto done = compack_done_.find(key);
    if (done == compack_done_.end() || done->second == 0) {
      fail("CompAck for MSHR %d line %llx before its install reached U5", progress.tag,
           static_cast<unsigned long long>(progress.line));
      return;
    }
    done->second--;
    bool matched = false;
    for (auto it = compack_wait_.begin(); it != compack_wait_.end(); ++it) {
      if (it->first == progress.tag && it->second == progress.line) {
        compack_wait_.erase(it);
        matched = true;
        break;
      }
    }
    if (!matched) {
      fail("CompAck for MSHR %d line %llx matches no grant", progress.tag,
           static_cast<unsigned long long>(progress.line));
      return;
    }
    dir_[progress.line].busy = false;
    compack_owed_--;
    compack_cycle[progress.line] = now_;
    auto pushed = compack_push_cycle.find(progress.line);
    if (pushed != compack_push_cycle.end())
      stats_.compack_wait_max = std::max(stats_.compack_wait_max, now_ - pushed->second);
    MshrEntry* entry = entry_by_index(progress.tag);
    if (!entry || entry->line != progress.line || !entry->installed) {
      fail("CompAck for MSHR %d line %llx finds no installed entry of that line", progress.tag,
           static_cast<unsigned long long>(progress.line));
      return;
    }
    entry->compack_sent = true;
    entry->compack_sent_cycle = now_;
    schedule_credit(1, kClassCompAck, config_.credit_lat_min, config_.credit_lat_max);
    return;
  }

  // Writeback data
  trace("rspo WbData wb=%d line=%llx", progress.tag, static_cast<unsigned long long>(progress.line));
  if (progress.tag >= kWbEntries) {
    fail("WbData names writeback entry %d", progress.tag);
    return;
  }
  WbEntry& entry = wb_[progress.tag];
  if (entry.state != WbState::kFilled || entry.line != progress.line || entry.evicted != kStateM) {
    fail("WbData for line %llx from writeback entry %d, which holds no dirty eviction of it",
         static_cast<unsigned long long>(progress.line), progress.tag);
    return;
  }
  if (entry.wbdata_beats != 0) {
    fail("second WbData from writeback entry %d", progress.tag);
    return;
  }
  if (progress.data != entry.data) {
    fail("WbData of entry %d differs from the evicted line", progress.tag);
    return;
  }
  if (progress.poison[0] != entry.poison || progress.poison[1] != entry.poison) {
    fail("WbData of entry %d poison %d%d, the line had %d", progress.tag, progress.poison[1],
         progress.poison[0], entry.poison);
    return;
  }
  entry.wbdata_beats = 2;
  wbdata_[progress.tag] = progress.data;
  schedule_credit(1, kClassWb, config_.credit_lat_min, config_.credit_lat_max);
}

// ----------------------------------------------------------------------------
// Home node: directory
// ----------------------------------------------------------------------------

void Env::send_snoop(uint64_t line, int msg, int remote) {
  int tag = next_tag_;
  while (snoops_.count(tag)) tag = (tag + 1) & 0xff;
  next_tag_ = (tag + 1) & 0xff;
  Snoop snoop;
  snoop.tag = tag;
  snoop.msg = msg;
  snoop.line = line;
  snoop.remote = remote;
  snoops_[tag] = snoop;
  snoop_send_.push_back(tag);
  dir_[line].busy = true;
}

void Env::home_grant(uint64_t line, DirLine& dir, const HomeGet& get) {
  MshrEntry* entry = entry_by_index(get.txn);
  if (!entry || entry->line != line) {
    fail("grant for txn %d finds no MSHR entry of line %llx", get.txn, static_cast<unsigned long long>(line));
    return;
  }
  open_txn_.erase(get.txn);
  RspiMsg message;
  message.txn = get.txn;
  message.ready = now_ + rand_range(0, 2);
  if (get.msg == kGetS) {
    if (dir.owner == 0) {
      fail("GetS for line %llx from the recorded owner", static_cast<unsigned long long>(line));
      return;
    }
    if (dir.owner > 0) {
      dir.sharers |= 1u << dir.owner;
      dir.owner = -1;
    }
    if (dir.sharers == 0) {
      message.grant = kStateE;
      dir.owner = 0;
    } else {
      message.grant = kStateS;
      dir.sharers |= 1u;
    }
  } else if (get.msg == kUpgrade && (dir.sharers & 1u) && dir.owner < 0 && !upgrade_data) {
    message.msg = kUpgradeAck;
    message.grant = kStateM;
    dir.sharers = 0;
    dir.owner = 0;
  } else {
    if (dir.owner == 0) {
      fail("GetM for line %llx from the recorded owner", static_cast<unsigned long long>(line));
      return;
    }
    message.grant = kStateM;
    dir.sharers = 0;
    dir.owner = 0;
  }
  message.data = dir.mem;
  if (message.msg == kData) {
    message.poison[0] = chance(config_.grant_poison_rate);
    message.poison[1] = chance(config_.grant_poison_rate);
  }
  entry->granted = true;
  entry->grant = message.grant;
  entry->upgrade_ack = message.msg == kUpgradeAck;
  entry->grant_data = message.data;
  entry->grant_poison = message.poison[0] || message.poison[1];
  rspi_queue_.push_back(message);
  compack_wait_.emplace(get.txn, line);
  dir.busy = true;
  trace("home grant txn=%d line=%llx msg=%d grant=%s", get.txn, static_cast<unsigned long long>(line),
        message.msg, state_name(message.grant));
}

void Env::home_remote(uint64_t line, DirLine& dir, const HomeGet& get) {
  int hart = get.hart;
  if (get.msg == kGetS) {
    if (dir.owner == 0) {
      send_snoop(line, kFwdGetS, hart);
      return;
    }
    if (dir.owner == hart) return;
    if (dir.owner > 0) {
      dir.sharers |= (1u << dir.owner) | (1u << hart);
      dir.owner = -1;
      return;
    }
    if (dir.sharers == 0) {
      dir.owner = hart;
    } else {
      dir.sharers |= 1u << hart;
    }
    return;
  }
  if (dir.owner == 0) {
    send_snoop(line, kFwdGetM, hart);
    return;
  }
  if (dir.sharers & 1u) {
    send_snoop(line, kInv, hart);
    return;
  }
  dir.owner = hart;
  dir.sharers = 0;
  for (uint64_t& word : dir.mem) word = rand64();
}

void Env::home_snoop_answered(Snoop& snoop) {
  DirLine& dir = dir_[snoop.line];
  int msg = snoop.expect_msg;
  dir.busy = false;
  if (snoop.remote == 0) {
    if (snoop.msg == kInv) {
      dir.sharers &= ~1u;
    } else if (msg != kSnoopAck) {
      fail("probe %d of line %llx answered with %d by a hart the home does not record as owner",
           snoop.msg, static_cast<unsigned long long>(snoop.line), msg);
    }
    return;
  }
  if (snoop.msg == kInv) {
    dir.sharers = 0;
    dir.owner = snoop.remote;
    for (uint64_t& word : dir.mem) word = rand64();
    return;
  }
  if (msg != kSnoopData) {
    fail("forward %d of line %llx answered with %d by the recorded owner", snoop.msg,
         static_cast<unsigned long long>(snoop.line), msg);
    return;
  }
  if (snoop.expect_dirty) {
    dir.mem = snoop.expect_data;
  } else if (snoop.expect_data != dir.mem) {
    fail("clean SnoopData of line %llx differs from memory", static_cast<unsigned long long>(snoop.line));
    return;
  }
  if (snoop.msg == kFwdGetS) {
    dir.owner = -1;
    dir.sharers = 1u | (1u << snoop.remote);
  } else {
    dir.owner = snoop.remote;
    dir.sharers = 0;
    for (uint64_t& word : dir.mem) word = rand64();
  }
}

void Env::home_put(Put& put) {
  DirLine& dir = dir_[put.line];
  WbEntry& entry = wb_[put.wb];
  bool stale = true;
  if ((put.msg == kPutM || put.msg == kPutE) && dir.owner == 0) {
    stale = false;
    dir.owner = -1;
    if (put.msg == kPutM) {
      dir.mem = wbdata_[put.wb];
    } else if (entry.data != dir.mem) {
      fail("PutE of line %llx holds data that differs from memory", static_cast<unsigned long long>(put.line));
      return;
    }
  } else if (put.msg == kPutS && (dir.sharers & 1u) && dir.owner < 0) {
    stale = false;
    dir.sharers &= ~1u;
    if (entry.data != dir.mem) {
      fail("PutS of line %llx holds data that differs from memory", static_cast<unsigned long long>(put.line));
      return;
    }
  }
  if (stale) stats_.stale_puts++;
  wbdata_.erase(put.wb);
  put_window_.insert(put.line);
  RspiMsg ack;
  ack.msg = kPutAck;
  ack.txn = put.wb;
  ack.ready = now_;
  rspi_queue_.push_back(ack);
  trace("home Put wb=%d line=%llx %s", put.wb, static_cast<unsigned long long>(put.line),
        stale ? "stale" : "taken");
}

void Env::home_process() {
  // Puts wait only for what this block still owes on the line
  for (auto it = puts_.begin(); it != puts_.end();) {
    Put& put = it->second;
    bool owed = false;
    for (const auto& item : snoops_)
      if (item.second.line == put.line && !item.second.answered) owed = true;
    for (const auto& item : compack_wait_)
      if (item.second == put.line) owed = true;
    if (put.msg == kPutM && !wbdata_.count(put.wb)) owed = true;
    if (owed || stall_puts) {
      put.arrival = now_;
      ++it;
      continue;
    }
    if (now_ < put.arrival + static_cast<uint64_t>(rand_range(config_.put_lat_min, config_.put_lat_max))) {
      ++it;
      continue;
    }
    home_put(put);
    it = puts_.erase(it);
  }

  // Gets, serialized per line
  for (auto& item : dir_) {
    DirLine& dir = item.second;
    while (!dir.busy && !dir.queue.empty() && dir.queue.front().ready <= now_) {
      HomeGet get = dir.queue.front();
      dir.queue.pop_front();
      if (get.hart == 0) {
        home_grant(item.first, dir, get);
      } else {
        home_remote(item.first, dir, get);
      }
      if (failed_) return;
    }
  }

  if (!random_stimulus) return;

  // Other harts
  if (chance(config_.remote_rate)) {
    uint64_t line = random_line();
    DirLine& dir = dir_[line];
    if (dir.queue.size() < 3) {
      HomeGet get;
      get.hart = rand_range(1, kHarts - 1);
      get.msg = chance(50) ? kGetS : kGetM;
      get.ready = now_ + rand_range(config_.get_lat_min, config_.get_lat_max);
      dir.queue.push_back(get);
    }
  }
  if (chance(1)) {
    uint64_t line = random_line();
    DirLine& dir = dir_[line];
    if (!dir.busy && dir.owner > 0) dir.owner = -1;
  }

  // Probes of lines the block does not own. A line whose Put is taken but not yet acknowledged is
  // skipped, because the block still answers for it from its writeback entry.
  if (chance(config_.probe_rate)) {
    uint64_t line = random_line();
    DirLine& dir = dir_[line];
    if (!dir.busy && dir.queue.empty() && dir.owner != 0 && !put_window_.count(line)) {
      std::vector<int> kinds = {kInv, kFwdGetS};
      if (!(dir.sharers & 1u)) kinds.push_back(kFwdGetM);
      probe(line, kinds[rand_range(0, static_cast<int>(kinds.size()) - 1)]);
    }
  }
}

void Env::probe(uint64_t line, int msg) { send_snoop(line, msg, 0); }

bool Env::request_amo(uint64_t line) {
  if (atom_ != AtomState::kIdle || atom_next_ != 0 || hold_valid_) return false;
  atom_line_ = line;
  atom_ = AtomState::kRequest;
  return true;
}

void Env::remote_get(int hart, uint64_t line, int msg, int latency) {
  HomeGet get;
  get.hart = hart;
  get.msg = msg;
  get.ready = now_ + latency;
  dir_[line].queue.push_back(get);
}

}  // namespace coh
