// ----------------------------------------------------------------------------
// lgh_tb_home.h
// Home node, directory and memory model
// ----------------------------------------------------------------------------

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "lgh_tb_bits.h"
#include "lgh_tb_report.h"
#include "lgh_tso_checker.h"

namespace lgh {

struct HomeConfig {
  unsigned get_depth        = 4;
  unsigned put_depth        = 4;
  unsigned snoop_credits    = 4;
  unsigned compack_credits  = 4;
  unsigned wb_credits       = 4;
  unsigned latency_min      = 2;
  unsigned latency_max      = 16;
  unsigned credit_delay_max = 3;
  unsigned putack_delay_min = 0;
  unsigned putack_delay_max = 0;
  double   recall_rate      = 0.0;
  double   stray_rate       = 0.0;
  // Cycles from taking a Get to the first beat of its grant, or 0 for the
  // random latencies
  unsigned grant_delay      = 0;
  // A ready response-in beat leaves with beat_chance in each cycle, and a
  // second beat waits more than one cycle with beat_gap_chance
  double   beat_chance      = 0.85;
  double   beat_gap_chance  = 0.3;
  // Harts whose blocks may lose clean lines to uncorrectable tag errors, so
  // that a Get or a SnoopAck from the recorded owner is legal for them
  uint32_t lost_lines       = 0;
};

// Longest hold-off of a snoop by an LR reservation, from its arrival
constexpr unsigned kLrHoldBound = 32;

// Reservation hold and snoop issue inside one block
struct HoldProbe {
  bool     hold_valid  = false;
  bool     hold_lr     = false;
  uint64_t hold_line   = 0;
  bool     snoop_issue = false;
  uint64_t snoop_line  = 0;
};

// Signals sampled from one block in one cycle
struct HomeInputs {
  bool      req_valid   = false;
  HomeReq   req;
  bool      snp_credit  = false;
  bool      rspi_credit = false;
  bool      rspo_valid  = false;
  HomeRspo  rspo;
  HoldProbe hold;
};

// Signals driven into one block in one cycle
struct HomeOutputs {
  uint8_t  req_credit  = 0;
  bool     snp_valid   = false;
  HomeSnp  snp;
  bool     rspi_valid  = false;
  HomeRspi rspi;
  uint8_t  rspo_credit = 0;
};

enum class RecallKind { InvSharers, FwdGetS, FwdGetM, Stray };

// SnoopData or WbData as it arrived, with the poison bit of each beat
struct DataAnswer {
  uint64_t                cycle = 0;
  unsigned                hart  = 0;
  uint8_t                 msg   = 0;
  uint64_t                line  = 0;
  bool                    dirty = false;
  std::array<bool, 2>     poison{};
  std::array<uint8_t, 64> data{};
};

// A snoop from its arrival to the first beat of its answer, with the
// longest hold-off by an LR reservation (0 when none held it)
struct SnoopRecord {
  unsigned hart     = 0;
  uint8_t  msg      = 0;
  uint64_t line     = 0;
  uint64_t arrived  = 0;
  uint64_t answered = 0;
  uint8_t  answer   = 0;
  unsigned lr_hold  = 0;
};

// A request of a block, with the cycle its transaction closed (0 while open)
// and the cycle of the first beat of a Get's grant (0 until it leaves)
struct RequestRecord {
  uint64_t cycle   = 0;
  unsigned hart    = 0;
  uint8_t  msg     = 0;
  uint64_t line    = 0;
  uint8_t  txn     = 0;
  uint64_t closed  = 0;
  uint64_t granted = 0;
};

class Home {
 public:
  using LineData = std::array<uint8_t, 64>;

  Home(unsigned harts, const HomeConfig& config, uint64_t seed, Report* report);

  void Reset();
  void Drive(uint64_t cycle, std::vector<HomeOutputs>* outputs);
  void Sample(uint64_t cycle, const std::vector<HomeInputs>& inputs);

  // Memory seen by the block at its physical addresses
  void WriteMemory(uint64_t address, unsigned size, uint64_t value);
  uint64_t ReadMemory(uint64_t address, unsigned size) const;

  // Recalls of lines held by the blocks
  bool Recall(uint64_t line, RecallKind kind, uint64_t cycle);
  void RecallAllOwned(uint64_t cycle);
  void AddRecallLines(const std::vector<uint64_t>& lines);

