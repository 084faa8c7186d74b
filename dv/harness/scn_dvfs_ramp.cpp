// Full DVFS ramps with retargets and back-pressure
#include "ldo_util.h"

WK_SCENARIO(dvfs_ramp, "ramps across every level, retargets mid-ramp, random back-pressure",
            400000) {
  using namespace wk;
  Bringup b;
  bring_up(ctx, b);

  // Optionally with every core's LDO under control, mixed trims
  const bool ldo = ctx.opt.get_int("ldo", 0) != 0;
  if (ldo) {
    LdoSetup setup;
    setup.switch_time = 20;
    setup.vid_min = 100;
    match_plant(ctx, setup);
    set_lanes(ctx, mixed_trims(setup.headroom));
    program_ldo(ctx, setup);
    ctx.info("LDO control on: headroom %d, switch time %d, floor %d", setup.headroom, setup.switch_time,
             setup.vid_min);
  }
  if (!wait_domains_at(ctx, b.table, all_levels(0), 3000)) ctx.fail("domains did not reach level 0");
  CommandLog log;
  log.attach(ctx);

  // Count passes that change a target while a command is in flight
  uint64_t retargets = 0;
  std::vector<uint16_t> grants;
  ctx.after_edge.push_back([&](const PortSample& s) {
    if (!grants.empty() && s.core_grant != grants) {
      for (int d = 0; d < kNumDomains; ++d) {
        if (s.vr_cmd_valid[d] || s.cg_cmd_valid[d] || !ctx.plants.vr[d].idle() || !ctx.plants.cg[d].idle()) {
          ++retargets;
          break;
        }
      }
    }
    grants = s.core_grant;
  });

  // Step up one level per period, then down
  ctx.info("stepping up and down one level per period");
  for (int step = 0; step < 15; ++step) {
    const int level = step < 8 ? step : 14 - step;
    for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(level);
    ctx.wait_strobe();
  }
  if (!wait_domains_at(ctx, b.table, all_levels(0), 5000)) ctx.fail("domains did not return to level 0");

  // Full swings with slow plants so that targets change mid-ramp
  ctx.info("full swings with slow regulators and random ready");
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.plants.vr[d].step_cycles = 40 + 5 * d;
    ctx.plants.vr[d].ready_mode = Responder::ReadyMode::Random;
    ctx.plants.vr[d].ready_probability = 0.3;
    ctx.plants.cg[d].ready_mode = Responder::ReadyMode::Random;
    ctx.plants.cg[d].ready_probability = 0.25;
    ctx.plants.cg[d].lock_delay = 50;
  }
  const int swing[] = {7, 0, 7, 3, 6, 1, 7, 0};
  for (int level : swing) {
    for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(level);
    ctx.wait_strobe();
  }

  // Random requests per domain, one change per period
  ctx.info("random per-domain requests");
  std::uniform_int_distribution<int> pick(0, 7);
  for (int period = 0; period < 30; ++period) {
    for (int d = 0; d < kNumDomains; ++d) set_domain_requests(ctx, d, pick(ctx.rng));
    ctx.wait_strobe();
  }

  // Settle at a final level on quick plants
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.plants.vr[d].step_cycles = 2;
    ctx.plants.cg[d].lock_delay = 6;
  }
  std::vector<int> final_levels(kNumDomains);
  for (int d = 0; d < kNumDomains; ++d) {
    final_levels[d] = (d * 3) % 8;
    set_domain_requests(ctx, d, final_levels[d]);
  }
  ctx.wait_strobe();
  if (!wait_domains_at(ctx, b.table, final_levels, 30000)) ctx.fail("domains did not settle");

  // Software view of every settled domain
  for (int d = 0; d < kNumDomains; ++d) {
    if (cores_in_domain(d) == 0) continue;
    const uint32_t state = domain_state(ctx, d);
    const VfPoint& p = b.table[final_levels[d]];
    ctx.check(state_field(state, WK_PCU_DOMAIN_STATE_VID_MASK, WK_PCU_DOMAIN_STATE_VID_SHIFT) == p.vid &&
                  state_field(state, WK_PCU_DOMAIN_STATE_RATIO_MASK, WK_PCU_DOMAIN_STATE_RATIO_SHIFT) ==
                      p.ratio &&
                  (state & WK_PCU_DOMAIN_STATE_VID_KNOWN) && (state & WK_PCU_DOMAIN_STATE_RATIO_KNOWN) &&
                  !(state & WK_PCU_DOMAIN_STATE_FAULT),
              "domain %d state 0x%08x does not show level %d", d, state, final_levels[d]);
  }
  ctx.info("%zu commands transferred, %llu passes ended with a command in flight", log.entries.size(),
           static_cast<unsigned long long>(retargets));
  ctx.check(retargets > 0, "no pass ended during a ramp; the retarget case was missed");
  ctx.check(log.entries.size() > 200, "too few commands (%zu) for a ramp test", log.entries.size());
  if (ldo) report_core_rule(ctx);
}
