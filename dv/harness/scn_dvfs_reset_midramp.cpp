// Reset in mid-ramp with the plant kept at the top level
#include "scenario_util.h"

WK_SCENARIO(dvfs_reset_midramp,
            "reset mid-ramp with the plant at the top level; the first command after enable is a "
            "frequency command to level 0",
            200000) {
  using namespace wk;
  Bringup b;
  b.level = 7;
  bring_up(ctx, b);
  if (!wait_domains_at(ctx, b.table, all_levels(7), 8000)) ctx.fail("domains did not reach level 7");

  // Start a ramp down and hold the first command at the clock generator
  ctx.info("requesting level 2 with the clock generators stalled");
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.cg[d].ready_mode = Responder::ReadyMode::Never;
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 2;
  const bool held = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (cores_in_domain(d) && !ctx.last().cg_cmd_valid[d]) return false;
        }
        return true;
      },
      6000);
  if (!held) ctx.fail("the ramp-down frequency commands did not appear");

  // Reset while the commands are pending; the plant stays at V7 and F7
  ctx.info("reset with every domain at V7/F7 and a command valid");
  ctx.reset(6);
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.plants.cg[d].ready_mode = Responder::ReadyMode::Always;
    if (cores_in_domain(d) == 0) continue;
    ctx.check(ctx.plants.vr[d].value == b.table[7].vid && ctx.plants.cg[d].value == b.table[7].ratio,
              "plant of domain %d left the top level", d);
  }

  // Stay disabled for a while: nothing may be issued
  CommandLog log;
  log.attach(ctx);
  ctx.step(200);
  ctx.check(log.entries.empty(), "a command was issued with the sequencers disabled after reset");

  // Program again and enable with a middle level requested
  ctx.info("reprogramming, requesting level 4, enabling");
  const uint64_t enable_from = ctx.cycle();
  b.level = 4;
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 4;
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, b.table[0].vid);
  program_vf(ctx, b.table);
  program_alloc(ctx, b.budget, 0, {}, {});
  set_dvfs_enable(ctx, true);
  ctx.wait_strobe();
  if (!wait_domains_at(ctx, b.table, all_levels(4), 12000)) ctx.fail("domains did not reach level 4");

  // Resynchronization order per domain
  for (int d = 0; d < kNumDomains; ++d) {
    if (cores_in_domain(d) == 0) continue;
    const auto cmds = log.of(d, enable_from);
    if (cmds.empty()) {
      ctx.check(false, "domain %d issued no command after enable", d);
      continue;
    }
    ctx.check(!cmds[0].voltage && cmds[0].code == b.table[0].ratio,
              "domain %d: first command after enable is %s %d, expected frequency %d", d,
              cmds[0].voltage ? "voltage" : "frequency", cmds[0].code, b.table[0].ratio);
    int last_vid = -1;
    for (const auto& e : cmds) {
      if (e.voltage) last_vid = e.code;
    }
    ctx.check(last_vid == b.table[4].vid, "domain %d: last voltage command %d, expected %d", d,
              last_vid, b.table[4].vid);
  }

  // Response for a command cut by reset arrives as a stray
  ctx.info("late response to a command cut by reset");
  const uint32_t stray_before = ctx.read(WK_PCU_DVFS_STRAY);
  ctx.plants.cg[0].stray(b.table[2].ratio, false);
  ctx.step(20);
  ctx.expect_read(WK_PCU_DVFS_STRAY, stray_before + 1, 0xffff, "DVFS_STRAY");
}
