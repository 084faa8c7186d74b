// Setpoints clipped at 0 on a low VF table
#include "ldo_util.h"

namespace {

using namespace wk;

// Same ratios as the standard table, with every VID below the largest trim
VfTable low_table() {
  VfTable table = standard_table();
  for (int l = 0; l < kNumLevels; ++l) table[l].vid = static_cast<uint8_t>(40 + 6 * l);
  return table;
}

// Count the lanes whose trim exceeds the nominal VID of the level
int clipped_lanes(const VfTable& table, int level, const std::vector<int>& trims) {
  int count = 0;
  for (int trim : trims) count += trim > table[level].vid;
  return count;
}

}  // namespace

WK_SCENARIO(ldo_clip, "trims above the nominal VID clip the setpoint at 0, below, at and above the floor, through a rise and a fall",
            300000) {
  using namespace wk;
  LdoSetup setup;
  setup.headroom = 4;
  setup.switch_time = 12;
  setup.vid_min = 0;

  // Per domain: far above N at every low level, above N at level 0 only, equal to N at level 0, ordinary
  const int pattern[] = {63, 46, 40, 12};
  std::vector<int> trims(kNumCores);
  for (int c = 0; c < kNumCores; ++c) trims[c] = pattern[(c + domain_of_core(c)) % 4];

  Bringup b;
  b.table = low_table();
  b.level = 0;
  ldo_bring_up(ctx, b, setup, trims);
  ctx.check(clipped_lanes(b.table, 0, trims) > 0, "no lane has a trim above the nominal VID at level 0");

  // Settle at level 0 with no floor, so the clipped lanes regulate at setpoint 0
  if (!settle_at(ctx, b.table, all_levels(0))) ctx.fail("domains did not settle at level 0");
  ctx.info("level 0 (N %d), floor %d, %d lanes clipped", b.table[0].vid, setup.vid_min,
           clipped_lanes(b.table, 0, trims));
  expect_settled_lanes(ctx, b.table, all_levels(0), setup, trims, "level 0, floor 0");

  // Rise to the top level, where only trim 63 still clips, then fall back
  for (int level : {7, 3, 0}) {
    ctx.info("level %d (N %d), %d lanes clipped", level, b.table[level].vid, clipped_lanes(b.table, level, trims));
    if (!settle_at(ctx, b.table, all_levels(level), 8000)) ctx.fail("domains did not reach level %d", level);
    expect_settled_lanes(ctx, b.table, all_levels(level), setup, trims, "after the level change, floor 0");
  }

  // Raise the floor above the clipped setpoint, with headroom left
  ctx.info("floor raised to 30");
  setup.vid_min = 30;
  program_ldo(ctx, setup);
  ctx.step(200);
  expect_settled_lanes(ctx, b.table, all_levels(0), setup, trims, "level 0, floor 30");

  // Raise it past the headroom, so the clipped lanes go to bypass
  ctx.info("floor raised to 38");
  setup.vid_min = 38;
  program_ldo(ctx, setup);
  ctx.step(200);
  expect_settled_lanes(ctx, b.table, all_levels(0), setup, trims, "level 0, floor 38");

  // Rise to level 3, where the floor leaves headroom again
  ctx.info("level 3 with floor 38");
  if (!settle_at(ctx, b.table, all_levels(3), 8000)) ctx.fail("domains did not reach level 3");
  expect_settled_lanes(ctx, b.table, all_levels(3), setup, trims, "level 3, floor 38");
  report_core_rule(ctx);
}
