// Limiter anti-windup, saturation and enable
#include <algorithm>
#include <array>
#include <optional>

#include "core_power.h"

namespace {

using namespace wk;

constexpr uint32_t kOutputMax = (1u << 22) - 1;
constexpr int64_t kErrorMax = (1 << 24) - 1;
constexpr int kFraction = 24;
constexpr uint64_t kReadEdge = 100;
constexpr uint64_t kStepEdge = 73;

struct Limiter {
  uint32_t limit = 0;
  bool enable = false;
  uint32_t kp = 0x400;
  uint32_t ki = 0;
  uint32_t shift = 0;
};

void program_limiter(Context& ctx, int j, const Limiter& l) {
  ctx.write_ok(cap_limit_addr(j), (l.limit & kBudgetField) | (l.enable ? kCapEnable : 0));
  ctx.write_ok(cap_kp_addr(j), l.kp);
  ctx.write_ok(cap_ki_addr(j), l.ki | (l.shift << 16));
}

Limiter read_limiter(Context& ctx, int j) {
  Limiter l;
  const uint32_t limit = ctx.read(cap_limit_addr(j));
  l.limit = limit & kBudgetField;
  l.enable = (limit & kCapEnable) != 0;
  l.kp = ctx.read(cap_kp_addr(j)) & 0xFFFF;
  const uint32_t ki = ctx.read(cap_ki_addr(j));
  l.ki = ki & 0xFFFF;
  l.shift = (ki >> 16) & 0x1F;
  return l;
}

// One limiter step written out from the rules of the specification, apart from the capping model
struct SpecStep {
  int64_t stepped = 0;
  uint32_t output = 0;
};

SpecStep spec_step(const Limiter& l, uint32_t average, int64_t integral) {
  const int64_t error = std::clamp<int64_t>(int64_t(l.limit) * 256 - int64_t(average), -kErrorMax, kErrorMax);
  const int64_t size = error < 0 ? -error : error;
  const int64_t proportional = size * l.kp;
  const int64_t gain = (size * l.ki) >> l.shift;
  SpecStep out;
  out.stepped = error >= 0 ? integral + gain : integral - gain;
  const int64_t value = error >= 0 ? out.stepped + 256 * proportional : out.stepped - 256 * proportional;
  const int64_t units = value >= 0 ? value >> kFraction : -((-value + (int64_t(1) << kFraction) - 1) >> kFraction);
  out.output = static_cast<uint32_t>(std::clamp<int64_t>(units, 0, kOutputMax));
  return out;
}

// What the registers show after one step and its rewrite
struct Reading {
  std::array<uint32_t, kLimiters> average{};
  std::array<uint32_t, kLimiters> output{};
  std::array<uint32_t, kLimiters> integral{};
  uint32_t budget = 0;
  int binding = 0;
  uint32_t ceiling = 0;
};

// Reads every limiter step at s + 100, after the rewrite at s + 74, and compares each output, integrator,
// budget and binding input with the capping model, which holds them until the next step. The same step is
// also worked out from the specification, with integrators kept exactly from reset and restarted from the
// ceiling after an enable, so that the capping model itself is checked too.
class StepReader {
 public:
  explicit StepReader(Context& ctx) : ctx_(ctx) { exact_.fill(0); }

  std::array<Limiter, kLimiters> active;
  uint32_t emergency = 0;
  uint64_t steps = 0;
  uint64_t compares = 0;

