// Held VID set by a single lane
#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "ldo_util.h"

namespace {

using namespace wk;

constexpr int kTrim = 8;
constexpr int kFloorTrim = kLdoTrimMax;

// First samples of one domain's rise, by harness cycle
struct RiseMarks {
  int core = -1;
  int64_t bypass = -1;
  int64_t response = -1;
  int64_t command = -1;
};

// Pick the core of each domain that holds in this pass, -1 for none
std::vector<int> holders_of_round(int round) {
  std::vector<int> holders(kNumDomains, -1);
  for (int d = 0; d < kNumDomains; ++d) {
    const std::vector<int> cores = cores_of(d);
    if (round < static_cast<int>(cores.size())) holders[d] = cores[round];
  }
  return holders;
}

// Pick the last core of each domain
std::vector<int> last_holders() {
  std::vector<int> holders(kNumDomains, -1);
  for (int d = 0; d < kNumDomains; ++d) {
    const std::vector<int> cores = cores_of(d);
    if (!cores.empty()) holders[d] = cores.back();
  }
  return holders;
}

// Enable the holder alone, or beside every other core of its domain trimmed down to the floor
std::vector<int> trims_for(const std::vector<int>& holders, bool shared) {
  std::vector<int> trims(kNumCores, -1);
  for (int d = 0; d < kNumDomains; ++d) {
    if (holders[d] < 0) continue;
    if (shared) {
      for (int c : cores_of(d)) trims[c] = kFloorTrim;
    }
    trims[holders[d]] = kTrim;
  }
  return trims;
}

// Check that the holder enters bypass after the rail's response, and that the clock command
// waits until that bypass has lasted LDO_SWITCH cycles and comes within four cycles after it
void check_rise(Context& ctx, int d, const RiseMarks& marks, const LdoSetup& setup, const char* pass) {
  const int c = marks.core;
  if (marks.response < 0 || marks.bypass < 0 || marks.command < 0) {
    ctx.check(false, "%s: domain %d (core %d) rise not seen in full: response %lld, bypass %lld, clock command %lld",
              pass, d, c, static_cast<long long>(marks.response), static_cast<long long>(marks.bypass),
              static_cast<long long>(marks.command));
    return;
  }
  ctx.check(marks.bypass > marks.response && marks.bypass <= marks.response + 4,
            "%s: domain %d core %d entered bypass at cycle %lld, the rail's response was at %lld", pass, d, c,
            static_cast<long long>(marks.bypass), static_cast<long long>(marks.response));
  const int64_t served = marks.bypass + setup.switch_time;
  ctx.check(marks.command >= served,
            "%s: domain %d clock command at cycle %lld, core %d in bypass from %lld, due from %lld (LDO_SWITCH %d)",
            pass, d, static_cast<long long>(marks.command), c, static_cast<long long>(marks.bypass),
            static_cast<long long>(served), setup.switch_time);
  ctx.check(marks.command <= served + 4,
            "%s: domain %d clock command at cycle %lld, core %d served its bypass at %lld", pass, d,
            static_cast<long long>(marks.command), c, static_cast<long long>(served));
}

// Check that a rise from this level lifts the holder's setpoint and leaves the lanes beside it at the floor
bool rise_usable(const VfTable& table, const LdoSetup& setup, int level, bool shared) {
  if (level + 1 >= kNumLevels) return false;
  const int low = table[level].vid;
  const int high = table[level + 1].vid;
  const bool holder = headroom_holds(low, kTrim, setup.vid_min, setup.headroom) &&
                      expected_setpoint(high, kTrim, setup.vid_min) > expected_setpoint(low, kTrim, setup.vid_min);
  const bool floor = expected_setpoint(low, kFloorTrim, setup.vid_min) == setup.vid_min &&
                     expected_setpoint(high, kFloorTrim, setup.vid_min) == setup.vid_min &&
                     headroom_holds(low, kFloorTrim, setup.vid_min, setup.headroom);
  return holder && (!shared || floor);
}

// Run one pass in which the holders alone set their domains' held VID through a rise of one level
void run_pass(Context& ctx, const VfTable& table, const LdoSetup& setup, const std::vector<int>& holders,
              bool shared, int& level) {
  std::string pass = shared ? "beside the floor, cores" : "alone, cores";
  for (int d = 0; d < kNumDomains; ++d) {
    if (holders[d] >= 0) pass += " " + std::to_string(holders[d]);
  }
  const std::vector<int> trims = trims_for(holders, shared);

  // Return to level 0 when the next level up no longer suits
  if (!rise_usable(table, setup, level, shared)) {
    ctx.info("level %d to 0 before the next pass", level);
    if (!settle_at(ctx, table, all_levels(0), 20000)) ctx.fail("%s: domains did not return to level 0", pass.c_str());
    level = 0;
  }
  const int low = level;
  const int high = level + 1;
  ctx.info("pass %s, level %d to %d", pass.c_str(), low, high);

  // Program the lanes and let the old holders serve their bypass
  set_lanes(ctx, trims);
  ctx.step(setup.switch_time + 2 * kLdoTrimMax + 50);
  expect_settled_lanes(ctx, table, all_levels(low), setup, trims, (pass + ", before the rise").c_str());

  // Each holder's domain reads its N, every other domain 255
  for (int d = 0; d < kNumDomains; ++d) {
    const int held = read_held_vid(ctx, d);
    const int expected = holders[d] >= 0 ? table[low].vid : 255;
    ctx.check(held == expected, "%s: LDO_HELD_VID(%d) reads %d, expected %d with core %d holding", pass.c_str(), d,
              held, expected, holders[d]);
  }

  // Record the rise of every domain with a holder
  auto marks = std::make_shared<std::vector<RiseMarks>>(kNumDomains);
  for (int d = 0; d < kNumDomains; ++d) (*marks)[d].core = holders[d];
  const int high_vid = table[high].vid;
  ctx.after_edge.push_back([marks, high_vid](const PortSample& s) {
    for (int d = 0; d < kNumDomains; ++d) {
      RiseMarks& m = (*marks)[d];
      if (m.core < 0) continue;
      const int64_t cycle = static_cast<int64_t>(s.cycle);
      if (m.response < 0 && s.vr_rsp_valid[d] && s.vr_rsp_vid[d] == high_vid) m.response = cycle;
      if (m.bypass < 0 && !s.ldo_regulate[m.core]) m.bypass = cycle;
      if (m.command < 0 && s.cg_cmd_valid[d]) m.command = cycle;
    }
  });
  const size_t hook = ctx.after_edge.size() - 1;

  // Rise one level and read the held VID inside the holders' bypass
  for (int d = 0; d < kNumDomains; ++d) set_domain_requests(ctx, d, high);
  ctx.wait_strobe();
  const bool entered = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (holders[d] >= 0 && (*marks)[d].bypass < 0) return false;
        }
        return true;
      },
      4000);
  ctx.check(entered, "%s: not every holder entered bypass on the rise", pass.c_str());
  if (entered) {
    for (int d = 0; d < kNumDomains; ++d) {
      if (holders[d] < 0) continue;
      const int held = read_held_vid(ctx, d);
      const int64_t late = (*marks)[d].bypass + setup.switch_time;
      ctx.check(static_cast<int64_t>(ctx.cycle()) < late,
                "%s: the read of LDO_HELD_VID(%d) completed at cycle %lld, after core %d's bypass was served at %lld",
                pass.c_str(), d, static_cast<long long>(ctx.cycle()), holders[d], static_cast<long long>(late));
      ctx.check(held == table[low].vid,
                "%s: LDO_HELD_VID(%d) reads %d in core %d's bypass, expected %d until it has lasted LDO_SWITCH cycles",
                pass.c_str(), d, held, holders[d], table[low].vid);
    }
  }
  if (!wait_domains_at(ctx, table, all_levels(high), 20000)) {
    ctx.fail("%s: domains did not reach level %d", pass.c_str(), high);
  }
  ctx.step(static_cast<uint64_t>(2 * kLdoTrimMax) + 100);
  ctx.after_edge.erase(ctx.after_edge.begin() + static_cast<std::ptrdiff_t>(hook));
  for (int d = 0; d < kNumDomains; ++d) {
    if (holders[d] >= 0) check_rise(ctx, d, (*marks)[d], setup, pass.c_str());
  }
  expect_settled_lanes(ctx, table, all_levels(high), setup, trims, (pass + ", after the rise").c_str());
  level = high;
}

}  // namespace

