// One idle core per domain with ample budget
#include "scenario_util.h"

WK_SCENARIO(alloc_idle_core,
            "one idle core per domain with ample budget reaches the requested level", 60000) {
  using namespace wk;
  Bringup b;
  b.level = 7;
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 7;
  bring_up(ctx, b);

  // The lowest core of every domain with two or more cores goes idle
  std::vector<bool> idle(kNumCores, false);
  for (int d = 0; d < kNumDomains; ++d) {
    if (cores_in_domain(d) < 2) continue;
    for (int c = 0; c < kNumCores; ++c) {
      if (domain_of_core(c) == d) {
        idle[c] = true;
        ctx.plants.req_level[c] = 0;
        break;
      }
    }
  }
  ctx.info("cores request {0, 7, ...} per domain, budget %u", b.budget);
  ctx.wait_strobe();
  ctx.step(1100);

  // Requested and target level 7 in every domain with cores
  for (int d = 0; d < kNumDomains; ++d) {
    const uint32_t target = ctx.read(WK_PCU_DOMAIN_TARGET(d));
    const int want = cores_in_domain(d) ? 7 : 0;
    ctx.check(state_field(target, WK_PCU_DOMAIN_TARGET_LEVEL_MASK, WK_PCU_DOMAIN_TARGET_LEVEL_SHIFT) == want &&
                  state_field(target, WK_PCU_DOMAIN_TARGET_REQ_MASK, WK_PCU_DOMAIN_TARGET_REQ_SHIFT) == want,
              "domain %d DOMAIN_TARGET 0x%08x, expected target and request %d", d, target, want);
  }

  // Every core, idle or not, is priced at the domain's level
  for (int c = 0; c < kNumCores; ++c) {
    ctx.check(ctx.last().core_grant[c] == b.table[7].power, "core %d%s granted %u, expected %u", c,
              idle[c] ? " (idle)" : "", ctx.last().core_grant[c], b.table[7].power);
  }

  // The sequencers take every domain to the top level
  if (!wait_domains_at(ctx, b.table, all_levels(7), 8000)) ctx.fail("domains did not reach level 7");
  ctx.expect_read(WK_PCU_ALLOC_STATUS, 0, WK_PCU_ALLOC_STATUS_SCALED, "ALLOC_STATUS.SCALED");
}
