// ----------------------------------------------------------------------------
// lgh_tb_testlib.h
// Helpers shared by the top-level test files
// ----------------------------------------------------------------------------

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_tests.h"

namespace lgh {

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------

constexpr uint64_t kData      = 0x8000'0000ull;      // bare data, VA equals PA
constexpr uint64_t kMapped    = 0x0000'4000'0000ull;  // translated window
constexpr uint64_t kMappedPa  = 0x9000'0000ull;
constexpr uint64_t kSetStride = 4096;  // lines one cache set apart

#ifdef LGH_TB_MINIMAL
constexpr uint64_t kSelected = 0x0;
#else
constexpr uint64_t kSelected = 0xf;
#endif

// FEATURE bits 3:0 are read once per run. An option that is selected but not
// yet built behaves as if its parameter were clear.
extern uint64_t kFeatureBits;
extern bool     kMisalignSplit;

constexpr uint8_t kPermRw  = kPermR | kPermW | kPermA | kPermD;
constexpr uint8_t kPermAll = kPermR | kPermW | kPermX | kPermA | kPermD;

Ctx Bare();
Ctx Supervisor(uint16_t asid = 1);
Ctx Rvwmo(Ctx ctx);

// ----------------------------------------------------------------------------
// Operations and phases
// ----------------------------------------------------------------------------

ProgOp LoadOp(uint64_t va, unsigned size, bool sign = false, int dest = -1);
ProgOp StoreOp(uint64_t va, unsigned size, uint64_t data);
ProgOp FenceOp();
ProgOp FenceOp(uint8_t pred, uint8_t succ);
ProgOp FenceTsoOp();
// FENCE of a random kind: rw,rw, FENCE.TSO, w,r, r,r, w,w or any sets with i and o
ProgOp RandomFence(Random* random);
ProgOp AtomicOp(Kind kind, uint64_t va, unsigned size, uint64_t data, uint8_t amo = 0,
                int dest = -1);
// AMOCAS of 1, 2, 4, 8 or 16 bytes; the high doublewords are used for 16 alone
ProgOp CasOp(uint64_t va, unsigned size, uint64_t compare, uint64_t swap, int dest = -1,
             uint64_t compare_hi = 0, uint64_t swap_hi = 0, int dest_hi = -1);
ProgOp SfenceOp(uint64_t va, bool by_va, uint16_t asid, bool by_asid);
bool   StoreLike(Kind kind);

// Expected physical address and fault of every operation of a phase
void  Resolve(Phase* phase, const PageTables& tables);
Phase MakePhase(const Ctx& ctx, std::vector<ProgOp> ops, const PageTables& tables,
                bool sync = false);

unsigned            RandomSize(Random* random);
uint64_t            RandomValue(Random* random);
std::vector<ProgOp> RandomOps(Random* random, unsigned count, const std::vector<uint64_t>& lines,
                              double store_share, double fence_share);
void                FillLines(Harness* harness, Random* random, uint64_t pa, unsigned lines);

// ----------------------------------------------------------------------------
// Running and reporting
// ----------------------------------------------------------------------------

bool       Finish(TestRun* run, Harness* harness, Report* report, bool ok);
// Prints WP_SLOW of every hart with the load results and adds both sums to
// the measures. Finish calls it when the run read the counters.
void       ReportSlowHits(TestRun* run, Harness* harness);
TestConfig BaseConfig(TestRun* run, unsigned harts);
// Store port choices given on the command line (+store_port1=0,
// +dual_store_rate=0.2), which BaseConfig applies and a test that sets its
// own applies again
void       StorePortArgs(TestRun* run, CoreConfig* core);

// ----------------------------------------------------------------------------
// Store pipes
// ----------------------------------------------------------------------------

// Store port use summed over the harts
struct StorePortUse {
  std::array<uint64_t, kStorePipes> issued{};
  std::array<uint64_t, kStorePipes> data{};
  uint64_t dual        = 0;
  uint64_t older_port0 = 0;
  uint64_t older_port1 = 0;
  uint64_t dual_data   = 0;
  uint64_t directed    = 0;
};

// Store-address issues after which a run must have used port 1, and dual
// issues after which it must have seen both age orders
constexpr uint64_t kPortSample = 64;
constexpr uint64_t kDualSample = 40;

StorePortUse StorePorts(Harness* harness);
// Fails a run of the default build that never used port 1 or saw only one
// age order among many dual issues. Finish calls it for every test, and it
// passes a test that set any port itself.
bool         CheckStorePorts(Harness* harness, Report* report);

// ----------------------------------------------------------------------------
// Random multi-hart TSO runs
// ----------------------------------------------------------------------------

struct Footprint {
  std::vector<Location> locations;
  std::vector<uint64_t> lines;
};

// Lines one set apart, so that more lines than ways compete for one set
Footprint           SameSetFootprint(Random* random, unsigned lines);
std::vector<ProgOp> TsoOps(Random* random, unsigned count, const Footprint& footprint,
                           std::map<uint64_t, uint64_t>* counters, bool atomics);
// With aliases, every hart runs its program through synonyms under several
// ASIDs (AliasedPhases)
bool                RunTso(TestRun* run, unsigned harts, unsigned lines, unsigned count,
                           bool translate, bool atomics, const HomeConfig& home,
                           bool aliases = false);

// ----------------------------------------------------------------------------
// Synonyms and ASID reuse
// ----------------------------------------------------------------------------

// Virtual pages of the physical pages of a footprint. Under every ASID each
// physical page has several virtual pages (synonyms), and under each further
// ASID every virtual page reaches the next physical page.
struct AliasMap {
  std::vector<uint16_t> asids;
  std::map<std::pair<uint16_t, uint64_t>, std::vector<uint64_t>> pages;  // ASID and PA page
};

constexpr unsigned kAliasAsids    = 3;
constexpr unsigned kAliasSynonyms = 2;
constexpr unsigned kAliasPhases   = 6;

AliasMap           MapAliases(PageTables* tables, Random* random, const std::vector<uint64_t>& lines);
// A program of physical addresses cut into phases, each under a random ASID
// of the map, with every access moved to a random synonym of its page. A
// phase starts only when the hart holds nothing uncommitted, so the ASID
// changes as the context rule allows.
std::vector<Phase> AliasedPhases(const AliasMap& map, Random* random, Ctx ctx,
                                 const std::vector<ProgOp>& ops, const PageTables& tables);
HomeConfig          RecallingHome();

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

// CONTROL bits 2:0 follow the built options (prefetcher, predictor, ECC
// scrub), bit 3, which belongs to no option, resets to 1 and bit 4 (fast
// path off) resets to 0
uint64_t               ControlReset();
uint64_t               FeatureReset();
RegAccess              Read(uint8_t address, uint64_t expect, uint64_t mask = ~0ull);
RegAccess              Write(uint8_t address, uint64_t data);
RegAccess              Bad(bool write, uint8_t address);
// An unchecked read whose data goes to a callback
RegAccess              Capture(uint8_t address, std::function<void(uint64_t)> on_data);
// An unchecked read whose data is stored at value
RegAccess              Capture(uint8_t address, uint64_t* value);

// A FENCE that commits late enough for queued register accesses to finish
ProgOp Settle(size_t accesses);
// A phase of register accesses alone, with also run before they are queued
Phase  Registers(Harness* harness, std::vector<RegAccess> accesses,
                 std::function<void()> also = nullptr);
std::vector<RegAccess> RegisterChecks();

// ----------------------------------------------------------------------------
// Error registers and injections
// ----------------------------------------------------------------------------

constexpr uint8_t kRegFeature   = 0x00;
constexpr uint8_t kRegControl   = 0x08;
constexpr uint8_t kRegEccStatus = 0x10;
constexpr uint8_t kRegEccAddr   = 0x18;
constexpr uint8_t kRegEccInject = 0x20;
constexpr uint8_t kRegEccCount  = 0x28;
constexpr uint8_t kRegEccUcount = 0x30;
constexpr uint8_t kRegEccInfo   = 0x38;
constexpr uint8_t kRegEccFlip   = 0x40;

constexpr uint64_t kControlPrefetch = 0x1;
constexpr uint64_t kControlScrub    = 0x4;
constexpr uint64_t kControlFastOff  = 0x10;
constexpr uint64_t kStatusFixed     = 0x1;
constexpr uint64_t kStatusUnfix     = 0x2;
constexpr uint64_t kStatusTag       = 0x4;
constexpr uint64_t kStatusPoison    = 0x8;
constexpr uint64_t kStatusAll       = 0xf;
constexpr uint64_t kInfoMask        = 0xff03;  // array and syndrome, not the way
constexpr unsigned kTagBits         = 44;

enum EccArray : uint64_t {
  kArrayData      = 0,
  kArrayTagUpdate = 1,
  kArrayTagLoad0  = 2,
  kArrayTagLoad1  = 3,
};

bool      EccBuilt();
// Codeword position of a data or tag bit, counted past the Hamming check positions
unsigned  CodePosition(unsigned bit);
uint64_t  DataSyndrome(unsigned bit);
// Syndrome of a flipped check bit, where overall names the overall parity bit
uint64_t  CheckSyndrome(unsigned check, unsigned overall);
// Control with the prefetcher off, so that no install takes an injection
// meant for a directed write
uint64_t  QuietControl();
RegAccess Arm(uint64_t array, uint64_t check_flips = 0);

// A line whose update-pipe tag takes two flipped bits, an uncorrectable error
struct LostLine {
  uint64_t pa;
  uint64_t flips;
  uint64_t syndrome;
};
LostLine PickLost(Random* random, uint64_t pa);
// The logged line address of an uncorrectable tag keeps the stored bits
uint64_t StoredLine(uint64_t pa, uint64_t flips);

// The prefetcher switched off, where a test sets line states by hand
Phase Quiet(Harness* harness);
// Register accesses ahead of the operations, which start only after them
Phase After(Harness* harness, std::vector<RegAccess> accesses, std::vector<ProgOp> ops);

// ----------------------------------------------------------------------------
// Line states and snoops
// ----------------------------------------------------------------------------

// A FwdGetS of a line before the phase, which leaves the line in S where the
// home grants it
Phase Downgrade(Harness* harness, uint64_t line, std::function<void(bool)> granted);

// The first snoop of hart 0 to a line that arrived at or after a cycle, or
// nullptr with a failure
const SnoopRecord* FindSnoop(Harness& harness, Report* report, uint64_t line, uint64_t after);
// The first request of one of the messages for a line at or after a cycle, or
// nullptr
const RequestRecord* FirstRequest(Harness& harness, unsigned hart, uint64_t line,
                                  std::vector<uint8_t> messages, uint64_t after = 0);

// A home slow enough for an Inv to reach the block while its Upgrade waits
TestConfig UpgradeRaceConfig(TestRun* run);
// An Inv of a line while its latest Upgrade is open. The index of that
// Upgrade among the home's requests goes to upgrade, the cycle of the Inv to
// invalidated.
void InvalidateUpgrade(Home& home, uint64_t line, uint64_t cycle, size_t* upgrade,
                       uint64_t* invalidated);

}  // namespace lgh
