// Reset in the middle of a period close and of a limiter step
#include "core_power.h"

namespace {

// Reset values of the telemetry and capping registers, from the register tables
struct ResetValue {
  uint16_t addr;
  uint32_t value;
};

const ResetValue kResetValues[] = {
    {wk::kTelemWeight, 0x1111},   {wk::kTelemWindow, 20u << 8}, {wk::kThermCtrl, 0},
    {wk::kThermLimit, 1023},      {wk::kThermStatus, 0},        {wk::kTelemPeriods, 0},
    {wk::kEnergyLo, 0},           {wk::kEnergyHi, 0},           {wk::kPeriodEnergy, 0},
    {wk::kPeriodCurrent, 0},      {wk::kPowerShort, 0},         {wk::kPowerLong, 0},
    {wk::kCurrentAvg, 0},         {0x7000, 0},                  {0x7004, 0x400},
    {0x7008, 32605 | (3u << 16)}, {0x700C, 0x3FFFFF},           {0x7010, 0},
    {0x7014, 0x400},              {0x7018, 26606 | (13u << 16)}, {0x701C, 0x3FFFFF},
    {0x7020, 0},                  {0x7024, 0x400},              {0x7028, 32605 | (3u << 16)},
    {0x702C, 0x3FFFFF},           {0x7040, 0},                  {0x7044, 0},
    {0x7050, 0},                  {0x7054, 0},                  {0x7058, 0},
};

// Queue an access, then reset, so that its setup phase is in cycle 0
wk::ApbResult access_in_cycle_zero(wk::Context& ctx, bool write, uint16_t addr, uint32_t data) {
  wk::ApbResult out;
  bool done = false;
  wk::ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.done = [&](const wk::ApbResult& r) {
    out = r;
    done = true;
  };
  ctx.apb.push(op);
  ctx.reset(4);
  ctx.wait_until([&]() { return done; }, 20);
  if (!done) ctx.fail("access set up in cycle 0 did not complete");
  return out;
}

}  // namespace

WK_SCENARIO(cap_reset, "reset during a period close and a limiter step, with an access in cycle 0 after it", 200000) {
  using namespace wk;
  CorePower cores;
  cores.set_load(1.0);
  cores.attach(ctx);
  PowerSetup setup;
  setup.pl_short_w = 150.0;
  setup.cur_limit_a = 100.0;
  power_bring_up(ctx, setup);

  const int offsets[] = {20, 60, 73};
  for (int round = 0; round < 3; ++round) {
    // Run a few periods with the limiters binding, then reset at an offset from the strobe
    for (int period = 0; period < 3; ++period) ctx.wait_strobe();
    const int64_t strobe = ctx.dut_cycle();
    while (ctx.dut_cycle() < strobe + offsets[round] - 1) ctx.step();
    ctx.info("reset at s + %d with budget %u", offsets[round], ctx.model.cap_budget().budget);

    // A read of CAP_STATUS, or a write of a limit, set up in cycle 0
    ApbResult first;
    if (round == 1) {
      first = access_in_cycle_zero(ctx, true, cap_limit_addr(0), 12345 | kCapEnable);
      ctx.check(!first.error, "write in cycle 0 returned PSLVERR");
    } else {
      first = access_in_cycle_zero(ctx, false, round == 0 ? kCapStatus : kEnergyLo, 0);
      ctx.check(!first.error && first.rdata == 0, "read in cycle 0 returned 0x%08x, PSLVERR %d", first.rdata,
                static_cast<int>(first.error));
    }
    ctx.check(first.dut_cycle == (round == 1 ? 1 : 2), "access set up in cycle 0 completed in cycle %lld",
              static_cast<long long>(first.dut_cycle));

    // Every register at its reset value, apart from the limit just written
    for (const ResetValue& r : kResetValues) {
      const uint32_t want = (round == 1 && r.addr == cap_limit_addr(0)) ? (12345 | kCapEnable) : r.value;
      ctx.expect_read(r.addr, want, 0xFFFFFFFFu, "after reset");
    }
    for (int d = 0; d < kNumDomains; ++d) ctx.expect_read(domain_energy_addr(d), 0, 0xFFFFFFFFu, "DOMAIN_ENERGY");

    // Bring the loop back
    power_bring_up(ctx, setup);
  }
}