  Reading next(const char* phase) {
    // Go to the read edge of the next step not yet read; a step reached before the reader started is read too
    const auto period = [&]() { return (ctx_.dut_cycle() + 1) / 4000; };
    const auto since = [&]() { return (ctx_.dut_cycle() + 1) % 4000; };
    if (since() >= static_cast<int64_t>(kStepEdge) && period() == read_period_) ctx_.wait_strobe();
    if (since() < static_cast<int64_t>(kReadEdge)) ctx_.step(static_cast<uint64_t>(kReadEdge - since()));
    read_period_ = period();
    std::array<bool, kLimiters> enabled{};
    if (commit_strobes_ >= 0 && static_cast<int64_t>(ctx_.mirror.strobes) > commit_strobes_) enabled = apply();
    const bool trip = ctx_.model.telem().trip();

    Reading r;
    r.ceiling = ctx_.mirror.budget_active;

    // Restart a limiter that the apply enabled from the ceiling after that apply
    for (int j = 0; j < kLimiters; ++j)
      if (enabled[j]) exact_[j] = int64_t(r.ceiling) << kFraction;
    r.average = {ctx_.read(kPowerShort), ctx_.read(kPowerLong), ctx_.read(kCurrentAvg)};
    for (int j = 0; j < kLimiters; ++j) {
      r.output[j] = ctx_.read(cap_output_addr(j)) & kBudgetField;
      r.integral[j] = ctx_.read(cap_integral_addr(j)) & kBudgetField;
    }
    const uint32_t status = ctx_.read(kCapStatus);
    r.budget = status & kBudgetField;
    r.binding = static_cast<int>((status >> 24) & 7);
    ++steps;

    // Against the capping model
    const CapRef& cap = ctx_.model.cap();
    const CapBudget budget = ctx_.model.cap_budget();
    for (int j = 0; j < kLimiters; ++j) {
      const uint32_t integral = static_cast<uint32_t>(cap.integral(j) >> kFraction) & kBudgetField;
      ctx_.check(r.output[j] == cap.output(j), "%s: limiter %d output %u, the capping model has %u", phase, j,
                 r.output[j], cap.output(j));
      ctx_.check(r.integral[j] == integral, "%s: limiter %d integrator %u, the capping model has %u", phase, j,
                 r.integral[j], integral);
      compares += 2;
    }
    ctx_.check(r.budget == budget.budget && r.binding == budget.binding,
               "%s: budget %u binding %d, the capping model has %u binding %d", phase, r.budget, r.binding,
               budget.budget, budget.binding);
    compares += 1;

    // Against the rules worked out here
    std::array<SpecStep, kLimiters> spec;
    for (int j = 0; j < kLimiters; ++j) {
      spec[j] = spec_step(active[j], r.average[j], exact_[j]);
      ctx_.check(r.output[j] == spec[j].output, "%s: limiter %d output %u, the specification gives %u", phase, j,
                 r.output[j], spec[j].output);
    }
    uint32_t expected = r.ceiling;
    int binding = kBindCeiling;
    if (trip) {
      expected = std::min(emergency, r.ceiling);
      binding = kBindTrip;
    } else {
      for (int j = 0; j < kLimiters; ++j)
        if (active[j].enable) expected = std::min(expected, spec[j].output);
      for (int j = 0; j < kLimiters && expected != r.ceiling; ++j)
        if (active[j].enable && spec[j].output == expected) {
          binding = kBindShort + j;
          break;
        }
    }
    ctx_.check(r.budget == expected && r.binding == binding,
               "%s: budget %u binding %d, the specification gives %u binding %d", phase, r.budget, r.binding,
               expected, binding);
    for (int j = 0; j < kLimiters; ++j) {
      if (binding == kBindShort + j) {
        exact_[j] = std::clamp<int64_t>(spec[j].stepped, 0, int64_t(r.ceiling) << kFraction);
      } else {
        exact_[j] = int64_t(expected) << kFraction;
      }
      ctx_.check(r.integral[j] == static_cast<uint32_t>(exact_[j] >> kFraction),
                 "%s: limiter %d integrator %u, the specification gives %lld", phase, j, r.integral[j],
                 static_cast<long long>(exact_[j] >> kFraction));
    }
    last_stepped_ = {spec[0].stepped, spec[1].stepped, spec[2].stepped};

    ctx_.info("%s: averages %u %u %u, outputs %u %u %u, integrators %u %u %u, budget %u (%s)", phase, r.average[0],
              r.average[1], r.average[2], r.output[0], r.output[1], r.output[2], r.integral[0], r.integral[1],
              r.integral[2], r.budget, binding_name(r.binding));
    return r;
  }

