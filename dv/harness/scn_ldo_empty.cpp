// Held VIDs of empty domains at four cores
#include "ldo_util.h"

WK_SCENARIO(ldo_empty, "at four cores the empty domains hold 255 and issue nothing while the others regulate", 120000) {
  using namespace wk;
  if (kNumCores != 4) ctx.fail("needs the cores4 build (this build has %d cores)", kNumCores);
  LdoSetup setup;
  setup.headroom = 4;
  setup.switch_time = 12;
  const std::vector<int> trims = {12, 20, 30, 6};
  Bringup b;
  b.level = 2;
  ldo_bring_up(ctx, b, setup, trims);
  CommandLog log;
  log.attach(ctx);

  // Held VIDs sampled at every step of two rises and a fall
  for (int level : {2, 7, 0, 5}) {
    ctx.info("level %d", level);
    if (!settle_at(ctx, b.table, all_levels(level))) ctx.fail("domains did not reach level %d", level);
    for (int d = 1; d < kNumDomains; d += 2) {
      ctx.check(cores_in_domain(d) == 0, "domain %d is not empty at four cores", d);
      ctx.expect_read(WK_PCU_LDO_HELD_VID(d), 255, 0xff, "LDO_HELD_VID of an empty domain");
      ctx.check(log.of(d).empty(), "empty domain %d issued %zu commands", d, log.of(d).size());
    }
    expect_settled_lanes(ctx, b.table, all_levels(level), setup, trims, "settled");
  }

  // Mapped lane registers end at core 3
  const ApbResult beyond = ctx.access(false, WK_PCU_LDO_CORE_STATE(kNumCores));
  ctx.check(beyond.error, "LDO_CORE_STATE of core %d is mapped at four cores", kNumCores);
  const ApbResult fault_hi = ctx.access(false, WK_PCU_LDO_FAULT_HI);
  ctx.check(fault_hi.error, "LDO_FAULT_HI is mapped at four cores");
  report_core_rule(ctx);
}
