// ----------------------------------------------------------------------------
// lgh_tb_home.cpp
// Home node, directory and memory model
// ----------------------------------------------------------------------------

#include "lgh_tb_home.h"

#include <algorithm>
#include <cstdio>

namespace lgh {

namespace {

const char* ReqName(uint8_t msg) {
  switch (msg) {
    case kGetS:    return "GetS";
    case kGetM:    return "GetM";
    case kUpgrade: return "Upgrade";
    case kPutM:    return "PutM";
    case kPutE:    return "PutE";
    case kPutS:    return "PutS";
  }
  return "bad request";
}

const char* SnpName(uint8_t msg) {
  switch (msg) {
    case kInv:     return "Inv";
    case kFwdGetS: return "FwdGetS";
    case kFwdGetM: return "FwdGetM";
  }
  return "bad snoop";
}

const char* RspoName(uint8_t msg) {
  switch (msg) {
    case kInvAck:    return "InvAck";
    case kSnoopAck:  return "SnoopAck";
    case kSnoopData: return "SnoopData";
    case kCompAck:   return "CompAck";
    case kWbData:    return "WbData";
  }
  return "bad response";
}

int RspoClassOf(uint8_t msg) {
  switch (msg) {
    case kInvAck:
    case kSnoopAck:
    case kSnoopData: return kClassSnoop;
    case kCompAck:   return kClassCompAck;
    case kWbData:    return kClassWb;
  }
  return -1;
}

std::string LineName(uint64_t line) { return Hex(line << 6); }

const char* RspiName(uint8_t msg) {
  switch (msg) {
    case kLineData:   return "Data";
    case kUpgradeAck: return "UpgradeAck";
    case kPutAck:     return "PutAck";
  }
  return "bad response";
}

const char* StateName(uint8_t state) {
  static const char* const kNames[] = {"I", "S", "E", "M"};
  return state < 4 ? kNames[state] : "?";
}

}  // namespace

Home::Home(unsigned harts, const HomeConfig& config, uint64_t seed, Report* report)
    : harts_(harts), config_(config), random_(seed), report_(report) {
  Reset();
}

// ----------------------------------------------------------------------------
// Reset and memory
// ----------------------------------------------------------------------------

// Memory keeps its contents across a reset, while the directory and every
// transaction are cleared together with the blocks.
void Home::Reset() {
  for (auto& [address, line] : lines_) {
    line.sharers = 0;
    line.owner   = -1;
    line.txn     = Txn{};
    line.waiting.clear();
    line.epochs.clear();
  }
  ports_.assign(harts_, Port{});
  for (auto& port : ports_) {
    port.req_grants_left  = {config_.get_depth, config_.put_depth};
    port.rspo_grants_left = {config_.snoop_credits, config_.compack_credits, config_.wb_credits};
  }
  puts_.clear();
  reset_cycle_     = ~0ull;
  credits_checked_ = false;
}

Home::Line& Home::LineAt(uint64_t line) { return lines_[line]; }

void Home::WriteMemory(uint64_t address, unsigned size, uint64_t value) {
  for (unsigned i = 0; i < size; i++) {
    const uint64_t byte = address + i;
    LineAt(byte >> 6).data[byte & 63] = static_cast<uint8_t>(value >> (8 * i));
  }
}

uint64_t Home::ReadMemory(uint64_t address, unsigned size) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) {
    const uint64_t byte  = address + i;
    const auto     found = lines_.find(byte >> 6);
    if (found != lines_.end())
      value |= static_cast<uint64_t>(found->second.data[byte & 63]) << (8 * i);
  }
  return value;
}

// ----------------------------------------------------------------------------
// Ports
// ----------------------------------------------------------------------------

