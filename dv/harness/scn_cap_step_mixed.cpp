// Load step with a different load, weight and minimum per domain
#include <cstdio>
#include <cstdlib>
#include <string>

#include "core_power.h"

namespace {

using namespace wk;

// One value per domain from a comma-separated option; a shorter list repeats its last value
std::array<double, kNumDomains> per_domain(Context& ctx, const char* key, const char* fallback) {
  const std::string text = ctx.opt.get(key, fallback);
  std::array<double, kNumDomains> out{};
  size_t at = 0;
  int d = 0;
  while (d < kNumDomains && at <= text.size()) {
    const size_t comma = text.find(',', at);
    const std::string item = text.substr(at, comma == std::string::npos ? std::string::npos : comma - at);
    if (item.empty()) ctx.fail("option %s: empty entry in \"%s\"", key, text.c_str());
    char* end = nullptr;
    out[d++] = std::strtod(item.c_str(), &end);
    if (*end != '\0') ctx.fail("option %s: cannot read \"%s\"", key, item.c_str());
    if (comma == std::string::npos) break;
    at = comma + 1;
  }
  for (; d < kNumDomains; ++d) out[d] = out[d - 1];
  return out;
}

std::string list_text(const std::array<double, kNumDomains>& values, const char* format) {
  std::string out;
  char item[32];
  for (int d = 0; d < kNumDomains; ++d) {
    std::snprintf(item, sizeof item, format, values[d]);
    out += (d ? " " : "") + std::string(item);
  }
  return out;
}

void cap_step_mixed(Context& ctx) {
  // Settings from the command line
  PowerSetup setup = power_setup_from(ctx);
  const auto load_to = per_domain(ctx, "loads", "1.0,1.0,0.9,0.9,0.8,0.7,0.6,0.5");
  const auto weights = per_domain(ctx, "weights", "1,2,3,4,5,6,7,8");
  const auto mins = per_domain(ctx, "mins", "100,0,200,0,100,0,200,0");
  const auto levels = per_domain(ctx, "levels", "7,7,7,7,6,6,5,5");
  const auto boosts = per_domain(ctx, "boost", "0");
  const double load_from = ctx.opt.get_double("load_from", 0.0);
  const double before = ctx.opt.get_double("before", load_from > 0.0 ? 3.0 : 0.25);
  const double after = ctx.opt.get_double("after", 11.0);
  const double band = ctx.opt.get_double("band", 0.03);
  const double deadline = ctx.opt.get_double("deadline", 10.0);
  const uint16_t quantum = static_cast<uint16_t>(ctx.opt.get_int("quantum", 0));
  const uint64_t window = window_cycles(setup.window_short);
  const int reports = static_cast<int>(ctx.opt.get_int("reports", 4));

  // Ceiling 2% above the sum of demands, so that the limiter takes over soon after the average crosses its limit
  uint32_t demand = 0;
  for (int c = 0; c < kNumCores; ++c)
    demand += setup.table[std::clamp<long>(std::lround(levels[domain_of_core(c)]), 0, 7)].power;
  if (!ctx.opt.has("ceiling")) setup.ceiling = demand + demand / 50;
  ctx.info("short limit %.1f W (%u units), window %llu cycles, load %.2f, then per domain %s, %.1f windows after the step",
           setup.pl_short_w, watts_to_units(setup.pl_short_w), static_cast<unsigned long long>(window), load_from,
           list_text(load_to, "%.2f").c_str(), after);
  ctx.info("weights %s, minimums %s, requested levels %s, boost %s, quantum %u", list_text(weights, "%.0f").c_str(),
           list_text(mins, "%.0f").c_str(), list_text(levels, "%.0f").c_str(), list_text(boosts, "%.0f").c_str(),
           quantum);
  ctx.info("demand %u units, ceiling %u units", demand, setup.ceiling);

  // Cores, with the limiter off while the table and the domains come up
  CorePower cores;
  cores.set_load(load_from);
  cores.attach(ctx);
  PowerSetup open_loop = setup;
  open_loop.pl_short_w = 0.0;
  power_bring_up(ctx, open_loop);

  // Minimums, weights, quantum and requests per domain
  PassCheck passes(ctx);
  passes.quantum = quantum;
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    passes.min[c] = static_cast<uint16_t>(std::lround(mins[d]));
    passes.weight[c] = static_cast<uint8_t>(std::lround(weights[d]));
    ctx.plants.req_level[c] = static_cast<uint8_t>(std::clamp<long>(std::lround(levels[d]), 0, 7));
    ctx.plants.boost_req[c] = boosts[d] != 0.0;
  }
  program_alloc(ctx, setup.ceiling, quantum, passes.min, passes.weight);
  ctx.wait_strobe();
  passes.armed = true;

  // Settle on the low load, then step with the limiter on
  PowerMonitor monitor(ctx, setup);
  const uint64_t step_cycle = run_short_limit_step(ctx, monitor, setup, before, after, reports, [&]() {
    for (int c = 0; c < kNumCores; ++c) cores.set_load(c, load_to[domain_of_core(c)]);
    ctx.info("load step, short limiter on");
  });

  // Allocation of the last pass per domain
  for (int d = 0; d < kNumDomains; ++d) {
    if (cores_in_domain(d) == 0) continue;
    uint32_t sum = 0;
    for (int c = 0; c < kNumCores; ++c)
      if (domain_of_core(c) == d) sum += ctx.last().core_grant[c];
    ctx.info("domain %d: load %.2f, weight %.0f, minimum %.0f, level %d requested, target %d, grant %u per core",
             d, load_to[d], weights[d], mins[d], passes.last.req[d], passes.last.target[d],
             sum / static_cast<uint32_t>(cores_in_domain(d)));
  }
  ctx.info("%llu passes equal to the reference allocation of their inputs, %llu of them with the budget below the "
           "demand, %llu scaled, %llu boosts admitted, %llu passes differ",
           static_cast<unsigned long long>(passes.passes - passes.mismatches),
           static_cast<unsigned long long>(passes.binding), static_cast<unsigned long long>(passes.scaled),
           static_cast<unsigned long long>(passes.boosts), static_cast<unsigned long long>(passes.mismatches));
  ctx.check(passes.passes > 0, "no allocation pass was compared");
  ctx.check(passes.binding > 0, "the budget never fell below the demand, so the weighted fill was not exercised");

  // Settling of the short-window average
  const double limit = watts_to_units(setup.pl_short_w);
  const Settling settled = settling_of(monitor.samples, step_cycle, window, limit, band);
  report_settling(ctx, settled, limit, band, deadline, after > deadline);
}

const wk::Registrar cap_step_mixed_registrar(
    "cap_step_mixed",
    "load step with a load, weight, minimum and level per domain; every pass equals the reference allocation, and "
    "the short-window settling is printed",
    60000000, &cap_step_mixed);

}  // namespace
