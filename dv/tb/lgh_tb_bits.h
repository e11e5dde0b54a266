// ----------------------------------------------------------------------------
// lgh_tb_bits.h
// Packed-struct images of the block's ports
// ----------------------------------------------------------------------------

#pragma once

#include <array>
#include <cstdint>
#include <type_traits>
#include <vector>

namespace lgh {

// ----------------------------------------------------------------------------
// Package constants
// ----------------------------------------------------------------------------

// Queue sizes of the build, from the same defines as the RTL
#ifndef LGH_LQ_N
#define LGH_LQ_N 64
#endif
#ifndef LGH_SQ_N
#define LGH_SQ_N 48
#endif
#ifndef LGH_SB_N
#define LGH_SB_N 16
#endif
#ifndef LGH_MSHR_N
#define LGH_MSHR_N 16
#endif
#ifndef LGH_WB_N
#define LGH_WB_N 8
#endif
#ifndef LGH_TLB_N
#define LGH_TLB_N 48
#endif

constexpr unsigned Clog2(unsigned value) {
  unsigned width = 0;
  while ((1u << width) < value) width++;
  return width;
}

constexpr unsigned kDispSlots   = 4;
constexpr unsigned kLoadPipes   = 2;
#ifdef LGH_TB_MINIMAL
constexpr unsigned kStorePipes  = 1;
#else
constexpr unsigned kStorePipes  = 2;
#endif
constexpr unsigned kLqEntries   = LGH_LQ_N;
constexpr unsigned kSqEntries   = LGH_SQ_N;
constexpr unsigned kSbEntries   = LGH_SB_N;
constexpr unsigned kWalkSlots   = 8;
constexpr unsigned kSnoopBuffer = 4;
constexpr unsigned kRspiCredits = 8;
constexpr unsigned kMshrs       = LGH_MSHR_N;
constexpr unsigned kWbEntries   = LGH_WB_N;
constexpr unsigned kTlbEntries  = LGH_TLB_N;
constexpr unsigned kSnoopBound  = 48;
constexpr unsigned kSets        = 64;
constexpr uint64_t kPaMask      = (1ull << 56) - 1;

enum MemOp : uint8_t {
  kMopLoad,
  kMopStore,
  kMopAmo,
  kMopLr,
  kMopSc,
  kMopFence,
  kMopSfence,
  kMopCasOperand
};
enum Size : uint8_t { kSizeB, kSizeH, kSizeW, kSizeD, kSizeQ };
constexpr uint8_t kAmoCas = 9;
enum Priv : uint8_t { kPrivU = 0, kPrivS = 1, kPrivM = 3 };
enum PageSize : uint8_t { kPage4K, kPage2M, kPage1G };
enum PtwResult : uint8_t { kPtwOk, kPtwPageFault, kPtwAccessFault };
enum Cause : uint8_t {
  kCauseLdMisaligned = 4,
  kCauseLdAccess     = 5,
  kCauseStMisaligned = 6,
  kCauseStAccess     = 7,
  kCauseLdPage       = 13,
  kCauseStPage       = 15
};
enum CohState : uint8_t { kCohI, kCohS, kCohE, kCohM };
enum ReqMsg : uint8_t { kGetS = 0, kGetM = 1, kUpgrade = 2, kPutM = 4, kPutE = 5, kPutS = 6 };
enum SnpMsg : uint8_t { kInv = 0, kFwdGetS = 1, kFwdGetM = 2 };
enum RspiMsg : uint8_t { kLineData = 0, kUpgradeAck = 1, kPutAck = 2 };
enum RspoMsg : uint8_t { kInvAck = 0, kSnoopAck = 1, kSnoopData = 2, kCompAck = 3, kWbData = 4 };
enum RspoClass : uint8_t { kClassSnoop = 0, kClassCompAck = 1, kClassWb = 2 };

// PTE permission bits as packed in pte_perm_t
enum PermBit : uint8_t {
  kPermR = 1 << 0,
  kPermW = 1 << 1,
  kPermX = 1 << 2,
  kPermU = 1 << 3,
  kPermG = 1 << 4,
  kPermA = 1 << 5,
  kPermD = 1 << 6
};

// ----------------------------------------------------------------------------
// Bit vector
// ----------------------------------------------------------------------------

class Bits {
 public:
  explicit Bits(unsigned width) : width_(width), words_((width + 31) / 32, 0) {}

