// Random limits, gains, enables and windows against the model
#include <algorithm>

#include "core_power.h"

WK_SCENARIO(cap_random, "random limits, gains, enables, windows, ceilings and trips; every result equals the model",
            400000) {
  using namespace wk;
  CorePower cores;
  cores.jitter = 0.3;
  cores.attach(ctx);
  PowerSetup setup;
  power_bring_up(ctx, setup);
  std::uniform_int_distribution<int> coin(0, 3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_int_distribution<uint32_t> any22(0, kBudgetField);
  std::uniform_int_distribution<uint32_t> any16(0, 0xFFFF);
  std::uniform_int_distribution<uint32_t> shift(0, 31);
  std::uniform_int_distribution<int> window(0, 31);
  std::uniform_int_distribution<int> level(0, 7);
  const int periods = static_cast<int>(ctx.opt.get_int("periods", 15));
  int bindings[5] = {0, 0, 0, 0, 0};

  for (int period = 0; period < periods; ++period) {
    // New load and requests
    for (int c = 0; c < kNumCores; ++c) {
      cores.set_load(c, unit(ctx.rng));
      ctx.plants.req_level[c] = static_cast<uint8_t>(level(ctx.rng));
    }

    // New limiter settings, mostly near the drawn power, sometimes at the ends of their ranges. Every fifth
    // period in turn favours one binding input, so that each of them is reached. A favoured limiter has limit 0,
    // because one just enabled restarts from the ceiling and must bind at its first step.
    const int favoured = period % 5;
    for (int j = 0; j < kLimiters; ++j) {
      const int kind = coin(ctx.rng);
      uint32_t limit = kind == 0 ? any22(ctx.rng) : static_cast<uint32_t>(unit(ctx.rng) * (j == 2 ? 1500 : 30000));
      bool enable = coin(ctx.rng) != 0;
      if (favoured == j + 1) {
        limit = 0;
        enable = true;
      } else if (favoured != 0 && favoured != 4) {
        limit = kBudgetField;
      }
      ctx.write_ok(cap_limit_addr(j), limit | (enable ? kCapEnable : 0));
      ctx.write_ok(cap_kp_addr(j), kind == 1 ? any16(ctx.rng) : 0x100);
      const WindowCoef coef = window_coef(window(ctx.rng));
      ctx.write_ok(cap_ki_addr(j), kind == 1 ? (any16(ctx.rng) | (shift(ctx.rng) << 16)) : (coef.mantissa | (coef.shift << 16)));
    }
    ctx.write_ok(kTelemWindow, static_cast<uint32_t>(window(ctx.rng) | (window(ctx.rng) << 8) | (window(ctx.rng) << 16)));
    ctx.write_ok(kCapEmergency, any22(ctx.rng) % 40000);
    const uint32_t ceiling = coin(ctx.rng) == 0 ? any22(ctx.rng) : 10000 + any22(ctx.rng) % 25000;
    ctx.write_ok(WK_PCU_BUDGET_CEIL, favoured == 0 ? ceiling % 1000 : ceiling);
    commit_loop(ctx);
    ctx.plants.therm_trip = favoured == 4 || (favoured == 0 && coin(ctx.rng) == 0);

    // Let the period close and the limiters step, then read every result, after the step at s + 73 when a
    // limiter is favoured
    ctx.wait_strobe();
    const int offset = 60 + coin(ctx.rng) * 10;
    ctx.step(static_cast<uint64_t>(favoured >= 1 && favoured <= 3 ? std::max(offset, 80) : offset));
    for (int j = 0; j < kLimiters; ++j) {
      ctx.read(cap_output_addr(j));
      ctx.read(cap_integral_addr(j));
    }
    const uint32_t status = ctx.read(kCapStatus);
    ++bindings[std::min<uint32_t>((status >> 24) & 7, 4)];
    ctx.read(kPowerShort);
    ctx.read(kPowerLong);
    ctx.read(kCurrentAvg);
    ctx.step(1100);
    ctx.read(WK_PCU_BUDGET);
    ctx.read(WK_PCU_GRANT_SUM);
    if (period % 10 == 9) ctx.info("period %d: bindings ceiling %d, short %d, long %d, current %d, trip %d", period,
                                   bindings[0], bindings[1], bindings[2], bindings[3], bindings[4]);
  }
  ctx.plants.therm_trip = false;
  for (int b = 0; b < 5; ++b) ctx.check(bindings[b] > 0, "binding input %s never seen", binding_name(b));
}
