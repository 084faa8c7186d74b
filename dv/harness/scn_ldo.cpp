// LDO lanes through level rises and falls, printed
#include "ldo_util.h"

WK_SCENARIO(ldo, "per-core setpoints, states, plant voltages and held VIDs through level rises and falls",
            200000) {
  using namespace wk;
  LdoSetup setup;
  setup.headroom = static_cast<int>(ctx.opt.get_int("headroom", 4));
  setup.switch_time = static_cast<int>(ctx.opt.get_int("switch", 24));
  setup.vid_min = static_cast<int>(ctx.opt.get_int("floor", 100));
  const int trim_all = static_cast<int>(ctx.opt.get_int("trim", -2));
  std::vector<int> trims = mixed_trims(setup.headroom);
  if (trim_all >= -1) trims.assign(kNumCores, trim_all);

  Bringup b;
  b.level = 1;
  ldo_bring_up(ctx, b, setup, trims);
  ctx.info("LDO headroom %d, switch time %d, floor %d", setup.headroom, setup.switch_time, setup.vid_min);
  if (!settle_at(ctx, b.table, all_levels(1))) ctx.fail("domains did not reach level 1");
  print_lanes(ctx, "level 1, settled");
  expect_settled_lanes(ctx, b.table, all_levels(1), setup, trims, "level 1");

  // Rise, printed while the sequencers wait on the held VID
  const int top = static_cast<int>(ctx.opt.get_int("top", 6));
  ctx.info("rising to level %d", top);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(top);
  ctx.wait_strobe();
  const bool waiting = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (cores_in_domain(d) && ctx.model.vid(d) == b.table[top].vid && ctx.model.held_vid(d) < b.table[top].vid)
            return true;
        }
        return false;
      },
      3000);
  if (waiting) print_lanes(ctx, "rise, acknowledged, lanes switching");
  if (!wait_domains_at(ctx, b.table, all_levels(top), 20000)) ctx.fail("domains did not reach level %d", top);
  ctx.step(300);
  print_lanes(ctx, "top level, settled");
  expect_settled_lanes(ctx, b.table, all_levels(top), setup, trims, "top level");

  // Fall, printed while the rails come down
  const int bottom = static_cast<int>(ctx.opt.get_int("bottom", 0));
  ctx.info("falling to level %d", bottom);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(bottom);
  ctx.wait_strobe();
  const bool falling = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (cores_in_domain(d) && ctx.last().vr_cmd_valid[d]) return true;
        }
        return false;
      },
      3000);
  ctx.step(6);
  if (falling) print_lanes(ctx, "fall, voltage command issued");
  if (!wait_domains_at(ctx, b.table, all_levels(bottom), 20000)) ctx.fail("domains did not reach level %d", bottom);
  ctx.step(300);
  print_lanes(ctx, "bottom level, settled");
  expect_settled_lanes(ctx, b.table, all_levels(bottom), setup, trims, "bottom level");
  report_core_rule(ctx, trim_all != 0 && trim_all != -1);
}
