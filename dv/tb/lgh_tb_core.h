// ----------------------------------------------------------------------------
// lgh_tb_core.h
// Behavioral ROB, dispatch and issue model of one hart
// ----------------------------------------------------------------------------

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <vector>

#include "lgh_tb_bits.h"
#include "lgh_tb_report.h"
#include "lgh_tso_checker.h"
#include "lgh_tso_model.h"

namespace lgh {

enum class Kind : uint8_t { Load, Store, Amo, Lr, Sc, Fence, Sfence, Cas };

struct ProgOp {
  Kind     kind        = Kind::Fence;
  uint8_t  amo         = 0;
  uint64_t va          = 0;
  unsigned size        = 8;
  bool     sign        = false;
  uint64_t data        = 0;  // store data, AMO operand, SC value, SFENCE ASID, AMOCAS swap
  uint64_t data_hi     = 0;  // AMOCAS.Q swap, high doubleword
  uint64_t cmp         = 0;  // AMOCAS compare value
  uint64_t cmp_hi      = 0;  // AMOCAS.Q compare, high doubleword
  bool     sfence_va   = false;
  bool     sfence_asid = false;
  uint8_t  fence_fm    = 0;
  uint8_t  fence_pred  = kFenceR | kFenceW;
  uint8_t  fence_succ  = kFenceR | kFenceW;
  bool     aq          = false;
  bool     rl          = false;
  int      dest        = -1;  // litmus register
  int      dest_hi     = -1;  // register of the loaded high doubleword of an AMOCAS.Q
  int64_t  pc          = -1;  // instruction address, or -1 for one from the position

  // Expected translation, filled by the test
  Exc      expect;
  Exc      order_expect;  // fault on the ordering completion (uncorrectable word, poison)
  uint64_t pa        = 0;
  uint64_t pa_second = 0;  // second half of a split access

  // Directed timing in cycles after dispatch, or -1 for random
  int issue_delay  = -1;
  int data_delay   = -1;  // every entry of an AMOCAS group unless operand_delay is set
  int commit_delay = -1;
  std::array<int, 3> operand_delay{-1, -1, -1};  // AMOCAS operand entries, in SQ order

  // Flush from the operation, once per phase, this many cycles after its
  // address issue, or -1 for none
  int flush_delay = -1;

  // Directed store-address and store data ports, or -1 for the model's choice.
  // A port the build lacks stands for port 0.
  int addr_port = -1;
  int data_port = -1;  // every entry of an AMOCAS group unless operand_port is set
  std::array<int, 3> operand_port{-1, -1, -1};  // AMOCAS operand entries, in SQ order
};

// SQ entries of an operation, more than one for an AMOCAS group
unsigned SqEntries(const ProgOp& op);

// Store data of entry member of an operation's SQ group
uint64_t GroupData(const ProgOp& op, unsigned member);

struct Phase {
  Ctx                   ctx;
  std::vector<ProgOp>   ops;
  std::function<void()> before;  // runs once the hart is idle, before dispatch
  bool                  sync = false;  // every hart starts the phase together
  size_t                loop_ops = 0;  // default pcs repeat with this period when set
  bool                  dispatch_at_start = false;  // first dispatch right after the context

  // Runs once the phase has finished, with its final registers, and returns
  // the phases inserted after it, so that a program can branch on a value
  std::function<std::vector<Phase>(const std::map<int, uint64_t>&)> then;
};

constexpr uint64_t kPcBase = 0x1000;

// A load commits no earlier than the second cycle after the cycle in which
// the result port carried it
constexpr uint64_t kCommitAfterResult = 2;

// Instruction address of an operation, by default kPcBase plus four bytes per
// position, so that every iteration of a loop body reuses its addresses
uint64_t ProgramPc(const Phase& phase, size_t index);

// Physical halves of a load or store, one part when it does not split
std::vector<AccessPart> PhysicalParts(const ProgOp& op);

// Flop outputs seen at the start of a cycle, and the comb outputs after
struct CoreView {
  bool                             disp_ready = false;
  std::array<Pos, kDispSlots>      disp_lq{};
  std::array<Pos, kDispSlots>      disp_sq{};
  std::array<bool, kLoadPipes>     ld_ready{};
  std::array<bool, kStorePipes>    st_ready{};
  std::array<bool, kLoadPipes>     result_valid{};
  std::array<LdResult, kLoadPipes> result{};
  std::array<bool, kStorePipes>    st_done_valid{};
  std::array<StDone, kStorePipes>  st_done{};
  bool                             ord_done_valid = false;
  OrdDone                          ord_done;
  bool                             squash_valid = false;
  Squash                           squash;
};

struct CoreDrive {
  std::array<bool, kDispSlots>     disp_valid{};
  std::array<DispSlot, kDispSlots> disp{};
  std::array<bool, kLoadPipes>     ld_valid{};
  std::array<LdIssue, kLoadPipes>  ld{};
  std::array<bool, kStorePipes>    st_valid{};
  std::array<StIssue, kStorePipes> st{};
  std::array<bool, kStorePipes>    std_valid{};
  std::array<StData, kStorePipes>  std{};
  unsigned                         commit_ld = 0;
  unsigned                         commit_st = 0;
  bool                             flush_valid = false;
  Pos                              flush_lq;
  Pos                              flush_sq;
  Ctx                              ctx;
};

struct CoreConfig {
  unsigned issue_delay_max  = 12;
  unsigned data_delay_max   = 12;
  double   dispatch_chance  = 0.8;
  double   issue_chance     = 0.8;
  double   commit_chance    = 0.8;
  double   flush_rate       = 0.0;  // flushes from a random younger instruction
  unsigned rob_limit        = 96;
  bool     check_values     = true;  // single-hart reference
  bool     greedy           = false;  // full dispatch and commit width every cycle
  bool     trace            = false;

