// Package energy across the carry out of its low word
#include "core_power.h"

namespace {

// A read whose first access cycle ends at the edge that ends DUT cycle `when`
wk::ApbResult read_at(wk::Context& ctx, int64_t when, uint16_t addr) {
  while (ctx.dut_cycle() < when - 2) ctx.step();
  if (ctx.dut_cycle() != when - 2 || ctx.apb.busy()) {
    ctx.fail("cannot place a read at DUT cycle %lld", static_cast<long long>(when));
  }
  wk::ApbResult out;
  bool done = false;
  wk::ApbOp op;
  op.addr = addr;
  op.done = [&](const wk::ApbResult& result) {
    out = result;
    done = true;
  };
  ctx.apb.push(op);
  while (!done) ctx.step();
  if (out.dut_cycle != when + 1) {
    ctx.fail("read meant to capture in DUT cycle %lld completed in %lld", static_cast<long long>(when),
             static_cast<long long>(out.dut_cycle));
  }
  return out;
}

uint64_t read_energy(wk::Context& ctx) {
  const uint32_t low = ctx.read(wk::kEnergyLo);
  const uint32_t high = ctx.read(wk::kEnergyHi);
  return (static_cast<uint64_t>(high) << 32) | low;
}

}  // namespace

WK_SCENARIO(telem_energy_carry, "coherent 64-bit package energy reads across the carry out of the low word",
            400000) {
  using namespace wk;

  // Highest estimate on every core and the largest energy scale at every level
  CorePower cores;
  cores.full_counts = {3.0, 3.0, 3.0, 3.0};
  cores.jitter = 0.0;
  cores.follow_grant = false;
  cores.follow_ratio = false;
  cores.set_load(1.0);
  cores.attach(ctx);

  // A copy that no read has made reads 0
  ctx.expect_read(kEnergyHi, 0, 0xFFFFFFFFu, "ENERGY_HI before any ENERGY_LO read");

  PowerSetup setup;
  setup.pl_short_w = 0.0;
  setup.level = 3;
  setup.weights = 0xFFFF;
  for (VfPoint& p : setup.table) p.scale = 0xFFFF;
  power_bring_up(ctx, setup);
  ctx.step(60);

  // Close periods until the low word has wrapped, reading at the result edge and after it
  const uint64_t per_period = static_cast<uint64_t>(kNumCores) * 180 * 4000 * 0xFFFF / 4096;
  const int periods = static_cast<int>((1ull << 32) / per_period) + 3;
  ctx.info("about %llu per period, %d periods to pass the carry", static_cast<unsigned long long>(per_period), periods);
  uint64_t last = read_energy(ctx);
  bool wrapped = false;
  for (int period = 0; period < periods && period < 200; ++period) {
    ctx.wait_strobe();
    const int64_t strobe = ctx.dut_cycle();

    // First access cycle at the edge that changes the results, then the following one
    const ApbResult at_edge = read_at(ctx, strobe + 40, kEnergyLo);
    const uint32_t high_at_edge = ctx.read(kEnergyHi);
    const uint64_t before = (static_cast<uint64_t>(high_at_edge) << 32) | at_edge.rdata;
    const uint64_t after = read_energy(ctx);
    ctx.check(before == last, "energy read at the result edge %llu, expected the old value %llu",
              static_cast<unsigned long long>(before), static_cast<unsigned long long>(last));
    ctx.check(after >= before, "energy went back from %llu to %llu", static_cast<unsigned long long>(before),
              static_cast<unsigned long long>(after));
    if ((after >> 32) != (before >> 32)) {
      wrapped = true;
      ctx.info("period %d: low word wrapped, 0x%08x:%08x to 0x%08x:%08x", period,
               static_cast<uint32_t>(before >> 32), static_cast<uint32_t>(before),
               static_cast<uint32_t>(after >> 32), static_cast<uint32_t>(after));
    }
    last = after;
  }
  ctx.check(wrapped, "the low word of the package energy never wrapped");
  ctx.info("package energy %llu after %u periods", static_cast<unsigned long long>(last),
           ctx.model.telem().periods());
}
