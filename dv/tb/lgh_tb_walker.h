// ----------------------------------------------------------------------------
// lgh_tb_walker.h
// Sv48 page tables and page-table walker model
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "lgh_tb_bits.h"
#include "lgh_tb_report.h"

namespace lgh {

// Page tables live in their own physical space, away from test data
class PageTables {
 public:
  static constexpr uint64_t kTableBase    = 0x00f0'0000'0000ull;
  static constexpr uint64_t kBadTableBase = 0x00fe'0000'0000ull;

  struct Walk {
    uint8_t  result = kPtwPageFault;
    uint8_t  size   = kPage4K;
    uint64_t ppn    = 0;
    uint8_t  perm   = 0;
  };

  struct Translation {
    Exc      exc;
    uint64_t pa        = 0;
    uint64_t pa_second = 0;  // second half of a split access
  };

  PageTables();

  // level 0 maps 4 KiB, 1 maps 2 MiB, 2 maps 1 GiB and 3 maps 512 GiB
  void Map(uint16_t asid, uint64_t va, uint64_t pa, unsigned level, uint8_t perm);
  void Unmap(uint16_t asid, uint64_t va, unsigned level);
  // A table on the walk of va sits in memory that answers with an access fault
  void MapAccessFault(uint16_t asid, uint64_t va, unsigned level);
  void SetRawPte(uint16_t asid, uint64_t va, unsigned level, uint64_t pte);

  Walk DoWalk(uint16_t asid, uint64_t vpn) const;
  Translation Translate(const Ctx& ctx, uint64_t va, unsigned size, bool store,
                        bool misalign_split) const;

 private:
  Translation TranslateHalf(const Ctx& ctx, uint64_t va, bool store) const;
  uint64_t Root(uint16_t asid);
  uint64_t RootOf(uint16_t asid) const;
  uint64_t TableFor(uint16_t asid, uint64_t va, unsigned level);
  uint64_t NewTable();

  std::map<uint64_t, uint64_t> memory_;  // PTE address to PTE
  std::map<uint16_t, uint64_t> roots_;
  uint64_t                     next_table_ = kTableBase;
};

class Walker {
 public:
  // One accepted request, with the cycle its value was first presented
  struct WalkRecord {
    PtwReq   req;
    uint64_t presented = 0;
    uint64_t accepted  = 0;
    uint64_t answered  = 0;
    bool     answer    = false;
    uint8_t  result    = kPtwPageFault;
  };

  Walker(const PageTables* tables, uint64_t seed, Report* report, unsigned hart);

  void SetLatency(unsigned low, unsigned high) {
    latency_min_ = low;
    latency_max_ = high;
  }
  void SetReadyChance(double chance) { ready_chance_ = chance; }

  void Reset();
  // ready and response for this cycle
  void Drive(uint64_t cycle, bool* ready, bool* rsp_valid, PtwRsp* rsp);
  void Sample(uint64_t cycle, bool req_valid, const PtwReq& req, bool ready);
  bool Idle() const { return pending_.empty(); }
  uint64_t Walks() const { return walks_; }
  const std::vector<WalkRecord>& Log() const { return log_; }

 private:
  struct Pending {
    uint64_t ready;
    PtwReq   req;
    size_t   record;
  };

  const PageTables*   tables_;
  Random              random_;
  Report*             report_;
  unsigned            hart_;
  unsigned            latency_min_  = 1;
  unsigned            latency_max_  = 20;
  double              ready_chance_ = 0.8;
  std::vector<Pending> pending_;
  std::set<uint8_t>   slots_;
  bool                holding_ = false;
  PtwReq              held_;
  uint64_t            held_since_ = 0;
  uint64_t            walks_ = 0;
  std::vector<WalkRecord> log_;
};

}  // namespace lgh
