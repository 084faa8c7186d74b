// Trim increases and decreases, settled and in mid-ramp
#include "ldo_util.h"

namespace {

using namespace wk;

// Regulate bit and setpoint of one core at every sample, by harness cycle
struct CoreTrace {
  int core = 0;
  std::vector<uint64_t> cycle;
  std::vector<bool> regulate;
  std::vector<int> vid;

  void attach(Context& ctx, int c) {
    core = c;
    ctx.after_edge.push_back([this](const PortSample& s) {
      cycle.push_back(s.cycle);
      regulate.push_back(s.ldo_regulate[core]);
      vid.push_back(s.ldo_vid[core]);
    });
  }

  int at(uint64_t harness_cycle) const {
    for (size_t i = 0; i < cycle.size(); ++i) {
      if (cycle[i] == harness_cycle) return static_cast<int>(i);
    }
    return -1;
  }
};

}  // namespace

WK_SCENARIO(ldo_trim, "trim increases and decreases while regulating, at the floor, at a re-entry edge and mid-ramp",
            300000) {
  using namespace wk;
  LdoSetup setup;
  setup.headroom = 4;
  setup.switch_time = 16;
  setup.vid_min = 100;
  std::vector<int> trims(kNumCores, 10);
  Bringup b;
  b.level = 3;
  ldo_bring_up(ctx, b, setup, trims);
  if (!settle_at(ctx, b.table, all_levels(3))) ctx.fail("domains did not reach level 3");
  expect_settled_lanes(ctx, b.table, all_levels(3), setup, trims, "level 3, trim 10");
  const int nominal = b.table[3].vid;

  // Increase: the setpoint falls at the next edge and the lane keeps regulating
  ctx.info("trim 10 to 25 on core 0");
  CoreTrace trace;
  trace.attach(ctx, 0);
  const ApbResult up = ctx.access(true, WK_PCU_LDO_CORE(0), ldo_core_word(true, 25));
  trims[0] = 25;
  ctx.step(6);
  {
    const int i = trace.at(up.cycle + 1);
    const int j = trace.at(up.cycle + 2);
    ctx.check(i >= 0 && j >= 0 && trace.regulate[i] && trace.vid[i] == nominal - 10 && trace.regulate[j] &&
                  trace.vid[j] == nominal - 25,
              "trim increase: core 0 shows setpoint %d then %d, regulate %d then %d; expected %d then %d, regulating",
              i >= 0 ? trace.vid[i] : -1, j >= 0 ? trace.vid[j] : -1, i >= 0 ? static_cast<int>(trace.regulate[i]) : -1,
              j >= 0 ? static_cast<int>(trace.regulate[j]) : -1, nominal - 10, nominal - 25);
  }

  // Decrease: bypass for LDO_SWITCH cycles with the new setpoint, then regulation
  ctx.info("trim 25 to 5 on core 0");
  const ApbResult down = ctx.access(true, WK_PCU_LDO_CORE(0), ldo_core_word(true, 5));
  trims[0] = 5;
  ctx.step(setup.switch_time + 10);
  {
    const int leave = trace.at(down.cycle + 2);
    const int back = trace.at(down.cycle + 2 + setup.switch_time);
    ctx.check(leave >= 0 && !trace.regulate[leave] && trace.vid[leave] == nominal - 5 && trace.regulate[leave - 1],
              "trim decrease: core 0 did not enter bypass with setpoint %d one edge after the write", nominal - 5);
    ctx.check(back >= 0 && trace.regulate[back] && !trace.regulate[back - 1],
              "trim decrease: core 0 did not regulate again exactly LDO_SWITCH cycles after it left");
  }

  // Floor: a decrease that keeps the setpoint at the floor does not leave regulation
  ctx.info("trims 63 to 58 on core 1, both held at the floor");
  set_lane(ctx, 1, true, 63);
  trims[1] = 63;
  ctx.step(200);
  CoreTrace floor_trace;
  floor_trace.attach(ctx, 1);
  ctx.write_ok(WK_PCU_LDO_CORE(1), ldo_core_word(true, 58));
  trims[1] = 58;
  ctx.step(40);
  for (size_t i = 0; i < floor_trace.regulate.size(); ++i) {
    if (!floor_trace.regulate[i] || floor_trace.vid[i] != setup.vid_min) {
      ctx.check(false, "floor: core 1 left regulation or its setpoint moved (%d)", floor_trace.vid[i]);
      break;
    }
  }
  ctx.check(ctx.checks.trim_in_force[1] == 58, "floor: trim in force of core 1 is %d, expected 58",
            ctx.checks.trim_in_force[1]);

  // A write completing at the edge at which the lane enters regulation acts from the next edge
  ctx.info("trim written at the re-entry edge of core 2");
  CoreTrace entry_trace;
  entry_trace.attach(ctx, 2);
  const int64_t when = ctx.dut_cycle() + 6;
  const ApbResult leave = write_at(ctx, when, WK_PCU_LDO_CORE(2), ldo_core_word(true, 6));
  const ApbResult enter = write_at(ctx, when + 1 + setup.switch_time, WK_PCU_LDO_CORE(2), ldo_core_word(true, 20));
  trims[2] = 20;
  ctx.step(8);
  {
    const int out = entry_trace.at(leave.cycle + 2);
    const int in = entry_trace.at(enter.cycle + 1);
    const int after = entry_trace.at(enter.cycle + 2);
    ctx.check(out >= 0 && !entry_trace.regulate[out], "re-entry: core 2 did not leave regulation after the decrease");
    ctx.check(in >= 0 && after >= 0 && entry_trace.regulate[in] && entry_trace.vid[in] == nominal - 6 &&
                  entry_trace.regulate[after] && entry_trace.vid[after] == nominal - 20,
              "re-entry: core 2 shows setpoint %d then %d, regulate %d then %d; expected %d then %d, regulating",
              in >= 0 ? entry_trace.vid[in] : -1, after >= 0 ? entry_trace.vid[after] : -1,
              in >= 0 ? static_cast<int>(entry_trace.regulate[in]) : -1,
              after >= 0 ? static_cast<int>(entry_trace.regulate[after]) : -1, nominal - 6, nominal - 20);
  }
  ctx.after_edge.clear();
  ctx.step(300);
  expect_settled_lanes(ctx, b.table, all_levels(3), setup, trims, "after the single-core cases");

  // Mid-ramp: trims change while the rails rise and fall, on slow regulators
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.vr[d].step_cycles = 12;
  std::uniform_int_distribution<int> pick(0, kLdoTrimMax);
  for (int level : {7, 1, 5}) {
    ctx.info("trims rewritten while ramping to level %d", level);
    for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(level);
    ctx.wait_strobe();
    for (int round = 0; round < 6; ++round) {
      ctx.step(60);
      for (int k = 0; k < 4; ++k) {
        const int c = static_cast<int>(ctx.rng() % kNumCores);
        trims[c] = pick(ctx.rng);
        set_lane(ctx, c, true, trims[c]);
      }
    }
    if (!wait_domains_at(ctx, b.table, all_levels(level), 30000)) ctx.fail("domains did not reach level %d", level);
    ctx.step(400);
    expect_settled_lanes(ctx, b.table, all_levels(level), setup, trims, "after the mid-ramp trims");
  }
  report_core_rule(ctx);
}
