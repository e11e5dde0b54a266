// ----------------------------------------------------------------------------
// lgh_tb_walker.cpp
// Sv48 page tables and page-table walker model
// ----------------------------------------------------------------------------

#include "lgh_tb_walker.h"

namespace lgh {

namespace {

constexpr uint64_t kPteV = 1ull << 0;
constexpr uint64_t kPteR = 1ull << 1;
constexpr uint64_t kPteW = 1ull << 2;
constexpr uint64_t kPteX = 1ull << 3;

uint64_t VpnPart(uint64_t va, unsigned level) { return (va >> (12 + 9 * level)) & 0x1ff; }

// PTE flag bits 7:1 are D A G U X W R, the order of pte_perm_t
uint64_t LeafPte(uint64_t pa, uint8_t perm) {
  return (((pa >> 12) & ((1ull << 44) - 1)) << 10) | (static_cast<uint64_t>(perm) << 1) | kPteV;
}

}  // namespace

// ----------------------------------------------------------------------------
// Tables
// ----------------------------------------------------------------------------

PageTables::PageTables() {}

uint64_t PageTables::NewTable() {
  const uint64_t table = next_table_;
  next_table_ += 4096;
  return table;
}

uint64_t PageTables::Root(uint16_t asid) {
  auto found = roots_.find(asid);
  if (found == roots_.end()) found = roots_.emplace(asid, NewTable()).first;
  return found->second;
}

uint64_t PageTables::RootOf(uint16_t asid) const {
  const auto found = roots_.find(asid);
  return found == roots_.end() ? 0 : found->second;
}

// Table that holds the PTE of va at level, built on the way down
uint64_t PageTables::TableFor(uint16_t asid, uint64_t va, unsigned level) {
  uint64_t table = Root(asid);
  for (unsigned walk = 3; walk > level; walk--) {
    const uint64_t address = table + VpnPart(va, walk) * 8;
    uint64_t&      pte     = memory_[address];
    const bool     pointer = (pte & kPteV) && !(pte & (kPteR | kPteW | kPteX));
    if (!pointer) pte = ((NewTable() >> 12) << 10) | kPteV;
    table = (pte >> 10) << 12;
  }
  return table;
}

void PageTables::Map(uint16_t asid, uint64_t va, uint64_t pa, unsigned level, uint8_t perm) {
  memory_[TableFor(asid, va, level) + VpnPart(va, level) * 8] = LeafPte(pa, perm);
}

void PageTables::Unmap(uint16_t asid, uint64_t va, unsigned level) {
  memory_[TableFor(asid, va, level) + VpnPart(va, level) * 8] = 0;
}

void PageTables::SetRawPte(uint16_t asid, uint64_t va, unsigned level, uint64_t pte) {
  memory_[TableFor(asid, va, level) + VpnPart(va, level) * 8] = pte;
}

void PageTables::MapAccessFault(uint16_t asid, uint64_t va, unsigned level) {
  const uint64_t bad = kBadTableBase + (va >> 12 & 0xfff) * 4096;
  memory_[TableFor(asid, va, level) + VpnPart(va, level) * 8] = ((bad >> 12) << 10) | kPteV;
}

PageTables::Walk PageTables::DoWalk(uint16_t asid, uint64_t vpn) const {
  Walk           walk;
  const uint64_t va    = vpn << 12;
  uint64_t       table = RootOf(asid);
  if (table == 0) return walk;

  for (int level = 3; level >= 0; level--) {
    const uint64_t address = table + VpnPart(va, level) * 8;
    if (address >= kBadTableBase) {
      walk.result = kPtwAccessFault;
      return walk;
    }
    const auto     found = memory_.find(address);
    const uint64_t pte   = found == memory_.end() ? 0 : found->second;
    if (!(pte & kPteV) || ((pte & kPteW) && !(pte & kPteR))) return walk;

    const uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);
    if (pte & (kPteR | kPteX)) {
      // Misaligned superpage
      if (level > 0 && (ppn & ((1ull << (9 * level)) - 1))) return walk;
      walk.result = kPtwOk;
      walk.perm   = static_cast<uint8_t>((pte >> 1) & 0x7f);
      walk.ppn    = ppn;
      walk.size   = level == 0 ? kPage4K : level == 1 ? kPage2M : kPage1G;
      // A terapage is answered as the 1 GiB page that holds the address
      if (level == 3) walk.ppn = ppn | (VpnPart(va, 2) << 18);
      return walk;
    }
    table = ppn << 12;
  }
  return walk;
}

// The block's fault order: misalignment, address range, walk, permission
PageTables::Translation PageTables::Translate(const Ctx& ctx, uint64_t va, unsigned size,
                                              bool store, bool misalign_split) const {
  Translation out;
  out.exc.tval = va;
  if (!misalign_split && (va % size) != 0) {
    out.exc.valid = true;
    out.exc.cause = store ? kCauseStMisaligned : kCauseLdMisaligned;
    return out;
  }

  // A split access checks its first half, then its second half, and a fault
  // names the first byte of the faulting half
  const bool     split  = misalign_split && va % 8 + size > 8;
  const uint64_t second = ((va >> 3) + 1) << 3;
  for (uint64_t half : {va, second}) {
    if (half == second && !split) break;
    const Translation part = TranslateHalf(ctx, half, store);
    if (part.exc.valid) {
      out.exc = part.exc;
      out.pa  = 0;
      return out;
    }
    if (half == va) out.pa = part.pa;
    else out.pa_second = part.pa;
  }
  return out;
}