  // Settings written now take effect at the next strobe
  void set(Context& ctx, int j, const Limiter& l) {
    program_limiter(ctx, j, l);
    pending_[j] = l;
  }
  void set_ceiling(Context& ctx, uint32_t ceiling) { ctx.write_ok(WK_PCU_BUDGET_CEIL, ceiling); }
  void commit(Context& ctx) {
    commit_loop(ctx);
    commit_strobes_ = static_cast<int64_t>(ctx.mirror.strobes);
  }

  int64_t stepped(int j) const { return last_stepped_[j]; }

  // Integrators of the limiters enabled at the bring-up's apply
  void restart_enabled(uint32_t ceiling) {
    for (int j = 0; j < kLimiters; ++j)
      if (active[j].enable) exact_[j] = int64_t(ceiling) << kFraction;
  }

 private:
  std::array<bool, kLimiters> apply() {
    std::array<bool, kLimiters> enabled{};
    for (int j = 0; j < kLimiters; ++j) {
      if (!pending_[j]) continue;
      enabled[j] = !active[j].enable && pending_[j]->enable;
      active[j] = *pending_[j];
    }
    pending_.fill(std::nullopt);
    commit_strobes_ = -1;
    return enabled;
  }

  Context& ctx_;
  std::array<int64_t, kLimiters> exact_{};
  std::array<int64_t, kLimiters> last_stepped_{};
  std::array<std::optional<Limiter>, kLimiters> pending_{};
  int64_t read_period_ = -1;
  int64_t commit_strobes_ = -1;
};

// The integrator of every limiter that does not bind holds the budget
void expect_held(Context& ctx, const Reading& r, int except, const char* phase) {
  for (int j = 0; j < kLimiters; ++j) {
    if (j == except) continue;
    ctx.check(r.integral[j] == r.budget, "%s: limiter %d does not bind, yet its integrator %u is not the budget %u",
              phase, j, r.integral[j], r.budget);
  }
}

// Called after the apply of the bring-up, whose enabled limiters restart from the ceiling
StepReader& start_reader(Context& ctx, StepReader& reader, uint32_t emergency) {
  for (int j = 0; j < kLimiters; ++j) reader.active[j] = read_limiter(ctx, j);
  reader.emergency = emergency;
  reader.restart_enabled(ctx.mirror.budget_active);
  return reader;
}

void report(Context& ctx, const StepReader& reader) {
  ctx.info("%llu limiter steps read, %llu values compared with the capping model",
           static_cast<unsigned long long>(reader.steps), static_cast<unsigned long long>(reader.compares));
  ctx.check(ctx.model.errors() == 0, "the reference model reports %d errors", ctx.model.errors());
}

}  // namespace

