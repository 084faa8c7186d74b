// Core activity and load for the power scenarios
#include "core_power.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace wk {

namespace {

// Work done under each throttle level, as the plant's current model has it
constexpr double kThrottleShare[4] = {1.0, 0.6, 0.3, 0.05};

}  // namespace

CorePower::CorePower()
    : load(kNumCores, 0.0), residue_(kNumCores), counts_(kNumCores), running_(kNumCores, 0.0),
      grant_share_(kNumCores, 1.0) {}

void CorePower::set_load(double value) { std::fill(load.begin(), load.end(), value); }

void CorePower::clear_counts() {
  for (auto& row : counts_) row.fill(0);
  cycles_ = 0;
}

void CorePower::attach(Context& ctx) {
  ctx.before_edge.push_back([this, &ctx](PortSample& s) { drive(ctx, s); });
}

void CorePower::drive(Context& ctx, PortSample& s) {
  // Start every accumulator at its own phase, so that cores do not move in step
  if (!seeded_) {
    std::uniform_real_distribution<double> phase(0.0, 1.0);
    for (auto& row : residue_)
      for (double& r : row) r = phase(ctx.rng);
    seeded_ = true;
  }

  // Grant share at the level each domain's clock runs at, from the grants before this edge
  const VfTable& table = ctx.mirror.vf_active;
  std::array<double, kNumDomains> running_power{};
  for (int d = 0; d < kNumDomains; ++d) {
    int level = 0;
    for (int l = 0; l < kNumLevels; ++l)
      if (table[l].ratio <= ctx.plants.cg[d].value) level = l;
    running_power[d] = table[level].power;
  }
  for (int c = 0; c < kNumCores; ++c) {
    const double power = running_power[domain_of_core(c)];
    double share = 1.0;
    if (follow_grant && ctx.model.passes() > 0 && power > 0.0) share = std::min(1.0, s.core_grant[c] / power);
    grant_share_[c] = share;
  }

  // Clock ratio against the top of the table
  const double ratio_full = table[kNumLevels - 1].ratio;
  std::uniform_real_distribution<double> spread(-1.0, 1.0);
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    double speed = 1.0;
    if (follow_ratio && ratio_full > 0.0) speed = std::min(1.0, ctx.plants.cg[d].value / ratio_full);
    double share = std::clamp(load[c], 0.0, 1.0) * grant_share_[c] * speed;
    if (follow_throttle && s.rst_n) share *= kThrottleShare[s.core_throttle[c] & 3];
    running_[c] = share;

    // Sigma-delta per class, with optional spread on the mean
    uint8_t word = 0;
    for (int k = 0; k < kNumEventClasses; ++k) {
      double mean = full_counts[k] * share;
      if (jitter > 0.0) mean *= 1.0 + jitter * spread(ctx.rng);
      double& r = residue_[c][k];
      r += std::clamp(mean, 0.0, 3.0);
      const int count = std::clamp(static_cast<int>(std::floor(r)), 0, 3);
      r -= count;
      counts_[c][k] += static_cast<uint64_t>(count);
      word |= static_cast<uint8_t>(count << (2 * k));
    }
    s.core_events[c] = word;

    // The supply current follows the same work, from the next cycle
    ctx.plants.activity[c] = share;
  }
  ++cycles_;
}

// Power scenario set-up

int window_setting(double ms) {
  const double setting = 31.0 * std::log(std::max(ms, 1.0)) / std::log(64000.0);
  return std::clamp(static_cast<int>(std::lround(setting)), 0, 31);
}

uint64_t window_cycles(int setting) {
  return static_cast<uint64_t>(std::llround(window_periods(setting) * 4000.0));
}