  unsigned Width() const { return width_; }
  uint32_t Word(unsigned index) const { return index < words_.size() ? words_[index] : 0; }
  void SetWord(unsigned index, uint32_t value) { words_.at(index) = value; }

  void Set(unsigned lsb, unsigned width, uint64_t value) {
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      const uint32_t mask = 1u << (bit % 32);
      if ((value >> i) & 1) words_.at(bit / 32) |= mask;
      else words_.at(bit / 32) &= ~mask;
    }
  }

  uint64_t Get(unsigned lsb, unsigned width) const {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      value |= static_cast<uint64_t>((words_.at(bit / 32) >> (bit % 32)) & 1) << i;
    }
    return value;
  }

  bool operator==(const Bits& other) const { return words_ == other.words_; }

 private:
  unsigned              width_;
  std::vector<uint32_t> words_;
};

// Fields are packed from the most significant end, in declaration order
class Packer {
 public:
  Packer(Bits* bits, unsigned top) : bits_(bits), cursor_(top) {}
  void Put(unsigned width, uint64_t value) {
    cursor_ -= width;
    bits_->Set(cursor_, width, value);
  }
  void PutWide(const std::array<uint64_t, 4>& data) {
    for (int i = 3; i >= 0; i--) Put(64, data[i]);
  }

 private:
  Bits*    bits_;
  unsigned cursor_;
};

class Unpacker {
 public:
  Unpacker(const Bits& bits, unsigned top) : bits_(bits), cursor_(top) {}
  uint64_t Take(unsigned width) {
    cursor_ -= width;
    return bits_.Get(cursor_, width);
  }
  std::array<uint64_t, 4> TakeWide() {
    std::array<uint64_t, 4> data{};
    for (int i = 3; i >= 0; i--) data[i] = Take(64);
    return data;
  }

 private:
  const Bits& bits_;
  unsigned    cursor_;
};

// ----------------------------------------------------------------------------
// Verilated signals
// ----------------------------------------------------------------------------

template <typename T>
std::enable_if_t<std::is_integral<T>::value> Drive(T* signal, const Bits& bits) {
  *signal = static_cast<T>(bits.Get(0, bits.Width()));
}

template <typename W>
std::enable_if_t<!std::is_integral<W>::value> Drive(W* signal, const Bits& bits) {
  for (unsigned i = 0; i < (bits.Width() + 31) / 32; i++) (*signal)[i] = bits.Word(i);
}

template <typename T>
std::enable_if_t<std::is_integral<T>::value, Bits> Sample(const T& signal, unsigned width) {
  Bits bits(width);
  bits.Set(0, width, static_cast<uint64_t>(signal));
  return bits;
}

template <typename W>
std::enable_if_t<!std::is_integral<W>::value, Bits> Sample(const W& signal, unsigned width) {
  Bits bits(width);
  for (unsigned i = 0; i < (width + 31) / 32; i++) {
    uint32_t word = signal[i];
    if (i == (width - 1) / 32 && width % 32) word &= (1u << (width % 32)) - 1;
    bits.SetWord(i, word);
  }
  return bits;
}

// ----------------------------------------------------------------------------
// Port structs
// ----------------------------------------------------------------------------

struct Pos {
  bool    wrap = false;
  uint8_t idx  = 0;

  bool operator==(const Pos& other) const { return wrap == other.wrap && idx == other.idx; }
  bool operator!=(const Pos& other) const { return !(*this == other); }
  Pos Next(unsigned entries) const {
    Pos next = *this;
    if (++next.idx == entries) {
      next.idx  = 0;
      next.wrap = !next.wrap;
    }
    return next;
  }
  // Wrap bit above the index, at the width of the caller's queue, which
  // narrows at the reduced sizes
  uint64_t Raw(unsigned width) const {
    return (static_cast<uint64_t>(wrap) << (width - 1)) | idx;
  }
  static Pos FromRaw(uint64_t raw, unsigned width) {
    return {static_cast<bool>((raw >> (width - 1)) & 1),
            static_cast<uint8_t>(raw & ((1u << (width - 1)) - 1))};
  }
};

// Age order of two positions of one queue
inline bool Older(const Pos& a, const Pos& b) {
  return a.wrap == b.wrap ? a.idx < b.idx : a.idx > b.idx;
}