WK_SCENARIO(cap_windup_hold,
            "a limiter that stops binding holds its integrator at the budget and takes over from it, below the "
            "ceiling, below another limiter and after a trip",
            800000) {
  CorePower cores;
  cores.set_load(1.0);
  cores.attach(ctx);
  PowerSetup setup;
  setup.pl_short_w = 20.0;
  setup.pl_long_w = 400.0;
  power_bring_up(ctx, setup);
  StepReader reader(ctx);
  start_reader(ctx, reader, setup.emergency);
  const uint32_t ceiling = setup.ceiling;

  // Short limiter binding from the first step
  ctx.info("short limit %u units, long limit %u units, ceiling %u", reader.active[0].limit, reader.active[1].limit,
           ceiling);
  int binding_steps = 0;
  for (int step = 0; step < 30 && binding_steps < 4; ++step) {
    const Reading r = reader.next("binding");
    expect_held(ctx, r, r.binding == kBindShort ? 0 : -1, "binding");
    if (r.binding == kBindShort) ++binding_steps;
  }
  ctx.check(binding_steps == 4, "the short limiter bound at %d steps, expected 4", binding_steps);

  // Limit raised far above the average: the ceiling binds and the integrator holds it
  Limiter short_limit = reader.active[0];
  short_limit.limit = watts_to_units(400.0);
  reader.set(ctx, 0, short_limit);
  reader.commit(ctx);
  uint32_t average = 0;
  for (int step = 0; step < 5; ++step) {
    const Reading r = reader.next("released");
    ctx.check(r.binding == kBindCeiling && r.output[0] > ceiling,
              "released step %d: binding %s with the short output %u, expected the ceiling %u", step,
              binding_name(r.binding), r.output[0], ceiling);
    expect_held(ctx, r, -1, "released");
    average = r.average[0];
  }

  // Limit lowered to half the average: the limiter takes over from the ceiling with no jump
  short_limit.limit = average / 512;
  reader.set(ctx, 0, short_limit);
  reader.commit(ctx);
  {
    const Reading r = reader.next("retaken");
    const SpecStep from_ceiling = spec_step(short_limit, r.average[0], int64_t(ceiling) << kFraction);
    ctx.check(r.binding == kBindShort && r.output[0] == from_ceiling.output,
              "retaken: binding %s output %u, expected the short limiter at %u stepped from the ceiling",
              binding_name(r.binding), r.output[0], from_ceiling.output);
    expect_held(ctx, r, 0, "retaken");
  }

  // Current limit far below its average: the short limiter, released again, holds the current limiter's output
  short_limit.limit = watts_to_units(400.0);
  reader.set(ctx, 0, short_limit);
  Limiter current = reader.active[2];
  current.limit = amps_to_units(5.0);
  current.enable = true;
  reader.set(ctx, 2, current);
  reader.commit(ctx);
  for (int step = 0; step < 3; ++step) {
    const Reading r = reader.next("under current");
    ctx.check(r.binding == kBindCurrent, "under current step %d: binding %s, expected current", step,
              binding_name(r.binding));
    expect_held(ctx, r, 2, "under current");
  }

  // Trip: every integrator restarts from the emergency level, and every limiter steps from it on release
  ctx.plants.therm_trip = true;
  for (int step = 0; step < 2; ++step) {
    const Reading r = reader.next("trip");
    ctx.check(r.binding == kBindTrip && r.budget == std::min(setup.emergency, ceiling),
              "trip step %d: budget %u binding %s, expected the emergency level %u", step, r.budget,
              binding_name(r.binding), setup.emergency);
    expect_held(ctx, r, -1, "trip");
  }
  ctx.plants.therm_trip = false;
  {
    const Reading r = reader.next("after trip");
    for (int j = 0; j < kLimiters; ++j) {
      const SpecStep from_emergency =
          spec_step(reader.active[j], r.average[j], int64_t(setup.emergency) << kFraction);
      ctx.check(r.output[j] == from_emergency.output, "after trip: limiter %d output %u, expected %u from the "
                "emergency level", j, r.output[j], from_emergency.output);
    }
  }
  report(ctx, reader);
}

