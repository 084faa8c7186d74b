// Random allocation settings over many periods
#include "scenario_util.h"

WK_SCENARIO(alloc_random, "random weights, minimums, budgets and boosts; grants equal the model",
            400000) {
  using namespace wk;
  Bringup b;
  b.level = 3;
  bring_up(ctx, b);
  const int periods = static_cast<int>(ctx.opt.get_int("periods", 60));
  std::uniform_int_distribution<int> level(0, 7);
  std::uniform_int_distribution<int> weight(0, 255);
  std::uniform_int_distribution<int> coin(0, 3);
  uint64_t compared = 0, scaled_passes = 0, boosts = 0;

  for (int period = 0; period < periods; ++period) {
    // New settings for the next pass
    uint32_t demand = 0;
    for (int c = 0; c < kNumCores; ++c) {
      ctx.plants.req_level[c] = static_cast<uint8_t>(level(ctx.rng));
      ctx.plants.boost_req[c] = coin(ctx.rng) == 0;
    }
    for (int d = 0; d < kNumDomains; ++d) demand += cores_in_domain(d) * b.table[7].power;
    std::vector<uint16_t> mins(kNumCores);
    std::vector<uint8_t> weights(kNumCores);
    for (int c = 0; c < kNumCores; ++c) {
      const int kind = coin(ctx.rng);
      mins[c] = static_cast<uint16_t>(kind == 0 ? 0 : std::uniform_int_distribution<int>(0, 1200)(ctx.rng));
      weights[c] = static_cast<uint8_t>(kind == 1 ? 0 : weight(ctx.rng));
    }
    const int budget_kind = coin(ctx.rng);
    uint32_t budget;
    if (budget_kind == 0) {
      budget = std::uniform_int_distribution<uint32_t>(0, demand / 4)(ctx.rng);
    } else if (budget_kind == 1) {
      budget = std::uniform_int_distribution<uint32_t>(0, 2 * demand)(ctx.rng);
    } else if (budget_kind == 2) {
      budget = WK_PCU_BUDGET_MASK;
    } else {
      budget = std::uniform_int_distribution<uint32_t>(demand / 2, demand)(ctx.rng);
    }
    const uint32_t quantum = std::uniform_int_distribution<uint32_t>(0, 400)(ctx.rng);
    program_alloc(ctx, budget, quantum, mins, weights);

    // Apply, let the pass finish, compare with the model
    ctx.wait_strobe();
    ctx.step(1010);
    for (int c = 0; c < kNumCores; ++c) {
      ctx.check(ctx.last().core_grant[c] == ctx.model.expected_grant(c),
                "period %d core %d grant %u, model %u", period, c, ctx.last().core_grant[c],
                ctx.model.expected_grant(c));
      ctx.check(ctx.last().core_boost_ack[c] == ctx.model.expected_boost_ack(c),
                "period %d core %d boost ack %d, model %d", period, c,
                static_cast<int>(ctx.last().core_boost_ack[c]),
                static_cast<int>(ctx.model.expected_boost_ack(c)));
      boosts += ctx.last().core_boost_ack[c];
      ++compared;
    }
    const uint32_t status = ctx.read(WK_PCU_ALLOC_STATUS);
    scaled_passes += status & WK_PCU_ALLOC_STATUS_SCALED;
    ctx.read(WK_PCU_GRANT_SUM);
    ctx.read(WK_PCU_BUDGET);
    if (period % 10 == 9) {
      ctx.info("period %d: %llu grants compared, %llu scaled passes, %llu boosts", period,
               static_cast<unsigned long long>(compared), static_cast<unsigned long long>(scaled_passes),
               static_cast<unsigned long long>(boosts));
    }
  }
  ctx.check(scaled_passes > 0, "no pass was scaled; the random budgets missed that case");
  ctx.check(boosts > 0, "no boost was admitted; the random budgets missed that case");
}
