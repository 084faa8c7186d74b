// Register reset values
#include "scenario_util.h"

WK_SCENARIO(regs_reset_values, "every register reads its reset value after reset", 20000) {
  using namespace wk;

  // Global region
  ctx.info("global region");
  ctx.expect_read(WK_PCU_IRQ_STATUS, 0, 0xffffffff, "IRQ_STATUS");
  ctx.expect_read(WK_PCU_ID, WK_PCU_ID_VALUE, 0xffffffff, "ID");
  // Release of the register header in every build
  const uint32_t build = (kNumCores << WK_PCU_BUILD_CORES_SHIFT) |
                         (kNumSites << WK_PCU_BUILD_SITES_SHIFT) |
                         (kNumBins << WK_PCU_BUILD_BINS_SHIFT) |
                         (WK_PCU_BUILD_MINOR_VALUE << WK_PCU_BUILD_MINOR_SHIFT) |
                         (WK_PCU_BUILD_MAJOR_VALUE << WK_PCU_BUILD_MAJOR_SHIFT);
  ctx.expect_read(WK_PCU_BUILD, build, 0xffffffff, "BUILD");
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xffffffff, "IRQ_ENABLE");
  ctx.expect_read(WK_PCU_COMMIT, 0, 0xffffffff, "COMMIT");
  ctx.expect_read(WK_PCU_TIMESTAMP_HI, 0, 0xffffffff, "TIMESTAMP_HI");
  ctx.expect_read(WK_PCU_THERMAL, 0, 0xffffffff, "THERMAL");

  // Sense region
  ctx.info("sense region");
  for (int s = 0; s < kNumSites; ++s) {
    ctx.expect_read(WK_PCU_SITE_CTRL(s), 0, 0xffffffff, "SITE_CTRL");
    ctx.expect_read(WK_PCU_SITE_CAL(s), WK_PCU_SITE_CAL_GAIN_RESET << WK_PCU_SITE_CAL_GAIN_SHIFT,
                    0xffffffff, "SITE_CAL");
    ctx.expect_read(WK_PCU_SITE_THRESH(s), 0, 0xffffffff, "SITE_THRESH");
    ctx.expect_read(WK_PCU_SITE_HYST(s), 0, 0xffffffff, "SITE_HYST");
    // Sample field: the spectrum input, which the reference model predicts for every read
    ctx.expect_read(WK_PCU_SITE_STATUS(s), 0, 0xffff000f, "SITE_STATUS");
  }
  ctx.expect_read(WK_PCU_FAULT_MISS_LIMIT, 0, 0xffffffff, "FAULT_MISS_LIMIT");
  ctx.expect_read(WK_PCU_FAULT_STUCK_LIMIT, 0, 0xffffffff, "FAULT_STUCK_LIMIT");
  ctx.expect_read(WK_PCU_FAULT_GOOD_LIMIT, 0, 0xffffffff, "FAULT_GOOD_LIMIT");
  ctx.expect_read(WK_PCU_FAULT_MISS_STATUS, 0, 0xffffffff, "FAULT_MISS_STATUS");
  ctx.expect_read(WK_PCU_FAULT_STUCK_STATUS, 0, 0xffffffff, "FAULT_STUCK_STATUS");
  ctx.expect_read(WK_PCU_FAULT_LIVE, 0, 0xffffffff, "FAULT_LIVE");

  // Droop region
  ctx.info("droop region");
  for (int s = 0; s < kNumSites; ++s) ctx.expect_read(WK_PCU_SITE_MASK(s), 0, 0xffffffff, "SITE_MASK");
  ctx.expect_read(WK_PCU_DROOP_ESC_TIME, 0, 0xffffffff, "DROOP_ESC_TIME");
  ctx.expect_read(WK_PCU_DROOP_HOLD_TIME, 0, 0xffffffff, "DROOP_HOLD_TIME");
  ctx.expect_read(WK_PCU_DROOP_LEVEL, 0, 0xffffffff, "DROOP_LEVEL");
  ctx.expect_read(WK_PCU_DROOP_ESC_STATUS, 0, 0xffffffff, "DROOP_ESC_STATUS");

  // Detection floor
  ctx.expect_read(0x402C, 0x0A00, 0xffffffff, "RES_FLOOR");

  // Allocation region
  ctx.info("allocation region");
  ctx.expect_read(WK_PCU_BUDGET_CEIL, 0, 0xffffffff, "BUDGET_CEIL");
  ctx.expect_read(WK_PCU_BOOST_QUANTUM, 0, 0xffffffff, "BOOST_QUANTUM");
  ctx.expect_read(WK_PCU_ALLOC_STATUS, 0, 0xffffffff, "ALLOC_STATUS");
  ctx.expect_read(WK_PCU_GRANT_SUM, 0, 0xffffffff, "GRANT_SUM");
  ctx.expect_read(WK_PCU_BUDGET, 0, 0xffffffff, "BUDGET");
  for (int c = 0; c < kNumCores; ++c) {
    ctx.expect_read(WK_PCU_CORE_MIN(c), 0, 0xffffffff, "CORE_MIN");
    ctx.expect_read(WK_PCU_CORE_WEIGHT(c), WK_PCU_CORE_WEIGHT_RESET, 0xffffffff, "CORE_WEIGHT");
    ctx.expect_read(WK_PCU_CORE_GRANT(c), 0, 0xffffffff, "CORE_GRANT");
  }
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.expect_read(WK_PCU_DOMAIN_TARGET(d), 0, 0xffffffff, "DOMAIN_TARGET");
  }

  // DVFS region
  ctx.info("DVFS region");
  ctx.expect_read(WK_PCU_DVFS_CTRL, 0, 0xffffffff, "DVFS_CTRL");
  ctx.expect_read(WK_PCU_DVFS_STATUS, 0, 0xffffffff, "DVFS_STATUS");
  ctx.expect_read(WK_PCU_DVFS_FAULT, 0, 0xffffffff, "DVFS_FAULT");
  ctx.expect_read(WK_PCU_DVFS_STRAY, 0, 0xffffffff, "DVFS_STRAY");
  ctx.expect_read(WK_PCU_DVFS_ACCEPT_TIMEOUT, 0, 0xffffffff, "DVFS_ACCEPT_TIMEOUT");
  ctx.expect_read(WK_PCU_DVFS_RESPONSE_TIMEOUT, 0, 0xffffffff, "DVFS_RESPONSE_TIMEOUT");
  ctx.expect_read(WK_PCU_DVFS_BOOT_VID, 0, 0xffffffff, "DVFS_BOOT_VID");
  ctx.expect_read(WK_PCU_VF_COMMIT, 0, 0xffffffff, "VF_COMMIT");
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.expect_read(WK_PCU_DOMAIN_STATE(d), 0, 0xffffffff, "DOMAIN_STATE");
  }
  for (int l = 0; l < kNumLevels; ++l) {
    ctx.expect_read(WK_PCU_VF_LEVEL(l), 0, 0xffffffff, "VF_LEVEL");
    ctx.expect_read(WK_PCU_VF_POWER(l), 0, 0xffffffff, "VF_POWER");
  }

  // Nothing issued and nothing asserted while the reads ran
  ctx.step(16);
  const PortSample& s = ctx.last();
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.check(!s.vr_cmd_valid[d] && !s.cg_cmd_valid[d], "domain %d issued a command while disabled", d);
  }
  ctx.check(!s.irq, "o_irq is high with every enable at 0");
  ctx.info("%llu register reads done", static_cast<unsigned long long>(ctx.apb.completed()));
}