WK_SCENARIO(cap_windup_saturate,
            "limiters driven into error, output and integrator saturation, compared with the capping model at every "
            "step",
            800000) {
  CorePower cores;
  cores.set_load(1.0);
  cores.attach(ctx);

  // Energy scales and class weights high enough for the short average to pass the error's range
  PowerSetup setup;
  setup.pl_short_w = 0.0;
  setup.weights = 0xFFFF;
  for (VfPoint& point : setup.table) point.scale = static_cast<uint16_t>(std::min(0xFFFF, point.scale * 11));
  power_bring_up(ctx, setup);
  StepReader reader(ctx);
  start_reader(ctx, reader, setup.emergency);
  const uint32_t ceiling = setup.ceiling;

  // Short limiter disabled at limit 0 and long limiter at the top of its range, both with KP 1/256 and no
  // integral gain, so that a saturated error shows as an output of exactly the budget less 256 or plus 255
  Limiter short_limit;
  short_limit.kp = 1;
  Limiter long_limit;
  long_limit.limit = kOutputMax;
  long_limit.enable = true;
  long_limit.kp = 1;
  reader.set(ctx, 0, short_limit);
  reader.set(ctx, 1, long_limit);
  reader.commit(ctx);
  int saturated = 0;
  for (int step = 0; step < 40 && saturated < 3; ++step) {
    const Reading r = reader.next("error range");
    if (reader.active[1].limit != kOutputMax) continue;
    ctx.check(r.output[1] == r.budget + 255, "error range: long output %u, expected the budget %u plus 255",
              r.output[1], r.budget);
    expect_held(ctx, r, -1, "error range");
    if (r.average[0] > kErrorMax) {
      ctx.check(r.output[0] == r.budget - 256, "error range: short output %u with average %u, expected the budget "
                "%u less 256", r.output[0], r.average[0], r.budget);
      ++saturated;
    }
  }
  ctx.check(saturated == 3, "the short average passed the error's range at %d steps, expected 3", saturated);

  // Short limiter on with full gains at limit 0: its output and integrator both clamp at 0
  short_limit.enable = true;
  short_limit.kp = 0xFFFF;
  short_limit.ki = 0xFFFF;
  short_limit.shift = 0;
  long_limit.enable = false;
  reader.set(ctx, 0, short_limit);
  reader.set(ctx, 1, long_limit);
  reader.commit(ctx);
  for (int step = 0; step < 2; ++step) {
    const Reading r = reader.next("floor");
    ctx.check(r.output[0] == 0 && r.integral[0] == 0 && r.budget == 0 && r.binding == kBindShort,
              "floor step %d: short output %u integrator %u, budget %u (%s), expected all at 0 on the short "
              "limiter",
              step, r.output[0], r.integral[0], r.budget, binding_name(r.binding));
    ctx.check(reader.stepped(0) < 0, "floor step %d: the short step %lld did not go below 0, so no clamp was "
              "reached", step, static_cast<long long>(reader.stepped(0)));
  }

  // Limit at the top of its range: the output clamps at its maximum and the ceiling binds
  short_limit.limit = kOutputMax;
  reader.set(ctx, 0, short_limit);
  reader.commit(ctx);
  Reading top = reader.next("top");
  ctx.check(top.output[0] == kOutputMax && top.binding == kBindCeiling && top.integral[0] == ceiling,
            "top: short output %u, binding %s, integrator %u, expected %u, the ceiling and %u", top.output[0],
            binding_name(top.binding), top.integral[0], kOutputMax, ceiling);

  // Ceiling lowered under a binding step that holds the old ceiling: the integrator clamps at the new one.
  // KP is chosen from the last average so that the output lands near half the new ceiling.
  const uint32_t lower = ceiling * 2 / 3;
  const uint64_t error = std::min<uint64_t>(top.average[0], kErrorMax);
  short_limit.limit = 0;
  short_limit.ki = 1;
  short_limit.shift = 31;
  short_limit.kp = static_cast<uint32_t>(
      std::clamp<uint64_t>((uint64_t(ceiling) - lower / 2) * 65536 / std::max<uint64_t>(error, 1), 1, 0xFFFF));
  reader.set(ctx, 0, short_limit);
  reader.set_ceiling(ctx, lower);
  reader.commit(ctx);
  for (int step = 0; step < 2; ++step) {
    const Reading r = reader.next("lowered ceiling");
    ctx.check(r.binding == kBindShort && r.integral[0] == lower,
              "lowered ceiling step %d: binding %s, integrator %u, expected the short limiter clamped at %u", step,
              binding_name(r.binding), r.integral[0], lower);
    if (step == 0)
      ctx.check(reader.stepped(0) > (int64_t(lower) << kFraction),
                "lowered ceiling: the short step %lld is not above the new ceiling, so no clamp was reached",
                static_cast<long long>(reader.stepped(0) >> kFraction));
  }
  report(ctx, reader);
}