void Home::Drive(uint64_t cycle, std::vector<HomeOutputs>* outputs) {
  cycle_ = cycle;
  if (reset_cycle_ == ~0ull) reset_cycle_ = cycle;
  Step();
  outputs->assign(harts_, HomeOutputs{});

  // Every credit of the block's buffers has come back well after reset
  if (!credits_checked_ && cycle_ == reset_cycle_ + 24) {
    credits_checked_ = true;
    for (unsigned hart = 0; hart < harts_; hart++) {
      const Port& port = ports_[hart];
      if (port.snoop_credits + port.snoop_used != kSnoopBuffer ||
          port.rspi_credits + port.rspi_used != kRspiCredits)
        Fail("hart " + std::to_string(hart) + " returned " +
             std::to_string(port.snoop_credits + port.snoop_used) + " snoop and " +
             std::to_string(port.rspi_credits + port.rspi_used) +
             " response-in credits after reset, expected " + std::to_string(kSnoopBuffer) +
             " and " + std::to_string(kRspiCredits));
    }
  }

  for (unsigned hart = 0; hart < harts_; hart++) {
    Port&        port = ports_[hart];
    HomeOutputs& out  = (*outputs)[hart];

    // Request credits
    std::array<std::deque<uint64_t>*, 2> req_returns = {&port.get_credit_returns,
                                                        &port.put_credit_returns};
    std::array<unsigned*, 2>             req_held    = {&port.get_credits_held,
                                                        &port.put_credits_held};
    for (unsigned cls = 0; cls < 2; cls++) {
      bool give = false;
      if (port.req_grants_left[cls] > 0) {
        port.req_grants_left[cls]--;
        give = true;
      } else if (!req_returns[cls]->empty() && req_returns[cls]->front() <= cycle_) {
        req_returns[cls]->pop_front();
        give = true;
      }
      if (give) {
        out.req_credit |= 1u << cls;
        (*req_held[cls])++;
      }
    }

    // Response-out credits
    for (unsigned cls = 0; cls < 3; cls++) {
      bool give = false;
      if (port.rspo_grants_left[cls] > 0) {
        port.rspo_grants_left[cls]--;
        give = true;
      } else if (!port.rspo_credit_returns[cls].empty() &&
                 port.rspo_credit_returns[cls].front() <= cycle_) {
        port.rspo_credit_returns[cls].pop_front();
        give = true;
      }
      if (give) {
        out.rspo_credit |= 1u << cls;
        port.rspo_credits_held[cls]++;
      }
    }

    // A snoop still unanswered past the bound fails at once, so a hang
    // still shows which snoop waited
    for (auto& [tag, snoop] : port.snoops) {
      if (snoop.sent == ~0ull || snoop.answering || snoop.late) continue;
      if (cycle_ - snoop.sent > kSnoopBound) {
        snoop.late = true;
        Fail("hart " + std::to_string(hart) + " " + SnpName(snoop.msg) + " " +
             LineName(snoop.line) + " tag " + std::to_string(tag) + " unanswered " +
             std::to_string(kSnoopBound) + " cycles after it arrived");
      }
    }

    // Snoops
    if (!port.snoop_queue.empty() && port.snoop_queue.front().first <= cycle_ &&
        port.snoop_credits > 0) {
      HomeSnp snoop = port.snoop_queue.front().second;
      port.snoop_queue.pop_front();
      port.snoop_credits--;
      port.snoop_used++;
      port.snoops.at(snoop.tag).sent = cycle_;
      out.snp_valid                  = true;
      out.snp                        = snoop;
      if (trace_)
        std::printf("%llu home hart %u snoop %s %s tag %u\n", static_cast<unsigned long long>(cycle_),
                    hart, SnpName(snoop.msg), LineName(snoop.line).c_str(), snoop.tag);
    }

    // Response-in beats, interleaved between messages
    std::vector<size_t> candidates;
    for (size_t i = 0; i < port.responses.size(); i++) {
      const Message& message = port.responses[i];
      if (message.ready > cycle_) continue;
      if (message.next_beat == 0 && port.rspi_credits == 0) continue;
      candidates.push_back(i);
    }
    if (!candidates.empty() && random_.Chance(config_.beat_chance)) {
      const size_t index   = random_.Pick(candidates);
      Message&     message = port.responses[index];
      if (message.next_beat == 0) {
        port.rspi_credits--;
        port.rspi_used++;
        if (message.is_grant) MarkGranted(hart, message);
      }
      HomeRspi beat = message.head;
      beat.beat     = message.next_beat == 1;
      beat.poison   = (message.poison >> message.next_beat & 1) != 0;
      if (message.beats == 2) {
        for (unsigned word = 0; word < 4; word++) {
          uint64_t value = 0;
          for (unsigned byte = 0; byte < 8; byte++)
            value |= static_cast<uint64_t>(message.data[message.next_beat * 32 + word * 8 + byte])
                     << (8 * byte);
          beat.data[word] = value;
        }
      } else {
        for (auto& word : beat.data) word = random_.Next();
      }
      out.rspi_valid = true;
      out.rspi       = beat;
      if (trace_)
        std::printf("%llu home hart %u rspi msg %u txn %u grant %u beat %u %s\n",
                    static_cast<unsigned long long>(cycle_), hart, beat.msg, beat.txn, beat.grant,
                    beat.beat, LineName(message.line).c_str());
      message.next_beat++;
      // A later beat waits at least one cycle
      const bool gap = random_.Chance(config_.beat_gap_chance);
      message.ready  = cycle_ + 1 + (gap ? random_.Range(0, 3) : 0);
      if (message.next_beat == message.beats) {
        if (message.is_grant) {
          Line& line = LineAt(message.line);
          if (line.txn.active && line.txn.hart == hart && line.txn.granted)
            line.txn.grant_done = true;
        }
        port.responses.erase(port.responses.begin() + index);
      }
    }
  }
}

