// Load step against the short power limit
#include "core_power.h"

namespace {

void cap_step(wk::Context& ctx) {
  using namespace wk;

  // Settings from the command line
  PowerSetup setup = power_setup_from(ctx);
  const double load_from = ctx.opt.get_double("load_from", 0.0);
  const double load_to = ctx.opt.get_double("load_to", 1.0);
  const double before = ctx.opt.get_double("before", load_from > 0.0 ? 3.0 : 0.25);
  const double after = ctx.opt.get_double("after", 11.0);
  const double band = ctx.opt.get_double("band", 0.03);
  const double deadline = ctx.opt.get_double("deadline", 10.0);
  const uint64_t window = window_cycles(setup.window_short);
  const int reports = static_cast<int>(ctx.opt.get_int("reports", 4));
  ctx.info("short limit %.1f W (%u units), window %llu cycles, load %.2f to %.2f, %.1f windows after the step",
           setup.pl_short_w, watts_to_units(setup.pl_short_w), static_cast<unsigned long long>(window), load_from,
           load_to, after);

  if (after <= deadline) ctx.fail("run %.1f windows after the step, more than the %.0f allowed to settle", after, deadline);

  CorePower cores;
  cores.set_load(load_from);
  cores.attach(ctx);
  PowerSetup open_loop = setup;
  open_loop.pl_short_w = 0.0;
  power_bring_up(ctx, open_loop);

  // Every pass against the reference allocation, with the reset minimums and weights
  PassCheck passes(ctx);
  passes.armed = true;

  // Settle on the low load, then step with the limiter on
  PowerMonitor monitor(ctx, setup);
  const uint64_t step_cycle = run_short_limit_step(ctx, monitor, setup, before, after, reports, [&]() {
    cores.set_load(load_to);
    ctx.info("load step to %.2f, short limiter on", load_to);
  });

  ctx.info("%llu passes equal to the reference allocation of their inputs, %llu of them with the budget below the "
           "demand, %llu passes differ",
           static_cast<unsigned long long>(passes.passes - passes.mismatches),
           static_cast<unsigned long long>(passes.binding), static_cast<unsigned long long>(passes.mismatches));
  ctx.check(passes.passes > 0, "no allocation pass was compared");

  // Settling time: the last sample outside the band ends it
  const double limit = watts_to_units(setup.pl_short_w);
  const Settling settled = settling_of(monitor.samples, step_cycle, window, limit, band);
  report_settling(ctx, settled, limit, band, deadline, true);
}

const wk::Registrar cap_step_registrar(
    "cap-step", "load step against the short power limit; the short-window average settles within 3% in ten windows",
    60000000, &cap_step);

}  // namespace