PageTables::Translation PageTables::TranslateHalf(const Ctx& ctx, uint64_t va, bool store) const {
  Translation out;
  out.exc.tval = va;
  const bool translated = ctx.sv48 && ctx.priv != kPrivM;
  if (!translated) {
    if (va >> 56) {
      out.exc.valid = true;
      out.exc.cause = store ? kCauseStAccess : kCauseLdAccess;
    }
    out.pa = va & kPaMask;
    return out;
  }

  const uint64_t upper = va >> 47;
  if (upper != 0 && upper != 0x1ffff) {
    out.exc.valid = true;
    out.exc.cause = store ? kCauseStPage : kCauseLdPage;
    return out;
  }

  const Walk walk = DoWalk(ctx.asid, (va >> 12) & ((1ull << 36) - 1));
  if (walk.result != kPtwOk) {
    out.exc.valid = true;
    out.exc.cause = walk.result == kPtwAccessFault ? (store ? kCauseStAccess : kCauseLdAccess)
                                                   : (store ? kCauseStPage : kCauseLdPage);
    return out;
  }
  const uint8_t perm     = walk.perm;
  const bool    readable = (perm & kPermR) || (ctx.mxr && (perm & kPermX));
  bool          fault    = !(perm & kPermA) || !readable;
  if (store && (!(perm & kPermW) || !(perm & kPermD))) fault = true;
  if (ctx.priv == kPrivU && !(perm & kPermU)) fault = true;
  if (ctx.priv == kPrivS && (perm & kPermU) && !ctx.sum) fault = true;
  if (fault) {
    out.exc.valid = true;
    out.exc.cause = store ? kCauseStPage : kCauseLdPage;
    return out;
  }
  uint64_t pa = (walk.ppn << 12) | (va & 0xfff);
  if (walk.size >= kPage2M) pa = (pa & ~0x1ff000ull) | (va & 0x1ff000ull);
  if (walk.size == kPage1G) pa = (pa & ~0x3fe00000ull) | (va & 0x3fe00000ull);
  out.pa = pa & kPaMask;
  return out;
}

// ----------------------------------------------------------------------------
// Walker port
// ----------------------------------------------------------------------------

Walker::Walker(const PageTables* tables, uint64_t seed, Report* report, unsigned hart)
    : tables_(tables), random_(seed), report_(report), hart_(hart) {}

void Walker::Reset() {
  pending_.clear();
  slots_.clear();
  holding_ = false;
}

void Walker::Drive(uint64_t cycle, bool* ready, bool* rsp_valid, PtwRsp* rsp) {
  *ready     = random_.Chance(ready_chance_);
  *rsp_valid = false;

  std::vector<size_t> due;
  for (size_t i = 0; i < pending_.size(); i++)
    if (pending_[i].ready <= cycle) due.push_back(i);
  if (due.empty()) return;

  const size_t           index = random_.Pick(due);
  const PtwReq           req   = pending_[index].req;
  const PageTables::Walk walk  = tables_->DoWalk(req.asid, req.vpn);
  WalkRecord&            record = log_[pending_[index].record];
  record.answer   = true;
  record.answered = cycle;
  record.result   = walk.result;
  pending_.erase(pending_.begin() + index);
  slots_.erase(req.slot);
  walks_++;

  *rsp_valid   = true;
  rsp->slot    = req.slot;
  rsp->result  = walk.result;
  rsp->size    = walk.size;
  rsp->ppn     = walk.result == kPtwOk ? walk.ppn : random_.Next() & ((1ull << 44) - 1);
  rsp->perm    = walk.result == kPtwOk ? walk.perm : static_cast<uint8_t>(random_.Next() & 0x7f);
}

void Walker::Sample(uint64_t cycle, bool req_valid, const PtwReq& req, bool ready) {
  const std::string who = "walker " + std::to_string(hart_) + ": ";
  if (holding_ && (!req_valid || req.slot != held_.slot || req.vpn != held_.vpn ||
                   req.asid != held_.asid))
    report_->Fail(cycle, who + "request changed or dropped before it was accepted");
  const uint64_t presented = holding_ ? held_since_ : cycle;
  holding_    = req_valid && !ready;
  held_       = req;
  held_since_ = presented;
  if (!req_valid || !ready) return;

  if (slots_.count(req.slot))
    report_->Fail(cycle, who + "slot " + std::to_string(req.slot) + " requested while in flight");
  slots_.insert(req.slot);
  WalkRecord record;
  record.req       = req;
  record.presented = presented;
  record.accepted  = cycle;
  log_.push_back(record);
  pending_.push_back({cycle + random_.Range(latency_min_, latency_max_), req, log_.size() - 1});
}

}  // namespace lgh
