// VF table writes only while the sequencers are disabled
#include "scenario_util.h"

WK_SCENARIO(vf_table_protect,
            "VF writes and VF_COMMIT while enabled fail; disable, rewrite, commit, enable, "
            "resynchronize",
            100000) {
  using namespace wk;
  Bringup b;
  b.level = 5;
  bring_up(ctx, b);
  if (!wait_domains_at(ctx, b.table, all_levels(5), 6000)) ctx.fail("domains did not reach level 5");

  // A site on domain 0 watches for a droop reference jump
  ctx.write_ok(WK_PCU_SITE_CAL(0), WK_PCU_FIELD_PUT(static_cast<uint32_t>(-640), WK_PCU_SITE_CAL_OFFSET_MASK,
                                                     WK_PCU_SITE_CAL_OFFSET_SHIFT) |
                                        WK_PCU_FIELD_PUT(0x2800, WK_PCU_SITE_CAL_GAIN_MASK,
                                                         WK_PCU_SITE_CAL_GAIN_SHIFT));
  ctx.write_ok(WK_PCU_SITE_THRESH(0), WK_PCU_FIELD_PUT(64, WK_PCU_SITE_THRESH1_MASK, WK_PCU_SITE_THRESH1_SHIFT) |
                                          WK_PCU_FIELD_PUT(96, WK_PCU_SITE_THRESH2_MASK,
                                                           WK_PCU_SITE_THRESH2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_HYST(0), WK_PCU_FIELD_PUT(8, WK_PCU_SITE_HYST1_MASK, WK_PCU_SITE_HYST1_SHIFT) |
                                        WK_PCU_FIELD_PUT(8, WK_PCU_SITE_HYST2_MASK, WK_PCU_SITE_HYST2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_MASK(0), 1u << ctx.plants.sites[0].home);
  ctx.write_ok(WK_PCU_SITE_CTRL(0), WK_PCU_SITE_CTRL_ENABLE |
                                        WK_PCU_FIELD_PUT(ctx.plants.sites[0].home, WK_PCU_SITE_CTRL_HOME_MASK,
                                                         WK_PCU_SITE_CTRL_HOME_SHIFT));
  ctx.step(100);
  uint64_t throttled = 0;
  ctx.after_edge.push_back([&](const PortSample& s) {
    for (int c = 0; c < kNumCores; ++c) {
      if (domain_of_core(c) == ctx.plants.sites[0].home && s.core_throttle[c]) ++throttled;
    }
  });

  // Writes while enabled fail and change nothing
  ctx.info("VF writes while enabled");
  VfTable raised = b.table;
  for (int l = 3; l < kNumLevels; ++l) raised[l].vid = static_cast<uint8_t>(raised[l].vid + 10);
  ctx.write_err(WK_PCU_VF_LEVEL(5), vf_level_word(raised[5]));
  ctx.write_err(WK_PCU_VF_POWER(5), vf_power_word(raised[5]));
  ctx.write_err(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  ctx.write_err(WK_PCU_VF_COMMIT, 0);
  ctx.expect_read(WK_PCU_VF_LEVEL(5), vf_level_word(b.table[5]), 0xffffffff, "VF_LEVEL(5)");
  ctx.expect_read(WK_PCU_VF_POWER(5), vf_power_word(b.table[5]), 0xffffffff, "VF_POWER(5)");
  ctx.expect_read(WK_PCU_DVFS_STATUS, WK_PCU_DVFS_STATUS_ACTIVE,
                  WK_PCU_DVFS_STATUS_ACTIVE | WK_PCU_DVFS_STATUS_VF_PENDING, "DVFS_STATUS");

  // Disable and wait for the sequencers to stop
  ctx.info("disable, rewrite with higher voltages, commit, enable");
  set_dvfs_enable(ctx, false);
  if (!poll(ctx, WK_PCU_DVFS_STATUS, WK_PCU_DVFS_STATUS_ACTIVE, 0, 2000)) {
    ctx.fail("DVFS_STATUS.ACTIVE stayed high after disable");
  }
  for (int d = 0; d < kNumDomains; ++d) {
    const uint32_t state = domain_state(ctx, d);
    ctx.check(!(state & (WK_PCU_DOMAIN_STATE_VID_KNOWN | WK_PCU_DOMAIN_STATE_RATIO_KNOWN)),
              "domain %d keeps a known bit while disabled (0x%08x)", d, state);
  }

  // Rewrite, commit and enable at once; nothing may move before the apply
  CommandLog log;
  log.attach(ctx);
  program_vf(ctx, raised);
  set_dvfs_enable(ctx, true);
  ctx.expect_read(WK_PCU_DVFS_STATUS, WK_PCU_DVFS_STATUS_VF_PENDING, WK_PCU_DVFS_STATUS_VF_PENDING,
                  "DVFS_STATUS.VF_PENDING");
  ctx.write_err(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  ctx.wait_strobe();
  const uint64_t apply_cycle = ctx.cycle();
  ctx.check(log.entries.empty(), "a command was issued before the VF table was applied");
  if (!wait_domains_at(ctx, raised, all_levels(5), 8000)) ctx.fail("domains did not reach new level 5");

  // Resynchronization: frequency to level 0, voltage to the new V5, frequency to F5
  for (int d = 0; d < kNumDomains; ++d) {
    if (cores_in_domain(d) == 0) continue;
    const auto cmds = log.of(d, apply_cycle);
    const bool order = cmds.size() >= 3 && !cmds[0].voltage && cmds[0].code == raised[0].ratio &&
                       cmds[1].voltage && cmds[1].code == raised[5].vid && !cmds[2].voltage &&
                       cmds[2].code == raised[5].ratio;
    ctx.check(order, "domain %d did not resynchronize as F0, V5, F5 (%zu commands)", d, cmds.size());
  }
  ctx.check(throttled == 0, "the droop reference moved: %llu core-cycles throttled",
            static_cast<unsigned long long>(throttled));
  ctx.expect_read(WK_PCU_VF_LEVEL(5), vf_level_word(raised[5]), 0xffffffff, "VF_LEVEL(5) after commit");
}
