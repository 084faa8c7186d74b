// Interrupt status, enable and o_irq
#include "scenario_util.h"

WK_SCENARIO(irq_basic, "each interrupt source sets its status bit; o_irq follows status and enable",
            80000) {
  using namespace wk;
  Bringup b;
  b.level = 2;
  b.response_timeout = 500;
  bring_up(ctx, b);

  // Period: set when a pass ends
  ctx.info("PERIOD");
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_MASK);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PERIOD);
  ctx.wait_strobe();
  if (!ctx.wait_until([&]() { return ctx.last().irq; }, 1100)) ctx.fail("no PERIOD interrupt");
  ctx.expect_read(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_PERIOD, WK_PCU_IRQ_PERIOD, "IRQ_STATUS.PERIOD");
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_PERIOD);
  ctx.step(1);
  ctx.check(!ctx.last().irq, "o_irq stayed high after the W1C clear");

  // Masked: status sets, o_irq stays low until enabled
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 0);
  ctx.wait_strobe();
  ctx.step(1010);
  ctx.check(!ctx.last().irq, "o_irq high with the enable clear");
  ctx.expect_read(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_PERIOD, WK_PCU_IRQ_PERIOD, "masked IRQ_STATUS.PERIOD");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PERIOD);
  ctx.step(1);
  ctx.check(ctx.last().irq, "o_irq low after enabling a set status bit");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 0);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_MASK);

  // DVFS fault from a clock-generator error
  ctx.info("DVFS_FAULT");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_DVFS_FAULT);
  if (!wait_domains_at(ctx, b.table, all_levels(2), 4000)) ctx.fail("domains did not reach level 2");
  Inject error;
  error.error = true;
  error.apply = false;
  ctx.plants.cg[0].inject(error);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 4;
  if (!ctx.wait_until([&]() { return ctx.last().irq; }, 8000)) ctx.fail("no DVFS_FAULT interrupt");
  ctx.expect_read(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DVFS_FAULT, WK_PCU_IRQ_MASK & ~WK_PCU_IRQ_PERIOD,
                  "IRQ_STATUS.DVFS_FAULT");
  ctx.expect_read(WK_PCU_DVFS_FAULT, 1, 0xff, "DVFS_FAULT");
  ctx.write_ok(WK_PCU_DVFS_FAULT, 1);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DVFS_FAULT);
  ctx.step(1);
  ctx.check(!ctx.last().irq, "o_irq high after clearing DVFS_FAULT");

  // Sense fault from missing samples
  ctx.info("SENSE_FAULT");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_SENSE_FAULT);
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, 8);
  ctx.write_ok(WK_PCU_SITE_CTRL(0), WK_PCU_SITE_CTRL_ENABLE);
  ctx.plants.sites[0].miss_from = ctx.dut_cycle() + 10;
  ctx.plants.sites[0].miss_to = ctx.dut_cycle() + 30;
  if (!ctx.wait_until([&]() { return ctx.last().irq; }, 200)) ctx.fail("no SENSE_FAULT interrupt");
  ctx.expect_read(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SENSE_FAULT, WK_PCU_IRQ_SENSE_FAULT, "IRQ_STATUS.SENSE_FAULT");
  ctx.expect_read(WK_PCU_FAULT_MISS_STATUS, 1, 1, "FAULT_MISS_STATUS");
  ctx.step(50);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SENSE_FAULT);
  ctx.write_ok(WK_PCU_FAULT_MISS_STATUS, 1);
  ctx.write_ok(WK_PCU_SITE_CTRL(0), 0);

  // Droop escalation on domain 0
  ctx.info("DROOP_ESCALATE");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_DROOP_ESCALATE);
  ctx.write_ok(WK_PCU_SITE_CAL(0), WK_PCU_FIELD_PUT(static_cast<uint32_t>(-640), WK_PCU_SITE_CAL_OFFSET_MASK,
                                                     WK_PCU_SITE_CAL_OFFSET_SHIFT) |
                                        WK_PCU_FIELD_PUT(0x2800, WK_PCU_SITE_CAL_GAIN_MASK,
                                                         WK_PCU_SITE_CAL_GAIN_SHIFT));
  ctx.write_ok(WK_PCU_SITE_THRESH(0), WK_PCU_FIELD_PUT(48, WK_PCU_SITE_THRESH1_MASK, WK_PCU_SITE_THRESH1_SHIFT) |
                                          WK_PCU_FIELD_PUT(80, WK_PCU_SITE_THRESH2_MASK,
                                                           WK_PCU_SITE_THRESH2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_HYST(0), 0x00080008);
  ctx.write_ok(WK_PCU_SITE_MASK(0), 1u << ctx.plants.sites[0].home);
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, 20);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 10);
  ctx.write_ok(WK_PCU_SITE_CTRL(0), WK_PCU_SITE_CTRL_ENABLE |
                                        WK_PCU_FIELD_PUT(ctx.plants.sites[0].home, WK_PCU_SITE_CTRL_HOME_MASK,
                                                         WK_PCU_SITE_CTRL_HOME_SHIFT));
  ctx.step(50);
  ctx.plants.sites[0].extra_droop_codes = 60;
  if (!ctx.wait_until([&]() { return ctx.last().irq; }, 300)) ctx.fail("no DROOP_ESCALATE interrupt");
  ctx.expect_read(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DROOP_ESCALATE, WK_PCU_IRQ_DROOP_ESCALATE,
                  "IRQ_STATUS.DROOP_ESCALATE");
  ctx.expect_read(WK_PCU_DROOP_ESC_STATUS, 1u << ctx.plants.sites[0].home, 0xff, "DROOP_ESC_STATUS");
  ctx.plants.sites[0].extra_droop_codes = 0;
  ctx.step(300);
  ctx.expect_read(WK_PCU_DROOP_LEVEL, 0, 0xffff, "DROOP_LEVEL after release");
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_MASK);
  ctx.write_ok(WK_PCU_DROOP_ESC_STATUS, 0xff);
  ctx.step(1);
  ctx.check(!ctx.last().irq, "o_irq high after clearing every status bit");
}