void Home::Sample(uint64_t cycle, const std::vector<HomeInputs>& inputs) {
  cycle_ = cycle;
  for (unsigned hart = 0; hart < harts_; hart++) {
    Port&             port = ports_[hart];
    const HomeInputs& in   = inputs[hart];

    // A credit is counted as a return while any is outstanding, so the sum
    // of held and outstanding credits grows only past the block's depth.
    if (in.snp_credit) {
      port.snoop_credits++;
      if (port.snoop_used > 0) port.snoop_used--;
      if (port.snoop_credits + port.snoop_used > kSnoopBuffer)
        Fail("hart " + std::to_string(hart) + " returned more than " +
             std::to_string(kSnoopBuffer) + " snoop credits");
    }
    if (in.rspi_credit) {
      port.rspi_credits++;
      if (port.rspi_used > 0) port.rspi_used--;
      if (port.rspi_credits + port.rspi_used > kRspiCredits)
        Fail("hart " + std::to_string(hart) + " returned more than " +
             std::to_string(kRspiCredits) + " response-in credits");
    }
    if (in.req_valid) AcceptRequest(hart, in.req);
    if (in.rspo_valid) AcceptResponse(hart, in.rspo);
    MeasureLrHold(hart, in.hold);
  }
}

// A snoop waits in the block from its arrival until it issues to the update
// pipe. Every cycle of that wait in which an LR reservation holds its line
// must fall within kLrHoldBound cycles of the arrival.
void Home::MeasureLrHold(unsigned hart, const HoldProbe& probe) {
  Port&  port   = ports_[hart];
  Snoop* oldest = nullptr;
  for (auto& [tag, snoop] : port.snoops) {
    if (snoop.sent == ~0ull || snoop.sent >= cycle_ || snoop.issued) continue;
    if (probe.snoop_issue && snoop.line == probe.snoop_line &&
        (!oldest || snoop.sent < oldest->sent))
      oldest = &snoop;
    if (!probe.hold_valid || !probe.hold_lr || probe.hold_line != snoop.line) continue;
    const unsigned held = static_cast<unsigned>(cycle_ - snoop.sent);
    max_lr_hold_        = std::max(max_lr_hold_, held);
    snoop.lr_hold       = std::max(snoop.lr_hold, held);
    if (!snoop.lr_held) lr_held_snoops_++;
    snoop.lr_held = true;
    if (held > kLrHoldBound && !snoop.late) {
      snoop.late = true;
      Fail("hart " + std::to_string(hart) + " " + SnpName(snoop.msg) + " " + LineName(snoop.line) +
           " held by an LR reservation " + std::to_string(held) + " cycles after it arrived");
    }
  }
  if (oldest) oldest->issued = true;
}

void Home::AcceptRequest(unsigned hart, const HomeReq& req) {
  Port&             port = ports_[hart];
  if (trace_)
    std::printf("%llu home hart %u %s %s txn %u\n", static_cast<unsigned long long>(cycle_), hart,
                ReqName(req.msg), LineName(req.line).c_str(), req.txn);
  const std::string who  = "hart " + std::to_string(hart) + " " + ReqName(req.msg) + " " +
                          LineName(req.line) + " txn " + std::to_string(req.txn);
  const bool put = (req.msg & 4) != 0;

  if (req.msg == 3 || req.msg == 7) {
    Fail(who + ": undefined request encoding");
    return;
  }
  requests_.push_back({cycle_, hart, req.msg, req.line, req.txn, 0});
  unsigned& held = put ? port.put_credits_held : port.get_credits_held;
  if (held == 0) Fail(who + ": sent without a credit");
  else held--;

  // One transaction per line and per index. A Get holds its line and its
  // index until its CompAck arrives. A Put of the line may follow the grant
  // before that CompAck, because the home makes it wait for the CompAck.
  for (const auto& [txn, open] : port.open_gets) {
    const bool same_line = open.line == req.line;
    if (put ? same_line && !GrantSent(hart, open.line) : same_line || txn == req.txn)
      Fail(who + " while " + DescribeOpen(txn, open));
  }
  for (const auto& [txn, line] : port.open_puts)
    if (line == req.line) Fail(who + ": line already has Put txn " + std::to_string(txn));
  if (put) {
    if (req.txn >= kWbEntries) Fail(who + ": writeback index out of range");
    if (port.open_puts.count(req.txn)) Fail(who + ": writeback index still in use");
    port.open_puts[req.txn] = req.line;
    port.put_buffer.push_back({Later(config_.latency_min, config_.latency_max), req});
  } else {
    if (req.txn >= kMshrs) Fail(who + ": MSHR index out of range");
    OpenGet open;
    open.line = req.line;
    open.msg  = req.msg;
    open.sent = cycle_;
    port.open_gets.emplace(req.txn, open);
    const uint64_t ready =
        config_.grant_delay ? cycle_ : Later(config_.latency_min, config_.latency_max);
    port.get_buffer.push_back({ready, req});
  }
}

