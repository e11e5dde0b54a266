// ----------------------------------------------------------------------------
// coh_test.cpp
// Random and directed tests of lgh_coh with lgh_mshr
// ----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "coh_env.h"

using coh::Config;
using coh::Env;

namespace {

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

bool run_until(Env& env, const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = env.now();
  while (!env.failed() && !done()) {
    if (env.now() - start > limit) {
      env.fail("%s did not happen within %llu cycles", what, static_cast<unsigned long long>(limit));
      return false;
    }
    env.step();
  }
  return !env.failed();
}

bool expect(Env& env, bool condition, const char* what) {
  if (!condition && !env.failed()) env.fail("%s", what);
  return !env.failed();
}

Config quiet_config(const char* name) {
  Config config;
  config.name = name;
  config.load_rate = 0;
  config.store_rate = 0;
  config.prefetch_rate = 0;
  config.amo_rate = 0;
  config.lr_rate = 0;
  config.remote_rate = 0;
  config.probe_rate = 0;
  config.flush_rate = 0;
  config.evict_poison_rate = 0;
  config.grant_poison_rate = 0;
  return config;
}

// Bring a line into the array with a load, in S when another hart shares it
bool fetch_line(Env& env, uint64_t line, bool shared) {
  if (shared) env.remote_get(3, line, coh::kGetS, 0);
  env.run(2);
  env.issue_load(line);
  return run_until(
      env, [&] { return env.array_state(line) != coh::kStateI && !env.has_mshr(line); }, 3000, "line fetch");
}

// ----------------------------------------------------------------------------
// Random tests
// ----------------------------------------------------------------------------

Config random_config() {
  Config config;
  config.name = "random";
  config.cycles = 30000;
  return config;
}

Config slow_credit_config() {
  Config config;
  config.name = "slow_credit";
  config.cycles = 30000;
  config.sets = 1;
  config.tags = 16;
  config.load_rate = 8;
  config.store_rate = 20;
  config.credit_lat_min = 10;
  config.credit_lat_max = 120;
  config.starve_every = 3000;
  config.starve_len = 700;
  config.probe_rate = 8;
  config.remote_rate = 3;
  config.depth_compack = 1;
  config.depth_wb = 1;
  config.depth_put = 1;
  config.depth_get = 2;
  return config;
}

Config slow_putack_config() {
  Config config;
  config.name = "slow_putack";
  config.cycles = 30000;
  config.sets = 2;
  config.tags = 24;
  config.store_rate = 35;
  config.sb_limit = 12;
  config.prefetch_rate = 40;
  config.load_rate = 25;
  config.put_lat_min = 150;
  config.put_lat_max = 450;
  config.probe_rate = 10;
  config.remote_rate = 12;
  return config;
}

Config lr_hold_config() {
  Config config;
  config.name = "lr_hold";
  config.cycles = 30000;
  config.sets = 2;
  config.tags = 8;
  config.store_rate = 15;
  config.amo_rate = 6;
  config.lr_rate = 25;
  config.remote_rate = 18;
  config.probe_rate = 10;
  return config;
}

Config r23_config() {
  Config config;
  config.name = "r23";
  config.cycles = 20000;
  config.sets = 8;
  config.tags = 30;
  config.load_rate = 90;
  config.store_rate = 15;
  config.prefetch_rate = 60;
  config.get_lat_min = 80;
  config.get_lat_max = 200;
  config.remote_rate = 2;
  config.probe_rate = 2;
  return config;
}

bool run_random(Env& env, const Config& config) {
  env.reset(6);
  if (!env.run(config.cycles)) return false;
  return env.drain_out(20000);
}

// ----------------------------------------------------------------------------
// Directed tests
// ----------------------------------------------------------------------------

// FwdGetM queued behind a grant while the install is held back
bool test_fwdgetm_grant(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  uint64_t owned = env.line_of(1, 0);
  if (!fetch_line(env, owned, false)) return false;
  for (int round = 0; round < 6; round++) {
    uint64_t line = env.line_of(0, round);
    env.issue_load(line);
    if (!run_until(env, [&] { return env.home_saw_get(line); }, 2000, "Get at the home")) return false;
    env.remote_get(1, line, coh::kGetM, 0);
    if (!run_until(env, [&] { return env.grant_delivered(line); }, 2000, "grant delivery")) return false;

    // Hold the install with same-set snoops in the pipe, and snoop another line at once
    env.stall_installs = true;
    env.step();
    if (round % 2 == 0) env.remote_get(2, owned, coh::kGetM, 0);
    for (int probe = 0; probe < 3; probe++) env.probe(env.line_of(0, 20 + probe + 3 * round), coh::kInv);
    env.run(40 + 10 * round);
    env.stall_installs = false;
    if (!run_until(env, [&] { return env.compack_cycle.count(line) != 0; }, 2000, "CompAck")) return false;
    if (!run_until(env, [&] { return env.snoop_cycle.count(line) != 0; }, 200, "FwdGetM after CompAck"))
      return false;
    if (!expect(env, env.snoop_cycle[line] <= env.compack_cycle[line] + 2,
                "FwdGetM not sent within two cycles of CompAck"))
      return false;
    if (!run_until(env, [&] { return env.pending_snoops() == 0 && !env.has_mshr(line); }, 2000, "snoop answer"))
      return false;
    if (!expect(env, env.array_state(line) == coh::kStateI, "line still held after FwdGetM")) return false;
    if (round % 2 == 0 && !fetch_line(env, owned, false)) return false;
  }
  return env.drain_out(5000);
}

// A load to each victim, issued while the victim's Put waits for a slow PutAck
bool test_get_after_put(Env& env) {
  env.reset(6);
  uint64_t target = 12;
  uint64_t seen = 0;
  while (!env.failed() && env.stats().get_after_put < target && env.now() < 60000) {
    env.step();
    if (env.victim_lines.size() > seen) {
      for (; seen < env.victim_lines.size(); seen++) env.issue_load(env.victim_lines[seen]);
    }
  }
  if (env.failed()) return false;
  if (!expect(env, env.stats().get_after_put >= target, "too few Gets after their own Put")) return false;
  return env.drain_out(20000);
}

// Inv while the SB head's Upgrade is outstanding
bool test_upgrade_inv(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  for (int round = 0; round < 8; round++) {
    uint64_t line = env.line_of(round % 3, round);
    if (!fetch_line(env, line, true)) return false;
    if (!expect(env, env.array_state(line) == coh::kStateS, "line not shared before the Upgrade")) return false;
    uint64_t lost = env.upgrade_lost();
    env.push_store(line);
    if (!run_until(env, [&] { return env.has_mshr(line); }, 500, "Upgrade accepted")) return false;
    env.remote_get(1 + round % 2, line, coh::kGetM, round % 4);
    if (!run_until(env, [&] { return env.sb_empty() && !env.has_mshr(line); }, 5000, "store after lost Upgrade"))
      return false;
    if (!expect(env, env.upgrade_lost() == lost + 1, "Inv did not meet the Upgrade in SM_A")) return false;
    if (!expect(env, env.array_state(line) == coh::kStateM, "store not performed in M")) return false;
  }
  return env.drain_out(5000);
}

// Shared way lost to a tag error while its Upgrade is outstanding. The home
// answers with Data, which must be installed with the store performed in M.
bool test_upgrade_tag_lost(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  env.upgrade_data = true;
  for (int round = 0; round < 8; round++) {
    uint64_t line = env.line_of(round % 3, round);
    if (!fetch_line(env, line, true)) return false;
    if (!expect(env, env.array_state(line) == coh::kStateS, "line not shared before the Upgrade")) return false;
    uint64_t installs = env.stats().installs;
    uint64_t upgrade_installs = env.stats().upgrade_installs;
    env.push_store(line);
    if (!run_until(env, [&] { return env.has_mshr(line); }, 500, "Upgrade accepted")) return false;
    env.run(round % 4);
    if (!expect(env, !env.grant_delivered(line), "grant delivered before the way was lost")) return false;
    if (!expect(env, env.lose_way(line), "shared way not lost")) return false;
    if (!run_until(env, [&] { return env.sb_empty() && !env.has_mshr(line); }, 5000, "store after the lost way"))
      return false;
    if (!expect(env, env.stats().installs == installs + 1, "Upgrade not installed exactly once")) return false;
    if (!expect(env, env.stats().upgrade_installs == upgrade_installs, "Data answer installed as an UpgradeAck"))
      return false;
    if (!expect(env, env.array_state(line) == coh::kStateM, "store not performed in M")) return false;
  }
  return env.drain_out(5000);
}

// Ownership requests for a victim in its U2 cycle and the cycle after
bool test_victim_request(Env& env) {
  env.reset(6);
  env.request_at_victim = true;
  if (!env.run(20000)) return false;
  if (!expect(env, env.stats().forced_requests >= 40, "too few requests against victims")) return false;
  return env.drain_out(20000);
}

// Every way of a set shared, with Upgrades requested for all of them
bool test_all_ways_sm_a(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  std::vector<uint64_t> lines;
  for (int tag = 0; tag < coh::kWays; tag++) lines.push_back(env.line_of(0, tag));
  for (uint64_t line : lines)
    if (!fetch_line(env, line, true)) return false;
  for (uint64_t line : lines) {
    if (!expect(env, env.array_state(line) == coh::kStateS, "set not filled with shared lines")) return false;
    env.push_store(line);
  }

  // Let the Upgrades queue up, then miss into the same set
  env.run(300);
  uint64_t extra = env.line_of(0, coh::kWays);
  env.remote_get(2, extra, coh::kGetS, 0);
  env.run(2);
  env.issue_load(extra);
  if (!run_until(env, [&] { return env.array_state(extra) != coh::kStateI; }, 6000, "miss into a barred set"))
    return false;
  if (!run_until(env, [&] { return env.sb_empty(); }, 20000, "stores of the barred set")) return false;
  if (!expect(env, env.stats().upgrade_refusals > 0, "no Upgrade refused by the evictable-way rule"))
    return false;
  return env.drain_out(10000);
}

// Reset in the middle of traffic, and a snoop as soon as the home holds a credit
bool test_reset_mid(Env& env) {
  env.reset(6);
  for (int round = 0; round < 4; round++) {
    if (!env.run(2500 + 700 * round)) return false;
    env.async_reset(3 + round);
    env.probe(env.line_of(round % 4, round), round % 3);
    if (!env.run(3)) return false;
    // The first snoop credit comes back in cycle 0, so cycle 1 is the earliest snoop
    if (!expect(env, env.first_snoop_delay() == 1, "snoop not sent in the first cycle with a credit"))
      return false;
  }
  if (!env.run(3000)) return false;
  return env.drain_out(20000);
}

// Installs streamed behind SnoopData answers until every CompAck slot is owed
bool test_compack_slots(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  int loads = coh::kMshrs - 1;
  for (int round = 0; round < 6; round++) {
    std::vector<uint64_t> snooped;
    for (int index = 0; index < 4; index++) {
      uint64_t line = env.line_of(index, round);
      if (!fetch_line(env, line, false)) return false;
      snooped.push_back(line);
    }

    // Hold every grant back, then release them all at once
    env.stall_installs = true;
    std::vector<uint64_t> lines;
    for (int index = 0; index < loads; index++) {
      uint64_t line = env.line_of(8 + index, round);
      lines.push_back(line);
      env.issue_load(line);
    }
    auto granted = [&] {
      for (uint64_t line : lines)
        if (!env.grant_delivered(line)) return false;
      return true;
    };
    if (!run_until(env, granted, 3000, "grants of the held installs")) return false;
    env.stall_installs = false;

    // A SnoopData answer holds the wires for two cycles but the pipe for one,
    // so every answer met by the stream leaves one more CompAck owed
    if (!env.run(2 + round % 3)) return false;
    for (int index = 0; index < 4; index++) env.remote_get(1 + index % 3, snooped[index], coh::kGetS, 0);
    if (!env.drain_out(5000)) return false;
  }
  if (!expect(env, env.stats().compack_full_refusals > 0, "no install waited with every CompAck slot owed"))
    return false;
  return env.drain_out(5000);
}

// AMO ownership request with one to three MSHRs left by held load misses
bool test_amo_last_entries(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  for (int free = 1; free <= 3; free++) {
    int loads = coh::kMshrs - free;
    for (int index = 0; index < loads; index++) env.issue_load(env.line_of(index % 8, 10 * free + index));
    if (!run_until(env, [&] { return env.mshr_count() == loads; }, 200, "load misses accepted")) return false;
    if (!env.run(4)) return false;
    if (!expect(env, env.mshr_count() == loads, "load misses took more entries than they asked for"))
      return false;

    uint64_t line = env.line_of(9, free);
    if (!expect(env, env.request_amo(line), "atomic not idle before the request")) return false;
    uint64_t start = env.now();
    if (!run_until(env, [&] { return env.amo_accept_cycle.count(line) != 0; }, 4, "AMO request accepted"))
      return false;
    if (!expect(env, env.mshr_count() == loads + 1, "an entry retired before the AMO was accepted")) return false;
    env.trace("AMO accepted %llu cycles after its request with %d entries free",
              static_cast<unsigned long long>(env.amo_accept_cycle[line] - start), free);
    if (!env.drain_out(5000)) return false;
  }
  return true;
}

// Requests for the line and for the MSHR index of a grant whose CompAck
// waits behind snoop answers. In even rounds a load's GetS is granted S with
// a store to the line at the SB head, which asks for an Upgrade. In odd
// rounds the head's own GetM is installed and a store to another line
// follows it, which would take the retired index.
bool test_compack_wait(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  for (int round = 0; round < 8; round++) {
    std::vector<uint64_t> owned;
    for (int index = 0; index < 4; index++) {
      uint64_t line = env.line_of(1 + index, round);
      if (!fetch_line(env, line, false)) return false;
      owned.push_back(line);
    }

    uint64_t line = env.line_of(0, round);
    uint64_t other = env.line_of(5, round);
    bool by_load = round % 2 == 0;
    env.stall_installs = true;
    if (by_load) {
      env.remote_get(3, line, coh::kGetS, 0);
      env.run(2);
      env.issue_load(line);
    }
    env.push_store(line);
    if (!run_until(env, [&] { return env.grant_delivered(line); }, 2000, "grant delivery")) return false;

    // The four SnoopData answers enter the update pipe ahead of the install
    for (int index = 0; index < 4; index++) env.remote_get(1 + index % 3, owned[index], coh::kGetS, 0);
    if (!env.run(3)) return false;
    env.stall_installs = false;
    if (!run_until(env, [&] { return env.compack_push_cycle.count(line) != 0; }, 200, "CompAck queued"))
      return false;
    env.push_store(other);
    if (!run_until(env, [&] { return env.compack_cycle.count(line) != 0; }, 200, "CompAck sent")) return false;
    uint64_t waited = env.compack_cycle[line] - env.compack_push_cycle[line];
    env.trace("CompAck of line %llx sent %llu cycles after U5", static_cast<unsigned long long>(line),
              static_cast<unsigned long long>(waited));
    if (!expect(env, waited >= 3, "CompAck did not wait behind the snoop answers")) return false;
    if (!run_until(env, [&] { return env.sb_empty(); }, 3000, "stores performed")) return false;
    if (!expect(env, env.array_state(line) == coh::kStateM && env.array_state(other) == coh::kStateM,
                "stores not performed in M"))
      return false;
    if (!env.drain_out(5000)) return false;
    env.compack_cycle.clear();
    env.compack_push_cycle.clear();
  }
  const coh::Stats& stats = env.stats();
  printf("compack_wait   wait_max=%llu owed_line_requests=%llu allocs_while_owed=%llu\n",
         static_cast<unsigned long long>(stats.compack_wait_max),
         static_cast<unsigned long long>(stats.requests_on_owed_line),
         static_cast<unsigned long long>(stats.allocs_with_compack_owed));
  return expect(env, stats.requests_on_owed_line > 0, "no request met a line whose CompAck was owed") &&
         expect(env, stats.allocs_with_compack_owed > 0, "no entry opened while a CompAck was owed");
}

// Sixteen primary misses. Sixty loads, one in five to the line of an
// earlier one, hold fifteen entries and are never refused for room while
// two are free. The SB head's GetM, asked for while the loads still come,
// takes the sixteenth.
bool test_sixteen_misses(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  for (int round = 0; round < 4; round++) {
    std::vector<uint64_t> lines;
    for (int index = 0; index < 60; index++) {
      uint64_t line = index % 5 == 4 ? lines[index - 3] : env.line_of(8 + index % 40, 2 * round + index / 40);
      lines.push_back(line);
      if (!expect(env, env.issue_load(line), "no free LQ entry for a load")) return false;
    }
    if (!run_until(env, [&] { return env.mshr_count() == coh::kMshrs - 1; }, 60, "fifteen load misses"))
      return false;
    uint64_t store = env.line_of(50 + round, 1);
    env.push_store(store);
    if (!run_until(env, [&] { return env.has_mshr(store); }, 3, "SB head request accepted")) return false;
    for (int cycle = 0; cycle < 40; cycle++) {
      if (!expect(env, env.mshr_count() == coh::kMshrs, "sixteen entries not busy")) return false;
      if (!env.run(1)) return false;
    }
    if (!expect(env, env.home_saw_get(store), "GetM not outstanding at the home")) return false;
    std::set<uint64_t> asked;
    for (uint64_t line : lines)
      if (env.home_saw_get(line)) asked.insert(line);
    if (!expect(env, asked.size() == coh::kMshrs - 1, "fifteen GetS not outstanding at the home")) return false;
    if (!env.drain_out(8000)) return false;
  }
  return true;
}

// AMO takeover of an SB prefetch whose data is still at the home
bool test_amo_takeover(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  for (int round = 0; round < 4; round++) {
    uint64_t line = env.line_of(round, 1);
    env.force_sb_request = true;
    env.force_sb_line = line;
    env.force_sb_upgrade = false;
    env.force_sb_head = false;
    env.force_sb_left_ = 0;
    if (!run_until(env, [&] { return env.has_mshr(line); }, 50, "SB prefetch accepted")) return false;
    if (!env.run(1 + 30 * round)) return false;

    uint64_t amos = env.stats().amos;
    if (!expect(env, env.request_amo(line), "atomic not idle before the request")) return false;
    if (!run_until(env, [&] { return env.amo_accept_cycle.count(line) != 0; }, 4, "AMO takeover accepted"))
      return false;
    if (!expect(env, !env.grant_delivered(line), "prefetch data arrived before the takeover")) return false;
    if (!run_until(env, [&] { return env.stats().amos > amos; }, 3000, "atomic performed")) return false;
    bool carried = env.install_amo.count(line) != 0 && env.install_amo[line];
    if (!expect(env, carried, "install of the taken-over line lacks amo")) return false;
    if (!env.drain_out(5000)) return false;
  }
  return true;
}

// Prefetches and probes with two to six MSHRs left by held load misses
bool test_pf_reserve(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  const int kinds[3] = {coh::kGetS, coh::kGetM, coh::kGetM};
  for (int free = 6; free >= 2; free--) {
    int loads = coh::kMshrs - free;
    for (int index = 0; index < loads; index++) env.issue_load(env.line_of(index % 8, 10 * free + index));
    if (!run_until(env, [&] { return env.mshr_count() == loads; }, 200, "load misses accepted")) return false;
    if (!env.run(4)) return false;

    for (int kind = 0; kind < 3; kind++) {
      uint64_t line = env.line_of(9 + kind, free);
      int before = env.mshr_count();
      env.offer_prefetch(line, kinds[kind], true, kind == 2);
      if (!env.run(1)) return false;
      bool accepted = env.pf_accept_cycle.count(line) != 0;
      bool expected = coh::kMshrs - before >= 4;
      if (!expect(env, accepted == expected,
                  expected ? "prefetch refused with four MSHRs free" : "prefetch took a reserved MSHR"))
        return false;
    }
    if (!env.drain_out(5000)) return false;
  }
  return true;
}

// No request for a line held well enough or with a transaction outstanding
bool test_pf_held(Env& env) {
  env.reset(6);
  env.random_stimulus = false;
  for (int round = 0; round < 4; round++) {
    uint64_t owned = env.line_of(round, 1);
    uint64_t shared = env.line_of(round, 2);
    uint64_t missing = env.line_of(round, 3);
    if (!fetch_line(env, owned, false)) return false;
    if (!fetch_line(env, shared, true)) return false;
    int owned_state = env.array_state(owned);
    if (!expect(env, owned_state == coh::kStateE || owned_state == coh::kStateM, "line not owned")) return false;
    if (!expect(env, env.array_state(shared) == coh::kStateS, "line not shared")) return false;
    uint64_t gets = env.stats().gets[0] + env.stats().gets[1] + env.stats().gets[2];

    // The update pipe's lookup clears ask for these, and the MSHR file must not open an entry
    env.offer_prefetch(owned, coh::kGetM, false, true);
    env.run(1);
    env.offer_prefetch(owned, coh::kGetS, false, false);
    env.run(1);
    env.offer_prefetch(shared, coh::kGetS, false, false);
    env.run(1);
    if (!expect(env, !env.has_mshr(owned) && !env.has_mshr(shared), "entry opened for a held line")) return false;

    // A load miss outstanding on the line refuses the prefetch
    env.issue_load(missing);
    if (!run_until(env, [&] { return env.has_mshr(missing); }, 200, "load miss accepted")) return false;
    env.offer_prefetch(missing, coh::kGetM, true, true);
    env.run(1);
    if (!expect(env, env.pf_accept_cycle.count(missing) == 0, "probe accepted onto a load miss")) return false;
    if (!env.drain_out(5000)) return false;
    uint64_t after = env.stats().gets[0] + env.stats().gets[1] + env.stats().gets[2];
    if (!expect(env, after == gets + 1, "a Get was sent for a held line")) return false;

    // The probe's Upgrade for the shared line is then accepted and installs M
    env.offer_prefetch(shared, coh::kUpgrade, true, true);
    env.run(1);
    if (!expect(env, env.pf_accept_cycle.count(shared) != 0, "probe Upgrade refused")) return false;
    if (!run_until(env, [&] { return !env.has_mshr(shared); }, 3000, "probe Upgrade done")) return false;
    if (!expect(env, env.array_state(shared) == coh::kStateM, "probed line not installed in M")) return false;
    env.pf_accept_cycle.clear();
    if (!env.drain_out(5000)) return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Table
// ----------------------------------------------------------------------------

struct Test {
  const char* name;
  std::function<Config()> config;
  std::function<bool(Env&, const Config&)> body;
  std::function<bool(Env&)> extra;
};

std::vector<Test> tests() {
  std::vector<Test> table;
  table.push_back({"random", random_config, run_random, nullptr});
  table.push_back({"slow_credit", slow_credit_config, run_random, nullptr});
  table.push_back({"slow_putack", slow_putack_config, run_random,
                   [](Env& env) { return expect(env, env.stats().snoops_from_wb > 0, "no snoop met a writeback"); }});
  table.push_back({"lr_hold", lr_hold_config, run_random,
                   [](Env& env) { return expect(env, env.stats().lr_snoop_waits > 0, "no snoop waited on an LR"); }});
  table.push_back({"r23", r23_config, run_random,
                   [](Env& env) { return expect(env, env.stats().mshr_full_cycles > 0, "MSHR file never filled"); }});
  table.push_back({"fwdgetm_grant", [] { return quiet_config("fwdgetm_grant"); },
                   [](Env& env, const Config&) { return test_fwdgetm_grant(env); }, nullptr});
  table.push_back({"get_after_put",
                   [] {
                     Config config = quiet_config("get_after_put");
                     config.sets = 1;
                     config.tags = 12;
                     config.store_rate = 40;
                     config.load_rate = 10;
                     config.put_lat_min = 100;
                     config.put_lat_max = 300;
                     config.probe_rate = 3;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_get_after_put(env); }, nullptr});
  table.push_back({"upgrade_inv", [] { return quiet_config("upgrade_inv"); },
                   [](Env& env, const Config&) { return test_upgrade_inv(env); }, nullptr});
  table.push_back({"upgrade_tag_lost",
                   [] {
                     Config config = quiet_config("upgrade_tag_lost");
                     config.get_lat_min = 20;
                     config.get_lat_max = 40;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_upgrade_tag_lost(env); }, nullptr});
  table.push_back({"victim_request",
                   [] {
                     Config config;
                     config.name = "victim_request";
                     config.sets = 1;
                     config.tags = 12;
                     config.store_rate = 20;
                     config.remote_rate = 15;
                     config.load_rate = 30;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_victim_request(env); }, nullptr});
  table.push_back({"all_ways_sm_a",
                   [] {
                     Config config = quiet_config("all_ways_sm_a");
                     config.prefetch_rate = 100;
                     config.get_lat_min = 200;
                     config.get_lat_max = 300;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_all_ways_sm_a(env); }, nullptr});
  table.push_back({"compack_credit",
                   [] {
                     Config config = random_config();
                     config.name = "compack_credit";
                     config.cycles = 10000;
                     config.depth_compack = 1;
                     return config;
                   },
                   run_random, nullptr});
  table.push_back({"compack_slots",
                   [] {
                     Config config = quiet_config("compack_slots");
                     config.depth_compack = 16;
                     config.depth_put = 8;
                     config.install_rate = 100;
                     config.rspi_rate = 100;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_compack_slots(env); }, nullptr});
  table.push_back({"amo_last_entries",
                   [] {
                     Config config = quiet_config("amo_last_entries");
                     config.get_lat_min = 300;
                     config.get_lat_max = 400;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_amo_last_entries(env); }, nullptr});
  table.push_back({"compack_wait",
                   [] {
                     Config config = quiet_config("compack_wait");
                     config.install_rate = 100;
                     config.credit_lat_min = 1;
                     config.credit_lat_max = 2;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_compack_wait(env); }, nullptr});
  table.push_back({"sixteen_misses",
                   [] {
                     Config config = quiet_config("sixteen_misses");
                     config.get_lat_min = 300;
                     config.get_lat_max = 300;
                     config.depth_get = 16;
                     config.pipe0_idle_rate = 30;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_sixteen_misses(env); }, nullptr});
  table.push_back({"amo_takeover",
                   [] {
                     Config config = quiet_config("amo_takeover");
                     config.get_lat_min = 200;
                     config.get_lat_max = 250;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_amo_takeover(env); }, nullptr});
  table.push_back({"pf_random",
                   [] {
                     Config config = random_config();
                     config.name = "pf_random";
                     config.pf_rate = 30;
                     config.load_rate = 12;
                     config.depth_get = 2;
                     config.get_lat_min = 20;
                     config.get_lat_max = 120;
                     return config;
                   },
                   run_random,
                   [](Env& env) {
                     const coh::Stats& stats = env.stats();
                     printf("pf_random      offers=%llu accepted=%llu refused=%llu reserve=%llu gets=%llu\n",
                            static_cast<unsigned long long>(stats.pf_offers),
                            static_cast<unsigned long long>(stats.pf_accepts),
                            static_cast<unsigned long long>(stats.pf_refusals),
                            static_cast<unsigned long long>(stats.pf_reserve_refusals),
                            static_cast<unsigned long long>(stats.pf_gets));
                     return expect(env, stats.pf_accepts > 0 && stats.pf_gets > 0, "no prefetch reached the home") &&
                            expect(env, stats.pf_reserve_refusals > 0, "no prefetch met the MSHR reserve");
                   }});
  table.push_back({"pf_one_credit",
                   [] {
                     Config config = random_config();
                     config.name = "pf_one_credit";
                     config.cycles = 15000;
                     config.pf_rate = 30;
                     config.load_rate = 12;
                     config.depth_get = 1;
                     return config;
                   },
                   run_random,
                   [](Env& env) { return expect(env, env.stats().pf_gets > 0, "no prefetch reached the home"); }});
  table.push_back({"pf_reserve",
                   [] {
                     Config config = quiet_config("pf_reserve");
                     config.get_lat_min = 300;
                     config.get_lat_max = 400;
                     return config;
                   },
                   [](Env& env, const Config&) { return test_pf_reserve(env); }, nullptr});
  table.push_back({"pf_held", [] { return quiet_config("pf_held"); },
                   [](Env& env, const Config&) { return test_pf_held(env); }, nullptr});
  table.push_back({"reset_mid",
                   [] {
                     Config config = random_config();
                     config.name = "reset_mid";
                     return config;
                   }, [](Env& env, const Config&) { return test_reset_mid(env); },
                   nullptr});
  return table;
}

void summary(const char* name, uint32_t seed, bool pass, const coh::Stats& stats) {
  printf("%-14s seed=%-3u %s cycles=%llu snoops=%llu/%llu/%llu from_wb=%llu max_lat=%llu gets=%llu/%llu/%llu "
         "puts=%llu/%llu/%llu stale=%llu installs=%llu upg=%llu evict=%llu loads=%llu merged=%llu refused=%llu "
         "fill_reads=%llu sm_a_lost=%llu amo=%llu lr_waits=%llu lr_hold=%llu retire=%llu wb_retire=%llu\n",
         name, seed, pass ? "PASS" : "FAIL", static_cast<unsigned long long>(stats.cycles),
         static_cast<unsigned long long>(stats.snoops[0]), static_cast<unsigned long long>(stats.snoops[1]),
         static_cast<unsigned long long>(stats.snoops[2]), static_cast<unsigned long long>(stats.snoops_from_wb),
         static_cast<unsigned long long>(stats.snoop_max_latency), static_cast<unsigned long long>(stats.gets[0]),
         static_cast<unsigned long long>(stats.gets[1]), static_cast<unsigned long long>(stats.gets[2]),
         static_cast<unsigned long long>(stats.puts[0]), static_cast<unsigned long long>(stats.puts[1]),
         static_cast<unsigned long long>(stats.puts[2]), static_cast<unsigned long long>(stats.stale_puts),
         static_cast<unsigned long long>(stats.installs), static_cast<unsigned long long>(stats.upgrade_installs),
         static_cast<unsigned long long>(stats.evictions), static_cast<unsigned long long>(stats.loads),
         static_cast<unsigned long long>(stats.load_merges), static_cast<unsigned long long>(stats.load_refusals),
         static_cast<unsigned long long>(stats.fill_reads), static_cast<unsigned long long>(stats.sm_a_lost),
         static_cast<unsigned long long>(stats.amos), static_cast<unsigned long long>(stats.lr_snoop_waits),
         static_cast<unsigned long long>(stats.lr_hold_worst),
         static_cast<unsigned long long>(stats.retires), static_cast<unsigned long long>(stats.wb_retires));
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> names;
  std::vector<uint32_t> seeds;
  for (int index = 1; index < argc; index++) {
    const char* arg = argv[index];
    if (arg[0] == '+') continue;
    if (arg[0] >= '0' && arg[0] <= '9') {
      seeds.push_back(static_cast<uint32_t>(strtoul(arg, nullptr, 10)));
    } else {
      names.emplace_back(arg);
    }
  }
  if (seeds.empty()) seeds.push_back(1);

  // Unknown test names
  const std::vector<Test> known = tests();
  for (const std::string& name : names) {
    if (std::none_of(known.begin(), known.end(), [&](const Test& test) { return name == test.name; })) {
      printf("FAIL no test named %s\n", name.c_str());
      return 1;
    }
  }

  int failures = 0;
  int runs = 0;
  for (const Test& test : tests()) {
    if (!names.empty() && std::find(names.begin(), names.end(), test.name) == names.end()) continue;
    for (uint32_t seed : seeds) {
      Config config = test.config();
      Env env(config, seed, argc, argv);
      bool pass = test.body(env, config);
      if (pass && test.extra) pass = test.extra(env);
      pass = pass && !env.failed();
      summary(test.name, seed, pass, env.stats());
      runs++;
      if (!pass) failures++;
    }
  }
  if (runs == 0) {
    printf("FAIL no test matched\n");
    return 1;
  }
  printf("%d of %d runs passed\n", runs - failures, runs);
  return failures == 0 ? 0 : 1;
}