VfTable power_table() {
  // Mean estimate of a core at full load and full speed under kPowerWeights
  const double full_current = 3.0 * 8 + 2.0 * 6 + 1.0 * 4 + 0.5 * 2;
  VfTable table = standard_table();
  const double top_vid = table[kNumLevels - 1].vid;
  const double top_ratio = table[kNumLevels - 1].ratio;
  for (int l = 0; l < kNumLevels; ++l) {
    const double v = table[l].vid / top_vid;
    const double scale = std::round(5760.0 * v * v);
    table[l].scale = static_cast<uint16_t>(scale);
    const double power = full_current * (table[l].ratio / top_ratio) * scale / 256.0 * 4000.0 / 4096.0;
    table[l].power = static_cast<uint16_t>(std::lround(power));
  }
  return table;
}

PowerSetup power_setup_from(Context& ctx) {
  PowerSetup p;
  p.pl_short_w = ctx.opt.get_double("pl_short", p.pl_short_w);
  p.pl_long_w = ctx.opt.get_double("pl_long", p.pl_long_w);
  p.cur_limit_a = ctx.opt.get_double("cur_limit", p.cur_limit_a);
  if (ctx.opt.has("window_ms")) p.window_short = window_setting(ctx.opt.get_double("window_ms", 1.0));
  p.window_short = static_cast<int>(ctx.opt.get_int("window", p.window_short));
  p.window_long = static_cast<int>(ctx.opt.get_int("window_long", p.window_long));
  p.window_current = static_cast<int>(ctx.opt.get_int("window_current", p.window_short));
  p.ceiling = static_cast<uint32_t>(ctx.opt.get_int("ceiling", p.ceiling));
  p.emergency = static_cast<uint32_t>(ctx.opt.get_int("emergency", p.emergency));
  p.kp = static_cast<uint32_t>(ctx.opt.get_int("kp", p.kp));
  p.level = static_cast<int>(ctx.opt.get_int("level", p.level));
  return p;
}

void power_bring_up(Context& ctx, const PowerSetup& setup, bool wait_apply) {
  Bringup b;
  b.table = setup.table;
  b.budget = setup.ceiling;
  b.level = setup.level;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, b.table[0].vid, b.table[0].ratio);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(b.level);
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, b.table[0].vid);
  program_vf(ctx, b.table);

  // Telemetry weights and windows
  ctx.write_ok(kTelemWeight, setup.weights);
  ctx.write_ok(kTelemWindow, static_cast<uint32_t>(setup.window_short | (setup.window_long << 8) |
                                                   (setup.window_current << 16)));

  // Limiters with the recommended gains of their windows
  const double limits[3] = {setup.pl_short_w > 0 ? static_cast<double>(watts_to_units(setup.pl_short_w)) : 0.0,
                            setup.pl_long_w > 0 ? static_cast<double>(watts_to_units(setup.pl_long_w)) : 0.0,
                            setup.cur_limit_a > 0 ? static_cast<double>(amps_to_units(setup.cur_limit_a)) : 0.0};
  const int windows[3] = {setup.window_short, setup.window_long, setup.window_current};
  for (int j = 0; j < 3; ++j) {
    const WindowCoef coef = window_coef(windows[j]);
    const uint32_t limit = static_cast<uint32_t>(limits[j]) & kBudgetField;
    ctx.write_ok(cap_limit_addr(j), limit | (limits[j] > 0 ? kCapEnable : 0));
    ctx.write_ok(cap_kp_addr(j), setup.kp);
    const uint32_t ki = static_cast<uint32_t>(std::lround(coef.mantissa * 25.0 / 32.0));
    ctx.write_ok(cap_ki_addr(j), ki | ((coef.shift - 3) << 16));
  }
  ctx.write_ok(kCapEmergency, setup.emergency);
  program_alloc(ctx, setup.ceiling, 0, {}, {});
  set_dvfs_enable(ctx, true);
  if (wait_apply) ctx.wait_strobe();
}

const char* binding_name(int binding) {
  static const char* names[] = {"ceiling", "short", "long", "current", "trip"};
  return binding >= 0 && binding <= 4 ? names[binding] : "?";
}