void Home::AcceptResponse(unsigned hart, const HomeRspo& beat) {
  Port&             port = ports_[hart];
  if (trace_)
    std::printf("%llu home hart %u %s %s tag %u beat %u dirty %u\n",
                static_cast<unsigned long long>(cycle_), hart, RspoName(beat.msg),
                LineName(beat.line).c_str(), beat.tag, beat.beat, beat.dirty);
  const int         cls  = RspoClassOf(beat.msg);
  const std::string who  = "hart " + std::to_string(hart) + " " + RspoName(beat.msg) + " " +
                          LineName(beat.line) + " tag " + std::to_string(beat.tag);
  if (cls < 0) {
    Fail(who + ": undefined response encoding");
    return;
  }

  Partial& partial = port.partial[cls];
  if (!beat.beat) {
    if (partial.open) Fail(who + ": new message while the class has an unfinished one");
    if (port.rspo_credits_held[cls] == 0) Fail(who + ": sent without a credit");
    else port.rspo_credits_held[cls]--;

    // Snoop latency runs to the first beat of the answer
    if (cls == kClassSnoop) {
      const auto snoop = port.snoops.find(beat.tag);
      if (snoop != port.snoops.end() && snoop->second.sent != ~0ull) {
        snoop->second.answering = true;
        snoop->second.answered  = cycle_;
        const unsigned latency = static_cast<unsigned>(cycle_ - snoop->second.sent);
        max_snoop_latency_     = std::max(max_snoop_latency_, latency);
        if (latency > kSnoopBound && !snoop->second.late)
          Fail(who + ": answered " + std::to_string(latency) + " cycles after the " +
               SnpName(snoop->second.msg) + " arrived");
        if (!snoop->second.stray && snoop->second.msg != kFwdGetS && line_lost_)
          line_lost_(hart, snoop->second.line, snoop->second.sent);
      }
    }

    const bool two_beats = beat.msg == kSnoopData || beat.msg == kWbData;
    if (two_beats) {
      partial.open  = true;
      partial.first = beat;
      return;
    }
    LineData none{};
    HandleResponse(hart, beat, none);
    return;
  }

  if (!partial.open) {
    Fail(who + ": second beat without a first");
    return;
  }
  partial.open = false;
  if (partial.first.msg != beat.msg || partial.first.line != beat.line ||
      partial.first.tag != beat.tag)
    Fail(who + ": second beat does not match its first beat");
  if (partial.first.dirty != beat.dirty) Fail(who + ": dirty flag differs between beats");
  LineData data{};
  for (unsigned word = 0; word < 4; word++)
    for (unsigned byte = 0; byte < 8; byte++) {
      data[word * 8 + byte]      = static_cast<uint8_t>(partial.first.data[word] >> (8 * byte));
      data[32 + word * 8 + byte] = static_cast<uint8_t>(beat.data[word] >> (8 * byte));
    }

  // Poison record and checks
  DataAnswer answer;
  answer.cycle  = cycle_;
  answer.hart   = hart;
  answer.msg    = beat.msg;
  answer.line   = beat.line;
  answer.dirty  = beat.dirty;
  answer.poison = {partial.first.poison, beat.poison};
  answer.data   = data;
  data_answers_.push_back(answer);
  const bool poisoned = partial.first.poison || beat.poison;
  if (partial.first.poison != beat.poison) Fail(who + ": poison set on one beat only");
  if (poisoned && !poison_allowed_.count(beat.line) && LineAt(beat.line).poison == 0)
    Fail(who + ": poisoned data for a line that was never poisoned");
  if (poisoned && beat.dirty) LineAt(beat.line).poison = 3;
  HandleResponse(hart, partial.first, data);
}

void Home::HandleResponse(unsigned hart, const HomeRspo& first, const LineData& data) {
  Port&     port = ports_[hart];
  const int cls  = RspoClassOf(first.msg);
  port.rspo_credit_returns[cls].push_back(cycle_ + random_.Range(1, config_.credit_delay_max));

  switch (first.msg) {
    case kInvAck:
    case kSnoopAck:
    case kSnoopData: HandleSnoopAnswer(hart, first, data); break;
    case kCompAck:   HandleCompAck(hart, first); break;
    case kWbData: {
      if (!first.dirty) Fail("hart " + std::to_string(hart) + " WbData without the dirty flag");
      if (port.wb_data.count(first.tag))
        Fail("hart " + std::to_string(hart) + " WbData for writeback index " +
             std::to_string(first.tag) + " twice");
      port.wb_data[first.tag] = {first.line, data};
      break;
    }
  }
}

// ----------------------------------------------------------------------------
// Snoop answers and CompAck
// ----------------------------------------------------------------------------

