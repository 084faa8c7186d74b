// Thermal trip during a DVFS ramp, and at the edge of the limiter outputs
#include "core_power.h"

namespace {

// The pin is high in the DUT cycles [from, to)
struct TripWindow {
  int64_t from = -1;
  int64_t to = -1;
};

void check_integrals(wk::Context& ctx, uint32_t want, const char* when) {
  for (int j = 0; j < wk::kLimiters; ++j) {
    const uint32_t value = ctx.read(wk::cap_integral_addr(j)) & wk::kBudgetField;
    ctx.check(value == want, "%s: CAP_INTEGRAL %d reads %u, expected %u", when, j, value, want);
  }
}

}  // namespace

WK_SCENARIO(cap_thermal_ramp, "thermal trip during a DVFS ramp, emergency budget, restart from it, trip at s + 73",
            200000) {
  using namespace wk;
  TripWindow pin;
  ctx.before_edge.push_back([&](PortSample& s) {
    const int64_t driven = ctx.dut_cycle() + 1;
    s.therm_trip = driven >= pin.from && driven < pin.to;
  });

  CorePower cores;
  cores.set_load(0.8);
  cores.attach(ctx);
  PowerSetup setup;
  setup.pl_short_w = 250.0;
  setup.level = 0;
  setup.emergency = 4000;
  power_bring_up(ctx, setup);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, (1u << 6) | (1u << 7));
  ctx.wait_strobe();
  ctx.step(1100);

  // Slow regulators, then ask for the top level
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.vr[d].step_cycles = 40;
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 7;
  ctx.wait_strobe();
  const int64_t ramp_strobe = ctx.dut_cycle();
  const bool ramping = ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d)
          if (ctx.last().vr_cmd_valid[d]) return true;
        return false;
      },
      2000);
  ctx.check(ramping, "no voltage command after the requests rose");
  ctx.step(300);

  // Trip in mid-ramp, held over two passes
  int in_flight = 0;
  for (int d = 0; d < kNumDomains; ++d) in_flight += !ctx.plants.vr[d].idle();
  ctx.info("trip pin high with %d regulators ramping, %lld cycles after the strobe", in_flight,
           static_cast<long long>(ctx.dut_cycle() - ramp_strobe));
  ctx.check(in_flight > 0, "no regulator was ramping when the pin rose");
  pin.from = ctx.dut_cycle() + 2;
  pin.to = pin.from + 100000;
  ctx.step(10);
  const uint32_t status = ctx.read(kCapStatus);
  ctx.check(((status >> 24) & 7) == 4 && (status & kBudgetField) == setup.emergency,
            "CAP_STATUS 0x%08x under the trip, expected the emergency level %u bound by the trip", status,
            setup.emergency);
  ctx.expect_read(kThermStatus, 0x100, 0x1FF, "THERM_STATUS under the pin");
  for (int round = 0; round < 2; ++round) {
    ctx.wait_strobe();
    if (round == 1) pin.to = ctx.dut_cycle() + 200;
    ctx.step(1100);
    uint64_t sum = 0;
    for (int c = 0; c < kNumCores; ++c) sum += ctx.last().core_grant[c];
    ctx.check(sum <= setup.emergency, "grants sum to %llu under the trip, above the emergency level %u",
              static_cast<unsigned long long>(sum), setup.emergency);
    check_integrals(ctx, setup.emergency, "under the trip");
  }

  // Release: the limiters start from the emergency level
  ctx.expect_read(kThermStatus, 0, 0x1FF, "THERM_STATUS after the release");
  ctx.wait_strobe();
  ctx.step(60);
  check_integrals(ctx, setup.emergency, "before the first step after the release");
  ctx.step(40);
  for (int j = 0; j < kLimiters; ++j) ctx.read(cap_output_addr(j));
  ctx.read(kCapStatus);

  // Trip set at edge s + 73 of one period, and cleared at s + 73 of the next
  ctx.wait_strobe();
  const int64_t strobe = ctx.dut_cycle();
  pin.from = strobe + 70;
  pin.to = strobe + 4000 + 70;
  ctx.info("pin placed to set the trip at edge s + 73 of the period of cycle %lld and clear it one period later",
           static_cast<long long>(strobe));
  ctx.step(90);
  check_integrals(ctx, setup.emergency, "trip set at s + 73");
  ctx.read(kCapStatus);
  ctx.wait_strobe();
  ctx.step(90);
  for (int j = 0; j < kLimiters; ++j) ctx.read(cap_integral_addr(j));
  ctx.read(kCapStatus);
  ctx.read(WK_PCU_IRQ_STATUS);

  // The plants settle with no frequency above its voltage
  ctx.wait_strobe();
  ctx.step(6000);
  ctx.info("ratios %d %d %d %d %d %d %d %d at the end", ctx.plants.cg[0].value, ctx.plants.cg[1].value,
           ctx.plants.cg[2].value, ctx.plants.cg[3].value, ctx.plants.cg[4].value, ctx.plants.cg[5].value,
           ctx.plants.cg[6].value, ctx.plants.cg[7].value);
}
