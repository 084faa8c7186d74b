// Estimates, period energy, averages and temperature flags against the model
#include "core_power.h"

namespace {

// Every register of the telemetry region; the model checks each value
void read_region(wk::Context& ctx) {
  using namespace wk;
  for (uint16_t addr = kTelemWeight; addr <= kCurrentAvg; addr = static_cast<uint16_t>(addr + 4)) ctx.read(addr);
  for (int d = 0; d < kNumDomains; ++d) ctx.read(domain_energy_addr(d));
}

}  // namespace

WK_SCENARIO(telem_basic, "current estimates, period and package energy, averages and temperature flags", 400000) {
  using namespace wk;
  PowerSetup setup;
  setup.pl_short_w = 0.0;
  setup.level = 5;
  CorePower cores;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int c = 0; c < kNumCores; ++c) cores.set_load(c, unit(ctx.rng));
  cores.jitter = 0.5;
  cores.attach(ctx);
  power_bring_up(ctx, setup);

  // Requests spread over the levels, so that domains scale their energy differently
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(c % kNumLevels);

  // Temperature flags on half of the domains, with hysteresis
  ctx.write_ok(kThermCtrl, 0x5A);
  ctx.write_ok(kThermLimit, 700 | (40u << 16));
  std::uniform_int_distribution<int> temp(640, 760);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 1u << 6);

  const int periods = static_cast<int>(ctx.opt.get_int("periods", 14));
  uint32_t thermal_seen = 0;
  for (int period = 0; period < periods; ++period) {
    // New weights and windows through the loop group every other period
    if (period % 2 == 1) {
      std::uniform_int_distribution<int> weight(0, 15);
      std::uniform_int_distribution<int> window(0, 31);
      const uint32_t weights = weight(ctx.rng) | (weight(ctx.rng) << 4) | (weight(ctx.rng) << 8) | (weight(ctx.rng) << 12);
      ctx.write_ok(kTelemWeight, weights);
      ctx.write_ok(kTelemWindow, static_cast<uint32_t>(window(ctx.rng) | (window(ctx.rng) << 8) | (window(ctx.rng) << 16)));
      commit_loop(ctx);
    }

    // Temperatures and the trip pin move inside the period
    for (int step = 0; step < 4; ++step) {
      for (int d = 0; d < kNumDomains; ++d) ctx.plants.temp[d] = static_cast<uint16_t>(temp(ctx.rng));
      ctx.plants.therm_trip = period % 5 == 3 && step == 1;
      if (step == 2 && period % 3 == 2) {
        // New trip point, enables and hysteresis, sometimes at or above the trip point so that no flag clears
        std::uniform_int_distribution<uint32_t> trip_temp(620, 780);
        std::uniform_int_distribution<uint32_t> hyst(0, 1023);
        std::uniform_int_distribution<uint32_t> enables(0, 255);
        ctx.write_ok(kThermLimit, trip_temp(ctx.rng) | (hyst(ctx.rng) << 16));
        ctx.write_ok(kThermCtrl, enables(ctx.rng));
      }
      ctx.step(900);
      ctx.read(kThermStatus);
      if (ctx.read(WK_PCU_IRQ_STATUS) & (1u << 6)) {
        ++thermal_seen;
        ctx.write_ok(WK_PCU_IRQ_STATUS, 1u << 6);
      }
    }
    ctx.plants.therm_trip = false;
    ctx.wait_strobe();
    ctx.step(60);
    read_region(ctx);
    ctx.info("period %d: energy %llu, E %u, J %u, short %u, trip %d, hot 0x%02x", period,
             static_cast<unsigned long long>(ctx.model.telem().energy()), ctx.model.telem().period_energy(),
             ctx.model.telem().period_current(), ctx.model.telem().average(0),
             static_cast<int>(ctx.model.telem().trip()), ctx.model.telem().hot());
  }
  ctx.check(ctx.model.telem().periods() >= static_cast<uint32_t>(periods), "only %u periods closed",
            ctx.model.telem().periods());
  ctx.check(thermal_seen > 0, "no THERMAL interrupt was seen");
  ctx.info("%u THERMAL interrupts seen and cleared", thermal_seen);
}