void Home::HandleSnoopAnswer(unsigned hart, const HomeRspo& first, const LineData& data) {
  Port&             port = ports_[hart];
  const std::string who  = "hart " + std::to_string(hart) + " " + RspoName(first.msg) + " " +
                          LineName(first.line) + " tag " + std::to_string(first.tag);
  const auto found = port.snoops.find(first.tag);
  if (found == port.snoops.end() || found->second.sent == ~0ull) {
    Fail(who + ": no snoop with this tag is outstanding");
    return;
  }
  const Snoop snoop = found->second;
  port.snoops.erase(found);
  snoops_answered_++;
  snoop_records_.push_back(
      {hart, snoop.msg, snoop.line, snoop.sent, snoop.answered, first.msg, snoop.lr_hold});
  if (snoop.line != first.line) Fail(who + ": snoop was for " + LineName(snoop.line));

  Line&          line  = LineAt(snoop.line);
  Txn&           txn   = line.txn;
  const uint32_t bit   = 1u << hart;
  const bool     inv   = snoop.msg == kInv;
  if (inv && first.msg != kInvAck) Fail(who + ": Inv must be answered with InvAck");
  if (!inv && first.msg == kInvAck) Fail(who + ": forward answered with InvAck");

  if (!snoop.stray && !inv) {
    // The recorded owner must hand over its data. Clean poisoned data stands
    // for a bad copy in the block, so memory keeps its own.
    if (first.msg == kSnoopAck && (config_.lost_lines >> hart & 1)) {
      DropLostOwner(snoop.line, line, who);
    } else if (first.msg != kSnoopData) {
      Fail(who + ": owner did not answer " + SnpName(snoop.msg) + " with data");
    } else {
      if (!first.dirty && !first.poison && data != line.data)
        Fail(who + ": clean SnoopData differs from memory");
      if (first.dirty) line.data = data;
      txn.forward_data = true;
    }
  }

  if (!txn.active || !(txn.owing & bit)) {
    Fail(who + ": answer for a line with no open snoop");
    return;
  }
  txn.owing &= ~bit;
  if (txn.owing == 0) FinishSnoops(snoop.line, line);
}

void Home::HandleCompAck(unsigned hart, const HomeRspo& first) {
  Port&             port = ports_[hart];
  const std::string who  = "hart " + std::to_string(hart) + " CompAck " +
                          LineName(first.line) + " tag " + std::to_string(first.tag);
  Line& line = LineAt(first.line);
  Txn&  txn  = line.txn;
  if (!txn.active || txn.kind == TxnKind::Recall || txn.hart != hart || txn.mshr != first.tag ||
      !txn.granted) {
    Fail(who + ": no grant waits for this CompAck");
    return;
  }
  if (!txn.grant_done) Fail(who + ": CompAck before the whole grant was sent");
  CloseRequest(hart, first.line, first.tag, false);
  for (auto it = port.open_gets.begin(); it != port.open_gets.end(); ++it)
    if (it->first == first.tag && it->second.line == first.line) {
      port.open_gets.erase(it);
      break;
    }
  txn = Txn{};
}

// ----------------------------------------------------------------------------
// Transactions
// ----------------------------------------------------------------------------

void Home::Step() {
  for (unsigned hart = 0; hart < harts_; hart++) {
    Port& port = ports_[hart];
    while (!port.get_buffer.empty() && port.get_buffer.front().ready <= cycle_) {
      const HomeReq  req   = port.get_buffer.front().req;
      const uint64_t taken = port.get_buffer.front().ready;
      port.get_buffer.pop_front();
      LineAt(req.line).waiting.push_back({hart, req.msg, req.txn, taken});
      port.get_credit_returns.push_back(cycle_ + random_.Range(0, config_.credit_delay_max));
    }
    while (!port.put_buffer.empty() && port.put_buffer.front().ready <= cycle_) {
      const HomeReq req = port.put_buffer.front().req;
      port.put_buffer.pop_front();
      puts_.push_back({hart, req.msg, req.line, req.txn});
      port.put_credit_returns.push_back(cycle_ + random_.Range(0, config_.credit_delay_max));
    }
  }

  for (auto it = puts_.begin(); it != puts_.end();) {
    if (TryPut(*it)) it = puts_.erase(it);
    else ++it;
  }

  for (auto& [address, line] : lines_) {
    if (line.txn.active || line.waiting.empty()) continue;
    const Get get = line.waiting.front();
    line.waiting.pop_front();
    StartGet(address, line, get);
  }

  InjectRecalls();
}

void Home::StartGet(uint64_t address, Line& line, const Get& get) {
  const unsigned    hart   = get.hart;
  const uint32_t    bit    = 1u << hart;
  const bool        sharer = (line.sharers & bit) != 0;
  const std::string who    = "hart " + std::to_string(hart) + " " + ReqName(get.msg) + " " +
                          LineName(address);

  Txn& txn   = line.txn;
  txn        = Txn{};
  txn.active = true;
  txn.hart   = hart;
  txn.mshr   = get.txn;
  txn.taken  = get.taken;

  if (line.owner == static_cast<int>(hart)) {
    if (config_.lost_lines >> hart & 1) DropLostOwner(address, line, who);
    else Fail(who + ": requester already owns the line");
  }

  // A Get from a recorded sharer that may have lost its copy is served as if
  // it held nothing, so that a lone requester is granted E
  if (sharer && get.msg != kUpgrade && (config_.lost_lines >> hart & 1)) line.sharers &= ~bit;

  switch (get.msg) {
    case kGetS:
      // A sharer whose stale PutE or PutM was discarded asks again
      txn.kind = TxnKind::GetS;
      if (line.owner >= 0 && line.owner != static_cast<int>(hart)) {
        txn.owing = 1u << line.owner;
        SendSnoop(line.owner, kFwdGetS, address, false);
      }
      break;
    case kGetM:
    case kUpgrade:
      txn.kind = get.msg == kUpgrade && sharer ? TxnKind::Upgrade : TxnKind::GetM;
      if (line.owner >= 0 && line.owner != static_cast<int>(hart)) {
        txn.owing = 1u << line.owner;
        SendSnoop(line.owner, kFwdGetM, address, false);
      }
      for (unsigned other = 0; other < harts_; other++) {
        if (other == hart || !(line.sharers & (1u << other))) continue;
        txn.owing |= 1u << other;
        SendSnoop(other, kInv, address, false);
      }
      break;
    default:
      Fail(who + ": not a Get");
  }
  if (txn.owing == 0) Grant(address, line);
}

