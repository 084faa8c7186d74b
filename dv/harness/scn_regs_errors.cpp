// PSLVERR cases of the register map
#include "scenario_util.h"

WK_SCENARIO(regs_errors,
            "unmapped and reserved addresses, read-only writes, partial strobes, VF writes while "
            "enabled, illegal VF commits",
            40000) {
  using namespace wk;

  // Unmapped: reserved regions, holes and entries past the build's sizes
  ctx.info("unmapped addresses");
  std::vector<uint16_t> unmapped = {0x3010, 0x3ffc, 0x4030, 0x4ffc, 0x500c, 0x5010, 0x5ffc, 0x6034,
                                    0x6ffc, 0x7048, 0x7ffc, 0xa020, 0xaffc,
                                    0xb018, 0xbffc, 0xd05c, 0xd11c, 0xe000, 0xfffc, 0x0014, 0x0024,
                                    0x0ffc, 0x1014, 0x101c, 0x180c, 0x181c, 0x1ffc, 0x2110, 0x2ffc,
                                    0x8014, 0x8420, 0x84fc, 0x9040, 0x9140, 0x9ffc};
  if (kNumSites < 64) {
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_SITE_CTRL(kNumSites)));
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_SITE_STATUS(kNumSites)));
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_SITE_MASK(kNumSites)));
  }
  if (kNumSockets < 16) {
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_SOCK_C(kNumSockets)));
  }
  if (kNumCores < 64) {
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_CORE_MIN(kNumCores)));
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_CORE_WEIGHT(kNumCores)));
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_CORE_GRANT(kNumCores)));
  }
  for (uint16_t addr : unmapped) {
    ctx.expect_read_err(addr);
    ctx.write_err(addr, 0xffffffff);
  }
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xffffffff, "IRQ_ENABLE after unmapped writes");

  // Read-only registers refuse writes and keep their value
  ctx.info("writes to read-only registers");
  const uint16_t fixed_ro[] = {WK_PCU_ID, WK_PCU_BUILD, WK_PCU_THERMAL,
                               static_cast<uint16_t>(WK_PCU_SITE_STATUS(0)), WK_PCU_FAULT_LIVE,
                               WK_PCU_DROOP_LEVEL, WK_PCU_ALLOC_STATUS, WK_PCU_GRANT_SUM, WK_PCU_BUDGET,
                               static_cast<uint16_t>(WK_PCU_CORE_GRANT(0)),
                               static_cast<uint16_t>(WK_PCU_DOMAIN_TARGET(3)), WK_PCU_DVFS_STATUS,
                               static_cast<uint16_t>(WK_PCU_DOMAIN_STATE(2))};
  for (uint16_t addr : fixed_ro) {
    const uint32_t before = ctx.read(addr);
    ctx.write_err(addr, ~before);
    ctx.expect_read(addr, before, 0xffffffff, "read-only register after a write");
  }
  ctx.write_err(WK_PCU_TIMESTAMP_LO, 0);
  ctx.write_err(WK_PCU_TIMESTAMP_HI, 0xffffffff);
  ctx.expect_read(WK_PCU_TIMESTAMP_HI, 0, 0xffffffff, "TIMESTAMP_HI after a write");

  // Partial strobes
  ctx.info("partial write strobes");
  for (uint8_t strb : {0x0, 0x1, 0x3, 0x7, 0xe, 0x8}) {
    ctx.write_err(WK_PCU_IRQ_ENABLE, 0xf, strb);
    ctx.write_err(WK_PCU_BUDGET_CEIL, 0x1234, strb);
    ctx.write_err(0x3000, 0x1, strb);
  }
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xffffffff, "IRQ_ENABLE after partial writes");
  ctx.expect_read(WK_PCU_BUDGET_CEIL, 0, 0xffffffff, "BUDGET_CEIL after partial writes");

  // Unused bits read 0
  ctx.info("unused bits");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 0xffffffff);
  ctx.expect_read(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_MASK, 0xffffffff, "IRQ_ENABLE all ones");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 0);
  ctx.write_ok(WK_PCU_SITE_MASK(0), 0xffffffff);
  ctx.expect_read(WK_PCU_SITE_MASK(0), 0xff, 0xffffffff, "SITE_MASK all ones");
  ctx.write_ok(WK_PCU_SITE_MASK(0), 0);
  ctx.write_ok(WK_PCU_CORE_WEIGHT(1), 0xffffffff);
  ctx.expect_read(WK_PCU_CORE_WEIGHT(1), 0xff, 0xffffffff, "CORE_WEIGHT all ones");
  ctx.write_ok(WK_PCU_DVFS_ACCEPT_TIMEOUT, 0xffffffff);
  ctx.expect_read(WK_PCU_DVFS_ACCEPT_TIMEOUT, WK_PCU_DVFS_TIMEOUT_MASK, 0xffffffff, "timeout all ones");
  ctx.write_ok(WK_PCU_DVFS_ACCEPT_TIMEOUT, 0);

  // Loop commit written twice while pending
  ctx.write_ok(WK_PCU_BUDGET_CEIL, 5000);
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
  ctx.expect_read(WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP, 0xffffffff, "COMMIT while pending");
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
  ctx.wait_strobe();
  ctx.step(2);
  ctx.expect_read(WK_PCU_COMMIT, 0, 0xffffffff, "COMMIT after the apply");

  // Illegal tables: VID or ratio falling between levels
  ctx.info("illegal VF commits");
  VfTable table = standard_table();
  program_vf(ctx, table, false);
  ctx.write_ok(WK_PCU_VF_LEVEL(3), vf_level_word({static_cast<uint8_t>(table[2].vid - 1), table[3].ratio, 0, 0}));
  ctx.write_err(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  ctx.write_ok(WK_PCU_VF_LEVEL(3), vf_level_word({table[3].vid, static_cast<uint8_t>(table[2].ratio - 1), 0, 0}));
  ctx.write_err(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  ctx.expect_read(WK_PCU_DVFS_STATUS, 0, WK_PCU_DVFS_STATUS_VF_PENDING, "VF pending after illegal commits");
  ctx.write_ok(WK_PCU_VF_LEVEL(3), vf_level_word(table[3]));
  ctx.write_ok(WK_PCU_VF_COMMIT, 0);
  ctx.write_ok(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  ctx.expect_read(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO, 0xffffffff, "VF_COMMIT while pending");
  ctx.wait_strobe();
  ctx.step(2);
  ctx.expect_read(WK_PCU_VF_COMMIT, 0, 0xffffffff, "VF_COMMIT after the apply");

  // VF writes while enabled
  ctx.info("VF writes while enabled");
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, table[0].vid, table[0].ratio);
  set_dvfs_enable(ctx, true);
  ctx.step(20);
  for (int l = 0; l < kNumLevels; l += 3) {
    ctx.write_err(WK_PCU_VF_LEVEL(l), 0);
    ctx.write_err(WK_PCU_VF_POWER(l), 0);
    ctx.expect_read(WK_PCU_VF_LEVEL(l), vf_level_word(table[l]), 0xffffffff, "VF_LEVEL while enabled");
    ctx.expect_read(WK_PCU_VF_POWER(l), vf_power_word(table[l]), 0xffffffff, "VF_POWER while enabled");
  }
  ctx.write_err(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  ctx.write_err(WK_PCU_VF_COMMIT, 0);

  // Disable: writes are accepted again once nothing is outstanding
  set_dvfs_enable(ctx, false);
  if (!poll(ctx, WK_PCU_DVFS_STATUS, WK_PCU_DVFS_STATUS_ACTIVE, 0, 2000)) ctx.fail("sequencers stayed active");
  ctx.write_ok(WK_PCU_VF_POWER(7), vf_power_word(table[7]));
}