  // Called when a hart loses read permission to a line
  void SetLineLostHook(std::function<void(unsigned, uint64_t, uint64_t)> hook) {
    line_lost_ = std::move(hook);
  }
  // Called when a grant is queued, with the hart, the line and the first
  // cycle in which its first beat may leave
  void SetGrantHook(std::function<void(unsigned, uint64_t, uint64_t)> hook) {
    grant_hook_ = std::move(hook);
  }

  // Poison of the Data grants of a line: bit 0 beat 0, bit 1 beat 1, kept
  // until set again. A poisoned answer of a block poisons the line as well.
  void PoisonLine(uint64_t line, uint8_t beats) { LineAt(line).poison = beats; }
  uint8_t LinePoison(uint64_t line) const;
  // Lines whose SnoopData or WbData may carry poison without failing
  void AllowPoison(uint64_t line) { poison_allowed_.insert(line); }
  const std::vector<DataAnswer>& DataAnswers() const { return data_answers_; }
  const std::vector<RequestRecord>& Requests() const { return requests_; }
  const std::vector<SnoopRecord>& SnoopRecords() const { return snoop_records_; }
  // Gets of a hart from the request to the CompAck
  unsigned OpenGets(unsigned hart) const {
    return static_cast<unsigned>(ports_.at(hart).open_gets.size());
  }
  // Lines given up by their recorded owner with SnoopAck or a fresh Get
  uint64_t LostLines() const { return lost_lines_; }

  bool Idle() const;
  void SetTrace(bool trace) { trace_ = trace; }
  bool AnyOwned() const;
  bool LineOwned(uint64_t line) const;
  unsigned MaxSnoopLatency() const { return max_snoop_latency_; }
  unsigned MaxLrHold() const { return max_lr_hold_; }
  uint64_t Snoops() const { return snoops_answered_; }
  uint64_t Recalls() const { return recalls_; }
  std::vector<LineHistory> Histories() const;
  void Finish(uint64_t cycle);

 private:
  static constexpr size_t kRecallQueue = 16;

  enum class TxnKind { GetS, GetM, Upgrade, Recall };

  struct Get {
    unsigned hart;
    uint8_t  msg;
    uint8_t  txn;
    uint64_t taken;
  };

  struct Txn {
    bool       active = false;
    TxnKind    kind   = TxnKind::GetS;
    RecallKind recall = RecallKind::InvSharers;
    unsigned   hart   = 0;
    uint8_t    mshr   = 0;
    uint64_t   taken  = 0;
    uint32_t   owing  = 0;  // harts that owe a snoop answer
    bool       granted = false;
    bool       grant_done = false;  // every beat of the grant has left
    bool       forward_data = false;
    LineData   data{};
  };

  struct Line {
    uint32_t          sharers = 0;
    int               owner   = -1;
    LineData          data{};
    Txn               txn;
    std::deque<Get>   waiting;
    std::vector<OwnershipEpoch> epochs;
    uint8_t           poison = 0;  // by beat
  };

  struct Put {
    unsigned hart;
    uint8_t  msg;
    uint64_t line;
    uint8_t  txn;
  };

  struct Snoop {
    uint64_t line;
    uint8_t  msg;
    uint64_t sent;
    bool     stray;
    bool     answering = false;
    bool     late      = false;
    bool     issued    = false;
    bool     lr_held   = false;
    unsigned lr_hold   = 0;
    uint64_t answered  = 0;
  };

  struct Message {
    HomeRspi head;
    uint64_t line      = 0;
    uint64_t ready     = 0;
    unsigned beats     = 1;
    unsigned next_beat = 0;
    LineData data{};
    bool     is_grant  = false;
    uint8_t  poison    = 0;  // by beat
  };

  struct Queued {
    uint64_t ready;
    HomeReq  req;
  };

  struct Partial {
    bool     open = false;
    HomeRspo first;
  };

  // A Get from its request to its CompAck, with its grant once it leaves
  struct OpenGet {
    uint64_t line        = 0;
    uint8_t  msg         = 0;
    uint64_t sent        = 0;
    bool     granted     = false;
    uint8_t  grant_msg   = 0;
    uint8_t  grant       = 0;
    uint64_t grant_cycle = 0;
  };

