// Setpoint floor and headroom limits
#include "ldo_util.h"

WK_SCENARIO(ldo_floor, "floor clamping at level 0, headroom at and one below its limit, a rise with a clamped setpoint",
            200000) {
  using namespace wk;
  LdoSetup setup;
  setup.headroom = 10;
  setup.switch_time = 10;
  setup.vid_min = 110;

  // Per domain: clamped deep trim, exactly at the limit, one below it, clamped moderate trim
  const int pattern[] = {63, 10, 9, 30};
  std::vector<int> trims(kNumCores);
  for (int c = 0; c < kNumCores; ++c) trims[c] = pattern[(c + domain_of_core(c)) % 4];

  Bringup b;
  b.level = 0;
  ldo_bring_up(ctx, b, setup, trims);
  if (!settle_at(ctx, b.table, all_levels(0))) ctx.fail("domains did not settle at level 0");
  ctx.step(200);
  ctx.info("level 0 (N %d), floor %d, headroom %d", b.table[0].vid, setup.vid_min, setup.headroom);
  expect_settled_lanes(ctx, b.table, all_levels(0), setup, trims, "floor 110, headroom 10");

  // Floor one code higher: the clamped lanes lose one code of headroom and switch to bypass
  ctx.info("floor raised to 111");
  setup.vid_min = 111;
  program_ldo(ctx, setup);
  ctx.step(200);
  expect_settled_lanes(ctx, b.table, all_levels(0), setup, trims, "floor 111, headroom 10");

  // Headroom one lower: they regulate again at the floor after their switch time
  ctx.info("headroom lowered to 9");
  setup.headroom = 9;
  program_ldo(ctx, setup);
  ctx.step(200);
  expect_settled_lanes(ctx, b.table, all_levels(0), setup, trims, "floor 111, headroom 9");
  setup.vid_min = 110;
  setup.headroom = 10;
  program_ldo(ctx, setup);
  ctx.step(200);

  // Rise with the clamped lanes regulating at the floor; their held VID follows N, so it completes
  ctx.info("rise to level 2 with setpoints clamped at the floor");
  std::vector<int> clamped;
  for (int c = 0; c < kNumCores; ++c) {
    if (trims[c] == 63) clamped.push_back(c);
  }
  bool left = false;
  ctx.after_edge.push_back([&](const PortSample& s) {
    for (int c : clamped) left = left || !s.ldo_regulate[c] || s.ldo_vid[c] != setup.vid_min;
  });
  if (!settle_at(ctx, b.table, all_levels(2), 8000)) ctx.fail("the rise with clamped setpoints did not complete");
  ctx.after_edge.clear();
  ctx.check(!left, "a lane clamped at the floor left regulation or moved its setpoint during the rise");
  for (int c : clamped) {
    const LaneState lane = read_lane(ctx, c);
    ctx.check(lane.regulate && lane.setpoint == setup.vid_min && lane.held == b.table[2].vid,
              "core %d after the rise: regulate %d, setpoint %d, held %d; expected 1, %d, %d", c, lane.regulate,
              lane.setpoint, lane.held, setup.vid_min, b.table[2].vid);
  }
  expect_settled_lanes(ctx, b.table, all_levels(2), setup, trims, "level 2");

  // Fall back to level 0 keeps the clamped lanes at the floor
  if (!settle_at(ctx, b.table, all_levels(0), 8000)) ctx.fail("the fall to level 0 did not complete");
  expect_settled_lanes(ctx, b.table, all_levels(0), setup, trims, "level 0 again");
  report_core_rule(ctx);
}
