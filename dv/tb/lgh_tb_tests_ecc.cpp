// ----------------------------------------------------------------------------
// lgh_tb_tests_ecc.cpp
// Error correction, poison and error interrupt tests
// ----------------------------------------------------------------------------

#include <cstdio>
#include <map>
#include <set>
#include <string>

#include "lgh_tb_harness.h"
#include "lgh_tb_testlib.h"

namespace lgh {

namespace {

// ----------------------------------------------------------------------------
// Codes
// ----------------------------------------------------------------------------

constexpr unsigned kIrqDelay = 16;  // cycles from a lost line to the interrupt

uint64_t Info(uint64_t array, uint64_t syndrome) { return array | syndrome << 8; }

// ----------------------------------------------------------------------------
// Phases
// ----------------------------------------------------------------------------

// Loads of the given lines expect a load access fault
Phase Poisoned(Harness* harness, std::vector<ProgOp> ops, const std::set<uint64_t>& lines) {
  Phase phase = MakePhase(Bare(), ops, harness->Tables());
  for (auto& op : phase.ops)
    if (op.kind == Kind::Load && lines.count(op.pa >> 6)) op.expect = {true, kCauseLdAccess, op.va};
  return phase;
}

// Values of the committed loads of one hart at one address
std::vector<uint64_t> LoadValues(Harness& harness, unsigned hart, uint64_t pa) {
  std::vector<uint64_t> values;
  for (const auto& op : harness.CoreOf(hart).Committed())
    if (op.kind == OpKind::Load && op.address == pa) values.push_back(op.read_value);
  return values;
}

void ExpectLoads(Report* report, Harness& harness, unsigned hart, uint64_t pa, size_t count,
                 uint64_t value) {
  const auto values = LoadValues(harness, hart, pa);
  if (values.size() != count)
    report->Fail(harness.Cycle(), "hart " + std::to_string(hart) + " committed " +
                                      std::to_string(values.size()) + " loads of " + Hex(pa) +
                                      ", expected " + std::to_string(count));
  for (uint64_t seen : values)
    if (seen != value)
      report->Fail(harness.Cycle(), "load of " + Hex(pa) + " returned " + Hex(seen) +
                                        ", expected " + Hex(value));
}

unsigned CountRequests(Harness& harness, unsigned hart, uint64_t line, uint8_t msg) {
  unsigned count = 0;
  for (const auto& record : harness.HomeNode().Requests())
    if (record.hart == hart && record.line == line && record.msg == msg) count++;
  return count;
}

const DataAnswer* FindAnswer(Harness& harness, uint64_t line, uint8_t msg) {
  for (const auto& answer : harness.HomeNode().DataAnswers())
    if (answer.line == line && answer.msg == msg) return &answer;
  return nullptr;
}

uint64_t AnswerWord(const DataAnswer& answer, uint64_t pa) {
  uint64_t value = 0;
  for (unsigned byte = 0; byte < 8; byte++)
    value |= static_cast<uint64_t>(answer.data[(pa & 56) + byte]) << (8 * byte);
  return value;
}

void ExpectPoisoned(Report* report, Harness& harness, uint64_t line, uint8_t msg,
                    const std::string& name) {
  const DataAnswer* answer = FindAnswer(harness, line, msg);
  if (!answer) report->Fail(harness.Cycle(), "no " + name + " for " + Hex(line << 6));
  else if (!answer->poison[0] || !answer->poison[1])
    report->Fail(harness.Cycle(), name + " for " + Hex(line << 6) + " without poison on both beats");
}

// ----------------------------------------------------------------------------
// Option not built
// ----------------------------------------------------------------------------

// Every ECC register reads 0 and ignores writes, and the interrupt stays low
bool RunNotBuilt(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  std::vector<RegAccess> accesses;
  for (uint8_t address = kRegEccStatus; address <= kRegEccFlip; address += 8)
    accesses.push_back(Write(address, ~0ull));
  for (uint8_t address = kRegEccStatus; address <= kRegEccFlip; address += 8)
    accesses.push_back(Read(address, 0));
  accesses.push_back(Read(kRegControl, ControlReset()));
  harness.SetCycleHook([&](uint64_t cycle) {
    if (harness.Irq(0)) report.Fail(cycle, "error interrupt raised without ECC");
  });
  harness.CoreOf(0).SetProgram({Registers(&harness, accesses),
                                MakePhase(Bare(), {StoreOp(kData, 8, 1), LoadOp(kData, 8), FenceOp()},
                                          harness.Tables())});
  std::printf("  ECC is not built: checking that its registers read 0\n");
  return Finish(run, &harness, &report, harness.Run());
}

// ----------------------------------------------------------------------------
// Data errors
// ----------------------------------------------------------------------------

// A single-bit error under a load is corrected, logged once and scrubbed
bool TestSingleData(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);