void Home::FinishSnoops(uint64_t address, Line& line) {
  Txn& txn = line.txn;
  if (txn.kind != TxnKind::Recall) {
    Grant(address, line);
    return;
  }
  switch (txn.recall) {
    case RecallKind::InvSharers: line.sharers = 0; break;
    case RecallKind::FwdGetS:
      if (line.owner < 0) break;
      CloseEpoch(line, line.owner);
      line.sharers = 1u << line.owner;
      line.owner   = -1;
      break;
    case RecallKind::FwdGetM:
      if (line.owner < 0) break;
      CloseEpoch(line, line.owner);
      line.owner = -1;
      break;
    case RecallKind::Stray: break;
  }
  txn = Txn{};
}

void Home::Grant(uint64_t address, Line& line) {
  Txn&           txn  = line.txn;
  const unsigned hart = txn.hart;
  const uint32_t bit  = 1u << hart;
  uint8_t        msg  = kLineData;
  uint8_t        grant;

  switch (txn.kind) {
    case TxnKind::GetS:
      if (line.owner >= 0) {
        CloseEpoch(line, line.owner);
        line.sharers = (1u << line.owner) | bit;
        line.owner   = -1;
        grant        = kCohS;
      } else if (line.sharers == 0) {
        line.owner = static_cast<int>(hart);
        grant = kCohE;
      } else {
        line.sharers |= bit;
        grant = kCohS;
      }
      break;
    case TxnKind::Upgrade:
      msg = kUpgradeAck;
      [[fallthrough]];
    default:
      if (line.owner >= 0) CloseEpoch(line, line.owner);
      line.sharers = 0;
      line.owner   = static_cast<int>(hart);
      grant = kCohM;
      break;
  }
  txn.granted = true;
  unsigned delay_min = config_.latency_min;
  unsigned delay_max = config_.latency_max;
  if (config_.grant_delay) {
    const uint64_t due = txn.taken + config_.grant_delay;
    delay_min = delay_max = due > cycle_ ? static_cast<unsigned>(due - cycle_) : 0;
  }
  SendResponse(hart, msg, txn.mshr, grant, address, msg == kLineData ? &line.data : nullptr,
               delay_min, delay_max);
  Message& queued = ports_[hart].responses.back();
  if (msg == kLineData) queued.poison = line.poison;
  if (grant_hook_) grant_hook_(hart, address, queued.ready);
}

bool Home::GrantSent(unsigned hart, uint64_t address) const {
  const auto found = lines_.find(address);
  if (found == lines_.end()) return false;
  const Txn& txn = found->second.txn;
  return txn.active && txn.kind != TxnKind::Recall && txn.hart == hart && txn.grant_done;
}

bool Home::Owes(unsigned hart, uint64_t address) const {
  const auto found = lines_.find(address);
  if (found == lines_.end()) return false;
  const Txn& txn = found->second.txn;
  if (!txn.active) return false;
  if (txn.owing & (1u << hart)) return true;
  return txn.kind != TxnKind::Recall && txn.hart == hart;
}

bool Home::TryPut(const Put& put) {
  Port& port = ports_[put.hart];
  if (Owes(put.hart, put.line)) return false;

  LineData data{};
  if (put.msg == kPutM) {
    const auto found = port.wb_data.find(put.txn);
    if (found == port.wb_data.end()) return false;
    if (found->second.first != put.line)
      Fail("hart " + std::to_string(put.hart) + " WbData for " + LineName(found->second.first) +
           " tagged with the writeback index of PutM " + LineName(put.line));
    data = found->second.second;
    port.wb_data.erase(found);
  }

  Line&             line   = LineAt(put.line);
  const uint32_t    bit    = 1u << put.hart;
  const bool        owner  = line.owner == static_cast<int>(put.hart);
  const std::string who    = "hart " + std::to_string(put.hart) + " " + ReqName(put.msg) + " " +
                          LineName(put.line);
  if (owner && (put.msg == kPutM || put.msg == kPutE)) {
    if (put.msg == kPutM) line.data = data;
    CloseEpoch(line, put.hart);
    line.owner = -1;
  } else if ((line.sharers & bit) && put.msg == kPutS) {
    line.sharers &= ~bit;
  } else if (owner) {
    Fail(who + ": PutS from the owner");
  }

  SendResponse(put.hart, kPutAck, put.txn, kCohI, put.line, nullptr,
               config_.latency_min + config_.putack_delay_min,
               config_.latency_max + config_.putack_delay_max);
  CloseRequest(put.hart, put.line, put.txn, true);
  port.open_puts.erase(put.txn);
  return true;
}