struct Exc {
  bool     valid = false;
  uint8_t  cause = 0;
  uint64_t tval  = 0;
};

// FENCE sets hold the bits i, o, r, w from bit 3 down to bit 0
enum FenceBit : uint8_t { kFenceW = 1 << 0, kFenceR = 1 << 1, kFenceO = 1 << 2, kFenceI = 1 << 3 };
constexpr uint8_t kFenceFmTso = 0x8;

struct DispSlot {
  uint8_t fence_fm    = 0;
  uint8_t fence_pred  = 0;
  uint8_t fence_succ  = 0;
  bool    aq          = false;
  bool    rl          = false;
  uint8_t op          = 0;
  uint8_t amo         = 0;
  bool    sfence_va   = false;
  bool    sfence_asid = false;
  uint8_t rob_id      = 0;
  uint16_t pc         = 0;
};

struct LdIssue {
  Pos      lq;
  uint64_t base = 0;
  uint16_t imm  = 0;
  uint8_t  size = 0;
  bool     sign = false;
};

struct StIssue {
  Pos      sq;
  uint64_t base = 0;
  uint16_t imm  = 0;
  uint8_t  size = 0;
};

struct StData {
  Pos      sq;
  uint64_t data = 0;
};

struct LdResult {
  uint8_t  rob_id = 0;
  Pos      lq;
  uint64_t data = 0;
  Exc      exc;
};

struct StDone {
  uint8_t rob_id = 0;
  Pos     sq;
  Exc     exc;
};

struct OrdDone {
  uint8_t  rob_id = 0;
  Pos      sq;
  uint64_t data    = 0;
  Exc      exc;
  bool     refetch = false;
};

struct Squash {
  uint8_t rob_id = 0;
  Pos     lq;
};

struct Ctx {
  bool     rvwmo = false;
  uint8_t  priv = kPrivM;
  bool     sum  = false;
  bool     mxr  = false;
  bool     sv48 = false;
  uint16_t asid = 0;
};

struct PtwReq {
  uint8_t  slot = 0;
  uint64_t vpn  = 0;
  uint16_t asid = 0;
};

struct PtwRsp {
  uint8_t  slot   = 0;
  uint8_t  result = 0;
  uint8_t  size   = 0;
  uint64_t ppn    = 0;
  uint8_t  perm   = 0;
};

struct RegReq {
  bool     write = false;
  uint8_t  addr  = 0;
  uint64_t wdata = 0;
};

struct RegRsp {
  uint64_t rdata = 0;
  bool     error = false;
};

using BeatData = std::array<uint64_t, 4>;

struct HomeReq {
  uint8_t  msg  = 0;
  uint64_t line = 0;
  uint8_t  txn  = 0;
};

struct HomeSnp {
  uint8_t  msg  = 0;
  uint64_t line = 0;
  uint8_t  tag  = 0;
};

struct HomeRspi {
  uint8_t  msg    = 0;
  uint8_t  txn    = 0;
  uint8_t  grant  = 0;
  bool     beat   = false;
  bool     poison = false;
  BeatData data{};
};

struct HomeRspo {
  uint8_t  msg    = 0;
  uint64_t line   = 0;
  uint8_t  tag    = 0;
  bool     beat   = false;
  bool     dirty  = false;
  bool     poison = false;
  BeatData data{};
};

// ----------------------------------------------------------------------------
// Widths
// ----------------------------------------------------------------------------

