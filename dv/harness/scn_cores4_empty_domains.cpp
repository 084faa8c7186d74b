// Empty domains at four cores
#include "scenario_util.h"

WK_SCENARIO(cores4_empty_domains, "at four cores the empty domains see no command and no grant",
            80000) {
  using namespace wk;
  if (kNumCores != 4) ctx.fail("needs the cores4 build (this build has %d cores)", kNumCores);
  Bringup b;
  b.level = 7;
  bring_up(ctx, b);
  CommandLog log;
  log.attach(ctx);

  // Ramp the populated domains; answer the empty ones with strays
  if (!wait_domains_at(ctx, b.table, all_levels(7), 8000)) ctx.fail("domains did not reach level 7");
  uint32_t strays = 0;
  for (int d = 1; d < kNumDomains; d += 2) {
    ctx.plants.vr[d].stray(b.table[7].vid, false);
    ctx.step(3);
    ctx.plants.cg[d].stray(b.table[7].ratio, false);
    ctx.step(3);
    strays += 2;
  }
  for (int level : {3, 0, 5}) {
    for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(level);
    ctx.wait_strobe();
  }
  if (!wait_domains_at(ctx, b.table, all_levels(5), 8000)) ctx.fail("domains did not reach level 5");

  // Empty domains: no command, target 0, no state
  for (int d = 1; d < kNumDomains; d += 2) {
    ctx.check(cores_in_domain(d) == 0, "domain %d is not empty at four cores", d);
    ctx.check(log.of(d).empty(), "empty domain %d issued %zu commands", d, log.of(d).size());
    ctx.expect_read(WK_PCU_DOMAIN_TARGET(d), 0, 0xffffffff, "DOMAIN_TARGET of an empty domain");
    ctx.expect_read(WK_PCU_DOMAIN_STATE(d), 0,
                    WK_PCU_DOMAIN_STATE_VID_KNOWN | WK_PCU_DOMAIN_STATE_RATIO_KNOWN |
                        WK_PCU_DOMAIN_STATE_FAULT | WK_PCU_DOMAIN_STATE_BUSY,
                    "DOMAIN_STATE of an empty domain");
    ctx.check(ctx.plants.vr[d].accepted == 0 && ctx.plants.cg[d].accepted == 0,
              "the plant of empty domain %d accepted a command", d);
  }
  ctx.expect_read(WK_PCU_DVFS_STRAY, strays, 0xffff, "DVFS_STRAY");

  // Grants of the four cores equal the model and the populated domains carry them
  for (int c = 0; c < kNumCores; ++c) {
    ctx.check(domain_of_core(c) % 2 == 0, "core %d sits in an odd domain", c);
    ctx.check(ctx.last().core_grant[c] == ctx.model.expected_grant(c), "core %d grant %u, model %u", c,
              ctx.last().core_grant[c], ctx.model.expected_grant(c));
  }
}
