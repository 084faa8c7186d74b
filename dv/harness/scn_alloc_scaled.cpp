// Budget below the sum of the minimums
#include "scenario_util.h"

WK_SCENARIO(alloc_scaled, "budgets below, at and just above the sum of the minimums", 80000) {
  using namespace wk;
  Bringup b;
  b.level = 6;
  bring_up(ctx, b);

  // Minimums below every demand, so that each counts in full
  std::vector<uint16_t> mins(kNumCores);
  std::vector<uint8_t> weights(kNumCores);
  uint32_t total = 0;
  for (int c = 0; c < kNumCores; ++c) {
    mins[c] = static_cast<uint16_t>(300 + 13 * c);
    weights[c] = static_cast<uint8_t>(1 + c % 5);
    total += mins[c];
  }

  const uint32_t budgets[] = {0, 1, total / 3, total * 3 / 5, total - 1, total, total + 1, total + 257};
  for (uint32_t budget : budgets) {
    program_alloc(ctx, budget, 0, mins, weights);
    ctx.wait_strobe();
    ctx.step(1010);
    const bool scaled = budget < total;
    uint64_t sum = 0;
    for (int c = 0; c < kNumCores; ++c) {
      const uint16_t g = ctx.last().core_grant[c];
      sum += g;
      ctx.check(g == ctx.model.expected_grant(c), "budget %u core %d grant %u, model %u", budget, c, g,
                ctx.model.expected_grant(c));
      if (scaled) ctx.check(g <= mins[c], "budget %u core %d grant %u above its minimum %u", budget, c, g, mins[c]);
      if (budget == total) ctx.check(g == mins[c], "budget %u core %d grant %u, expected its minimum", budget, c, g);
    }
    ctx.check(sum <= budget, "budget %u: grants sum to %llu", budget, static_cast<unsigned long long>(sum));
    ctx.expect_read(WK_PCU_ALLOC_STATUS, scaled ? WK_PCU_ALLOC_STATUS_SCALED : 0, WK_PCU_ALLOC_STATUS_SCALED,
                    "ALLOC_STATUS.SCALED");
    ctx.expect_read(WK_PCU_BUDGET, budget, WK_PCU_BUDGET_MASK, "BUDGET");
    ctx.expect_read(WK_PCU_GRANT_SUM, static_cast<uint32_t>(sum), WK_PCU_BUDGET_MASK, "GRANT_SUM");
    ctx.info("budget %u of minimums %u: grants %llu%s", budget, total, static_cast<unsigned long long>(sum),
             scaled ? ", scaled" : "");
  }
}
