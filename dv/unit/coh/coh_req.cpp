// ----------------------------------------------------------------------------
// coh_req.cpp
// Load queue, store buffer and atomics models, and per-cycle checks
// ----------------------------------------------------------------------------

#include "coh_env.h"

#include <algorithm>

namespace coh {

namespace {

int set_of(uint64_t line) { return static_cast<int>(line & ((1u << kSetW) - 1)); }

}  // namespace

// ----------------------------------------------------------------------------
// Drive
// ----------------------------------------------------------------------------

void Env::requesters_drive() {
  lq_drive();
  sb_drive();
  atom_drive();
  pf_drive();
}

// ----------------------------------------------------------------------------
// Prefetches and probes
// ----------------------------------------------------------------------------

void Env::offer_prefetch(uint64_t line, int msg, bool ask, bool probe) {
  pf_forced_ = true;
  pf_line_ = line;
  pf_msg_ = msg;
  pf_ask_ = ask;
  pf_probe_ = probe;
}

// The update pipe asks only for a line not held well enough, and never while
// another operation on the set is in U1 to U4
void Env::pf_drive() {
  Vlgh_coh_tb& t = *top_;
  pf_driven_ = false;
  if (pf_forced_) {
    pf_forced_ = false;
    pf_driven_ = true;
  } else if (random_stimulus && config_.pf_rate > 0 && chance(config_.pf_rate)) {
    uint64_t line = random_line();
    if (set_busy(line)) return;
    int state = array_state(line);
    int kind = rand_range(0, 2);
    pf_line_ = line;
    pf_probe_ = kind == 2;
    if (kind == 0) {
      pf_msg_ = kGetS;
      pf_ask_ = state == kStateI;
    } else {
      pf_msg_ = state == kStateS ? kUpgrade : kGetM;
      pf_ask_ = state == kStateI || state == kStateS;
    }
    pf_driven_ = true;
  }
  if (!pf_driven_) return;
  stats_.pf_offers++;
  t.pf_req_valid_i = 1;
  t.pf_req_probe_i = pf_probe_;
  t.pf_req_ask_i = pf_ask_;
  t.pf_req_msg_i = pf_msg_;
  t.pf_req_line_i = pf_line_;
  pf_utag_ = random_utag(4);
  t.pf_req_utag_i = pf_utag_;
}

void Env::pf_sample() {
  const Vlgh_coh_tb& t = *top_;
  if (!pf_driven_) return;
  if (!t.pf_req_ready_o) {
    if (pf_ask_) stats_.pf_refusals++;
    if (pf_ask_ && kMshrs - entries_before_ < 4) stats_.pf_reserve_refusals++;
    pf_refuse_cycle[pf_line_] = now_;
    return;
  }
  if (!pf_ask_) {
    fail("MSHR file accepted a prefetch of line %llx that asked for nothing",
         static_cast<unsigned long long>(pf_line_));
    return;
  }
  if (kMshrs - entries_before_ < 4) {
    fail("prefetch of line %llx opened an MSHR with %d free", static_cast<unsigned long long>(pf_line_),
         kMshrs - entries_before_);
    return;
  }
  if (t.sb_req_valid_i || t.amo_req_valid_i) {
    fail("prefetch of line %llx accepted while an SB or atomic request was presented",
         static_cast<unsigned long long>(pf_line_));
    return;
  }
  if (mshrs_.count(pf_line_)) {
    fail("prefetch of line %llx accepted while a transaction for it is outstanding",
         static_cast<unsigned long long>(pf_line_));
    return;
  }
  accept_request(pf_line_, Requester::kPrefetch, pf_msg_ == kUpgrade, pf_utag_);
  if (failed_) return;
  MshrEntry& entry = mshrs_[pf_line_];
  entry.read = pf_msg_ == kGetS;
  entry.nonbinding = true;
  stats_.pf_accepts++;
  pf_accept_cycle[pf_line_] = now_;
}

void Env::push_store(uint64_t line) {
  Store store;
  store.line = line;
  store.word = rand_range(0, 7);
  store.bytes = static_cast<uint8_t>(rand_range(1, 255));
  store.data = rand64();
  sb_.push_back(store);
}

bool Env::issue_load(uint64_t line) {
  for (int index = 0; index < kLqEntries; index++) {
    LqEntry& entry = lq_[index];
    if (entry.state != LqState::kFree || entry.next > now_) continue;
    entry = LqEntry{};
    entry.state = LqState::kRetry;
    entry.line = line;
    entry.next = now_;
    entry.wake_mark = retire_events_;
    entry.forced = true;
    return true;
  }
  return false;
}

void Env::lq_drive() {
  Vlgh_coh_tb& t = *top_;
  for (int pipe = 0; pipe < 2; pipe++) {
    load_req_[pipe] = -1;
    fill_req_[pipe] = -1;
  }

  // Commit or flush frees entries
  lq_free_now_ = 0;
  for (int index = 0; index < kLqEntries; index++) {
    LqEntry& entry = lq_[index];
    bool commit = entry.state == LqState::kDone && entry.next <= now_;
    bool flush = (entry.state == LqState::kFill || entry.state == LqState::kRetry) &&
                 random_stimulus && chance(config_.flush_rate) && chance(10);
    if (entry.state == LqState::kRetry && !random_stimulus && !entry.forced) flush = true;
    if (!commit && !flush) continue;
    lq_free_now_ |= 1ull << index;
    if (entry.state == LqState::kFill || entry.state == LqState::kDone)
      trace("lq=%d freed from mshr=%d", index, entry.mshr);
    if (entry.state == LqState::kFill || entry.state == LqState::kDone) {
      MshrEntry* mshr = entry_by_index(entry.mshr);
      if (mshr) {
        mshr->lq.erase(index);
        mshr->free_since = now_;
      }
    }
    entry = LqEntry{};
    entry.next = now_ + 1;
  }
  t.lq_free_i = lq_free_now_;

  // Fill buffer reads after the install
  for (int pipe = 0; pipe < 2; pipe++) {
    for (int index = 0; index < kLqEntries; index++) {
      LqEntry& entry = lq_[index];
      if (entry.state != LqState::kReplay || entry.next > now_ || entry.claimed == now_) continue;
      if (t.fill_upd_valid_i && t.fill_upd_line_i == entry.line) continue;
      MshrEntry* mshr = entry_by_index(entry.mshr);
      if (!mshr) {
        fail("load %d waits on MSHR %d, which retired with the load still merged", index, entry.mshr);
        return;
      }
      int bank = rand_range(0, 7);
      put_bits(t.lp_fill_valid_i, pipe, 1, 1);
      put_bits(t.lp_fill_mshr_i, pipe * 4, 4, static_cast<uint64_t>(entry.mshr));
      put_bits(t.lp_fill_bank_i, pipe * 3, 3, static_cast<uint64_t>(bank));
      fill_req_[pipe] = index;
      fill_bank_[pipe] = bank;
      fill_expect_[pipe] = mshr->fill[bank];
      entry.claimed = now_;
      if (--entry.reads == 0) {
        entry.state = LqState::kDone;
        entry.next = now_ + 1 + rand_range(0, 12);
      } else {
        entry.next = now_ + 1 + rand_range(0, 4);
      }
      break;
    }
  }

  // Load misses in LW, new ones and retries
  for (int pipe = 0; pipe < 2; pipe++) {
    if (pipe == 0 && config_.pipe0_idle_rate > 0 && chance(config_.pipe0_idle_rate)) continue;
    int chosen = -1;
    for (int index = 0; index < kLqEntries && chosen < 0; index++) {
      LqEntry& entry = lq_[index];
      if (entry.state != LqState::kRetry || entry.next > now_ || entry.claimed == now_) continue;
      if (entry.wake_mark == retire_events_ && !entry.forced) continue;
      chosen = index;
    }
    if (chosen < 0 && random_stimulus && chance(config_.load_rate)) {
      uint64_t line = random_line();
      if (array_state(line) == kStateI) {
        for (int index = 0; index < kLqEntries; index++) {
          LqEntry& entry = lq_[index];
          if (entry.state != LqState::kFree || entry.next > now_ || entry.claimed == now_) continue;
          entry = LqEntry{};
          entry.state = LqState::kRetry;
          entry.line = line;
          entry.wrap = chance(50);
          chosen = index;
          break;
        }
      }
    }
    if (chosen < 0) continue;
    LqEntry& entry = lq_[chosen];
    entry.claimed = now_;
    if (array_state(entry.line) != kStateI) {
      // Hits now, so the load completes without the MSHR file
      entry.state = LqState::kDone;
      entry.next = now_ + 1;
      entry.mshr = -1;
      continue;
    }
    put_bits(t.lp_req_valid_i, pipe, 1, 1);
    put_bits(t.lp_req_line_i, pipe * kLineW, kLineW, entry.line);
    put_bits(t.lp_req_lq_i, pipe * 7, 7, (static_cast<uint64_t>(entry.wrap) << 6) | chosen);
    load_utag_[pipe] = random_utag(static_cast<uint64_t>(pipe));
    put_bits(t.lp_req_utag_i, pipe * 9, 9, load_utag_[pipe]);
    load_req_[pipe] = chosen;
  }
}

void Env::sb_drive() {
  Vlgh_coh_tb& t = *top_;
  sb_req_driven_ = false;
  sb_req_forced_ = false;
  if (random_stimulus && atom_ == AtomState::kIdle && atom_next_ == 0 &&
      static_cast<int>(sb_.size()) < config_.sb_limit && chance(config_.store_rate))
    push_store(random_line());
  if (!sb_.empty()) {
    t.sb_head_valid_i = 1;
    t.sb_head_line_i = sb_.front().line;
  }

  uint64_t line = 0;
  bool upgrade = false;
  bool head = false;
  if (force_sb_request) {
    line = force_sb_line;
    upgrade = force_sb_upgrade;
    head = force_sb_head;
    sb_req_driven_ = true;
    sb_req_forced_ = true;
    stats_.forced_requests++;
    if (force_sb_left_ > 0 && --force_sb_left_ == 0) force_sb_request = false;
  } else if (!sb_.empty() && head_ == HeadState::kIdle) {
    int state = array_state(sb_.front().line);
    if (state == kStateM || state == kStateE) {
      head_ = HeadState::kDrain;
    } else {
      line = sb_.front().line;
      upgrade = state == kStateS;
      head = true;
      sb_req_driven_ = true;
    }
  }
  if (!sb_req_driven_ && sb_.size() > 1 && chance(config_.prefetch_rate)) {
    size_t last = std::min<size_t>(sb_.size(), 9);
    for (size_t index = 1; index < last; index++) {
      Store& store = sb_[index];
      int state = array_state(store.line);
      if (store.prefetched || state == kStateM || state == kStateE) continue;
      line = store.line;
      upgrade = state == kStateS;
      head = false;
      sb_req_driven_ = true;
      sb_req_store_ = static_cast<int>(index);
      break;
    }
  }
  if (!sb_req_driven_) return;
  t.sb_req_valid_i = 1;
  t.sb_req_line_i = line;
  t.sb_req_upgrade_i = upgrade;
  t.sb_req_head_i = head;
  sb_req_utag_ = random_utag(2);
  t.sb_req_utag_i = sb_req_utag_;
  sb_req_line_ = line;
  sb_req_upgrade_ = upgrade;
  sb_req_head_ = head;
}

void Env::atom_drive() {
  Vlgh_coh_tb& t = *top_;
  amo_req_driven_ = false;

  // An atomic waits for the SB to empty, and no store enters meanwhile
  if (atom_ == AtomState::kIdle && atom_next_ == 0 && random_stimulus) {
    if (chance(config_.amo_rate)) {
      atom_next_ = 1;
    } else if (chance(config_.lr_rate)) {
      atom_next_ = 2;
    }
  }
  if (!random_stimulus) atom_next_ = 0;
  if (atom_ == AtomState::kIdle && atom_next_ != 0 && sb_.empty() && head_ == HeadState::kIdle) {
    int kind = atom_next_;
    atom_next_ = 0;
    if (kind == 1) {
      uint64_t line = random_line();
      int state = array_state(line);
      atom_line_ = line;
      if ((state == kStateM || state == kStateE) && hold_allowed(line)) {
        hold_valid_ = true;
        hold_lr_ = false;
        hold_line_ = line;
        hold_since_ = now_;
        atom_ = AtomState::kHoldWait;
        amo_op_queued_ = true;
      } else if (state != kStateM && state != kStateE) {
        atom_ = AtomState::kRequest;
      }
    } else {
      std::vector<uint64_t> owned;
      for (const auto& item : array_)
        if (item.second.state == kStateM && hold_allowed(item.first)) owned.push_back(item.first);
      if (!owned.empty()) {
        hold_line_ = owned[rand_range(0, static_cast<int>(owned.size()) - 1)];
        hold_valid_ = true;
        hold_lr_ = true;
        hold_since_ = now_;
        lr_until_ = now_ + rand_range(10, 150);
        lr_wait_limit_ = rand_range(1, kLrHoldMax - 2);
        lr_waited_ = 0;
        atom_ = AtomState::kLr;
        stats_.lr_holds++;
      }
    }
  }

  if (atom_ == AtomState::kLr) {
    if (t.snp_wait_valid_o && t.snp_wait_line_o == hold_line_) {
      if (lr_waited_ == 0) stats_.lr_snoop_waits++;
      lr_waited_++;
    }
    if (lr_waited_ >= lr_wait_limit_ || now_ >= lr_until_ || !random_stimulus) {
      hold_valid_ = false;
      hold_lr_ = false;
      atom_ = AtomState::kIdle;
    }
  }

  if (atom_ == AtomState::kRequest) {
    int state = array_state(atom_line_);
    if (state == kStateM || state == kStateE) {
      if (hold_allowed(atom_line_)) {
        hold_valid_ = true;
        hold_lr_ = false;
        hold_line_ = atom_line_;
        hold_since_ = now_;
        atom_ = AtomState::kHoldWait;
        amo_op_queued_ = true;
      }
    } else {
      t.amo_req_valid_i = 1;
      t.amo_req_line_i = atom_line_;
      t.amo_req_upgrade_i = state == kStateS;
      t.amo_req_head_i = 1;
      amo_req_utag_ = random_utag(3);
      t.amo_req_utag_i = amo_req_utag_;
      amo_req_driven_ = true;
      amo_req_upgrade_ = state == kStateS;
    }
  }

  // The atomics line is named with the hold off as well, as lgh_amo does
  t.hold_line_i = hold_line_;
  if (hold_valid_) {
    t.hold_valid_i = 1;
    t.hold_lr_i = hold_lr_;
  }
}

// ----------------------------------------------------------------------------
// Acceptance by the MSHR file
// ----------------------------------------------------------------------------

void Env::accept_request(uint64_t line, Requester who, bool upgrade, uint64_t utag) {
  const Vlgh_coh_tb& t = *top_;
  auto found = mshrs_.find(line);
  if (found != mshrs_.end()) {
    MshrEntry& entry = found->second;
    if (who == Requester::kPrefetch) return;
    if (entry.first == Requester::kLoad || entry.read) {
      fail("%s request for line %llx accepted onto the GetS entry of MSHR %d",
           who == Requester::kAmo ? "AMO" : "SB head", static_cast<unsigned long long>(line), entry.index);
      return;
    }
    if (entry.install_accepted) {
      const PipeOp* install = nullptr;
      for (const PipeOp& op : pipe_)
        if (op.kind == OpKind::kInstall && op.line == line && op.mshr == entry.index) install = &op;
      bool carried = install && ((who == Requester::kAmo) ? install->amo : install->sb_head);
      if (!carried) {
        fail("%s takeover of MSHR %d (line %llx) accepted after its install entered the update pipe",
             who == Requester::kAmo ? "AMO" : "SB head", entry.index, static_cast<unsigned long long>(line));
        return;
      }
    }
    if (who == Requester::kAmo) {
      entry.amo = true;
    } else {
      entry.sb_head = true;
    }
    entry.nonbinding = false;
    trace("takeover of line %llx by %s", static_cast<unsigned long long>(line),
          who == Requester::kAmo ? "AMO" : "head");
    return;
  }
  if (in_wb(line)) {
    fail("request for line %llx accepted while it has a writeback entry or is a victim in flight",
         static_cast<unsigned long long>(line));
    return;
  }
  if (upgrade) {
    std::set<uint64_t> lines;
    sm_a_in_set(line, lines);
    lines.insert(line);
    if (t.sb_head_valid_i && set_of(t.sb_head_line_i) == set_of(line) && array_state(t.sb_head_line_i) != kStateI)
      lines.insert(t.sb_head_line_i);
    if (t.hold_valid_i && set_of(t.hold_line_i) == set_of(line) && array_state(t.hold_line_i) != kStateI)
      lines.insert(t.hold_line_i);
    if (lines.size() >= static_cast<size_t>(kWays - 1)) {
      fail("Upgrade for line %llx accepted with %zu ways of set %d barred", static_cast<unsigned long long>(line),
           lines.size(), set_of(line));
      return;
    }
  }
  for (const auto& item : mshrs_)
    if (item.second.installed && !item.second.compack_sent) {
      stats_.allocs_with_compack_owed++;
      break;
    }
  MshrEntry entry;
  entry.line = line;
  entry.first = who;
  entry.upgrade_req = upgrade;
  entry.sb_head = who == Requester::kHead;
  entry.amo = who == Requester::kAmo;
  entry.utag = utag;
  entry.alloc_cycle = now_;
  mshrs_[line] = entry;
  if (who == Requester::kHead || who == Requester::kAmo) {
    alloc_high_++;
  } else {
    alloc_low_++;
  }
  trace("alloc line=%llx by %d upgrade=%d", static_cast<unsigned long long>(line), static_cast<int>(who), upgrade);
}

void Env::requesters_sample() {
  Vlgh_coh_tb& t = *top_;

  // Loads, pipe 0 first
  for (int pipe = 0; pipe < 2; pipe++) {
    int index = load_req_[pipe];
    if (index < 0) continue;
    LqEntry& load = lq_[index];
    bool accepted = get_bits(t.lp_rsp_accepted_o, pipe, 1);
    int mshr = static_cast<int>(get_bits(t.lp_rsp_mshr_o, pipe * 4, 4));
    stats_.loads++;
    if (!accepted) {
      stats_.load_refusals++;
      // Offers are registered, so an entry that retires in this cycle still
      // counts as in flight for a refusal in the same cycle
      if (std::max(live_entries(), entries_before_) + wb_in_use() == 0) {
        fail("load of line %llx refused with no MSHR or writeback entry in flight",
             static_cast<unsigned long long>(load.line));
        return;
      }
      // A refusal for a line whose entry no longer takes merges is not a
      // capacity refusal
      auto closed = mshrs_.find(load.line);
      if (closed != mshrs_.end() && closed->second.install_accepted &&
          closed->second.install_cycle < now_ && get_bits(t.lp_rsp_full_o, pipe, 1)) {
        fail("load of line %llx refused as full while its MSHR entry takes no merges",
             static_cast<unsigned long long>(load.line));
        return;
      }
      load.state = LqState::kRetry;
      load.wake_mark = retire_events_;
      load.forced = false;
      load.next = now_ + 1 + rand_range(0, 3);
      continue;
    }
    auto found = mshrs_.find(load.line);
    if (found != mshrs_.end()) {
      MshrEntry& entry = found->second;
      if (entry.index >= 0 && entry.index != mshr) {
        fail("load of line %llx merged onto MSHR %d, the line's entry is %d",
             static_cast<unsigned long long>(load.line), mshr, entry.index);
        return;
      }
      if (entry.index < 0) {
        if (entry_by_index(mshr)) {
          fail("load names MSHR %d, which is live for another line", mshr);
          return;
        }
        entry.index = mshr;
      }
      if (entry.install_accepted && entry.install_cycle < now_) {
        fail("load merged onto MSHR %d after its install entered the update pipe", mshr);
        return;
      }
      size_t secondary = entry.lq.size() - entry.lq.count(entry.primary_lq);
      if (secondary >= static_cast<size_t>(kMergeMax)) {
        fail("ninth secondary load merged onto MSHR %d", mshr);
        return;
      }
      entry.merged++;
      entry.nonbinding = false;
      entry.lq.insert(index);
      stats_.load_merges++;
      trace("load lq=%d merged onto mshr=%d (%zu merged)", index, mshr, entry.lq.size());
    } else {
      if (entry_by_index(mshr)) {
        fail("load of line %llx allocated MSHR %d, which is still live", static_cast<unsigned long long>(load.line),
             mshr);
        return;
      }
      accept_request(load.line, Requester::kLoad, false, load_utag_[pipe]);
      if (failed_) return;
      MshrEntry& entry = mshrs_[load.line];
      entry.index = mshr;
      entry.merged = 1;
      entry.primary_lq = index;
      entry.lq.insert(index);
    }
    load.state = LqState::kFill;
    load.mshr = mshr;
  }

  // Fill buffer reads
  for (int pipe = 0; pipe < 2; pipe++) {
    if (fill_req_[pipe] < 0) continue;
    uint64_t data = get_bits(t.lp_fill_data_o, pipe * 64, 64);
    stats_.fill_reads++;
    if (data != fill_expect_[pipe]) {
      const LqEntry& load = lq_[fill_req_[pipe]];
      fail("fill read of MSHR %d bank %d returned %llx, expected %llx (line %llx)", load.mshr, fill_bank_[pipe],
           static_cast<unsigned long long>(data), static_cast<unsigned long long>(fill_expect_[pipe]),
           static_cast<unsigned long long>(load.line));
      return;
    }
  }

  // Store buffer
  // A head or atomic request for the line makes a non-binding Get a demand
  for (auto& item : mshrs_) {
    MshrEntry& entry = item.second;
    if ((t.sb_req_valid_i && t.sb_req_head_i && t.sb_req_line_i == entry.line) ||
        (t.amo_req_valid_i && t.amo_req_head_i && t.amo_req_line_i == entry.line))
      entry.nonbinding = false;
  }

  if (sb_req_driven_) {
    bool accepted = t.sb_req_ready_o;
    bool forced = sb_req_forced_;
    if (accepted) {
      accept_request(sb_req_line_, sb_req_head_ ? Requester::kHead : Requester::kPrefetch, sb_req_upgrade_,
                     sb_req_utag_);
      if (failed_) return;
      if (forced) {
        force_sb_request = false;
      } else if (sb_req_head_) {
        head_ = HeadState::kWait;
      } else if (sb_req_store_ >= 0 && sb_req_store_ < static_cast<int>(sb_.size())) {
        sb_[sb_req_store_].prefetched = true;
      }
    } else if (sb_req_upgrade_) {
      stats_.upgrade_refusals++;
    }
    sb_req_store_ = -1;
  }

  // Atomics
  if (amo_req_driven_ && t.amo_req_ready_o) {
    amo_accept_cycle[atom_line_] = now_;
    accept_request(atom_line_, Requester::kAmo, amo_req_upgrade_, amo_req_utag_);
    atom_ = AtomState::kWait;
  }

  pf_sample();
}

// ----------------------------------------------------------------------------
// Sample and checks
// ----------------------------------------------------------------------------

void Env::check_wb_retire() {
  const Vlgh_coh_tb& t = *top_;
  for (int index = 0; index < kWbEntries; index++) {
    WbEntry& entry = wb_[index];
    bool listed = (t.wb_lines_valid_o >> index) & 1;
    bool live = entry.state == WbState::kVictim || entry.state == WbState::kFilled;
    if (!live || listed) continue;
    if (!entry.acked || (entry.evicted == kStateM && entry.wbdata_beats != 2) || !entry.put_seen) {
      fail("writeback entry %d (line %llx) left the list before its Put, WbData and PutAck", index,
           static_cast<unsigned long long>(entry.line));
      return;
    }
    entry = WbEntry{};
    wb_retire_falls_++;
    retire_events_++;
    stats_.wb_retires++;
    last_progress_ = now_;
  }
}

void Env::sample() {
  Vlgh_coh_tb& t = *top_;
  alloc_low_ = 0;
  alloc_high_ = 0;
  entries_before_ = live_entries();
  uint64_t since_reset = now_ - reset_end_;
  busy_before_.clear();
  for (const auto& item : mshrs_) busy_before_.insert(item.first);
  if (static_cast<bool>(t.sb_retry_o) != retry_expected_) {
    fail("SB retry pulse %d, expected %d after the head request of the previous cycle", t.sb_retry_o,
         retry_expected_);
    return;
  }
  if (t.sb_retry_o) stats_.head_retries++;

  // Credits returned by the block
  if (since_reset < static_cast<uint64_t>(kSnpEntries) && !t.snp_credit_o)
    fail("snoop credit %llu after reset not returned in its cycle", static_cast<unsigned long long>(since_reset));
  if (since_reset < static_cast<uint64_t>(kRspiDepth) && !t.rspi_credit_o)
    fail("response-in credit %llu after reset not returned in its cycle",
         static_cast<unsigned long long>(since_reset));
  if (t.snp_credit_o) {
    snp_credits_++;
    snp_returns_++;
    if (snp_credits_ > kSnpEntries) fail("block returned more than %d snoop credits", kSnpEntries);
    if (snp_returns_ > static_cast<uint64_t>(kSnpEntries) &&
        snp_returns_ - kSnpEntries > snp_rsp_post_init_)
      fail("snoop credit %llu released before a snoop-response credit came back for it",
           static_cast<unsigned long long>(snp_returns_ - kSnpEntries));
  }
  if (t.rspi_credit_o) {
    rspi_credits_++;
    if (rspi_credits_ > kRspiDepth) fail("block returned more than %d response-in credits", kRspiDepth);
  }
  if (failed_) return;

  home_receive_request();
  if (failed_) return;
  home_receive_rspo();
  if (failed_) return;
  if (t.wb_retire_o) wb_retire_pulses_++;
  if (wb_retire_pulses_ > wb_retire_falls_ + 1 || wb_retire_falls_ > wb_retire_pulses_ + 1)
    fail("writeback retire pulses (%llu) and retirements (%llu) disagree",
         static_cast<unsigned long long>(wb_retire_pulses_), static_cast<unsigned long long>(wb_retire_falls_));

  // MSHR retirement
  if (t.retire_valid_o) {
    int index = t.retire_mshr_o;
    MshrEntry* entry = entry_by_index(index);
    if (!entry) {
      fail("MSHR %d retired with no live entry", index);
      return;
    }
    if (entry->line != t.retire_line_o) {
      fail("MSHR %d retired naming line %llx, its line is %llx", index,
           static_cast<unsigned long long>(t.retire_line_o), static_cast<unsigned long long>(entry->line));
      return;
    }
    if (!entry->installed) {
      fail("MSHR %d retired before its install", index);
      return;
    }
    if (!entry->lq.empty()) {
      fail("MSHR %d retired with LQ entry %d still merged", index, *entry->lq.begin());
      return;
    }
    if (!entry->compack_sent || entry->compack_sent_cycle >= now_) {
      fail("MSHR %d (line %llx) retired before the CompAck of its grant was sent", index,
           static_cast<unsigned long long>(entry->line));
      return;
    }
    trace("retire mshr=%d line=%llx", index, static_cast<unsigned long long>(entry->line));
    last_retired_line_ = entry->line;
    last_retired_cycle_ = now_;
    mshrs_.erase(entry->line);
    retire_events_++;
    stats_.retires++;
    last_progress_ = now_;
  }

  check_refusals();
  if (failed_) return;
  requesters_sample();
  if (failed_) return;
  if (live_entries() > kMshrs) fail("more than %d MSHR entries live", kMshrs);
  if (alloc_low_ > 0 && alloc_high_ == 0 && live_entries() >= kMshrs)
    fail("a load or prefetch took the last free MSHR");
  if (live_entries() >= kMshrs - 1) stats_.mshr_full_cycles++;
  if (alloc_high_ > 0 && live_entries() == kMshrs) stats_.head_at_last_entry++;
  if (failed_) return;

  check_outputs();
  if (failed_) return;
  home_process();
  if (failed_) return;
  check_liveness();

  prev_hold_valid_ = hold_valid_;
  prev_hold_line_ = hold_line_;
  prev_snp_wait_ = t.snp_wait_valid_o;
  prev_snp_wait_line_ = t.snp_wait_line_o;
  prev_up_snp_valid_ = t.up_snp_valid_o && !t.up_snp_ready_i;
  prev_up_snp_idx_ = t.up_snp_idx_o;
  prev_buffered_.clear();
  for (const auto& item : snoops_)
    if (item.second.arrival != 0 && !item.second.accepted) prev_buffered_.insert(item.second.line);
}

void Env::check_outputs() {
  check_snoop_buffer();
  if (failed_) return;
  check_wb_lines();
  if (failed_) return;
  check_barred();
}

void Env::check_snoop_buffer() {
  const Vlgh_coh_tb& t = *top_;
  auto held_now = [&](uint64_t line) { return hold_valid_ && hold_line_ == line; };
  auto held_prev = [&](uint64_t line) { return prev_hold_valid_ && prev_hold_line_ == line; };

  std::vector<const Snoop*> buffered;
  for (const auto& item : snoops_) {
    const Snoop& snoop = item.second;
    if (snoop.arrival == 0) continue;
    if (snoop.answer_cycle == 0 && now_ - snoop.arrival > static_cast<uint64_t>(kSnoopBound)) {
      fail("snoop tag %d (msg %d line %llx) unanswered %llu cycles after arrival", snoop.tag, snoop.msg,
           static_cast<unsigned long long>(snoop.line), static_cast<unsigned long long>(now_ - snoop.arrival));
      return;
    }
    if (!snoop.accepted || snoop.accept_cycle == now_) buffered.push_back(&snoop);
  }
  int occupied = 0;
  for (const auto& item : snoops_)
    if (item.second.arrival != 0 && !item.second.answered) occupied++;
  if (occupied > kSnpEntries) {
    fail("%d snoops outstanding at the block, more than its buffer", occupied);
    return;
  }

  // Presented snoop
  if (t.up_snp_valid_o) {
    uint64_t line = t.up_snp_line_o;
    if (held_now(line) && held_prev(line)) {
      fail("snoop to line %llx presented while the line is held", static_cast<unsigned long long>(line));
      return;
    }
    const Snoop* presented = nullptr;
    for (const Snoop* snoop : buffered)
      if (snoop->line == line && (!presented || snoop->arrival < presented->arrival)) presented = snoop;
    if (!presented) {
      fail("snoop presented for line %llx, which has no buffered snoop", static_cast<unsigned long long>(line));
      return;
    }
    bool fresh = !prev_up_snp_valid_ || prev_up_snp_idx_ != t.up_snp_idx_o;
    if (fresh) {
      for (const Snoop* snoop : buffered) {
        if (snoop->arrival >= presented->arrival || snoop->line == line) continue;
        if (held_now(snoop->line) || held_prev(snoop->line)) continue;
        if (snoop->arrival + 2 > now_) continue;
        fail("snoop to line %llx presented ahead of the older snoop to line %llx",
             static_cast<unsigned long long>(line), static_cast<unsigned long long>(snoop->line));
        return;
      }
    }
  } else {
    for (const Snoop* snoop : buffered) {
      if (snoop->accepted) continue;
      if (snoop->arrival + 2 > now_) continue;
      if (held_now(snoop->line) || held_prev(snoop->line)) continue;
      fail("snoop tag %d to line %llx waits unpresented with its line not held", snoop->tag,
           static_cast<unsigned long long>(snoop->line));
      return;
    }
  }

  // Snoop wait towards the atomics unit, for any buffered snoop to its line
  if (t.snp_wait_valid_o) {
    uint64_t line = t.snp_wait_line_o;
    bool named = line == hold_line_ || line == prev_hold_line_;
    bool waiting = prev_buffered_.count(line) != 0;
    for (const Snoop* snoop : buffered)
      if (snoop->line == line) waiting = true;
    if (!named || !waiting) {
      fail("snoop wait names line %llx with %s", static_cast<unsigned long long>(line),
           named ? "no snoop buffered for it" : "the atomics unit on another line");
      return;
    }
  }
  if (hold_line_ == prev_hold_line_) {
    for (const Snoop* snoop : buffered) {
      if (snoop->accepted || snoop->line != hold_line_) continue;
      if (snoop->arrival + 2 > now_) continue;
      if (!t.snp_wait_valid_o || t.snp_wait_line_o != hold_line_) {
        fail("snoop to the atomics line %llx buffered without a snoop wait",
             static_cast<unsigned long long>(hold_line_));
        return;
      }
    }
  }

  // Hold-off by an LR reservation, counted from the snoop's arrival
  if (hold_valid_ && hold_lr_) {
    for (const Snoop* snoop : buffered) {
      if (snoop->accepted || snoop->line != hold_line_) continue;
      uint64_t held = now_ - snoop->arrival;
      stats_.lr_hold_worst = std::max(stats_.lr_hold_worst, held);
      if (held > static_cast<uint64_t>(kLrHoldMax)) {
        fail("snoop tag %d to line %llx held by an LR reservation %llu cycles after its arrival", snoop->tag,
             static_cast<unsigned long long>(snoop->line), static_cast<unsigned long long>(held));
        return;
      }
    }
  }
}

void Env::check_wb_lines() {
  const Vlgh_coh_tb& t = *top_;
  for (int index = 0; index < kWbEntries; index++) {
    const WbEntry& entry = wb_[index];
    bool listed = (t.wb_lines_valid_o >> index) & 1;
    uint64_t line = get_bits(t.wb_lines_line_o, index * kLineW, kLineW);
    bool live = entry.state == WbState::kVictim || entry.state == WbState::kFilled;
    if (live && (!listed || line != entry.line)) {
      fail("writeback entry %d holds line %llx, the list shows valid=%d line %llx", index,
           static_cast<unsigned long long>(entry.line), listed, static_cast<unsigned long long>(line));
      return;
    }
    if (!live && listed) {
      fail("writeback list shows entry %d (line %llx), which holds no victim", index,
           static_cast<unsigned long long>(line));
      return;
    }
  }
}

void Env::check_barred() {
  const Vlgh_coh_tb& t = *top_;
  std::set<uint64_t> listed;
  for (int index = 0; index < kMshrs; index++)
    if ((t.barred_valid_o >> index) & 1) listed.insert(get_bits(t.barred_line_o, index * kLineW, kLineW));
  for (const auto& item : mshrs_) {
    const MshrEntry& entry = item.second;
    if (!entry.upgrade_req || entry.inv_seen || entry.installed || entry.alloc_cycle >= now_) continue;
    if (!listed.count(entry.line)) {
      fail("line %llx has an Upgrade outstanding (MSHR %d) but is not barred",
           static_cast<unsigned long long>(entry.line), entry.index);
      return;
    }
  }
  // Any line with an MSHR may be barred, since victim choice skips lines with a miss outstanding
  for (uint64_t line : listed) {
    bool ok = mshrs_.count(line) != 0 || (last_retired_line_ == line && last_retired_cycle_ + 1 >= now_);
    if (!ok) {
      fail("barred list holds line %llx, which has no MSHR entry", static_cast<unsigned long long>(line));
      return;
    }
  }
}

void Env::check_liveness() {
  for (const auto& item : mshrs_) {
    const MshrEntry& entry = item.second;
    if (!entry.installed || !entry.lq.empty() || !entry.compack_sent) continue;
    uint64_t since = std::max({entry.installed_cycle, entry.free_since, entry.compack_sent_cycle});
    if (now_ > since + 32) {
      fail("MSHR %d installed with its CompAck sent and no merged load left, not retired after 32 cycles",
           entry.index);
      return;
    }
  }
  for (int index = 0; index < kWbEntries; index++) {
    const WbEntry& entry = wb_[index];
    if (entry.state != WbState::kFilled || !entry.acked) continue;
    if (entry.evicted == kStateM && entry.wbdata_beats != 2) continue;
    if (now_ > entry.done_cycle + 32) {
      fail("writeback entry %d acknowledged but not retired after 32 cycles", index);
      return;
    }
  }
  if (now_ > last_progress_ + config_.watchdog && !quiet())
    fail("watchdog: no message, install or retirement for %llu cycles",
         static_cast<unsigned long long>(config_.watchdog));
}

// ----------------------------------------------------------------------------
// Refusals
// ----------------------------------------------------------------------------

bool Env::compack_owed(uint64_t line) const {
  auto found = mshrs_.find(line);
  return found != mshrs_.end() && found->second.installed && !found->second.compack_sent;
}

// Barred lines, the SB head and the held line in the set of a line, as the
// evictable-way rule counts them
int Env::barred_in_set(uint64_t line) const {
  const Vlgh_coh_tb& t = *top_;
  int count = 0;
  for (int index = 0; index < kMshrs; index++) {
    if (!((t.barred_valid_o >> index) & 1)) continue;
    if (set_of(get_bits(t.barred_line_o, index * kLineW, kLineW)) == set_of(line)) count++;
  }
  if (t.sb_head_valid_i && set_of(t.sb_head_line_i) == set_of(line)) count++;
  if (t.hold_valid_i && set_of(t.hold_line_i) == set_of(line)) count++;
  return count;
}

// A load miss to a new line is refused for room only when fewer than two
// MSHRs are free after pipe 0's allocation, and an SB head or atomic request
// only when none is free. The SB retry pulse follows a head refusal for a
// cause of that cycle alone while an entry was free.
void Env::check_refusals() {
  const Vlgh_coh_tb& t = *top_;
  int free = kMshrs - static_cast<int>(busy_before_.size());
  auto in_wb_list = [&](uint64_t line) {
    for (int index = 0; index < kWbEntries; index++) {
      if (!((t.wb_lines_valid_o >> index) & 1)) continue;
      if (get_bits(t.wb_lines_line_o, index * kLineW, kLineW) == line) return true;
    }
    return false;
  };
  auto load_on = [&](uint64_t line) {
    for (int pipe = 0; pipe < 2; pipe++)
      if (load_req_[pipe] >= 0 && lq_[load_req_[pipe]].line == line) return true;
    return false;
  };
  auto install_u1 = [&](uint64_t line) {
    for (const PipeOp& op : pipe_)
      if (op.kind == OpKind::kInstall && now_ - op.accept == 1 && set_of(op.line) == set_of(line)) return true;
    return false;
  };

  bool first_valid = false;
  bool first_alloc = false;
  uint64_t first_line = 0;
  for (int pipe = 0; pipe < 2; pipe++) {
    int index = load_req_[pipe];
    if (index < 0) continue;
    uint64_t line = lq_[index].line;
    bool accepted = get_bits(t.lp_rsp_accepted_o, pipe, 1);
    bool miss = !busy_before_.count(line) && !in_wb_list(line);
    bool same = first_valid && first_line == line;
    if (compack_owed(line)) stats_.requests_on_owed_line++;
    if (miss && !accepted && !same && free - (first_alloc ? 1 : 0) >= 2) {
      fail("load miss to line %llx on pipe %d refused with %d MSHRs free", static_cast<unsigned long long>(line),
           pipe, free - (first_alloc ? 1 : 0));
      return;
    }
    if (pipe == 0) {
      first_valid = true;
      first_line = line;
      first_alloc = miss && accepted;
    }
  }

  retry_expected_ = false;
  if (amo_req_driven_) {
    uint64_t line = atom_line_;
    if (compack_owed(line)) stats_.requests_on_owed_line++;
    bool cause = busy_before_.count(line) || in_wb_list(line) || load_on(line) || install_u1(line) ||
                 barred_in_set(line) >= kWays - 2;
    if (!t.amo_req_ready_o && free >= 1 && !cause) {
      fail("atomic request for line %llx refused with %d MSHRs free", static_cast<unsigned long long>(line), free);
      return;
    }
  }
  if (sb_req_driven_ && sb_req_head_) {
    uint64_t line = sb_req_line_;
    if (compack_owed(line)) stats_.requests_on_owed_line++;
    bool lasting = busy_before_.count(line) || in_wb_list(line) || barred_in_set(line) >= kWays - 2;
    bool passing = t.amo_req_valid_i || load_on(line) || install_u1(line);
    if (!t.sb_req_ready_o && free >= 1 && !lasting && !passing) {
      fail("SB head request for line %llx refused with %d MSHRs free", static_cast<unsigned long long>(line),
           free);
      return;
    }
    retry_expected_ = !t.sb_req_ready_o && free >= 1 && !lasting && passing;
  }
}

}  // namespace coh