  struct Port {
    std::deque<Queued>               get_buffer;
    std::deque<Queued>               put_buffer;
    unsigned                         get_credits_held = 0;  // by the block
    unsigned                         put_credits_held = 0;
    std::array<unsigned, 3>          rspo_credits_held{};
    std::array<unsigned, 2>          req_grants_left{};
    std::array<unsigned, 3>          rspo_grants_left{};
    std::deque<uint64_t>             get_credit_returns;
    std::deque<uint64_t>             put_credit_returns;
    std::array<std::deque<uint64_t>, 3> rspo_credit_returns;
    unsigned                         snoop_credits = 0;  // held by the home
    unsigned                         snoop_used    = 0;  // sent, credit not back
    unsigned                         rspi_credits  = 0;
    unsigned                         rspi_used     = 0;
    std::deque<std::pair<uint64_t, HomeSnp>> snoop_queue;
    std::map<uint8_t, Snoop>         snoops;  // by tag
    uint8_t                          next_tag = 0;
    std::vector<Message>             responses;
    int                              current = -1;  // response with a beat pending
    std::array<Partial, 3>           partial;
    std::map<uint8_t, std::pair<uint64_t, LineData>> wb_data;  // by writeback index
    std::multimap<uint8_t, OpenGet>  open_gets;  // by MSHR index
    std::map<uint8_t, uint64_t>      open_puts;  // writeback index to line
  };

  Line& LineAt(uint64_t line);
  void Fail(const std::string& text) { report_->Fail(cycle_, "home: " + text); }
  uint64_t Later(unsigned low, unsigned high) { return cycle_ + random_.Range(low, high); }

  void AcceptRequest(unsigned hart, const HomeReq& req);
  void AcceptResponse(unsigned hart, const HomeRspo& beat);
  void HandleResponse(unsigned hart, const HomeRspo& first, const LineData& data);
  void HandleSnoopAnswer(unsigned hart, const HomeRspo& first, const LineData& data);
  void HandleCompAck(unsigned hart, const HomeRspo& first);

  void Step();
  void StartGet(uint64_t address, Line& line, const Get& get);
  void FinishSnoops(uint64_t address, Line& line);
  void Grant(uint64_t address, Line& line);
  bool TryPut(const Put& put);
  void SendSnoop(unsigned hart, uint8_t msg, uint64_t line, bool stray);
  void SendResponse(unsigned hart, uint8_t msg, uint8_t txn, uint8_t grant, uint64_t line,
                    const LineData* data, unsigned delay_min, unsigned delay_max);
  void CloseEpoch(Line& line, unsigned hart);
  void DropLostOwner(uint64_t address, Line& line, const std::string& who);
  void CloseRequest(unsigned hart, uint64_t line, uint8_t txn, bool put);
  void MarkGranted(unsigned hart, const Message& message);
  std::string DescribeOpen(uint8_t txn, const OpenGet& open) const;
  bool Owes(unsigned hart, uint64_t address) const;
  bool GrantSent(unsigned hart, uint64_t address) const;
  void InjectRecalls();
  void MeasureLrHold(unsigned hart, const HoldProbe& probe);

  unsigned                  harts_;
  HomeConfig                config_;
  Random                    random_;
  Report*                   report_;
  uint64_t                  cycle_ = 0;
  bool                      trace_ = false;
  uint64_t                  reset_cycle_ = ~0ull;
  bool                      credits_checked_ = false;
  std::map<uint64_t, Line>  lines_;
  std::vector<Port>         ports_;
  std::vector<Put>          puts_;
  std::vector<uint64_t>     recall_lines_;
  std::function<void(unsigned, uint64_t, uint64_t)> line_lost_;
  std::function<void(unsigned, uint64_t, uint64_t)> grant_hook_;
  unsigned                  max_snoop_latency_ = 0;
  unsigned                  max_lr_hold_       = 0;
  uint64_t                  lr_held_snoops_    = 0;
  uint64_t                  snoops_answered_   = 0;
  uint64_t                  recalls_           = 0;
  std::set<uint64_t>        poison_allowed_;
  std::vector<DataAnswer>   data_answers_;
  std::vector<RequestRecord> requests_;
  std::vector<SnoopRecord>  snoop_records_;
  uint64_t                  lost_lines_ = 0;
};

}  // namespace lgh