WK_SCENARIO(ldo_held_each,
            "every core in turn is the only lane that sets its domain's held VID: LDO_HELD_VID and the wait of a "
            "one-level rise, with the core alone, and the first and last core of each domain beside lanes at the floor",
            200000) {
  LdoSetup setup;
  setup.headroom = 4;
  setup.switch_time = static_cast<int>(ctx.opt.get_int("switch", 40));
  setup.vid_min = 100;

  // Start at level 0 with every lane disabled
  Bringup b;
  b.level = 0;
  ldo_bring_up(ctx, b, setup, std::vector<int>(kNumCores, -1));
  if (!settle_at(ctx, b.table, all_levels(0))) ctx.fail("domains did not reach level 0");
  if (!rise_usable(b.table, setup, 0, true)) ctx.fail("the table gives no rise from level 0 with lanes at the floor");
  int level = 0;

  // Count the passes that put every core alone in its domain
  int rounds = 0;
  for (int d = 0; d < kNumDomains; ++d) rounds = std::max(rounds, cores_in_domain(d));
  ctx.info("%d cores, up to %d per domain, LDO_SWITCH %d", kNumCores, rounds, setup.switch_time);

  // Every core alone in its domain
  for (int round = 0; round < rounds; ++round) run_pass(ctx, b.table, setup, holders_of_round(round), false, level);

  // First and last core of every domain beside lanes at the floor, where a domain has more than one core
  if (rounds > 1) {
    run_pass(ctx, b.table, setup, holders_of_round(0), true, level);
    run_pass(ctx, b.table, setup, last_holders(), true, level);
  } else {
    ctx.info("no domain has a second core, so no pass beside lanes at the floor is run");
  }
  report_core_rule(ctx);
}