  std::vector<Phase> phases = {Quiet(&harness)};
  for (unsigned round = 0; round < 4; round++) {
    const uint64_t line  = kData + 64 * (3 * round + random.Range(0, 2));
    const uint64_t va    = line + 8 * random.Range(0, 7);
    const bool     check = random.Chance(0.25);
    const unsigned bit   = static_cast<unsigned>(random.Range(0, check ? 7 : 63));
    const uint64_t syndrome = check ? CheckSyndrome(bit, 7) : DataSyndrome(bit);

    // Own the line, then place the error with a store hit
    phases.push_back(MakePhase(Bare(), {StoreOp(va, 8, random.Next()), FenceOp()}, harness.Tables()));
    phases.push_back(After(&harness,
                           {Write(kRegEccFlip, check ? 0 : 1ull << bit),
                            Arm(kArrayData, check ? 1ull << bit : 0)},
                           {StoreOp(va, 8, random.Next()), FenceOp()}));
    phases.push_back(Registers(&harness, {Read(kRegEccInject, 0, 1), Read(kRegEccCount, 0)}));

    // First read corrects, second read finds the word clean
    phases.push_back(MakePhase(Bare(), {LoadOp(va, 8), LoadOp(va, 4, true), FenceOp()}, harness.Tables()));
    phases.push_back(Registers(&harness, {Read(kRegEccStatus, kStatusFixed, 0xf),
                                          Read(kRegEccCount, 1),
                                          Read(kRegEccUcount, 0),
                                          Read(kRegEccAddr, va & ~7ull),
                                          Read(kRegEccInfo, Info(kArrayData, syndrome), kInfoMask)}));
    phases.push_back(MakePhase(Bare(), {LoadOp(va, 8), LoadOp(va + 4, 4), FenceOp()}, harness.Tables()));
    phases.push_back(Registers(&harness, {Read(kRegEccCount, 1),
                                          Read(kRegEccStatus, kStatusFixed, 0xf),
                                          Write(kRegEccStatus, 0xf),
                                          Write(kRegEccCount, ~0ull),
                                          Read(kRegEccStatus, 0),
                                          Read(kRegEccCount, 0)}));
  }
  harness.CoreOf(0).SetProgram(phases);
  return Finish(run, &harness, &report, harness.Run());
}

// A double-bit error in a clean line drops the line and refetches it, in E
// on hart 0 alone and in S shared with hart 1
bool TestDoubleClean(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config       = BaseConfig(run, 2);
  config.single_reference = false;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t exclusive = kData + 0x400;
  const uint64_t shared    = kData + 0x800;
  const unsigned low       = static_cast<unsigned>(random.Range(0, 31));
  const uint64_t flips     = 1ull << low | 1ull << (low + random.Range(1, 32));

  ProgOp wait       = FenceOp();
  wait.commit_delay = 400;
  harness.CoreOf(1).SetProgram(
      {MakePhase(Bare(), {LoadOp(shared, 8), FenceOp()}, harness.Tables())});
  harness.CoreOf(0).SetProgram(
      {Quiet(&harness),
       MakePhase(Bare(), {wait}, harness.Tables()),
       After(&harness, {Write(kRegEccFlip, flips), Arm(kArrayData, 0)},
             {LoadOp(exclusive, 8), FenceOp()}),
       MakePhase(Bare(), {LoadOp(exclusive, 8), FenceOp()}, harness.Tables()),
       Registers(&harness, {Read(kRegEccStatus, kStatusUnfix, kStatusUnfix | kStatusFixed),
                            Read(kRegEccUcount, 1), Read(kRegEccAddr, exclusive)}),
       After(&harness, {Write(kRegEccFlip, flips), Arm(kArrayData, 0)},
             {LoadOp(shared, 8), FenceOp()}),
       MakePhase(Bare(), {LoadOp(shared, 8), FenceOp()}, harness.Tables()),
       Registers(&harness, {Read(kRegEccUcount, 2), Read(kRegEccCount, 0),
                            Read(kRegEccAddr, exclusive)})});
  bool ok = harness.Run();

  Home& home = harness.HomeNode();
  ExpectLoads(&report, harness, 0, exclusive, 2, home.ReadMemory(exclusive, 8));
  ExpectLoads(&report, harness, 0, shared, 2, home.ReadMemory(shared, 8));
  ExpectLoads(&report, harness, 1, shared, 1, home.ReadMemory(shared, 8));
  const struct {
    uint64_t    line;
    uint8_t     put;
    const char* name;
  } cases[] = {{exclusive >> 6, kPutE, "E"}, {shared >> 6, kPutS, "S"}};
  for (const auto& item : cases) {
    const unsigned gets = CountRequests(harness, 0, item.line, kGetS);
    const unsigned puts = CountRequests(harness, 0, item.line, item.put);
    std::printf("  %s line %s: %u GetS, %u Put\n", item.name, Hex(item.line << 6).c_str(), gets, puts);
    if (gets != 2 || puts != 1)
      report.Fail(harness.Cycle(), std::string("line in ") + item.name + " was not dropped with " +
                                       "its Put and fetched again (" + std::to_string(gets) +
                                       " GetS, " + std::to_string(puts) + " Put)");
  }
  return Finish(run, &harness, &report, ok);
}

// A double-bit error in a dirty line poisons it: loads fault, and the snoop
// answer and the writeback carry the poison
bool TestDoubleDirty(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config       = BaseConfig(run, 1);
  config.single_reference = false;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  for (unsigned way = 1; way <= 12; way++) FillLines(&harness, &random, kData + 0x200 + way * kSetStride, 1);
  const uint64_t snooped  = kData + 0x100 + 8 * random.Range(0, 7);
  const uint64_t evicted  = kData + 0x200 + 8 * random.Range(0, 7);
  const uint64_t neighbor = (snooped & ~63ull) + ((snooped + 8) & 63);
  const uint64_t flips    = 3ull << random.Range(0, 62);
  Home&          home     = harness.HomeNode();
  home.AllowPoison(snooped >> 6);
  home.AllowPoison(evicted >> 6);

  std::vector<ProgOp> fill;
  for (unsigned way = 1; way <= 12; way++) fill.push_back(LoadOp(kData + 0x200 + way * kSetStride, 8));
  fill.push_back(FenceOp());
  bool recalled = false;
  harness.CoreOf(0).SetProgram(
      {Quiet(&harness),
       MakePhase(Bare(), {StoreOp(snooped, 8, 0x1111), StoreOp(evicted, 8, 0x2222), FenceOp()},
                 harness.Tables()),
       After(&harness, {Write(kRegEccFlip, flips), Arm(kArrayData, 0)},
             {StoreOp(snooped, 8, 0x3333), FenceOp()}),
       Poisoned(&harness, {LoadOp(snooped, 8), FenceOp()}, {snooped >> 6}),
       Registers(&harness, {Read(kRegEccStatus, kStatusUnfix | kStatusPoison, 0xf),
                            Read(kRegEccUcount, 1), Read(kRegEccAddr, snooped & ~7ull)}),
       Poisoned(&harness, {LoadOp(neighbor, 8), LoadOp(snooped, 4), FenceOp()}, {snooped >> 6}),
       Registers(&harness, {},
                 [&]() { recalled = home.Recall(snooped >> 6, RecallKind::FwdGetM, harness.Cycle()); }),
       After(&harness, {Write(kRegEccFlip, flips), Arm(kArrayData, 0)},
             {StoreOp(evicted, 8, 0x4444), FenceOp()}),
       MakePhase(Bare(), fill, harness.Tables()),
       Registers(&harness, {Read(kRegEccUcount, 3), Read(kRegEccAddr, snooped & ~7ull)})});
  bool ok = harness.Run();

  if (!recalled) report.Fail(harness.Cycle(), "the home refused the FwdGetM of the poisoned line");
  ExpectPoisoned(&report, harness, snooped >> 6, kSnoopData, "SnoopData");
  ExpectPoisoned(&report, harness, evicted >> 6, kWbData, "WbData");
  for (unsigned way = 1; way <= 12; way++) {
    const uint64_t pa = kData + 0x200 + way * kSetStride;
    ExpectLoads(&report, harness, 0, pa, 1, home.ReadMemory(pa, 8));
  }
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Tag errors
// ----------------------------------------------------------------------------

// A flipped tag bit in the update pipe's copy of an M line: FwdGetM still
// finds the line and answers with the dirty data (review case S4), and a
// store drain still hits, sends no GetM and has the tag scrubbed
bool TestTagUpdate(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t va      = kData + 0x140 + 8 * random.Range(0, 7);
  const uint64_t drained = kData + 0x2c0 + 8 * random.Range(0, 7);
  const uint64_t value   = random.Next();
  const unsigned bits[2] = {static_cast<unsigned>(random.Range(0, kTagBits - 1)),
                            static_cast<unsigned>(random.Range(0, kTagBits - 1))};
  Home&          home    = harness.HomeNode();
  bool           recalled = false;

  // The snoop's scrub finds the way invalid and logs nothing, so only the
  // drain's scrub is logged
  harness.CoreOf(0).SetProgram(
      {Quiet(&harness),
       After(&harness, {Write(kRegEccFlip, 1ull << bits[0]), Arm(kArrayTagUpdate, 0)},
             {StoreOp(va, 8, value), FenceOp()}),
       Registers(&harness, {Read(kRegEccInject, 0, 1)},
                 [&]() { recalled = home.Recall(va >> 6, RecallKind::FwdGetM, harness.Cycle()); }),
       MakePhase(Bare(), {LoadOp(va, 8), FenceOp()}, harness.Tables()),
       After(&harness, {Write(kRegEccFlip, 1ull << bits[1]), Arm(kArrayTagUpdate, 0)},
             {StoreOp(drained, 8, random.Next()), FenceOp()}),
       MakePhase(Bare(), {StoreOp(drained, 4, random.Next()), FenceOp(), LoadOp(drained, 8)},
                 harness.Tables()),
       Registers(&harness, {Read(kRegEccStatus, kStatusFixed, 0xf), Read(kRegEccCount, 1),
                            Read(kRegEccUcount, 0), Read(kRegEccAddr, drained & ~63ull),
                            Read(kRegEccInfo, Info(kArrayTagUpdate, DataSyndrome(bits[1])),
                                 kInfoMask)})});
  bool ok = harness.Run();

  if (!recalled) report.Fail(harness.Cycle(), "the home refused the FwdGetM");
  const DataAnswer* answer = FindAnswer(harness, va >> 6, kSnoopData);
  if (!answer) {
    report.Fail(harness.Cycle(), "FwdGetM of the M line was not answered with SnoopData");
  } else {
    if (!answer->dirty) report.Fail(harness.Cycle(), "SnoopData of the M line is not dirty");
    if (AnswerWord(*answer, va) != value)
      report.Fail(harness.Cycle(), "SnoopData carries " + Hex(AnswerWord(*answer, va)) +
                                       " at " + Hex(va) + ", expected the store " + Hex(value));
  }
  const unsigned owns = CountRequests(harness, 0, drained >> 6, kGetM);
  if (owns != 1)
    report.Fail(harness.Cycle(), std::to_string(owns) + " GetM sent for " + Hex(drained) +
                                     ", which was held in M after the first");
  return Finish(run, &harness, &report, ok);
}

// A flipped tag bit in a load pipe's copy: loads in both pipes still hit
// and send no Get for the line
bool TestTagLoad(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config        = BaseConfig(run, 1);
  config.core.issue_chance = 1.0;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t lines[2] = {kData + 0x240, kData + 0x380};

  std::vector<Phase> phases = {Quiet(&harness)};
  for (unsigned copy = 0; copy < 2; copy++) {
    const unsigned bit = static_cast<unsigned>(random.Range(0, kTagBits - 1));
    phases.push_back(After(&harness,
                           {Write(kRegEccFlip, 1ull << bit), Arm(kArrayTagLoad0 + copy, 0)},
                           {LoadOp(lines[copy], 8), FenceOp()}));
    std::vector<ProgOp> hits;
    for (unsigned i = 0; i < 24; i++) hits.push_back(LoadOp(lines[copy] + 8 * (i % 8), 8));
    hits.push_back(FenceOp());
    phases.push_back(MakePhase(Bare(), hits, harness.Tables()));
    phases.push_back(Registers(&harness, {Read(kRegEccInject, 0, 1),
                                          Read(kRegEccCount, copy + 1),
                                          Read(kRegEccUcount, 0)}));
  }
  harness.CoreOf(0).SetProgram(phases);
  bool ok = harness.Run();

  for (uint64_t line : lines) {
    const unsigned gets = CountRequests(harness, 0, line >> 6, kGetS);
    if (gets != 1)
      report.Fail(harness.Cycle(), std::to_string(gets) + " GetS sent for " + Hex(line) +
                                       ", which was held after the first");
  }
  return Finish(run, &harness, &report, ok);
}

// Two flipped bits in load pipe 0's copy of a tag, an uncorrectable error
// that the pipe's load reports and the scrub logs. First the load's own way,
// which it then fails to hit and parks without a Get, then another valid way
// of the set of a hit. The tags of the update pipe's copy stay clean, so the
// scrub rewrites the three copies and no way is lost.
bool TestTagDouble(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config        = BaseConfig(run, 1);
  config.core.issue_chance = 1.0;  // a load alone in its phase takes pipe 0
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t own     = kData + 0x240 + 8 * random.Range(0, 7);
  const uint64_t hit     = kData + 0x380 + 8 * random.Range(0, 7);
  const uint64_t other   = (hit & ~63ull) + kSetStride + 8 * random.Range(0, 7);
  const uint64_t flips   = 1ull << 5 | 1ull << 30;
  const uint64_t info    = Info(kArrayTagLoad0, CodePosition(5) ^ CodePosition(30));
  const uint64_t control = QuietControl();
  FillLines(&harness, &random, other & ~63ull, 1);

  unsigned checks = 0;
  auto     irq    = [&](bool level, const char* when) {
    return [&harness, &report, &checks, level, when]() {
      checks++;
      if (harness.Irq(0) != level)
        report.Fail(harness.Cycle(), std::string("error interrupt ") + (level ? "low" : "high") +
                                         " " + when);
    };
  };
  const std::vector<RegAccess> logged = {Read(kRegEccStatus, kStatusUnfix, kStatusAll),
                                         Read(kRegEccUcount, 1), Read(kRegEccCount, 0),
                                         Read(kRegEccInfo, info, kInfoMask)};

  // The scrub asked for by a hit runs after the load completes
  ProgOp scrubbed       = FenceOp();
  scrubbed.commit_delay = 200;

  harness.CoreOf(0).SetProgram(
      {Quiet(&harness),

       // Own way
       Registers(&harness, {Write(kRegEccFlip, flips), Arm(kArrayTagLoad0)}),
       MakePhase(Bare(), {LoadOp(own, 8), FenceOp()}, harness.Tables()),
       Registers(&harness, {Read(kRegEccInject, 0, 1), Read(kRegEccStatus, 0)}),
       MakePhase(Bare(), {LoadOp(own, 8), scrubbed}, harness.Tables()),
       Registers(&harness, logged),
       Registers(&harness, {Write(kRegControl, control & ~8ull)},
                 irq(true, "after an uncorrectable tag error in a load pipe's copy")),
       Registers(&harness, {Write(kRegControl, control)}, irq(false, "with CONTROL bit 3 clear")),
       Registers(&harness,
                 {Write(kRegEccStatus, kStatusAll), Write(kRegEccCount, ~0ull),
                  Write(kRegEccUcount, ~0ull), Read(kRegEccStatus, 0)},
                 irq(true, "with CONTROL bit 3 set again")),

       // Another way of the set of a hit
       MakePhase(Bare(), {LoadOp(hit, 8), FenceOp()}, harness.Tables()),
       Registers(&harness, {Write(kRegEccFlip, flips), Arm(kArrayTagLoad0)},
                 irq(false, "after ECC_STATUS was cleared")),
       MakePhase(Bare(), {LoadOp(other, 8), FenceOp()}, harness.Tables()),
       Registers(&harness, {Read(kRegEccInject, 0, 1), Read(kRegEccStatus, 0)}),
       MakePhase(Bare(), {LoadOp(hit, 8), scrubbed}, harness.Tables()),
       Registers(&harness, logged),
       Registers(&harness, {}, irq(true, "after an uncorrectable tag error in another way")),
       MakePhase(Bare(), {LoadOp(other, 8), LoadOp(hit, 8), LoadOp(own, 8), FenceOp()},
                 harness.Tables())});
  bool ok = harness.Run();

  Home& home = harness.HomeNode();
  ExpectLoads(&report, harness, 0, own, 3, home.ReadMemory(own, 8));
  ExpectLoads(&report, harness, 0, hit, 3, home.ReadMemory(hit, 8));
  ExpectLoads(&report, harness, 0, other, 2, home.ReadMemory(other, 8));
  for (uint64_t line : {own >> 6, hit >> 6, other >> 6}) {
    const unsigned gets = CountRequests(harness, 0, line, kGetS);
    if (gets != 1)
      report.Fail(harness.Cycle(), std::to_string(gets) + " GetS sent for " + Hex(line << 6) +
                                       ", which stayed valid after the first");
  }
  if (checks != 5)
    report.Fail(harness.Cycle(), "interrupt checked " + std::to_string(checks) + " times");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Poison from the home
// ----------------------------------------------------------------------------

// A poisoned fill, on either beat, faults every load that reads the array and
// is passed on with the snoop answer; a clean refetch clears it
bool TestPoisonFill(TestRun* run) {
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t both = kData + 0x400;
  const uint64_t high = kData + 0x600;
  Home&          home = harness.HomeNode();
  home.PoisonLine(both >> 6, 3);
  home.PoisonLine(high >> 6, 2);
  bool recalled[3] = {};

  std::vector<ProgOp> poisoned;
  for (unsigned word = 0; word < 8; word += 3) {
    poisoned.push_back(LoadOp(both + 8 * word, 8));
    poisoned.push_back(LoadOp(high + 8 * word, 4));
  }
  poisoned.push_back(FenceOp());
  const std::vector<RegAccess> logged =
      EccBuilt() ? std::vector<RegAccess>{Read(kRegEccStatus, kStatusPoison, 0xf),
                                          Read(kRegEccAddr, both),
                                          Read(kRegEccCount, 0), Read(kRegEccUcount, 0)}
                 : std::vector<RegAccess>{Read(kRegEccStatus, 0), Read(kRegEccAddr, 0)};
  harness.CoreOf(0).SetProgram(
      {Quiet(&harness),
       Poisoned(&harness, {LoadOp(both, 8), FenceOp()}, {both >> 6}),
       Poisoned(&harness, poisoned, {both >> 6, high >> 6}),
       Registers(&harness, logged,
                 [&]() {
                   recalled[0] = home.Recall(both >> 6, RecallKind::FwdGetS, harness.Cycle());
                   recalled[1] = home.Recall(high >> 6, RecallKind::FwdGetM, harness.Cycle());
                 }),
       Registers(&harness, {},
                 [&]() {
                   home.PoisonLine(both >> 6, 0);
                   home.PoisonLine(high >> 6, 0);
                   recalled[2] = home.Recall(both >> 6, RecallKind::InvSharers, harness.Cycle());
                 }),
       MakePhase(Bare(), {LoadOp(both, 8), LoadOp(high + 8, 8), LoadOp(high + 40, 2), FenceOp()},
                 harness.Tables())});
  bool ok = harness.Run();

  for (bool done : recalled)
    if (!done) report.Fail(harness.Cycle(), "the home refused a recall of a poisoned line");
  ExpectPoisoned(&report, harness, both >> 6, kSnoopData, "SnoopData after FwdGetS");
  ExpectPoisoned(&report, harness, high >> 6, kSnoopData, "SnoopData after FwdGetM");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Interrupt
// ----------------------------------------------------------------------------

bool TestIrq(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config = BaseConfig(run, 1);
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t line    = kData + 0x500;
  const uint64_t control = QuietControl();
  unsigned       checks  = 0;
  auto expect = [&](bool level, const char* when) {
    return [&harness, &report, &checks, level, when]() {
      checks++;
      if (harness.Irq(0) != level)
        report.Fail(harness.Cycle(), std::string("error interrupt ") + (level ? "low" : "high") +
                                         " " + when);
    };
  };

  harness.CoreOf(0).SetProgram(
      {Registers(&harness, {Write(kRegControl, control)}),
       After(&harness, {Write(kRegEccFlip, 0x81), Arm(kArrayData, 0)}, {LoadOp(line, 8), FenceOp()}),
       MakePhase(Bare(), {LoadOp(line, 8), FenceOp()}, harness.Tables()),
       Registers(&harness, {Read(kRegEccStatus, kStatusUnfix, kStatusUnfix),
                            Write(kRegControl, control & ~8ull)},
                 expect(true, "after an uncorrectable error")),
       Registers(&harness, {Write(kRegControl, control)}, expect(false, "while masked")),
       Registers(&harness, {Write(kRegEccStatus, kStatusUnfix | kStatusTag),
                            Read(kRegEccStatus, 0, kStatusUnfix | kStatusTag)},
                 expect(true, "after unmasking")),
       Registers(&harness, {Read(kRegEccUcount, 1)}, expect(false, "after the clear"))});
  bool ok = harness.Run();
  if (checks != 4) report.Fail(harness.Cycle(), "interrupt checked " + std::to_string(checks) + " times");
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Random injections
// ----------------------------------------------------------------------------

// Single-bit errors in every array under multi-hart TSO traffic
bool TestRandomInjections(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config       = BaseConfig(run, 3);
  config.single_reference = false;
  config.tso_check        = true;
  config.home             = RecallingHome();
  config.max_cycles       = 400000;
  config.slow_hits        = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Footprint  footprint = SameSetFootprint(&random, 10);
  harness.HomeNode().AddRecallLines(footprint.lines);

  std::map<uint64_t, uint64_t> counters;
  uint64_t corrected = 0, injections = 0;
  bool     stopped   = false;
  for (unsigned hart = 0; hart < 3; hart++) {
    std::vector<Phase> phases = {
        MakePhase(Bare(), TsoOps(&random, static_cast<unsigned>(900 * run->scale), footprint,
                                 &counters, false),
                  harness.Tables())};
    if (hart == 0)
      phases.push_back(Registers(&harness, {Write(kRegEccInject, 0),
                                            Read(kRegEccUcount, 0),
                                            Read(kRegEccStatus, 0, kStatusUnfix | kStatusTag),
                                            Capture(kRegEccCount, &corrected)},
                                 [&]() { stopped = true; }));
    harness.CoreOf(hart).SetProgram(phases);
  }
  harness.SetCycleHook([&](uint64_t cycle) {
    for (unsigned hart = 0; hart < 3; hart++)
      if (harness.Irq(hart)) report.Fail(cycle, "error interrupt after a single-bit error");
    if (stopped || cycle % 97 != 0) return;
    const uint64_t array = random.Range(0, 3);
    const bool     check = random.Chance(0.2);
    uint64_t       flip  = 0, check_flip = 0;
    if (check) check_flip = 1ull << random.Range(0, array == kArrayData ? 7 : 6);
    else flip = 1ull << random.Range(0, array == kArrayData ? 63 : kTagBits - 1);
    harness.QueueRegister(Write(kRegEccFlip, flip));
    harness.QueueRegister(Arm(array, check_flip));
    injections++;
  });
  bool ok = harness.Run();
  std::printf("  %llu injections armed, %llu errors corrected\n",
              static_cast<unsigned long long>(injections), static_cast<unsigned long long>(corrected));
  if (corrected == 0) report.Fail(harness.Cycle(), "no injected error was ever found and corrected");
  run->measures.push_back("ecc_random_corrected " + std::to_string(corrected));
  return Finish(run, &harness, &report, ok);
}

// ----------------------------------------------------------------------------
// Ways lost to uncorrectable tags
// ----------------------------------------------------------------------------

// Arms one uncorrectable tag error, two flips among the 44 tag bits and the
// 7 check bits
void ArmDoubleTag(Harness* harness, Random* random, uint64_t array) {
  const unsigned first  = static_cast<unsigned>(random->Range(0, kTagBits + 6));
  unsigned       second = static_cast<unsigned>(random->Range(0, kTagBits + 5));
  if (second >= first) second++;
  uint64_t flips = 0, checks = 0;
  for (unsigned position : {first, second}) {
    if (position < kTagBits) flips |= 1ull << position;
    else checks |= 1ull << (position - kTagBits);
  }
  harness->QueueRegister(Write(kRegEccFlip, flips));
  harness->QueueRegister(Arm(array, checks));
}

// Two check bits of the update pipe's tag copy flip on the install of one
// line. A snoop to another line of the set then finds the tag, and the scrub
// drops the way, which squashes the executed load of the lost line. Its
// replay fetches the line again from a home that still records it as held.
bool TestTagLost(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config      = BaseConfig(run, 1);
  config.home.lost_lines = 1;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t lost     = kData + 0x300 + 8 * random.Range(0, 7);
  const uint64_t neighbor = (lost & ~63ull) + kSetStride * random.Range(1, 6);
  const uint64_t older    = kData + 0x580;
  const unsigned low      = static_cast<unsigned>(random.Range(0, 5));
  const uint64_t checks   = 1ull << low | 1ull << random.Range(low + 1, 6);
  FillLines(&harness, &random, neighbor & ~63ull, 1);
  Home& home = harness.HomeNode();
  Core& core = harness.CoreOf(0);

  // The older load stays uncommitted, so the lost line's load is not exempt
  constexpr size_t kSquashPhase = 4;
  ProgOp held       = LoadOp(older, 8);
  held.commit_delay = 300;
  uint64_t ucount = 0, snooped = 0;
  bool     irq    = false;
  core.SetProgram(
      {Quiet(&harness),
       MakePhase(Bare(), {LoadOp(older, 8), LoadOp(neighbor, 8), FenceOp()}, harness.Tables()),
       After(&harness, {Write(kRegEccFlip, 0), Arm(kArrayTagUpdate, checks)},
             {LoadOp(lost, 8), FenceOp()}),
       Registers(&harness, {Read(kRegEccInject, 0, 1), Read(kRegEccStatus, 0)}),
       MakePhase(Bare(), {held, LoadOp(lost, 8), LoadOp(lost ^ 8, 8), FenceOp()}, harness.Tables()),
       Registers(&harness,
                 {Read(kRegEccStatus, kStatusUnfix | kStatusTag, 0xf),
                  Read(kRegEccAddr, lost & ~63ull),
                  Read(kRegEccInfo, Info(kArrayTagUpdate, checks & 0x3f), kInfoMask),
                  Capture(kRegEccUcount, &ucount)},
                 [&]() { irq = harness.Irq(0); }),
       MakePhase(Bare(), {LoadOp(lost, 8), LoadOp(neighbor, 8), FenceOp()}, harness.Tables())});

  // Snoop the neighbor once the lost line's load has its value
  harness.SetCycleHook([&](uint64_t cycle) {
    if (snooped || core.PhaseIndex() != kSquashPhase) return;
    const auto timing = core.LoadTimings().find({kSquashPhase, 1});
    if (timing == core.LoadTimings().end() || timing->second.result == 0) return;
    const RecallKind kind = home.LineOwned(neighbor >> 6) ? RecallKind::FwdGetS
                                                          : RecallKind::InvSharers;
    if (!home.Recall(neighbor >> 6, kind, cycle)) return;
    snooped = cycle;
    core.LineLost(lost >> 6, cycle);
  });
  bool ok = harness.Run();

  const auto& squashes = core.SquashCycles();
  const auto  named    = squashes.find({kSquashPhase, 1});
  if (!snooped) report.Fail(harness.Cycle(), "the neighbor line was never snooped");
  else if (named == squashes.end())
    report.Fail(harness.Cycle(), "the load of the lost line " + Hex(lost) + " was never squashed");
  else
    std::printf("  squash %llu cycles after the snoop of %s was sent\n",
                static_cast<unsigned long long>(named->second - snooped),
                Hex(neighbor & ~63ull).c_str());
  if (squashes.count({kSquashPhase, 0}))
    report.Fail(harness.Cycle(), "squash named the load of " + Hex(older) + ", outside the set");
  if (ucount == 0) report.Fail(harness.Cycle(), "ECC_UCOUNT did not count the lost way");
  if (!irq) report.Fail(harness.Cycle(), "error interrupt low after the lost way");
  const unsigned gets = CountRequests(harness, 0, lost >> 6, kGetS);
  if (gets < 2)
    report.Fail(harness.Cycle(), "the lost line " + Hex(lost & ~63ull) + " was fetched " +
                                     std::to_string(gets) + " times, expected again after the loss");
  return Finish(run, &harness, &report, ok);
}

// A way lost in the set of a reserved line clears the reservation, so an SC
// that would have succeeded fails. The first LR and SC pair, with the same
// timing and no loss, shows that the SC can succeed.
bool TestTagLostLr(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  Report     report;
  TestConfig config      = BaseConfig(run, 1);
  config.home.lost_lines = 1;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  FillLines(&harness, &random, kData, 64);
  const uint64_t reserved = kData + 0x1c0 + 8 * random.Range(0, 7);
  const uint64_t lost     = (reserved & ~63ull) + kSetStride;
  const uint64_t neighbor = (reserved & ~63ull) + 2 * kSetStride;
  const unsigned low      = static_cast<unsigned>(random.Range(0, 5));
  const uint64_t checks   = 1ull << low | 1ull << random.Range(low + 1, 6);
  FillLines(&harness, &random, lost & ~63ull, 1);
  FillLines(&harness, &random, neighbor & ~63ull, 1);
  Home& home = harness.HomeNode();
  Core& core = harness.CoreOf(0);

  // Every update-pipe operation on the set finds a lost way, the LR's own
  // included, so the line that takes the injection is installed only after
  // the second LR has opened its reservation
  constexpr size_t kLossPhase = 4;
  auto pair = [&](bool lose) {
    ProgOp sc       = AtomicOp(Kind::Sc, reserved, 8, random.Next());
    sc.commit_delay = 300;
    std::vector<ProgOp> ops = {AtomicOp(Kind::Lr, reserved, 8, 0)};
    if (lose) {
      ProgOp install      = LoadOp(lost, 8);
      install.issue_delay = 100;
      ops.push_back(install);
    }
    ops.insert(ops.end(), {sc, LoadOp(reserved, 8), FenceOp()});
    return MakePhase(Bare(), ops, harness.Tables());
  };
  core.SetProgram(
      {Quiet(&harness),
       MakePhase(Bare(), {LoadOp(neighbor, 8), LoadOp(reserved, 8), FenceOp()}, harness.Tables()),
       pair(false),
       Registers(&harness, {Write(kRegEccFlip, 0), Arm(kArrayTagUpdate, checks)}),
       pair(true),
       Registers(&harness, {Read(kRegEccInject, 0, 1),
                            Read(kRegEccStatus, kStatusUnfix | kStatusTag, 0xf)})});

  // Snoop the neighbor once the second LR has completed and the line with the
  // injected tag is installed
  uint64_t snooped = 0;
  harness.SetCycleHook([&](uint64_t cycle) {
    if (snooped || core.PhaseIndex() != kLossPhase) return;
    if (!core.CommitCycles().count({kLossPhase, 0}) || !core.CommitCycles().count({kLossPhase, 1}))
      return;
    const RecallKind kind = home.LineOwned(neighbor >> 6) ? RecallKind::FwdGetS
                                                          : RecallKind::InvSharers;
    if (home.Recall(neighbor >> 6, kind, cycle)) snooped = cycle;
  });
  bool ok = harness.Run();

  std::vector<bool> results;
  for (const auto& op : core.Committed())
    if (op.kind == OpKind::Sc) results.push_back(op.sc_success);
  if (!snooped) report.Fail(harness.Cycle(), "the neighbor line was never snooped");
  if (results.size() != 2) {
    report.Fail(harness.Cycle(), std::to_string(results.size()) + " SCs completed, expected 2");
  } else {
    if (!results[0]) report.Fail(harness.Cycle(), "the SC without a lost way failed");
    if (results[1]) report.Fail(harness.Cycle(), "the SC after a way of its set was lost succeeded");
  }
  const auto cycles  = core.CommitCycles();
  const auto sc_done = cycles.find({kLossPhase, 2});
  for (const auto& record : home.SnoopRecords())
    if (record.line == reserved >> 6 && sc_done != cycles.end() && record.arrived < sc_done->second)
      report.Fail(harness.Cycle(), "the reserved line itself was snooped before the SC");
  return Finish(run, &harness, &report, ok);
}

// Uncorrectable tag errors under multi-hart TSO traffic on one set. Hart 0
// takes the injections and only loads, so every way it loses holds a clean
// line and no store is lost.
bool TestTagLostTso(TestRun* run) {
  if (!EccBuilt()) return RunNotBuilt(run);
  constexpr unsigned kHarts = 4;
  Report     report;
  TestConfig config       = BaseConfig(run, kHarts);
  config.single_reference = false;
  config.tso_check        = true;
  config.home             = RecallingHome();
  config.home.lost_lines  = 1;
  config.core.flush_rate  = 0.01;
  config.max_cycles       = 400000;
  config.slow_hits        = true;
  Harness    harness(config, run->context, &report);
  Random     random(run->seed);
  Footprint  footprint = SameSetFootprint(&random, 10);
  harness.HomeNode().AddRecallLines(footprint.lines);

  std::map<uint64_t, uint64_t> counters, unused;
  std::vector<ProgOp>          loads;
  for (const auto& op : TsoOps(&random, static_cast<unsigned>(1200 * run->scale), footprint,
                               &unused, false))
    if (op.kind == Kind::Load || op.kind == Kind::Fence) loads.push_back(op);

  uint64_t ucount = 0, status = 0, injections = 0, first_lost = 0;
  bool     stopped = false;
  harness.CoreOf(0).SetProgram(
      {Quiet(&harness),
       MakePhase(Bare(), loads, harness.Tables()),
       Registers(&harness, {Write(kRegEccInject, 0), Capture(kRegEccUcount, &ucount),
                            Capture(kRegEccStatus, &status)},
                 [&]() { stopped = true; })});
  for (unsigned hart = 1; hart < kHarts; hart++)
    harness.CoreOf(hart).SetProgram(
        {MakePhase(Bare(), TsoOps(&random, static_cast<unsigned>(700 * run->scale), footprint,
                                  &counters, true),
                   harness.Tables())});

  // Most injections go to the update pipe's copy, the only one whose loss
  // drops a way. The load pipes' copies are rewritten by the scrub.
  harness.SetCycleHook([&](uint64_t cycle) {
    for (unsigned hart = 1; hart < kHarts; hart++)
      if (harness.Irq(hart)) report.Fail(cycle, "error interrupt of hart " + std::to_string(hart));

    // A line given up must be reported soon after, and the status is never cleared
    if (!first_lost && harness.HomeNode().LostLines()) first_lost = cycle;
    if (first_lost && cycle == first_lost + kIrqDelay && !harness.Irq(0))
      report.Fail(cycle, "error interrupt low " + std::to_string(kIrqDelay) +
                             " cycles after hart 0 gave up a line it owned");
    if (stopped || cycle % 151 != 0) return;
    const uint64_t array = random.Chance(0.75) ? kArrayTagUpdate : random.Range(2, 3);
    ArmDoubleTag(&harness, &random, array);
    injections++;
  });
  bool ok = harness.Run();

  Home& home = harness.HomeNode();
  std::printf("  %llu injections armed, %llu uncorrectable errors, %llu lines given up by "
              "their owner\n",
              static_cast<unsigned long long>(injections), static_cast<unsigned long long>(ucount),
              static_cast<unsigned long long>(home.LostLines()));
  if (ucount == 0) report.Fail(harness.Cycle(), "no injected tag error was ever found");
  if ((ucount || first_lost) && !(status & kStatusUnfix))
    report.Fail(harness.Cycle(), "ECC_STATUS " + Hex(status) + " without the uncorrectable bit");
  run->measures.push_back("ecc_tag_uncorrectable " + std::to_string(ucount));
  run->measures.push_back("snoop_latency_max_tag_lost " + std::to_string(home.MaxSnoopLatency()));
  return Finish(run, &harness, &report, ok);
}

const TestTable kTable({
    {"ecc_single_data", TestSingleData},
    {"ecc_double_clean", TestDoubleClean},
    {"ecc_double_dirty", TestDoubleDirty},
    {"ecc_tag_update", TestTagUpdate},
    {"ecc_tag_load", TestTagLoad},
    {"ecc_tag_double", TestTagDouble},
    {"ecc_poison_fill", TestPoisonFill},
    {"ecc_irq", TestIrq},
    {"ecc_random_tso", TestRandomInjections},
    {"ecc_tag_lost", TestTagLost},
    {"ecc_tag_lost_lr", TestTagLostLr},
    {"ecc_tag_tso", TestTagLostTso},
});

}  // namespace

}  // namespace lgh