// ----------------------------------------------------------------------------
// Messages to the blocks
// ----------------------------------------------------------------------------

void Home::SendSnoop(unsigned hart, uint8_t msg, uint64_t line, bool stray) {
  Port& port = ports_[hart];
  if (port.snoops.size() >= 256) {
    Fail("hart " + std::to_string(hart) + " has every snoop tag outstanding");
    return;
  }
  while (port.snoops.count(port.next_tag)) port.next_tag++;
  const uint8_t tag = port.next_tag++;
  port.snoops[tag]  = {line, msg, ~0ull, stray};
  port.snoop_queue.push_back({Later(config_.latency_min / 2, config_.latency_max / 2),
                              HomeSnp{msg, line, tag}});
}

void Home::SendResponse(unsigned hart, uint8_t msg, uint8_t txn, uint8_t grant, uint64_t line,
                        const LineData* data, unsigned delay_min, unsigned delay_max) {
  Message message;
  message.head.msg   = msg;
  message.head.txn   = txn;
  message.head.grant = grant;
  message.line       = line;
  message.ready      = Later(delay_min, delay_max);
  message.beats      = data ? 2 : 1;
  message.is_grant   = msg != kPutAck;
  if (data) message.data = *data;
  ports_[hart].responses.push_back(message);
}

void Home::CloseEpoch(Line& line, unsigned hart) {
  OwnershipEpoch epoch;
  epoch.hart = hart;
  std::copy(line.data.begin(), line.data.end(), epoch.data.begin());
  line.epochs.push_back(epoch);
}

// A block that lost a way to an uncorrectable tag still stands as the owner
// of its line. Memory then holds the data, because only a clean line may be
// lost without the test allowing for it.
void Home::DropLostOwner(uint64_t address, Line& line, const std::string& who) {
  if (line.owner < 0) return;
  if (trace_)
    std::printf("%llu home %s: owner gave up %s\n", static_cast<unsigned long long>(cycle_),
                who.c_str(), LineName(address).c_str());
  CloseEpoch(line, static_cast<unsigned>(line.owner));
  line.owner = -1;
  lost_lines_++;
}

// ----------------------------------------------------------------------------
// Recalls
// ----------------------------------------------------------------------------

void Home::AddRecallLines(const std::vector<uint64_t>& lines) {
  recall_lines_.insert(recall_lines_.end(), lines.begin(), lines.end());
}

bool Home::Recall(uint64_t address, RecallKind kind, uint64_t cycle) {
  cycle_     = cycle;
  Line& line = LineAt(address);
  if (line.txn.active || !line.waiting.empty()) return false;

  // Recalls queue behind the block's snoop credits, so keep the queue short
  for (const auto& port : ports_)
    if (port.snoops.size() >= kRecallQueue) return false;

  Txn txn;
  txn.active = true;
  txn.kind   = TxnKind::Recall;
  txn.recall = kind;
  switch (kind) {
    case RecallKind::InvSharers:
      if (line.sharers == 0) return false;
      for (unsigned hart = 0; hart < harts_; hart++)
        if (line.sharers & (1u << hart)) txn.owing |= 1u << hart;
      line.txn = txn;
      for (unsigned hart = 0; hart < harts_; hart++)
        if (txn.owing & (1u << hart)) SendSnoop(hart, kInv, address, false);
      break;
    case RecallKind::FwdGetS:
    case RecallKind::FwdGetM:
      if (line.owner < 0) return false;
      txn.owing = 1u << line.owner;
      line.txn  = txn;
      SendSnoop(line.owner, kind == RecallKind::FwdGetS ? kFwdGetS : kFwdGetM, address, false);
      break;
    case RecallKind::Stray: {
      std::vector<unsigned> strangers;
      for (unsigned hart = 0; hart < harts_; hart++)
        if (line.owner != static_cast<int>(hart) && !(line.sharers & (1u << hart)))
          strangers.push_back(hart);
      if (strangers.empty()) return false;
      const unsigned hart = random_.Pick(strangers);
      txn.owing           = 1u << hart;
      line.txn            = txn;
      SendSnoop(hart, static_cast<uint8_t>(random_.Range(0, 2)), address, true);
      break;
    }
  }
  recalls_++;
  return true;
}

void Home::RecallAllOwned(uint64_t cycle) {
  for (auto& [address, line] : lines_)
    if (line.owner >= 0) Recall(address, RecallKind::FwdGetM, cycle);
}