  // Both store pipes in one cycle when two operations, or two data entries,
  // are ready, and the second pipe at all for operations without a port
  double   dual_store_rate  = kStorePipes > 1 ? 0.5 : 0.0;
  bool     store_port1      = true;
};

struct CoreStats {
  uint64_t loads_issued    = 0;
  uint64_t results         = 0;
  uint64_t commits         = 0;
  uint64_t squashes        = 0;
  uint64_t squash_named    = 0;  // loads named on the squash port, each once a request
  uint64_t flushes         = 0;
  uint64_t exceptions      = 0;
  uint64_t last_progress   = 0;
  unsigned load_to_use_min = ~0u;

  // Store pipes
  std::array<uint64_t, kStorePipes> stores_issued{};  // address issues taken, by port
  std::array<uint64_t, kStorePipes> data_sent{};      // data entries, by port
  std::array<uint64_t, kStorePipes> store_done{};     // completions, by port
  uint64_t                          dual_issue       = 0;  // both address ports taken
  uint64_t                          dual_older_port0 = 0;  // of those, older on port 0
  uint64_t                          dual_older_port1 = 0;
  uint64_t                          dual_data        = 0;  // both data ports used
  uint64_t                          directed_ports   = 0;  // issues and data on a set port
};

class Core {
 public:
  Core(unsigned hart, const CoreConfig& config, uint64_t seed, Report* report);

  void SetProgram(std::vector<Phase> phases);
  void SetReference(TsoMemory* memory) { reference_ = memory; }
  void Reset();

  void Drive(uint64_t cycle, const CoreView& view, bool phase_released, CoreDrive* drive);
  void Sample(uint64_t cycle, const CoreView& view);

  // Rule 1 and rule 2, or section 16.3 in RVWMO mode: loads holding a value
  // of a lost line must not commit
  void LineLost(uint64_t line, uint64_t arrival);

  // A load that held its value when its line was lost, and whether an older
  // load without its value had a half on that line or no address yet
  struct LostValue {
    size_t   phase;
    size_t   index;
    uint64_t cycle;
    bool     older_pending;
  };
  const std::vector<LostValue>& LostValues() const { return lost_values_; }

  // Contexts presented, with the first cycle of each
  const std::vector<std::pair<uint64_t, Ctx>>& Contexts() const { return contexts_; }
  bool RanRvwmo() const { return ran_rvwmo_; }

  // Slots that a test presents while ready is low and no flush is presented,
  // against the dispatch rule, to check that the block ignores them. The
  // hook sees the view and the model's own tails and returns the operation
  // code of each slot from slot 0, or nothing. The model allocates nothing
  // for them.
  using BlockedSlots =
      std::function<std::vector<uint8_t>(uint64_t, const CoreView&, const Pos&, const Pos&)>;
  void SetBlockedSlots(BlockedSlots hook) { blocked_slots_ = std::move(hook); }

  bool Done() const;
  std::string HeadState() const;
  bool PhaseIdle() const { return rob_.empty(); }
  size_t PhaseIndex() const { return phase_; }
  void AdvancePhase();
  bool WaitingForPhase() const;
  bool PhaseSync() const { return phase_ < phases_.size() && phases_[phase_].sync; }
  const std::vector<Phase>& Phases() const { return phases_; }
  const CoreStats& Stats() const { return stats_; }
  const std::vector<MemoryOp>& Committed() const { return committed_; }
  // Final register values of litmus phases, by phase and register
  const std::map<std::pair<size_t, int>, uint64_t>& Registers() const { return registers_; }
  // Dispatch, address issue and result cycles by phase and position
  struct LoadTiming {
    uint64_t dispatch = 0;
    uint64_t issue    = 0;
    uint64_t result   = 0;
  };
  const std::map<std::pair<size_t, size_t>, LoadTiming>& LoadTimings() const { return timings_; }
  const std::map<std::pair<size_t, size_t>, uint64_t>& CommitCycles() const { return commit_cycles_; }
  // First cycle in which the squash port named a load, by phase and position
  const std::map<std::pair<size_t, size_t>, uint64_t>& SquashCycles() const { return squash_cycles_; }