constexpr unsigned kLqPosW    = 1 + Clog2(kLqEntries);
constexpr unsigned kSqPosW    = 1 + Clog2(kSqEntries);
constexpr unsigned kExcW      = 1 + 4 + 64;
constexpr unsigned kDispW     = 4 + 4 + 4 + 1 + 1 + 3 + 4 + 1 + 1 + 8 + 16;
constexpr unsigned kLdIssueW  = kLqPosW + 64 + 12 + 3 + 1;
constexpr unsigned kStIssueW  = kSqPosW + 64 + 12 + 3;
constexpr unsigned kStDataW   = kSqPosW + 64;
constexpr unsigned kCommitW   = 6;
constexpr unsigned kFlushW    = kLqPosW + kSqPosW;
constexpr unsigned kLdResultW = 8 + kLqPosW + 64 + kExcW;
constexpr unsigned kStDoneW   = 8 + kSqPosW + kExcW;
constexpr unsigned kOrdDoneW  = 8 + kSqPosW + 64 + kExcW + 1;
constexpr unsigned kSquashW   = 8 + kLqPosW;
constexpr unsigned kCtxW      = 1 + 2 + 1 + 1 + 1 + 16;
constexpr unsigned kPtwReqW   = 3 + 36 + 16;
constexpr unsigned kPtwRspW   = 3 + 2 + 2 + 44 + 7;
constexpr unsigned kRegReqW   = 1 + 8 + 64;
constexpr unsigned kRegRspW   = 64 + 1;
constexpr unsigned kHomeReqW  = 3 + 50 + 4;
constexpr unsigned kHomeSnpW  = 2 + 50 + 8;
constexpr unsigned kHomeRspiW = 2 + 4 + 2 + 1 + 1 + 256;
constexpr unsigned kHomeRspoW = 3 + 50 + 8 + 1 + 1 + 1 + 256;

// ----------------------------------------------------------------------------
// Packing
// ----------------------------------------------------------------------------

inline void PutExc(Packer* packer, const Exc& exc) {
  packer->Put(1, exc.valid);
  packer->Put(4, exc.cause);
  packer->Put(64, exc.tval);
}

inline Exc TakeExc(Unpacker* unpacker) {
  Exc exc;
  exc.valid = unpacker->Take(1);
  exc.cause = static_cast<uint8_t>(unpacker->Take(4));
  exc.tval  = unpacker->Take(64);
  return exc;
}

inline Pos TakePos(Unpacker* unpacker, unsigned width) {
  return Pos::FromRaw(unpacker->Take(width), width);
}

inline void Pack(Bits* bits, unsigned index, const DispSlot& slot) {
  Packer packer(bits, (index + 1) * kDispW);
  packer.Put(4, slot.fence_fm);
  packer.Put(4, slot.fence_pred);
  packer.Put(4, slot.fence_succ);
  packer.Put(1, slot.aq);
  packer.Put(1, slot.rl);
  packer.Put(3, slot.op);
  packer.Put(4, slot.amo);
  packer.Put(1, slot.sfence_va);
  packer.Put(1, slot.sfence_asid);
  packer.Put(8, slot.rob_id);
  packer.Put(16, slot.pc);
}

inline void Pack(Bits* bits, unsigned index, const LdIssue& issue) {
  Packer packer(bits, (index + 1) * kLdIssueW);
  packer.Put(kLqPosW, issue.lq.Raw(kLqPosW));
  packer.Put(64, issue.base);
  packer.Put(12, issue.imm);
  packer.Put(3, issue.size);
  packer.Put(1, issue.sign);
}

inline void Pack(Bits* bits, unsigned index, const StIssue& issue) {
  Packer packer(bits, (index + 1) * kStIssueW);
  packer.Put(kSqPosW, issue.sq.Raw(kSqPosW));
  packer.Put(64, issue.base);
  packer.Put(12, issue.imm);
  packer.Put(3, issue.size);
}

inline void Pack(Bits* bits, unsigned index, const StData& data) {
  Packer packer(bits, (index + 1) * kStDataW);
  packer.Put(kSqPosW, data.sq.Raw(kSqPosW));
  packer.Put(64, data.data);
}

inline void Pack(Bits* bits, unsigned ld_count, unsigned st_count) {
  Packer packer(bits, kCommitW);
  packer.Put(3, ld_count);
  packer.Put(3, st_count);
}

inline void Pack(Bits* bits, const Pos& lq, const Pos& sq) {
  Packer packer(bits, kFlushW);
  packer.Put(kLqPosW, lq.Raw(kLqPosW));
  packer.Put(kSqPosW, sq.Raw(kSqPosW));
}

inline void Pack(Bits* bits, const Ctx& ctx) {
  Packer packer(bits, kCtxW);
  packer.Put(1, ctx.rvwmo);
  packer.Put(2, ctx.priv);
  packer.Put(1, ctx.sum);
  packer.Put(1, ctx.mxr);
  packer.Put(1, ctx.sv48);
  packer.Put(16, ctx.asid);
}

