// Limits below the sum of the core minimums
#include "core_power.h"

WK_SCENARIO(cap_below_min, "short limit and emergency level lowered below the sum of the minimums", 200000) {
  using namespace wk;
  CorePower cores;
  cores.set_load(1.0);
  cores.attach(ctx);
  PowerSetup setup;
  setup.pl_short_w = 250.0;
  setup.emergency = 1000;
  power_bring_up(ctx, setup);

  // Minimums of 400 units on every core
  std::vector<uint16_t> mins(kNumCores, 400);
  std::vector<uint8_t> weights(kNumCores, 1);
  program_alloc(ctx, setup.ceiling, 0, mins, weights);
  const uint32_t total = 400u * kNumCores;
  ctx.wait_strobe();
  ctx.step(8000);

  // Lower the short limit far below the minimums, with a high proportional gain so that the budget
  // falls within a few periods of the window's rise
  const uint32_t limit = total / 12;
  ctx.info("short limit lowered to %u units, minimums sum to %u", limit, total);
  ctx.write_ok(cap_limit_addr(0), limit | kCapEnable);
  ctx.write_ok(cap_kp_addr(0), 0x4000);
  commit_loop(ctx);
  int scaled = 0;
  for (int period = 0; period < 10; ++period) {
    ctx.wait_strobe();
    ctx.step(1100);
    const uint32_t budget = ctx.read(WK_PCU_BUDGET) & kBudgetField;
    const bool is_scaled = ctx.read(WK_PCU_ALLOC_STATUS) & WK_PCU_ALLOC_STATUS_SCALED;
    uint64_t sum = 0;
    for (int c = 0; c < kNumCores; ++c) {
      sum += ctx.last().core_grant[c];
      if (budget < total) ctx.check(ctx.last().core_grant[c] <= 400, "core %d granted %u above its minimum", c,
                                    ctx.last().core_grant[c]);
    }
    ctx.check(sum <= budget, "grants sum to %llu above the budget %u", static_cast<unsigned long long>(sum), budget);
    ctx.check(is_scaled == (budget < total), "SCALED %d with budget %u and minimums %u", static_cast<int>(is_scaled),
              budget, total);
    scaled += is_scaled;
    ctx.info("period %d: budget %u (%s), grants %llu%s", period, budget,
             binding_name(static_cast<int>((ctx.read(kCapStatus) >> 24) & 7)), static_cast<unsigned long long>(sum),
             is_scaled ? ", scaled" : "");
  }
  ctx.check(scaled > 0, "no pass was scaled below the minimums");

  // The emergency level below the minimums as well
  ctx.plants.therm_trip = true;
  ctx.wait_strobe();
  ctx.wait_strobe();
  ctx.step(1100);
  ctx.expect_read(WK_PCU_BUDGET, setup.emergency, kBudgetField, "BUDGET under the trip");
  ctx.expect_read(WK_PCU_ALLOC_STATUS, WK_PCU_ALLOC_STATUS_SCALED, WK_PCU_ALLOC_STATUS_SCALED, "SCALED under the trip");
  ctx.plants.therm_trip = false;
  ctx.step(100);
}
