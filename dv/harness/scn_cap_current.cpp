// Current limit binding while the power limits do not
#include "core_power.h"

WK_SCENARIO(cap_current, "the current limit binds while both power limits stay above the budget", 400000) {
  using namespace wk;
  CorePower cores;
  cores.set_load(1.0);
  cores.attach(ctx);
  PowerSetup setup;
  setup.pl_short_w = 400.0;
  setup.pl_long_w = 400.0;
  // Limit low enough for the current average to pass it within about ten periods
  setup.cur_limit_a = ctx.opt.get_double("cur_limit", 10.0);
  power_bring_up(ctx, setup);

  // Scale the current limiter's gains by the budget drawn per current unit at the top level
  const VfTable& table = setup.table;
  const double full_current = 3.0 * 8 + 2.0 * 6 + 1.0 * 4 + 0.5 * 2;
  const double per_current = table[kNumLevels - 1].power / full_current;
  const WindowCoef coef = window_coef(setup.window_current);
  const uint32_t kp = static_cast<uint32_t>(std::lround(256.0 * per_current));
  const uint32_t ki = static_cast<uint32_t>(std::lround(coef.mantissa * per_current / 32.0));
  ctx.write_ok(cap_kp_addr(2), kp);
  ctx.write_ok(cap_ki_addr(2), ki | ((coef.shift - 5) << 16));
  commit_loop(ctx);
  ctx.info("current limit %.1f A (%u units), gains %u and %u >> %u", setup.cur_limit_a,
           amps_to_units(setup.cur_limit_a), kp, ki, coef.shift - 5);

  PowerMonitor monitor(ctx, setup);
  const int periods = static_cast<int>(ctx.opt.get_int("periods", 40));
  monitor.run(static_cast<uint64_t>(periods) * 4000, 8000);
  const PowerSample& last = monitor.samples.back();
  ctx.info("current average %.2f A against the limit %.1f A", last.current_avg / 256.0 * kAmpsPerUnit,
           setup.cur_limit_a);
  ctx.check(last.binding == kBindCurrent, "binding input %s at the end, expected current", binding_name(last.binding));
  for (int j = 0; j < 2; ++j) {
    const uint32_t output = ctx.read(cap_output_addr(j)) & kBudgetField;
    ctx.check(output > last.budget, "power limiter %d output %u is not above the budget %u", j, output, last.budget);
  }
  ctx.check(last.power_short / 256.0 < watts_to_units(setup.pl_short_w),
            "short-window power %.1f units reached its limit", last.power_short / 256.0);
}