  // Operations in the ROB, oldest first, as left by the last cycle
  struct LiveOp {
    size_t   index       = 0;
    Kind     kind        = Kind::Fence;
    uint64_t va          = 0;
    bool     issued      = false;
    uint64_t issue_cycle = 0;
    int      pipe        = -1;
    bool     finished    = false;  // result or store completion taken
  };
  std::vector<LiveOp> Live() const;

  // Flushes asked for by flush_delay
  struct DirectedFlush {
    size_t   phase;
    size_t   index;
    Kind     kind;
    int      pipe;
    uint64_t issue_cycle;
    uint64_t cycle;
  };
  const std::vector<DirectedFlush>& DirectedFlushes() const { return directed_flushes_; }

 private:
  struct Entry {
    size_t   index;  // position in the phase
    uint8_t  rob_id;
    Pos      lq;
    Pos      sq;
    Pos      lq_at;  // tails at dispatch, for a flush from here
    Pos      sq_at;
    uint64_t dispatched;
    bool     addr_issued = false;
    uint64_t addr_cycle  = 0;
    int      pipe        = -1;  // load pipe or store-address port
    bool     data_sent   = false;  // every entry of the group
    unsigned width       = 1;      // SQ entries
    std::array<bool, 4> member_sent{};
    std::array<int, 4>  member_delay{};
    unsigned reports     = 0;      // ordering completions seen
    OrdDone  first_report;
    uint64_t report_cycle = 0;
    uint64_t loaded_hi   = 0;
    bool     resulted    = false;
    uint64_t value       = 0;
    Exc      exc;
    uint64_t result_cycle = 0;
    bool     done        = false;  // store completion reported
    bool     committed   = false;
    bool     must_squash = false;
    int      issue_delay = 0;
    int      data_delay  = 0;
    std::array<bool, 4> member_directed{};  // data timing set by the test
    std::array<int, 4>  member_port{};      // directed data port, or -1
  };

  const ProgOp& Op(const Entry& entry) const { return phases_[phase_].ops[entry.index]; }
  bool IsLoad(const Entry& entry) const { return Op(entry).kind == Kind::Load; }
  bool IsOrdering(const Entry& entry) const;
  bool NeedsData(const Entry& entry) const;
  bool NeedsAddress(const Entry& entry) const;
  void Fail(const std::string& text);

  void IssueStores(uint64_t cycle, const CoreView& view, CoreDrive* drive);
  void SendData(uint64_t cycle, CoreDrive* drive);
  std::vector<unsigned> PortsFor(int directed) const;
  void FlushFrom(size_t rob_index, size_t fetch, CoreDrive* drive);
  int DirectedFlushAt(uint64_t cycle);
  void CommitOne(Entry& entry);
  void CheckLoadCommits(uint64_t cycle, unsigned count);
  void CheckResult(const Entry& entry);
  void FinishOrdering(Entry& entry, const OrdDone& done);
  int FindLoad(const Pos& lq) const;
  int FindSq(const Pos& sq) const;
  int FindGroup(const Pos& sq) const;
  Instr ReferenceInstr(const ProgOp& op) const;
  std::string Describe(const Entry& entry) const;

  unsigned                hart_;
  CoreConfig              config_;
  Random                  random_;
  Report*                 report_;
  TsoMemory*              reference_ = nullptr;
  std::vector<Phase>      phases_;
  size_t                  phase_   = 0;
  size_t                  fetch_   = 0;
  bool                    started_ = false;
  std::deque<Entry>       rob_;
  std::vector<Entry>      flushed_now_;
  Pos                     lq_tail_;
  Pos                     sq_tail_;
  uint8_t                 next_rob_id_ = 0;
  std::array<int, kLoadPipes> held_load_{-1, -1};  // ROB id presented but not taken
  std::array<int, kStorePipes> held_store_{};
  bool                    refetch_pending_ = false;
  size_t                  refetch_index_   = 0;
  std::array<int, kDispSlots> expected_slots_{-1, -1, -1, -1};
  std::array<unsigned, kDispSlots> expected_member_{};
  uint64_t                cycle_ = 0;
  Ctx                     ctx_;
  std::vector<MemoryOp>   committed_;
  std::map<std::pair<size_t, int>, uint64_t> registers_;
  std::map<std::pair<size_t, size_t>, LoadTiming> timings_;
  std::map<std::pair<size_t, size_t>, uint64_t>   commit_cycles_;
  std::map<std::pair<size_t, size_t>, uint64_t>   squash_cycles_;
  std::vector<LostValue>  lost_values_;
  int                     last_squash_ = -1;  // ROB ID named in the previous cycle
  std::vector<std::pair<uint64_t, Ctx>> contexts_;
  bool                    ran_rvwmo_ = false;
  CoreStats               stats_;
  BlockedSlots            blocked_slots_;
  std::set<std::pair<size_t, size_t>> directed_done_;
  std::vector<DirectedFlush> directed_flushes_;

  // Result cycle of each LQ position since its dispatch, for the commit rule
  static constexpr uint64_t kNoResult = ~0ull;
  Pos                                lq_head_;
  std::array<uint64_t, kLqEntries>   lq_result_{};
};

}  // namespace lgh