void Home::InjectRecalls() {
  if (recall_lines_.empty()) return;
  if (config_.recall_rate > 0 && random_.Chance(config_.recall_rate)) {
    const uint64_t address = random_.Pick(recall_lines_);
    const Line&    line    = LineAt(address);
    if (line.owner >= 0)
      Recall(address, random_.Chance(0.5) ? RecallKind::FwdGetS : RecallKind::FwdGetM, cycle_);
    else if (line.sharers)
      Recall(address, RecallKind::InvSharers, cycle_);
  }
  if (config_.stray_rate > 0 && random_.Chance(config_.stray_rate))
    Recall(random_.Pick(recall_lines_), RecallKind::Stray, cycle_);
}

// ----------------------------------------------------------------------------
// State queries
// ----------------------------------------------------------------------------

uint8_t Home::LinePoison(uint64_t line) const {
  const auto found = lines_.find(line);
  return found == lines_.end() ? 0 : found->second.poison;
}

void Home::CloseRequest(unsigned hart, uint64_t line, uint8_t txn, bool put) {
  for (auto& record : requests_)
    if (record.closed == 0 && record.hart == hart && record.line == line && record.txn == txn &&
        ((record.msg & 4) != 0) == put) {
      record.closed = cycle_;
      return;
    }
}

// The first beat of a grant
void Home::MarkGranted(unsigned hart, const Message& message) {
  Port& port = ports_[hart];
  for (auto& [txn, open] : port.open_gets)
    if (txn == message.head.txn && open.line == message.line && !open.granted) {
      open.granted     = true;
      open.grant_msg   = message.head.msg;
      open.grant       = message.head.grant;
      open.grant_cycle = cycle_;
      break;
    }
  for (auto record = requests_.rbegin(); record != requests_.rend(); ++record)
    if (record->hart == hart && record->line == message.line && record->txn == message.head.txn &&
        (record->msg & 4) == 0 && record->closed == 0) {
      if (record->granted == 0) record->granted = cycle_;
      break;
    }
}

std::string Home::DescribeOpen(uint8_t txn, const OpenGet& open) const {
  if (!open.granted)
    return std::string(ReqName(open.msg)) + " txn " + std::to_string(txn) + " for " +
           LineName(open.line) + " (sent in cycle " + std::to_string(open.sent) +
           ") is not yet granted";
  return std::string(RspiName(open.grant_msg)) + " txn " + std::to_string(txn) + " for " +
         LineName(open.line) + " (grant " + StateName(open.grant) + ", first beat in cycle " +
         std::to_string(open.grant_cycle) + ") waits for its CompAck";
}

bool Home::LineOwned(uint64_t line) const {
  const auto found = lines_.find(line);
  return found != lines_.end() && found->second.owner >= 0;
}

bool Home::AnyOwned() const {
  for (const auto& [address, line] : lines_)
    if (line.owner >= 0) return true;
  return false;
}

bool Home::Idle() const {
  if (!puts_.empty()) return false;
  for (const auto& [address, line] : lines_)
    if (line.txn.active || !line.waiting.empty()) return false;
  for (const auto& port : ports_) {
    if (!port.get_buffer.empty() || !port.put_buffer.empty() || !port.snoop_queue.empty() ||
        !port.snoops.empty() || !port.responses.empty())
      return false;
  }
  return true;
}

std::vector<LineHistory> Home::Histories() const {
  std::vector<LineHistory> histories;
  for (const auto& [address, line] : lines_) {
    if (line.epochs.empty()) continue;
    histories.push_back({address << 6, line.epochs});
  }
  return histories;
}

void Home::Finish(uint64_t cycle) {
  cycle_ = cycle;
  for (unsigned hart = 0; hart < harts_; hart++) {
    const Port&       port = ports_[hart];
    const std::string who  = "hart " + std::to_string(hart);
    for (const auto& [txn, open] : port.open_gets)
      Fail(who + " Get txn " + std::to_string(txn) + " for " + LineName(open.line) +
           " never finished");
    for (const auto& [txn, line] : port.open_puts)
      Fail(who + " Put txn " + std::to_string(txn) + " for " + LineName(line) + " never finished");
    for (const auto& [tag, data] : port.wb_data)
      Fail(who + " WbData with writeback index " + std::to_string(tag) + " has no PutM");
    for (const auto& [tag, snoop] : port.snoops)
      Fail(who + " " + SnpName(snoop.msg) + " " + LineName(snoop.line) + " never answered");
    for (unsigned cls = 0; cls < 3; cls++)
      if (port.partial[cls].open) Fail(who + " response message left after its first beat");
  }
  if (!puts_.empty()) Fail(std::to_string(puts_.size()) + " Puts still wait");
  if (lr_held_snoops_ > 0)
    std::printf("  LR hold-off of %llu snoops, worst %u cycles from arrival\n",
                static_cast<unsigned long long>(lr_held_snoops_), max_lr_hold_);
}

}  // namespace lgh
