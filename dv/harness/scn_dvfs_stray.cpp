// Responses with nothing outstanding
#include "scenario_util.h"

WK_SCENARIO(dvfs_stray, "responses with nothing outstanding are discarded and counted", 100000) {
  using namespace wk;
  Bringup b;
  b.level = 3;
  b.enable = false;
  b.response_timeout = 3000;
  bring_up(ctx, b);
  CommandLog log;
  log.attach(ctx);
  uint32_t expected = 0;

  // Strays one at a time, so that no two land in one cycle
  auto stray_each = [&](bool voltage, int code, bool error) {
    for (int d = 0; d < kNumDomains; ++d) {
      if (voltage) {
        ctx.plants.vr[d].stray(code, error);
      } else {
        ctx.plants.cg[d].stray(code, error);
      }
      ctx.step(3);
      ++expected;
    }
  };

  // With the sequencers disabled
  ctx.info("strays while disabled");
  stray_each(true, b.table[3].vid, false);
  stray_each(false, b.table[3].ratio, false);
  stray_each(true, b.table[0].vid, true);
  ctx.check(log.entries.empty(), "a stray response started a command while disabled");
  ctx.expect_read(WK_PCU_DVFS_STRAY, expected, 0xffff, "DVFS_STRAY while disabled");

  // Enabled and settled
  set_dvfs_enable(ctx, true);
  if (!wait_domains_at(ctx, b.table, all_levels(3), 6000)) ctx.fail("domains did not reach level 3");
  const size_t settled_commands = log.entries.size();
  ctx.info("strays while settled at level 3");
  stray_each(true, b.table[3].vid, false);
  stray_each(false, b.table[3].ratio, false);
  stray_each(false, b.table[5].ratio, true);
  ctx.step(50);
  ctx.check(log.entries.size() == settled_commands, "a stray response started a command");
  ctx.expect_read(WK_PCU_DVFS_STRAY, expected, 0xffff, "DVFS_STRAY while settled");
  for (int d = 0; d < kNumDomains; ++d) {
    const uint32_t state = domain_state(ctx, d);
    ctx.check(!(state & WK_PCU_DOMAIN_STATE_FAULT), "domain %d faulted on a stray response", d);
  }

  // A response on the other port while a voltage command is outstanding
  ctx.info("strays on the clock port during a slow voltage raise");
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.vr[d].step_cycles = 30;
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 7;
  std::vector<bool> hit(kNumDomains, false);
  const bool raising = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (cores_in_domain(d) && !hit[d] && ctx.plants.vr[d].pending() > 0) {
            ctx.plants.cg[d].stray(b.table[7].ratio, false);
            hit[d] = true;
            ++expected;
            return false;
          }
        }
        for (int d = 0; d < kNumDomains; ++d) {
          if (cores_in_domain(d) && !hit[d]) return false;
        }
        return true;
      },
      8000);
  if (!raising) ctx.fail("voltage raises did not start");
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.vr[d].step_cycles = 2;
  if (!wait_domains_at(ctx, b.table, all_levels(7), 10000)) ctx.fail("domains did not reach level 7");
  ctx.expect_read(WK_PCU_DVFS_STRAY, expected, 0xffff, "DVFS_STRAY after the raise");

  // Both ports answer in one cycle with nothing outstanding
  ctx.info("both ports of one domain in one cycle");
  ctx.plants.vr[0].stray(b.table[7].vid, false);
  ctx.plants.cg[0].stray(b.table[7].ratio, false);
  ctx.step(10);
  const uint32_t both = ctx.read(WK_PCU_DVFS_STRAY) & 0xffff;
  ctx.check(both == expected + 1 || both == expected + 2,
            "DVFS_STRAY %u after two strays in one cycle, expected %u or %u", both, expected + 1,
            expected + 2);
  ctx.info("two strays in one cycle counted %u", both - expected);

  // A completing answer and a stray on the other port in one cycle
  ctx.info("completion and stray in one cycle");
  const uint32_t base = ctx.read(WK_PCU_DVFS_STRAY) & 0xffff;
  bool paired = false;
  const int d = 0;
  ctx.before_edge.push_back([&](PortSample& s) {
    if (!paired && s.vr_rsp_valid[d] && !s.vr_rsp_error[d]) {
      s.cg_rsp_valid[d] = true;
      s.cg_rsp_ratio[d] = b.table[0].ratio;
      s.cg_rsp_error[d] = false;
      paired = true;
    }
  });
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 5;
  if (!wait_domains_at(ctx, b.table, all_levels(5), 10000)) ctx.fail("domains did not reach level 5");
  ctx.check(paired, "no voltage answer to pair with a stray");
  ctx.expect_read(WK_PCU_DVFS_STRAY, base + 1, 0xffff, "DVFS_STRAY after a paired stray");
  const uint32_t state = domain_state(ctx, d);
  ctx.check(!(state & WK_PCU_DOMAIN_STATE_FAULT) && (state & WK_PCU_DOMAIN_STATE_VID_KNOWN),
            "domain %d state 0x%08x after the paired answer", d, state);
}
