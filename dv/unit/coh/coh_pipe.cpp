// ----------------------------------------------------------------------------
// coh_pipe.cpp
// Update pipe model with its own array
// ----------------------------------------------------------------------------

#include "coh_env.h"

namespace coh {

namespace {

int set_of(uint64_t line) { return static_cast<int>(line & ((1u << kSetW) - 1)); }

void merge_bytes(Line& into, uint64_t mask, const Line& from) {
  for (int byte = 0; byte < 64; byte++) {
    if (!((mask >> byte) & 1)) continue;
    int word = byte / 8;
    int shift = (byte % 8) * 8;
    uint64_t lane = 0xffull << shift;
    into[word] = (into[word] & ~lane) | (from[word] & lane);
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Hazards and protection
// ----------------------------------------------------------------------------

bool Env::set_busy(uint64_t line) const {
  for (const PipeOp& op : pipe_) {
    uint64_t stage = now_ - op.accept;
    if (stage >= 1 && stage <= 4 && set_of(op.line) == set_of(line)) return true;
  }
  return false;
}

int Env::sm_a_in_set(uint64_t line, std::set<uint64_t>& lines) const {
  for (const auto& item : mshrs_) {
    const MshrEntry& entry = item.second;
    if (!entry.upgrade_req || entry.inv_seen || entry.installed) continue;
    if (set_of(entry.line) != set_of(line)) continue;
    if (array_state(entry.line) != kStateS) continue;
    lines.insert(entry.line);
  }
  return static_cast<int>(lines.size());
}

bool Env::hold_allowed(uint64_t line) const {
  for (const auto& item : snoops_)
    if (item.second.line == line && !item.second.answered) return false;
  auto found = dir_.find(line);
  if (found != dir_.end() && found->second.busy) return false;
  std::set<uint64_t> lines;
  sm_a_in_set(line, lines);
  lines.insert(line);
  if (!sb_.empty() && set_of(sb_.front().line) == set_of(line) && array_state(sb_.front().line) != kStateI)
    lines.insert(sb_.front().line);
  return lines.size() < static_cast<size_t>(kWays);
}

// ----------------------------------------------------------------------------
// Late stages: U4 and U5 events
// ----------------------------------------------------------------------------

void Env::fill_update(uint64_t line, uint64_t mask, const Line& data) {
  auto found = mshrs_.find(line);
  if (found == mshrs_.end() || !found->second.installed) return;
  merge_bytes(found->second.fill, mask, data);
}

void Env::pipe_late() {
  Vlgh_coh_tb& t = *top_;
  for (PipeOp& op : pipe_) {
    uint64_t stage = now_ - op.accept;
    if (stage == 3) {
      if (op.kind == OpKind::kSnoop) pipe_snoop_u3(op);
      if (op.release) {
        t.wb_release_valid_i = 1;
        t.wb_release_wb_i = static_cast<uint8_t>(op.wb);
        wb_[op.wb].state = WbState::kFree;
      }
    } else if (stage == 4) {
      if (op.kind == OpKind::kInstall) {
        t.installed_valid_i = 1;
        t.installed_mshr_i = static_cast<uint8_t>(op.mshr);
        t.installed_line_i = op.line;
        auto found = mshrs_.find(op.line);
        if (found != mshrs_.end() && found->second.index == op.mshr) {
          MshrEntry& entry = found->second;
          entry.installed = true;
          entry.installed_cycle = now_;
          entry.quiet_since = now_;
          entry.fill = op.data;
          for (LqEntry& load : lq_) {
            if (load.state == LqState::kFill && load.mshr == op.mshr) {
              load.state = LqState::kReplay;
              load.next = now_ + 1 + rand_range(0, 6);
              load.reads = rand_range(1, 3);
            }
          }
        }
        stats_.installs++;
        if (op.upgrade) stats_.upgrade_installs++;
        last_progress_ = now_;
      }
      if (op.evict) {
        t.evict_valid_i = 1;
        t.evict_wb_i = static_cast<uint8_t>(op.wb);
        t.evict_line_i = op.victim;
        t.evict_state_i = static_cast<uint8_t>(op.victim_state);
        t.evict_poison_i = op.victim_poison;
        put_line(t.evict_data_i, op.victim_data);
        wb_[op.wb].state = WbState::kFilled;
        stats_.evictions++;
      }
      if (op.inv) {
        t.inv_valid_i = 1;
        t.inv_line_i = op.inv_line;
        auto found = mshrs_.find(op.inv_line);
        if (found != mshrs_.end()) {
          MshrEntry& entry = found->second;
          if (entry.upgrade_req && !entry.inv_seen && !entry.installed && !entry.upgrade_ack) {
            entry.inv_seen = true;
            entry.inv_cycle = now_;
            stats_.sm_a_lost++;
          }
        }
        if (hold_valid_ && hold_line_ == op.inv_line) fail("held line %llx invalidated",
                                                         static_cast<unsigned long long>(op.inv_line));
      }
      if (op.store) {
        t.fill_upd_valid_i = 1;
        t.fill_upd_line_i = op.line;
        t.fill_upd_mask_i = op.store_mask;
        put_line(t.fill_upd_data_i, op.store_data);
        fill_update(op.line, op.store_mask, op.store_data);
      }
      if (op.kind == OpKind::kAmo) {
        hold_valid_ = false;
        hold_lr_ = false;
      }
    } else if (stage == 5) {
      if (op.kind == OpKind::kSnoop) {
        t.snp_rsp_valid_i = 1;
        t.snp_rsp_idx_i = static_cast<uint8_t>(op.snp_idx);
        t.snp_rsp_msg_i = static_cast<uint8_t>(op.rsp_msg);
        t.snp_rsp_dirty_i = op.rsp_dirty;
        t.snp_rsp_poison_i = op.rsp_poison;
        t.snp_rsp_from_wb_i = op.from_wb;
        t.snp_rsp_wb_i = static_cast<uint8_t>(op.rsp_wb);
        put_line(t.snp_rsp_data_i, op.rsp_data);
      }
      if (op.kind == OpKind::kInstall) {
        t.compack_valid_i = 1;
        t.compack_mshr_i = static_cast<uint8_t>(op.mshr);
        t.compack_line_i = op.line;
        compack_done_[std::make_pair(op.mshr, op.line)]++;
        compack_push_cycle[op.line] = now_;
      }
    }
  }
  while (!pipe_.empty() && now_ - pipe_.front().accept >= 5) pipe_.pop_front();
}

// ----------------------------------------------------------------------------
// U2: hit, victim and answer decisions
// ----------------------------------------------------------------------------

void Env::pipe_u2() {
  for (PipeOp& op : pipe_) {
    if (now_ - op.accept != 2) continue;
    switch (op.kind) {
      case OpKind::kSnoop:
        pipe_snoop_u2(op);
        break;
      case OpKind::kInstall:
        pipe_install_u2(op);
        break;
      case OpKind::kDrain:
        pipe_drain_u2(op);
        break;
      case OpKind::kAmo:
        pipe_amo_u2(op);
        break;
    }
  }
}

void Env::pipe_snoop_u2(PipeOp& op) {
  Vlgh_coh_tb& t = *top_;
  t.wb_lookup_valid_i = 1;
  t.wb_lookup_line_i = op.line;

  int mine = -1;
  for (int index = 0; index < kWbEntries; index++) {
    const WbEntry& entry = wb_[index];
    if ((entry.state == WbState::kVictim || entry.state == WbState::kFilled) && entry.line == op.line &&
        !entry.acked)
      mine = index;
  }

  auto snoop_it = snoops_.find(op.snp_tag);
  if (snoop_it == snoops_.end()) {
    fail("snoop in U2 lost its record");
    return;
  }
  Snoop& snoop = snoop_it->second;
  op.rsp = true;
  auto found = array_.find(op.line);
  if (found != array_.end() && found->second.state != kStateI) {
    CacheLine& cached = found->second;
    op.wb_lookup = WbLookup::kMiss;
    op.rsp_data = cached.data;
    op.rsp_poison = cached.poison;
    int state = cached.state;
    if (op.snp_msg == kInv) {
      op.rsp_msg = kInvAck;
    } else if (state == kStateS) {
      op.rsp_msg = kSnoopAck;
    } else {
      op.rsp_msg = kSnoopData;
      op.rsp_dirty = state == kStateM;
    }
    if (op.snp_msg == kFwdGetS) {
      if (state != kStateS) cached.state = kStateS;
    } else {
      op.inv = true;
      op.inv_line = op.line;
      array_.erase(found);
    }
    snoop.expect_msg = op.rsp_msg;
    snoop.expect_dirty = op.rsp_dirty;
    snoop.expect_data = op.rsp_data;
    snoop.expect_poison = op.rsp_poison;
  } else if (mine >= 0) {
    WbEntry& entry = wb_[mine];
    stats_.snoops_from_wb++;
    op.wb_lookup = WbLookup::kEntry;
    op.wb_expect = mine;
    op.from_wb = true;
    op.rsp_wb = mine;
    op.rsp_msg = op.snp_msg == kInv ? kInvAck : kSnoopData;
    if (op.snp_msg == kInv) {
      snoop.expect_msg = kInvAck;
      entry.answer = kStateI;
    } else if (entry.answer == kStateM || entry.answer == kStateE) {
      snoop.expect_msg = kSnoopData;
      snoop.expect_dirty = entry.answer == kStateM;
      snoop.expect_data = entry.data;
      snoop.expect_poison = entry.poison;
      entry.answer = kStateI;
    } else {
      snoop.expect_msg = kSnoopAck;
    }
  } else {
    op.wb_lookup = WbLookup::kAcked;
    for (const WbEntry& entry : wb_)
      if (entry.line == op.line && entry.acked && entry.state != WbState::kFree) op.wb_acked = true;
    op.rsp_msg = op.snp_msg == kInv ? kInvAck : kSnoopAck;
    snoop.expect_msg = op.snp_msg == kInv ? kInvAck : kSnoopAck;
  }
  snoop.expected = true;
  trace("U2 snoop tag=%d msg=%d line=%llx -> %d%s", snoop.tag, op.snp_msg,
        static_cast<unsigned long long>(op.line), snoop.expect_msg, op.from_wb ? " wb" : "");
}

// The search result of U2 arrives from the controller's U3 register
void Env::pipe_snoop_u3(PipeOp& op) {
  const Vlgh_coh_tb& t = *top_;
  bool hit = t.wb_match_hit_o;
  int hit_wb = t.wb_match_wb_o;
  switch (op.wb_lookup) {
    case WbLookup::kMiss:
      if (hit)
        fail("writeback lookup hits entry %d for line %llx held in the array", hit_wb,
             static_cast<unsigned long long>(op.line));
      break;
    case WbLookup::kEntry:
      if (!hit || hit_wb != op.wb_expect)
        fail("writeback lookup of line %llx gave hit=%d entry %d, expected entry %d",
             static_cast<unsigned long long>(op.line), hit, hit_wb, op.wb_expect);
      break;
    case WbLookup::kAcked:
      if (!hit) break;
      if (!op.wb_acked) {
        fail("writeback lookup hits entry %d for line %llx, which has no writeback", hit_wb,
             static_cast<unsigned long long>(op.line));
        break;
      }
      op.from_wb = true;
      op.rsp_wb = hit_wb;
      op.rsp_msg = op.snp_msg == kInv ? kInvAck : kSnoopData;
      break;
    case WbLookup::kNone:
      break;
  }
}

bool Env::evictable(uint64_t candidate, bool use_head) const {
  const Vlgh_coh_tb& t = *top_;
  for (int index = 0; index < kMshrs; index++) {
    if (!((t.barred_valid_o >> index) & 1)) continue;
    if (get_bits(t.barred_line_o, index * kLineW, kLineW) == candidate) return false;
  }
  if (use_head && !sb_.empty() && sb_.front().line == candidate) return false;
  if (hold_valid_ && hold_line_ == candidate) return false;
  return true;
}

void Env::pipe_install_u2(PipeOp& op) {
  Vlgh_coh_tb& t = *top_;
  CacheLine installed;
  if (op.upgrade) {
    auto found = array_.find(op.line);
    if (found == array_.end() || found->second.state != kStateS) {
      fail("UpgradeAck install of MSHR %d finds line %llx in %s, not S", op.mshr,
           static_cast<unsigned long long>(op.line), found == array_.end() ? "I" : "E or M");
      return;
    }
    found->second.state = kStateM;
  } else {
    if (array_state(op.line) != kStateI) {
      fail("data install of MSHR %d for line %llx, which the array already holds", op.mshr,
           static_cast<unsigned long long>(op.line));
      return;
    }
    std::vector<uint64_t> residents;
    for (const auto& item : array_)
      if (set_of(item.first) == set_of(op.line)) residents.push_back(item.first);
    if (residents.size() < static_cast<size_t>(kWays)) {
      op.release = true;
    } else {
      std::vector<uint64_t> candidates;
      for (uint64_t line : residents)
        if (evictable(line, true)) candidates.push_back(line);

      // The SB head gives up its protection rather than leave no evictable way
      if (candidates.empty())
        for (uint64_t line : residents)
          if (evictable(line, false)) candidates.push_back(line);
      if (candidates.empty()) {
        fail("install of line %llx finds no evictable way in set %d",
             static_cast<unsigned long long>(op.line), set_of(op.line));
        return;
      }
      uint64_t victim = candidates[rand_range(0, static_cast<int>(candidates.size()) - 1)];
      CacheLine& old = array_[victim];
      op.evict = true;
      op.victim = victim;
      op.victim_state = old.state;
      op.victim_data = old.data;
      op.victim_poison = old.poison || chance(config_.evict_poison_rate);
      op.inv = true;
      op.inv_line = victim;
      array_.erase(victim);
      t.victim_valid_i = 1;
      t.victim_line_i = victim;
      WbEntry& entry = wb_[op.wb];
      entry = WbEntry{};
      entry.state = WbState::kVictim;
      entry.line = victim;
      entry.evicted = op.victim_state;
      entry.answer = op.victim_state;
      entry.data = op.victim_data;
      entry.poison = op.victim_poison;
      victim_lines.push_back(victim);
      trace("U2 victim line=%llx state=%d wb=%d", static_cast<unsigned long long>(victim), op.victim_state,
            op.wb);

      // Ownership request for the victim in its own U2 cycle and in the next
      if (request_at_victim) {
        force_sb_request = true;
        force_sb_left_ = 1;
        force_sb_line = victim;
        force_sb_upgrade = op.victim_state == kStateS;
        force_sb_head = false;
        t.sb_req_valid_i = 1;
        t.sb_req_line_i = victim;
        t.sb_req_upgrade_i = force_sb_upgrade;
        t.sb_req_head_i = 0;
        sb_req_driven_ = true;
        sb_req_forced_ = true;
        sb_req_line_ = victim;
        sb_req_upgrade_ = force_sb_upgrade;
        sb_req_head_ = false;
        sb_req_store_ = -1;
        stats_.forced_requests++;
      }
    }
    installed.state = op.grant;
    installed.data = op.data;
    installed.poison = op.poison;
    array_[op.line] = installed;
  }

  // Stores performed by the install
  if (op.sb_head) {
    if (sb_.empty() || sb_.front().line != op.line) {
      fail("install of line %llx flagged sb_head, but the SB head is elsewhere",
           static_cast<unsigned long long>(op.line));
      return;
    }
    if (array_state(op.line) != kStateM) {
      fail("install flagged sb_head grants %d, not M", op.grant);
      return;
    }
    const Store& store = sb_.front();
    write_store(op, op.line, store.word, store.bytes, store.data);
    sb_.pop_front();
    head_ = HeadState::kIdle;
    stats_.drains++;
  }
  if (op.amo) {
    if (atom_ != AtomState::kWait || atom_line_ != op.line) {
      fail("install of line %llx flagged amo with no atomic waiting for it",
           static_cast<unsigned long long>(op.line));
      return;
    }
    if (array_state(op.line) != kStateM) {
      fail("install flagged amo grants %d, not M", op.grant);
      return;
    }
    write_store(op, op.line, rand_range(0, 7), 0xff, rand64());
    atom_ = AtomState::kIdle;
    stats_.amos++;
  }
  trace("U2 install mshr=%d line=%llx grant=%d upgrade=%d", op.mshr, static_cast<unsigned long long>(op.line),
        op.grant, op.upgrade);
}

void Env::write_store(PipeOp& op, uint64_t line, int word, uint8_t bytes, uint64_t data) {
  CacheLine& cached = array_[line];
  uint64_t lanes = 0;
  for (int byte = 0; byte < 8; byte++)
    if ((bytes >> byte) & 1) lanes |= 0xffull << (byte * 8);
  cached.data[word] = (cached.data[word] & ~lanes) | (data & lanes);
  cached.state = kStateM;
  op.store = true;
  op.store_mask |= static_cast<uint64_t>(bytes) << (word * 8);
  op.store_data = cached.data;
}

void Env::pipe_drain_u2(PipeOp& op) {
  drain_queued_ = false;
  if (sb_.empty() || sb_.front().line != op.line) {
    fail("drain in U2 lost its SB head");
    return;
  }
  int state = array_state(op.line);
  if (state == kStateM || state == kStateE) {
    const Store& store = sb_.front();
    write_store(op, op.line, store.word, store.bytes, store.data);
    sb_.pop_front();
    stats_.drains++;
  } else {
    stats_.drain_fails++;
  }
  head_ = HeadState::kIdle;
}

void Env::pipe_amo_u2(PipeOp& op) {
  int state = array_state(op.line);
  if (state == kStateM || state == kStateE) {
    write_store(op, op.line, rand_range(0, 7), 0xff, rand64());
    atom_ = AtomState::kIdle;
    stats_.amos++;
  } else {
    hold_valid_ = false;
    atom_ = AtomState::kRequest;
  }
}

// ----------------------------------------------------------------------------
// U0: arbitration and reservation
// ----------------------------------------------------------------------------

void Env::pipe_u0() {
  Vlgh_coh_tb& t = *top_;

  // Snoops first
  if (t.up_snp_valid_o && !set_busy(t.up_snp_line_o)) {
    uint64_t line = t.up_snp_line_o;
    int msg = t.up_snp_msg_o;
    Snoop* oldest = nullptr;
    for (auto& item : snoops_) {
      Snoop& snoop = item.second;
      if (snoop.arrival == 0 || snoop.accepted || snoop.line != line) continue;
      if (!oldest || snoop.arrival < oldest->arrival) oldest = &snoop;
    }
    if (!oldest || oldest->msg != msg) {
      fail("snoop presented (msg %d line %llx) is not the oldest buffered snoop to its line", msg,
           static_cast<unsigned long long>(line));
      return;
    }
    t.up_snp_ready_i = 1;
    oldest->accepted = true;
    oldest->accept_cycle = now_;
    PipeOp op;
    op.kind = OpKind::kSnoop;
    op.accept = now_;
    op.line = line;
    op.snp_idx = t.up_snp_idx_o;
    op.snp_msg = msg;
    op.snp_tag = oldest->tag;
    pipe_.push_back(op);
    trace("U0 snoop tag=%d idx=%d", oldest->tag, op.snp_idx);
    return;
  }

  // Atomic performed in place
  if (amo_op_queued_ && !set_busy(atom_line_)) {
    amo_op_queued_ = false;
    atom_ = AtomState::kInPipe;
    PipeOp op;
    op.kind = OpKind::kAmo;
    op.accept = now_;
    op.line = atom_line_;
    pipe_.push_back(op);
    return;
  }

  // Fill install
  if (t.inst_valid_o && !stall_installs && chance(config_.install_rate) && !set_busy(t.inst_line_o)) {
    bool upgrade = t.inst_upgrade_o;
    t.reserve_wb_i = !upgrade;
    t.reserve_put_i = !upgrade;
    t.reserve_compack_i = 1;
    eval();

    // The CompAck on the wires now left in the previous cycle, so its slot is free
    int owed = compack_owed_;
    if (t.rspo_valid_o && t.rspo_msg_o == kCompAck) owed--;
    if (t.reserve_granted_o && owed >= kCompAckMax) {
      fail("CompAck reservation for MSHR %d granted with %d CompAcks owed", static_cast<int>(t.inst_mshr_o),
           owed);
      return;
    }
    if (!t.reserve_granted_o && owed >= kCompAckMax && rspo_credits_[kClassCompAck] > owed + 1)
      stats_.compack_full_refusals++;

    if (t.reserve_granted_o) {
      compack_owed_++;
      install_amo[t.inst_line_o] = t.inst_amo_o;
      t.inst_ready_i = 1;
      PipeOp op;
      op.kind = OpKind::kInstall;
      op.accept = now_;
      op.mshr = t.inst_mshr_o;
      op.line = t.inst_line_o;
      op.grant = t.inst_grant_o;
      op.upgrade = upgrade;
      op.sb_head = t.inst_sb_head_o;
      op.amo = t.inst_amo_o;
      op.poison = t.inst_poison_o;
      op.utag = t.inst_utag_o;
      op.data = get_line(t.inst_data_o);
      if (!upgrade) {
        op.wb = t.reserve_wb_o;
        if (wb_[op.wb].state != WbState::kFree) {
          fail("reservation granted writeback entry %d, which is in use", op.wb);
          return;
        }
        wb_[op.wb] = WbEntry{};
        wb_[op.wb].state = WbState::kReserved;
      }
      check_install(op);
      pipe_.push_back(op);
      return;
    }
    t.reserve_wb_i = 0;
    t.reserve_put_i = 0;
    t.reserve_compack_i = 0;
    t.inst_ready_i = 0;
  }

  // Store buffer drain
  if (head_ == HeadState::kDrain && !drain_queued_ && !sb_.empty() && !set_busy(sb_.front().line)) {
    drain_queued_ = true;
    PipeOp op;
    op.kind = OpKind::kDrain;
    op.accept = now_;
    op.line = sb_.front().line;
    pipe_.push_back(op);
  }
}

void Env::check_install(const PipeOp& op) {
  MshrEntry* entry = entry_by_index(op.mshr);
  if (!entry || entry->line != op.line) {
    fail("install names MSHR %d line %llx, which is not a live entry", op.mshr,
         static_cast<unsigned long long>(op.line));
    return;
  }
  if (entry->install_accepted) {
    fail("second install from MSHR %d", op.mshr);
    return;
  }
  if (!entry->granted || entry->quiet_since == 0 || entry->quiet_since >= now_) {
    fail("MSHR %d presents its install before the home delivered its grant", op.mshr);
    return;
  }
  if (op.upgrade != entry->upgrade_ack) {
    fail("MSHR %d install upgrade=%d, the home answered %s", op.mshr, op.upgrade,
         entry->upgrade_ack ? "UpgradeAck" : "Data");
    return;
  }
  if (op.grant != entry->grant && !op.upgrade) {
    fail("MSHR %d install grant %d, the home granted %d", op.mshr, op.grant, entry->grant);
    return;
  }
  if (!op.upgrade && op.data != entry->grant_data) {
    int word = 0;
    while (word < 7 && op.data[word] == entry->grant_data[word]) word++;
    fail("MSHR %d install data differs from the home's Data at word %d (%llx, expected %llx)", op.mshr, word,
         static_cast<unsigned long long>(op.data[word]),
         static_cast<unsigned long long>(entry->grant_data[word]));
    return;
  }
  if (!op.upgrade && op.poison != entry->grant_poison) {
    fail("MSHR %d install poison %d, the Data beats carried %d", op.mshr, op.poison, entry->grant_poison);
    return;
  }
  if (op.sb_head != entry->sb_head || op.amo != entry->amo) {
    fail("MSHR %d install sb_head=%d amo=%d, expected %d %d", op.mshr, op.sb_head, op.amo, entry->sb_head,
         entry->amo);
    return;
  }
  // A merge or takeover keeps the µtag of the request that allocated the entry
  if (op.utag != entry->utag) {
    fail("MSHR %d install utag %03llx, the allocating request carried %03llx", op.mshr,
         static_cast<unsigned long long>(op.utag), static_cast<unsigned long long>(entry->utag));
    return;
  }
  entry->install_accepted = true;
  entry->install_cycle = now_;
  trace("U0 install mshr=%d line=%llx", op.mshr, static_cast<unsigned long long>(op.line));
}

}  // namespace coh