namespace {

// Place a read whose first access cycle is DUT cycle `when`; it completes one cycle later
uint32_t read_in(Context& ctx, int64_t when, uint16_t addr) {
  return access_at(ctx, when, when + 1, false, addr).rdata;
}

// DUT cycle of the next strobe with room to place a read in the cycle after it
int64_t next_strobe(Context& ctx) {
  int64_t strobe = (ctx.dut_cycle() + 1) / 4000 * 4000 + 3999;
  if (strobe - ctx.dut_cycle() < 40) strobe += 4000;
  return strobe;
}

// Budget and binding input from outputs, leaving out the limiters marked in `skip`
CapBudget spec_budget(const std::array<uint32_t, kLimiters>& output, const std::array<bool, kLimiters>& enable,
                      const std::array<bool, kLimiters>& skip, uint32_t ceiling) {
  CapBudget out;
  out.budget = ceiling;
  for (int j = 0; j < kLimiters; ++j)
    if (enable[j] && !skip[j]) out.budget = std::min(out.budget, output[j]);
  for (int j = 0; j < kLimiters && out.budget != ceiling; ++j)
    if (enable[j] && !skip[j] && output[j] == out.budget) {
      out.binding = static_cast<uint8_t>(kBindShort + j);
      break;
    }
  return out;
}

// One apply that turns ENABLE on for the limiters in `rising`
struct EnableCase {
  const char* phase = "";
  std::array<bool, kLimiters> rising{};
  std::array<bool, kLimiters> enable{};     // after the apply
  std::array<uint32_t, kLimiters> before{}; // outputs formed before the apply
  uint32_t ceiling = 0;                     // after the apply
  int shown = 0;                            // limiter whose old output is read in the cycle after the strobe
};

// Checks the cycle between the apply at strobe edge S and edge S + 1, then the restart at S + 1, and returns
// the budget that the pass started in that cycle must use. The pass's own budget is read later, once its
// results are out.
CapBudget check_enable(Context& ctx, int64_t strobe, const EnableCase& c) {
  const CapBudget expected = spec_budget(c.before, c.enable, c.rising, c.ceiling);
  const CapBudget included = spec_budget(c.before, c.enable, {}, c.ceiling);
  ctx.info("%s: apply at cycle %lld, expected budget %u (%s) with the new limiters left out, %u (%s) with their "
           "old outputs",
           c.phase, static_cast<long long>(strobe), expected.budget, binding_name(expected.binding), included.budget,
           binding_name(included.binding));

  // Clear the limit status so that an event at the apply shows
  while (ctx.dut_cycle() < strobe - 30) ctx.step();
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_LIMIT);

  // Old output in the cycle between the two edges
  const uint32_t old_output = read_in(ctx, strobe + 1, cap_output_addr(c.shown)) & kBudgetField;
  ctx.check(old_output == c.before[c.shown], "%s: limiter %d output %u in the cycle after the apply, expected the "
            "old %u", c.phase, c.shown, old_output, c.before[c.shown]);

  // Restarted output and integrator
  for (int j = 0; j < kLimiters; ++j) {
    if (!c.rising[j]) continue;
    const uint32_t output = ctx.read(cap_output_addr(j)) & kBudgetField;
    const uint32_t integral = ctx.read(cap_integral_addr(j)) & kBudgetField;
    ctx.check(output == c.ceiling && integral == c.ceiling, "%s: limiter %d restarted at output %u integrator %u, "
              "expected the ceiling %u", c.phase, j, output, integral, c.ceiling);
    ctx.check(ctx.model.cap().output(j) == c.ceiling, "%s: the capping model restarted limiter %d at %u, expected "
              "%u", c.phase, j, ctx.model.cap().output(j), c.ceiling);
  }

  // Budget and binding input unchanged by the restart, and no limit event
  const uint32_t status = ctx.read(kCapStatus);
  const uint32_t budget = status & kBudgetField;
  const int binding = static_cast<int>((status >> 24) & 7);
  ctx.check(budget == expected.budget && binding == expected.binding, "%s: budget %u (%s) after the restart, "
            "expected %u (%s)", c.phase, budget, binding_name(binding), expected.budget,
            binding_name(expected.binding));
  const uint32_t irq = ctx.read(WK_PCU_IRQ_STATUS);
  ctx.check((irq & WK_PCU_IRQ_LIMIT) == 0, "%s: a limit event followed the enable", c.phase);
  ctx.check(ctx.dut_cycle() < strobe + static_cast<int64_t>(kStepEdge) - 1, "%s: the restart checks ran past the step", c.phase);
  return expected;
}

// Budget of the pass that started in the cycle after `strobe`
void check_pass_budget(Context& ctx, int64_t strobe, const CapBudget& expected, const char* phase) {
  while (ctx.dut_cycle() < strobe + 1100) ctx.step();
  const uint32_t pass = ctx.read(WK_PCU_BUDGET) & kBudgetField;
  ctx.check(pass == expected.budget, "%s: the pass after the apply used budget %u, expected %u", phase, pass,
            expected.budget);
}

}  // namespace