PowerMonitor::PowerMonitor(Context& ctx, const PowerSetup& setup) : ctx_(ctx), setup_(setup) {
  // Grants within the budget of the pass that set them, at every edge
  ctx.after_edge.push_back([this](const PortSample& s) {
    if (!s.rst_n || ctx_.model.pass_pending()) return;
    uint64_t sum = 0;
    for (int c = 0; c < kNumCores; ++c) sum += s.core_grant[c];
    ctx_.check(sum <= ctx_.model.pass_budget(), "grants sum to %llu, above the pass budget %u",
               static_cast<unsigned long long>(sum), ctx_.model.pass_budget());
    ++grant_edges;
  });
}

PowerSample PowerMonitor::sample() {
  PowerSample p;
  p.power_short = ctx_.read(kPowerShort);
  p.power_long = ctx_.read(kPowerLong);
  p.current_avg = ctx_.read(kCurrentAvg);
  const uint32_t status = ctx_.read(kCapStatus);
  p.budget = status & kBudgetField;
  p.binding = static_cast<int>((status >> 24) & 7);
  p.cycle = ctx_.cycle();
  for (int c = 0; c < kNumCores; ++c) p.grants[domain_of_core(c)] += ctx_.last().core_grant[c];

  // Averages carry 8 fraction bits
  char grants[160];
  int used = 0;
  for (int d = 0; d < kNumDomains; ++d)
    used += std::snprintf(grants + used, sizeof grants - used, "%s%u", d ? " " : "", p.grants[d]);
  ctx_.info("%.3f ms: short %.2f W, long %.2f W, current %.2f A, budget %u (%s), domain grants %s",
            p.cycle / 400000.0, p.power_short / 256.0 * kWattsPerUnit, p.power_long / 256.0 * kWattsPerUnit,
            p.current_avg / 256.0 * kAmpsPerUnit, p.budget, binding_name(p.binding), grants);
  samples.push_back(p);
  return p;
}

void PowerMonitor::run(uint64_t cycles, uint64_t interval) {
  const uint64_t end = ctx_.cycle() + cycles;
  interval = std::max<uint64_t>(interval, 100);
  while (ctx_.cycle() < end) {
    ctx_.step(std::min(interval, end - ctx_.cycle()));
    sample();
  }
}

// Load step under the short limiter

uint64_t run_short_limit_step(Context& ctx, PowerMonitor& monitor, const PowerSetup& setup, double before,
                              double after, int reports, const std::function<void()>& step) {
  const uint64_t window = window_cycles(setup.window_short);
  const uint64_t interval = window / static_cast<uint64_t>(reports);

  // Settle with the limiter off. Its integrator then follows the ceiling, as it would in a long steady
  // state below the limit, and the limiter is enabled at the strobe of the step.
  monitor.run(static_cast<uint64_t>(before * window), interval);
  ctx.write_ok(cap_limit_addr(0), watts_to_units(setup.pl_short_w) | kCapEnable);
  commit_loop(ctx);
  ctx.wait_strobe();
  const uint64_t step_cycle = ctx.cycle();
  step();
  monitor.run(static_cast<uint64_t>(after * window), interval);
  return step_cycle;
}

// Settling after a step

Settling settling_of(const std::vector<PowerSample>& samples, uint64_t step_cycle, uint64_t window, double limit,
                     double band) {
  Settling out;
  const double low = limit * (1.0 - band);
  const double high = limit * (1.0 + band);
  int64_t last_out = -1;
  uint64_t last_cycle = 0;
  double peak = 0.0;
  for (const PowerSample& p : samples) {
    if (p.cycle < step_cycle) continue;
    const double units = p.power_short / 256.0;
    peak = std::max(peak, units);
    if (units < low || units > high) last_out = static_cast<int64_t>(p.cycle);
    last_cycle = p.cycle;
    out.final_units = units;
  }
  out.inside_at_end = last_out != static_cast<int64_t>(last_cycle);
  out.windows = last_out < 0 ? 0.0 : static_cast<double>(static_cast<uint64_t>(last_out) - step_cycle) / window;
  out.peak_percent = (peak - limit) / limit * 100.0;
  out.final_percent = (out.final_units - limit) / limit * 100.0;
  return out;
}

