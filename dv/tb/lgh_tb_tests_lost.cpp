// ----------------------------------------------------------------------------
// lgh_tb_tests_lost.cpp
// Ways lost to uncorrectable update-pipe tags
// ----------------------------------------------------------------------------

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Timing
// ----------------------------------------------------------------------------

constexpr int kSettle = 150;

// ----------------------------------------------------------------------------
// Phases
// ----------------------------------------------------------------------------

Phase Synced(Phase phase) {
  phase.sync = true;
  return phase;
}

Phase Idle(Harness* harness) { return Synced(MakePhase(Bare(), {FenceOp()}, harness->Tables())); }

Phase Ops(Harness* harness, std::vector<ProgOp> ops) {
  return Synced(MakePhase(Bare(), ops, harness->Tables()));
}

Phase Regs(Harness* harness, std::vector<RegAccess> accesses,
           std::function<void()> also = nullptr) {
  return Synced(Registers(harness, accesses, also));
}

// A late FENCE lets snoops and their logging settle
Phase Wait(Harness* harness, int cycles) {
  ProgOp fence       = FenceOp();
  fence.commit_delay = cycles;
  return Ops(harness, {fence});
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------

struct Tally {
  Harness* harness;
  Report*  report;
  unsigned checks = 0;

  std::function<void()> Irq(bool level, std::string when) {
    return [this, level, when]() {
      checks++;
      if (harness->Irq(0) != level)
        report->Fail(harness->Cycle(), std::string("error interrupt ") + (level ? "low" : "high") +
                                           " " + when);
    };
  }
};

std::vector<MemoryOp> LoadsOf(Harness& harness, unsigned hart, uint64_t pa, size_t phase) {
  std::vector<MemoryOp> loads;
  for (const auto& op : harness.CoreOf(hart).Committed())
    if (op.kind == OpKind::Load && op.address == pa && op.sequence >> 32 == phase)
      loads.push_back(op);
  return loads;
}

void ExpectLoads(Report* report, Harness& harness, unsigned hart, uint64_t pa, size_t phase,
                 uint64_t value, const std::string& what) {
  const auto loads = LoadsOf(harness, hart, pa, phase);
  if (loads.empty())
    report->Fail(harness.Cycle(), "hart " + std::to_string(hart) + " committed no load of " +
                                      Hex(pa) + " " + what);
  for (const auto& load : loads)
    if (load.read_value != value)
      report->Fail(harness.Cycle(), "hart " + std::to_string(hart) + " load of " + Hex(pa) + " " +
                                        what + " returned " + Hex(load.read_value) +
                                        ", expected " + Hex(value));
}


// ----------------------------------------------------------------------------
// Shared start
// ----------------------------------------------------------------------------

// Hart 1 reads the line first, so that hart 0 installs it in S. The install
// takes a two-bit flip in the update pipe's tag copy. With scrubs off, only
// the demand operation that finds the error can invalidate the way.
void SharedStart(Harness* harness, Tally* tally, const LostLine& lost, bool scrub,
                 std::vector<Phase>* first, std::vector<Phase>* second,
                 std::vector<ProgOp> warm = {}) {
  const uint64_t control = scrub ? QuietControl() : QuietControl() & ~kControlScrub;
  first->push_back(Regs(harness, {Write(kRegControl, control)}));
  second->push_back(Idle(harness));

  warm.push_back(FenceOp());
  first->push_back(Ops(harness, warm));
  second->push_back(Ops(harness, {LoadOp(lost.pa, 8), FenceOp()}));

  const uint64_t neighbor = (lost.pa & ~63ull) | ((lost.pa + 8) & 63);
  first->push_back(Synced(After(harness, {Write(kRegEccFlip, lost.flips), Arm(kArrayTagUpdate)},
                                {LoadOp(lost.pa, 8), FenceOp(), LoadOp(neighbor, 8)})));
  second->push_back(Idle(harness));

  first->push_back(Regs(harness,
                        {Read(kRegEccInject, 0, 1), Read(kRegEccStatus, 0, kStatusAll),
                         Read(kRegEccUcount, 0)},
                        tally->Irq(false, "before any operation found the tag")));
  second->push_back(Idle(harness));
}

// Status, count, address and syndrome of the lost way, then the clear
void LossLogged(Harness* harness, Tally* tally, const LostLine& lost, std::vector<Phase>* first,
                std::vector<Phase>* second = nullptr) {
  first->push_back(Regs(harness,
                        {Read(kRegEccStatus, kStatusUnfix | kStatusTag, kStatusAll),
                         Read(kRegEccUcount, 1),
                         Read(kRegEccAddr, StoredLine(lost.pa, lost.flips)),
                         Read(kRegEccInfo, kArrayTagUpdate | lost.syndrome << 8, kInfoMask),
                         Write(kRegEccStatus, kStatusUnfix | kStatusTag)},
                        tally->Irq(true, "after the way was lost")));
  if (second) second->push_back(Idle(harness));

  first->push_back(Regs(harness, {Read(kRegEccStatus, 0, kStatusAll)},
                        tally->Irq(false, "after the status was cleared")));
  if (second) second->push_back(Idle(harness));
}

// ----------------------------------------------------------------------------
// Inv of a lost shared line
// ----------------------------------------------------------------------------

// Message passing over a lost shared line
bool TestLostInv(TestRun* run, bool scrub) {
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.home.lost_lines  = 1;
  config.single_reference = false;
  config.tso_check        = true;
  Harness    harness(config, run->context, &report);
  if (!EccBuilt()) {
    report.Fail(0, "ECC is not built, so no tag error can be injected");
    return Finish(run, &harness, &report, false);
  }
  Random         random(run->seed);
  Tally          tally{&harness, &report};
  const LostLine lost = PickLost(&random, kData + 0x1c0 + 8 * random.Range(0, 7));
  const uint64_t flag = kData + 0x6c0 + 8 * random.Range(0, 7);
  std::printf("  data %s, flag %s, tag flips %s\n", Hex(lost.pa).c_str(), Hex(flag).c_str(),
              Hex(lost.flips).c_str());

  std::vector<Phase> first, second;
  SharedStart(&harness, &tally, lost, scrub, &first, &second);

  // Race of the two stores against the reads
  std::vector<ProgOp> reads;
  for (unsigned round = 0; round < 24; round++) {
    reads.push_back(LoadOp(flag, 8));
    reads.push_back(LoadOp(lost.pa, 8));
  }
  reads.push_back(FenceOp());
  const size_t race = first.size();
  first.push_back(Ops(&harness, reads));
  second.push_back(Ops(&harness, {StoreOp(lost.pa, 8, 1), StoreOp(flag, 8, 1), FenceOp()}));

  // Both stores performed
  const size_t late = first.size();
  first.push_back(Ops(&harness, {LoadOp(flag, 8), LoadOp(lost.pa, 8), FenceOp()}));
  second.push_back(Idle(&harness));

  LossLogged(&harness, &tally, lost, &first, &second);
  harness.CoreOf(0).SetProgram(first);
  harness.CoreOf(1).SetProgram(second);
  bool ok = harness.Run();

  // Flag then data in program order
  bool     flag_seen = false;
  unsigned stale     = 0, fresh = 0;
  for (const auto& op : harness.CoreOf(0).Committed()) {
    if (op.kind != OpKind::Load || op.sequence >> 32 < race) continue;
    if (op.address == flag && op.read_value == 1) flag_seen = true;
    if (op.address != lost.pa || !flag_seen) continue;
    if (op.read_value == 1) fresh++;
    else stale++;
  }
  std::printf("  loads of the data after the flag: %u new, %u old\n", fresh, stale);
  if (stale)
    report.Fail(harness.Cycle(), "hart 0 read the old data " + std::to_string(stale) +
                                     " times after reading the flag set");
  ExpectLoads(&report, harness, 0, flag, late, 1, "after both stores");
  ExpectLoads(&report, harness, 0, lost.pa, late, 1, "after both stores");

  // A Get of hart 0 after the line was taken for the store
  const RequestRecord* taken = FirstRequest(harness, 1, lost.pa >> 6, {kUpgrade, kGetM});
  if (!taken) {
    report.Fail(harness.Cycle(), "hart 1 sent no ownership request for " + Hex(lost.pa));
  } else if (!FirstRequest(harness, 0, lost.pa >> 6, {kGetS, kGetM}, taken->cycle + 1)) {
    report.Fail(harness.Cycle(), "hart 0 sent no Get for " + Hex(lost.pa) +
                                     " after it was invalidated, so it still read its lost way");
  }
  if (tally.checks != 3)
    report.Fail(harness.Cycle(), "interrupt checked " + std::to_string(tally.checks) + " times");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Store to a lost shared line
// ----------------------------------------------------------------------------

// Own store drained into a lost shared line
bool TestLostStore(TestRun* run, bool scrub) {
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.home.lost_lines  = 1;
  config.single_reference = false;
  config.tso_check        = true;
  Harness    harness(config, run->context, &report);
  if (!EccBuilt()) {
    report.Fail(0, "ECC is not built, so no tag error can be injected");
    return Finish(run, &harness, &report, false);
  }
  Random         random(run->seed);
  Tally          tally{&harness, &report};
  const LostLine lost  = PickLost(&random, kData + 0x2c0);
  const uint64_t word  = lost.pa + 8 * random.Range(1, 7);
  const uint64_t value = random.Next() | 1;
  std::printf("  store %s to %s, tag flips %s\n", Hex(value).c_str(), Hex(word).c_str(),
              Hex(lost.flips).c_str());

  std::vector<Phase> first, second;
  SharedStart(&harness, &tally, lost, scrub, &first, &second);

  first.push_back(Ops(&harness, {StoreOp(word, 8, value), FenceOp()}));
  second.push_back(Idle(&harness));

  // Separate phase, so that the loads read the cache and not the store buffer
  const size_t own = first.size();
  first.push_back(Ops(&harness, {LoadOp(word, 8), LoadOp(lost.pa, 8), LoadOp(word, 8), FenceOp()}));
  second.push_back(Idle(&harness));

  const size_t other = first.size();
  first.push_back(Idle(&harness));
  second.push_back(Ops(&harness, {LoadOp(word, 8), FenceOp()}));

  LossLogged(&harness, &tally, lost, &first, &second);
  harness.CoreOf(0).SetProgram(first);
  harness.CoreOf(1).SetProgram(second);
  bool ok = harness.Run();

  ExpectLoads(&report, harness, 0, word, own, value, "after its own store");
  ExpectLoads(&report, harness, 0, lost.pa, own, 0, "beside its own store");
  ExpectLoads(&report, harness, 1, word, other, value, "after hart 0's store");
  if (!FirstRequest(harness, 0, lost.pa >> 6, {kGetM, kUpgrade}))
    report.Fail(harness.Cycle(), "hart 0 sent no ownership request for " + Hex(word));
  if (tally.checks != 3)
    report.Fail(harness.Cycle(), "interrupt checked " + std::to_string(tally.checks) + " times");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Set broadcast
// ----------------------------------------------------------------------------

// Loads of another line of the lost set, held back from commit by an older
// FENCE so that rule 2 does not exempt them, must be squashed by the loss
bool TestLostSetSquash(TestRun* run, bool scrub) {
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.home.lost_lines  = 1;
  config.single_reference = false;
  config.tso_check        = true;
  Harness    harness(config, run->context, &report);
  if (!EccBuilt()) {
    report.Fail(0, "ECC is not built, so no tag error can be injected");
    return Finish(run, &harness, &report, false);
  }
  Random         random(run->seed);
  Tally          tally{&harness, &report};
  const LostLine lost     = PickLost(&random, kData + 0x5c0);
  const uint64_t neighbor = lost.pa + kSetStride * random.Range(1, 6) + 8 * random.Range(0, 7);
  std::printf("  lost line %s, same-set line %s, tag flips %s\n", Hex(lost.pa).c_str(),
              Hex(neighbor).c_str(), Hex(lost.flips).c_str());

  std::vector<Phase> first, second;
  SharedStart(&harness, &tally, lost, scrub, &first, &second, {LoadOp(neighbor, 8)});

  // Store of hart 1 once the loads have their values
  ProgOp held       = FenceOp();
  held.commit_delay = 3 * kSettle;
  ProgOp late       = FenceOp();
  late.commit_delay = kSettle / 3;
  std::vector<ProgOp> reads = {held};
  for (unsigned count = 0; count < 4; count++) {
    ProgOp load      = LoadOp(neighbor, 8);
    load.issue_delay = 0;
    reads.push_back(load);
  }
  reads.push_back(FenceOp());

  // Squashes counted over the phase
  uint64_t before = 0, after = 0;
  first.push_back(Ops(&harness, reads));
  first.back().before = [&]() { before = harness.CoreOf(0).Stats().squashes; };
  second.push_back(Ops(&harness, {late, StoreOp(lost.pa, 8, 1), FenceOp()}));
  first.push_back(Idle(&harness));
  first.back().before = [&]() { after = harness.CoreOf(0).Stats().squashes; };
  second.push_back(Idle(&harness));

  LossLogged(&harness, &tally, lost, &first, &second);
  harness.CoreOf(0).SetProgram(first);
  harness.CoreOf(1).SetProgram(second);
  bool ok = harness.Run();

  std::printf("  squashes while the loads waited: %llu\n",
              static_cast<unsigned long long>(after - before));
  if (after == before)
    report.Fail(harness.Cycle(), "no load of " + Hex(neighbor) + " was squashed when a way of " +
                                     "its set was lost");
  if (tally.checks != 3)
    report.Fail(harness.Cycle(), "interrupt checked " + std::to_string(tally.checks) + " times");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// FwdGetM of a lost dirty line
// ----------------------------------------------------------------------------

// The flips are placed by the scrub that a correctable word asks for, because
// that scrub rewrites the tag of a line that is already dirty.
bool TestLostFwdGetM(TestRun* run) {
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.home.lost_lines  = 1;
  config.single_reference = false;
  Harness    harness(config, run->context, &report);
  if (!EccBuilt()) {
    report.Fail(0, "ECC is not built, so no tag error can be injected");
    return Finish(run, &harness, &report, false);
  }
  Random         random(run->seed);
  Tally          tally{&harness, &report};
  FillLines(&harness, &random, kData, 64);
  Home&          home    = harness.HomeNode();
  const LostLine lost    = PickLost(&random, kData + 0x3c0 + 8 * random.Range(0, 7));
  const uint64_t initial = home.ReadMemory(lost.pa, 8);
  const unsigned bit     = static_cast<unsigned>(random.Range(0, 63));
  std::printf("  line %s, tag flips %s\n", Hex(lost.pa).c_str(), Hex(lost.flips).c_str());

  bool     recalled  = false;
  uint64_t recall_at = 0;
  std::vector<Phase> phases;
  phases.push_back(Synced(Quiet(&harness)));
  phases.push_back(Ops(&harness, {StoreOp(lost.pa, 8, random.Next()), FenceOp()}));

  // Correctable word, so that a load asks for a scrub of the way
  phases.push_back(Synced(After(&harness, {Write(kRegEccFlip, 1ull << bit), Arm(kArrayData)},
                                {StoreOp(lost.pa, 8, random.Next() | 1), FenceOp()})));
  phases.push_back(Synced(After(&harness, {Write(kRegEccFlip, lost.flips), Arm(kArrayTagUpdate)},
                                {LoadOp(lost.pa, 8), FenceOp()})));

  // Scrubs off from here, so that only the FwdGetM finds the tag
  phases.push_back(Regs(&harness,
                        {Read(kRegEccInject, 0, 1), Read(kRegEccUcount, 0),
                         Read(kRegEccStatus, 0, kStatusAll & ~kStatusFixed),
                         Write(kRegControl, QuietControl() & ~kControlScrub),
                         Write(kRegEccStatus, kStatusAll), Write(kRegEccCount, ~0ull),
                         Read(kRegEccStatus, 0, kStatusAll)},
                        tally.Irq(false, "before the FwdGetM")));
  phases.push_back(Regs(&harness, {}, [&]() {
    recall_at = harness.Cycle();
    recalled  = home.Recall(lost.pa >> 6, RecallKind::FwdGetM, harness.Cycle());
  }));
  phases.push_back(Wait(&harness, kSettle));
  LossLogged(&harness, &tally, lost, &phases);

  // Load after the loss
  const size_t after = phases.size();
  phases.push_back(Ops(&harness, {LoadOp(lost.pa, 8), FenceOp()}));
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  if (!recalled) report.Fail(harness.Cycle(), "the home refused the FwdGetM");
  for (const auto& answer : home.DataAnswers())
    if (answer.msg == kSnoopData && answer.line == lost.pa >> 6 && answer.cycle >= recall_at &&
        answer.cycle < recall_at + kSettle)
      report.Fail(answer.cycle,
                  "FwdGetM of the lost line answered with SnoopData, expected SnoopAck");
  ExpectLoads(&report, harness, 0, lost.pa, after, initial, "after the dirty line was lost");
  if (!FirstRequest(harness, 0, lost.pa >> 6, {kGetS, kGetM}, recall_at + 1))
    report.Fail(harness.Cycle(), "hart 0 sent no Get for " + Hex(lost.pa) + " after the loss");
  if (tally.checks != 3)
    report.Fail(harness.Cycle(), "interrupt checked " + std::to_string(tally.checks) + " times");
  return Finish(run, &harness, &report, ok);
}

const TestTable kTable({
    {"lost_tag_inv", [](TestRun* run) { return TestLostInv(run, false); }},
    {"lost_tag_inv_scrub", [](TestRun* run) { return TestLostInv(run, true); }},
    {"lost_tag_store", [](TestRun* run) { return TestLostStore(run, false); }},
    {"lost_tag_store_scrub", [](TestRun* run) { return TestLostStore(run, true); }},
    {"lost_tag_set", [](TestRun* run) { return TestLostSetSquash(run, false); }},
    {"lost_tag_set_scrub", [](TestRun* run) { return TestLostSetSquash(run, true); }},
    {"lost_tag_fwdgetm", TestLostFwdGetM},
});

}  // namespace

}  // namespace lgh
