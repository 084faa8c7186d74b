// Reset in mid-ramp with lanes regulating
#include "ldo_util.h"

WK_SCENARIO(ldo_reset, "reset in mid-ramp with lanes regulating, then LDO reads set up in the first cycle after reset",
            200000) {
  using namespace wk;
  LdoSetup setup;
  setup.headroom = 4;
  setup.switch_time = 16;
  setup.vid_min = 100;
  const std::vector<int> trims = mixed_trims(setup.headroom);
  Bringup b;
  b.level = 2;
  ldo_bring_up(ctx, b, setup, trims);
  if (!settle_at(ctx, b.table, all_levels(2))) ctx.fail("domains did not reach level 2");
  expect_settled_lanes(ctx, b.table, all_levels(2), setup, trims, "level 2");

  // The reset drops LDO_SWITCH to 0 while the cores sit below the rail, so the plant must reach
  // the rail at once to stay within the rule's conditions
  ctx.plants.ldo.switch_cycles = 0;

  // Rise with slow regulators, reset while the rails move and lanes still regulate
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.vr[d].step_cycles = 20;
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 6;
  ctx.wait_strobe();
  const bool moving = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (cores_in_domain(d) && !ctx.plants.vr[d].idle()) return true;
        }
        return false;
      },
      3000);
  if (!moving) ctx.fail("no rail started to rise");
  ctx.step(100);
  int regulating = 0;
  for (int c = 0; c < kNumCores; ++c) regulating += ctx.last().ldo_regulate[c];
  ctx.info("reset with %d lanes regulating and the rails rising", regulating);
  ctx.check(regulating > 0, "no lane regulated when the reset came");

  // Outputs in reset: every lane in bypass with setpoint 0
  ctx.hold_reset(true);
  ctx.step(1);
  bool quiet = true;
  ctx.after_edge.push_back([&](const PortSample& s) {
    for (int c = 0; c < kNumCores; ++c) quiet = quiet && !s.ldo_regulate[c] && s.ldo_vid[c] == 0;
  });
  ctx.step(4);
  ctx.after_edge.clear();
  ctx.check(quiet, "a lane regulated or presented a setpoint during reset");
  ctx.hold_reset(false);

  // Reads set up in cycle 0 and right behind it, against their reset values
  const ApbResult ctrl = access_at(ctx, 1, 2, false, WK_PCU_LDO_CTRL);
  ctx.check(!ctrl.error && ctrl.rdata == 0, "LDO_CTRL read from cycle 0: 0x%08x, error %d", ctrl.rdata, ctrl.error);
  ctx.expect_read(WK_PCU_LDO_HELD_VID(0), 255, 0xff, "LDO_HELD_VID after reset");
  ctx.expect_read(WK_PCU_LDO_CORE(kNumCores - 1), 0, 0xffffffff, "LDO_CORE after reset");
  ctx.expect_read(WK_PCU_LDO_FAULT, 0, 0xffffffff, "LDO_FAULT after reset");
  const LaneState lane = read_lane(ctx, 0);
  ctx.check(!lane.regulate && !lane.fault && lane.switched && lane.held == 255,
            "core 0 after reset: regulate %d, fault %d, switched %d, held %d", lane.regulate, lane.fault, lane.switched,
            lane.held);

  // A write set up in cycle 0 after a second reset takes effect
  ctx.reset(3);
  const ApbResult write = access_at(ctx, 1, 1, true, WK_PCU_LDO_HEADROOM, 7);
  ctx.check(!write.error, "LDO_HEADROOM write from cycle 0 returned PSLVERR");
  ctx.expect_read(WK_PCU_LDO_HEADROOM, 7, 0xff, "LDO_HEADROOM written in cycle 0");

  // Let the plants finish the commands accepted before the reset, then bring everything up again
  ctx.info("bring-up after the reset");
  const bool idle = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (!ctx.plants.vr[d].idle() || !ctx.plants.cg[d].idle()) return false;
        }
        return true;
      },
      5000);
  if (!idle) ctx.fail("the plants did not finish their commands after the reset");
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.vr[d].step_cycles = 2;
  ctx.plants.ldo.switch_cycles = setup.switch_time;
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 4;
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, b.table[0].vid);
  program_vf(ctx, b.table);
  program_alloc(ctx, b.budget, 0, {}, {});
  set_dvfs_enable(ctx, true);
  set_lanes(ctx, trims);
  program_ldo(ctx, setup);
  ctx.wait_strobe();
  if (!settle_at(ctx, b.table, all_levels(4), 20000)) ctx.fail("domains did not reach level 4 after the reset");
  expect_settled_lanes(ctx, b.table, all_levels(4), setup, trims, "level 4 after the reset");
  report_core_rule(ctx);
}