void report_settling(Context& ctx, const Settling& settled, double limit, double band, double deadline, bool judge) {
  if (settled.inside_at_end) {
    ctx.info("settled within %.0f%% after %.2f windows (limit %.0f units, final %.1f, %+.2f%%, peak %+.2f%%)",
             band * 100.0, settled.windows, limit, settled.final_units, settled.final_percent, settled.peak_percent);
  } else {
    ctx.info("outside %.0f%% at the end of the run, %.2f windows after the step (limit %.0f units, final %.1f, "
             "%+.2f%%, peak %+.2f%%)",
             band * 100.0, settled.windows, limit, settled.final_units, settled.final_percent, settled.peak_percent);
  }
  if (!judge) {
    ctx.info("settling not judged: the run ends before the %.0f-window deadline", deadline);
    return;
  }
  ctx.check(settled.inside_at_end, "the short-window average %.1f is outside %.0f%% of the limit %.0f at the end of the run",
            settled.final_units, band * 100.0, limit);
  ctx.check(settled.windows <= deadline, "the short-window average took %.2f windows to settle within %.0f%%, allowed %.0f",
            settled.windows, band * 100.0, deadline);
}

// Allocation passes against the reference

PassCheck::PassCheck(Context& ctx) : ctx_(ctx) {
  ctx.after_edge.push_back([this](const PortSample& s) { edge(s); });
}

void PassCheck::edge(const PortSample& s) {
  if (!s.rst_n) {
    stage_ = 0;
    return;
  }
  const int64_t now = ctx_.dut_cycle();

  // Compare the port with the expected result of the pass
  if (stage_ == 2 && now == compare_at_) {
    stage_ = 0;
    ++passes;
    if (expected_.scaled) ++scaled;
    for (int c = 0; c < kNumCores; ++c) boosts += expected_.boost_ack[c];
    int wrong = 0;
    for (int c = 0; c < kNumCores; ++c) {
      if (s.core_grant[c] == expected_.grant[c] && s.core_boost_ack[c] == expected_.boost_ack[c]) continue;
      if (++wrong == 1 && ++mismatches <= 5)
        ctx_.check(false, "pass %u: core %d grant %u, boost %d; reference %u, boost %d (budget %u)",
                   input_.pass_index, c, s.core_grant[c], static_cast<int>(s.core_boost_ack[c]), expected_.grant[c],
                   static_cast<int>(expected_.boost_ack[c]), input_.budget);
    }
    last = expected_;
  }

  // Inputs of the pass, sampled in the cycle after the strobe
  if (stage_ == 1) {
    input_.req_level.assign(s.core_req_level.begin(), s.core_req_level.end());
    for (uint8_t& level : input_.req_level) level &= 7;
    input_.boost_req.assign(s.core_boost_req.begin(), s.core_boost_req.end());
    expected_ = alloc_ref(input_);
    const std::string problem = alloc_ref_check(input_, expected_);
    if (!problem.empty()) ctx_.check(false, "pass %u: reference allocation fails its own check: %s", input_.pass_index, problem.c_str());
    uint64_t demand = 0;
    for (int c = 0; c < kNumCores; ++c) demand += input_.power[expected_.req[domain_of_core(c)]];
    if (demand > input_.budget) ++binding;
    compare_at_ = now + 1002;
    stage_ = 2;
  }

  // The budget of the pass: the model has taken the strobe edge
  if (armed && ctx_.mirror.strobe) {
    if (stage_ == 2) ctx_.check(false, "pass %u was not compared before the next strobe", input_.pass_index);
    input_ = AllocInput();
    input_.budget = ctx_.model.cap_budget().budget;
    input_.quantum = quantum;
    input_.min = min;
    input_.weight = weight;
    for (int l = 0; l < kNumLevels; ++l) input_.power[l] = ctx_.mirror.vf_active[l].power;
    input_.pass_index = static_cast<uint32_t>((now + 1) / 4000 - 1);
    input_.num_cores = kNumCores;
    stage_ = 1;
  }
}

}  // namespace wk