inline void Pack(Bits* bits, const PtwRsp& rsp) {
  Packer packer(bits, kPtwRspW);
  packer.Put(3, rsp.slot);
  packer.Put(2, rsp.result);
  packer.Put(2, rsp.size);
  packer.Put(44, rsp.ppn);
  packer.Put(7, rsp.perm);
}

inline void Pack(Bits* bits, const RegReq& req) {
  Packer packer(bits, kRegReqW);
  packer.Put(1, req.write);
  packer.Put(8, req.addr);
  packer.Put(64, req.wdata);
}

inline void Pack(Bits* bits, const HomeSnp& snoop) {
  Packer packer(bits, kHomeSnpW);
  packer.Put(2, snoop.msg);
  packer.Put(50, snoop.line);
  packer.Put(8, snoop.tag);
}

inline void Pack(Bits* bits, const HomeRspi& rsp) {
  Packer packer(bits, kHomeRspiW);
  packer.Put(2, rsp.msg);
  packer.Put(4, rsp.txn);
  packer.Put(2, rsp.grant);
  packer.Put(1, rsp.beat);
  packer.Put(1, rsp.poison);
  packer.PutWide(rsp.data);
}

inline LdResult UnpackLdResult(const Bits& bits, unsigned index) {
  Unpacker unpacker(bits, (index + 1) * kLdResultW);
  LdResult result;
  result.rob_id = static_cast<uint8_t>(unpacker.Take(8));
  result.lq     = TakePos(&unpacker, kLqPosW);
  result.data   = unpacker.Take(64);
  result.exc    = TakeExc(&unpacker);
  return result;
}

inline StDone UnpackStDone(const Bits& bits, unsigned index) {
  Unpacker unpacker(bits, (index + 1) * kStDoneW);
  StDone done;
  done.rob_id = static_cast<uint8_t>(unpacker.Take(8));
  done.sq     = TakePos(&unpacker, kSqPosW);
  done.exc    = TakeExc(&unpacker);
  return done;
}

inline OrdDone UnpackOrdDone(const Bits& bits) {
  Unpacker unpacker(bits, kOrdDoneW);
  OrdDone done;
  done.rob_id  = static_cast<uint8_t>(unpacker.Take(8));
  done.sq      = TakePos(&unpacker, kSqPosW);
  done.data    = unpacker.Take(64);
  done.exc     = TakeExc(&unpacker);
  done.refetch = unpacker.Take(1);
  return done;
}

inline Squash UnpackSquash(const Bits& bits) {
  Unpacker unpacker(bits, kSquashW);
  Squash squash;
  squash.rob_id = static_cast<uint8_t>(unpacker.Take(8));
  squash.lq     = TakePos(&unpacker, kLqPosW);
  return squash;
}

inline PtwReq UnpackPtwReq(const Bits& bits) {
  Unpacker unpacker(bits, kPtwReqW);
  PtwReq req;
  req.slot = static_cast<uint8_t>(unpacker.Take(3));
  req.vpn  = unpacker.Take(36);
  req.asid = static_cast<uint16_t>(unpacker.Take(16));
  return req;
}

inline RegRsp UnpackRegRsp(const Bits& bits) {
  Unpacker unpacker(bits, kRegRspW);
  RegRsp rsp;
  rsp.rdata = unpacker.Take(64);
  rsp.error = unpacker.Take(1);
  return rsp;
}

inline HomeReq UnpackHomeReq(const Bits& bits) {
  Unpacker unpacker(bits, kHomeReqW);
  HomeReq req;
  req.msg  = static_cast<uint8_t>(unpacker.Take(3));
  req.line = unpacker.Take(50);
  req.txn  = static_cast<uint8_t>(unpacker.Take(4));
  return req;
}

inline HomeRspo UnpackHomeRspo(const Bits& bits) {
  Unpacker unpacker(bits, kHomeRspoW);
  HomeRspo rsp;
  rsp.msg    = static_cast<uint8_t>(unpacker.Take(3));
  rsp.line   = unpacker.Take(50);
  rsp.tag    = static_cast<uint8_t>(unpacker.Take(8));
  rsp.beat   = unpacker.Take(1);
  rsp.dirty  = unpacker.Take(1);
  rsp.poison = unpacker.Take(1);
  rsp.data   = unpacker.TakeWide();
  return rsp;
}

}  // namespace lgh