WK_SCENARIO(cap_enable,
            "limiters enabled at boot under no load, together with a ceiling change and while another limiter "
            "binds, each restarting from the ceiling at the edge after the apply",
            800000) {
  CorePower cores;
  cores.set_load(0.0);
  cores.attach(ctx);

  // Every limit under a quarter of the ceiling, so that a start from 0 would set the budget
  PowerSetup setup;
  setup.pl_short_w = 50.0;
  setup.pl_long_w = 50.0;
  setup.cur_limit_a = 100.0;
  const uint32_t ceiling = setup.ceiling;
  ctx.check(4 * watts_to_units(setup.pl_short_w) < ceiling && 4 * watts_to_units(setup.pl_long_w) < ceiling &&
                4 * amps_to_units(setup.cur_limit_a) < ceiling,
            "a limit is not below a quarter of the ceiling %u", ceiling);
  power_bring_up(ctx, setup, false);

  // Boot apply: every limiter rises from the reset output
  {
    EnableCase c;
    c.phase = "boot";
    c.rising = {true, true, true};
    c.enable = {true, true, true};
    c.before.fill(kOutputMax);
    c.ceiling = ceiling;
    const int64_t strobe = next_strobe(ctx);
    const CapBudget expected = check_enable(ctx, strobe, c);
    check_pass_budget(ctx, strobe, expected, c.phase);
  }
  StepReader reader(ctx);
  start_reader(ctx, reader, setup.emergency);

  // No load: every step is at or above the ceiling, which stays binding
  for (int step = 0; step < 3; ++step) {
    const Reading r = reader.next("no load");
    ctx.check(r.budget == ceiling && r.binding == kBindCeiling, "no load step %d: budget %u (%s), expected the "
              "ceiling %u", step, r.budget, binding_name(r.binding), ceiling);
    expect_held(ctx, r, -1, "no load");
    if (step == 0) {
      uint32_t from_zero = ceiling;
      for (int j = 0; j < kLimiters; ++j)
        from_zero = std::min(from_zero, spec_step(reader.active[j], r.average[j], 0).output);
      ctx.info("no load: a start from an integrator of 0 would give the budget %u", from_zero);
      ctx.check(from_zero < ceiling, "no load: a start from 0 gives the ceiling too, so the step does not tell the "
                "rules apart");
    }
  }

  // Full load with the short limiter off at limit 0, so that its output falls under the next ceiling, and the
  // long limit out of reach
  cores.set_load(1.0);
  Limiter short_limit = reader.active[0];
  short_limit.enable = false;
  short_limit.limit = 0;
  reader.set(ctx, 0, short_limit);
  Limiter long_limit = reader.active[1];
  long_limit.limit = watts_to_units(400.0);
  reader.set(ctx, 1, long_limit);
  Limiter current = reader.active[2];
  current.enable = false;
  reader.set(ctx, 2, current);
  reader.commit(ctx);
  const uint32_t lower = ceiling * 2 / 3;
  Reading last;
  int waited = 0;
  do {
    last = reader.next("short off");
    expect_held(ctx, last, -1, "short off");
  } while (!(reader.active[0].limit == 0 && last.output[0] < lower) && ++waited < 40);
  ctx.check(last.output[0] < lower, "short off: the short output %u never fell under %u", last.output[0], lower);

  // Enable with a ceiling change: the restart takes the new ceiling
  {
    short_limit.enable = true;
    short_limit.limit = watts_to_units(50.0);
    reader.set(ctx, 0, short_limit);
    reader.set_ceiling(ctx, lower);
    reader.commit(ctx);
    EnableCase c;
    c.phase = "enable and ceiling";
    c.rising = {true, false, false};
    c.enable = {true, true, false};
    c.before = last.output;
    c.ceiling = lower;
    c.shown = 0;
    const int64_t strobe = next_strobe(ctx);
    const CapBudget expected = check_enable(ctx, strobe, c);
    ctx.check(expected.budget != spec_budget(c.before, c.enable, {}, c.ceiling).budget,
              "enable and ceiling: the old short output would give the same budget, so the case is not reached");
    const Reading r = reader.next("enable and ceiling");
    ctx.check(r.ceiling == lower, "enable and ceiling: ceiling %u after the apply, expected %u", r.ceiling, lower);
    check_pass_budget(ctx, strobe, expected, c.phase);
  }

  // Short limiter binding at least 1,000 units under the ceiling
  const uint32_t margin = 1000;
  int binding_steps = 0;
  for (int step = 0; step < 40 && binding_steps < 2; ++step) {
    last = reader.next("short binding");
    binding_steps = last.binding == kBindShort && last.budget + margin < lower ? binding_steps + 1 : 0;
    expect_held(ctx, last, last.binding == kBindShort ? 0 : -1, "short binding");
  }
  ctx.check(binding_steps == 2, "the short limiter did not bind %u under the ceiling at two steps in a row", margin);

  // Current limiter, still off, at limit 0 and the highest KP, so that its output falls to 0
  current.limit = 0;
  current.kp = 0xFFFF;
  reader.set(ctx, 2, current);
  reader.commit(ctx);
  waited = 0;
  do {
    last = reader.next("current off");
    expect_held(ctx, last, last.binding == kBindShort ? 0 : -1, "current off");
  } while (!(reader.active[2].limit == 0 && last.binding == kBindShort && last.output[2] < last.budget) &&
           ++waited < 10);
  ctx.check(last.binding == kBindShort && last.output[2] < last.budget, "current off: output %u, budget %u (%s), "
            "expected the current output under the short limiter's budget", last.output[2], last.budget,
            binding_name(last.binding));

  // Enable while the short limiter binds, with KP chosen so that the proportional term is half the gap between
  // the budget and the ceiling: the short limiter stays binding, and the new limiter steps from the ceiling to
  // an output between the budget and the ceiling, so that its integrator takes the budget at s + 74. A step
  // from the budget would have bound instead.
  {
    current.enable = true;
    const uint64_t amps = std::max<uint64_t>(last.average[2] / 256, 1);
    current.kp = static_cast<uint32_t>(std::clamp<uint64_t>(uint64_t(lower - last.budget) / 2 * 256 / amps, 1, 0xFFFF));
    reader.set(ctx, 2, current);
    reader.commit(ctx);
    EnableCase c;
    c.phase = "enable under short";
    c.rising = {false, false, true};
    c.enable = {true, true, true};
    c.before = last.output;
    c.ceiling = lower;
    c.shown = 2;
    const int64_t strobe = next_strobe(ctx);
    const CapBudget expected = check_enable(ctx, strobe, c);
    ctx.check(expected.binding == kBindShort, "enable under short: binding %s in the cycle after the apply, "
              "expected short", binding_name(expected.binding));
    const Reading r = reader.next("enable under short");
    const SpecStep from_ceiling = spec_step(current, r.average[2], int64_t(lower) << kFraction);
    ctx.check(r.output[2] == from_ceiling.output, "enable under short: current output %u, expected %u stepped "
              "from the ceiling", r.output[2], from_ceiling.output);
    ctx.check(r.binding == kBindShort && r.integral[2] == r.budget, "enable under short: binding %s, current "
              "integrator %u, expected the short limiter binding and the integrator at the budget %u",
              binding_name(r.binding), r.integral[2], r.budget);
    const SpecStep from_budget = spec_step(current, r.average[2], int64_t(last.budget) << kFraction);
    ctx.info("enable under short: current output %u stepped from the ceiling, %u from the budget %u", r.output[2],
             from_budget.output, last.budget);
    ctx.check(r.output[2] < lower && from_budget.output < r.output[0], "enable under short: the step from the "
              "ceiling (%u) is not under it, or the step from the budget (%u) would not bind, so the case does not "
              "tell the rules apart", r.output[2], from_budget.output);
    check_pass_budget(ctx, strobe, expected, c.phase);
  }
  for (int step = 0; step < 2; ++step) reader.next("after");
  report(ctx, reader);
}
