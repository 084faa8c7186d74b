// Thermal trip pin through its synchronizer
#include "scenario_util.h"

WK_SCENARIO(regs_thermal, "THERMAL follows the trip pin through two synchronizer stages", 20000) {
  using namespace wk;

  // The pin follows a planned change cycle
  int64_t change = 1 << 30;
  int level = 0;
  ctx.before_edge.push_back([&](PortSample& s) {
    const int64_t driven = ctx.dut_cycle() + 1;
    s.therm_trip = driven >= change ? level : !level;
  });

  // Reads whose first access cycle sits at each offset from the change
  for (int round = 0; round < 4; ++round) {
    for (int offset = 0; offset <= 5; ++offset) {
      level = !(round & 1);
      change = 1 << 30;
      ctx.step(12);
      change = ctx.dut_cycle() + 6;
      while (ctx.dut_cycle() < change + offset - 2) ctx.step();
      const ApbResult r = ctx.access(false, WK_PCU_THERMAL);
      const int64_t after = (r.dut_cycle - 1) - change;
      const uint32_t value = r.rdata & WK_PCU_THERMAL_TRIP;
      ctx.info("pin to %d, read %lld cycles after the change: %u", level, static_cast<long long>(after), value);
      ctx.check(after == offset, "read placed %lld cycles after the change, meant %d", static_cast<long long>(after),
                offset);
      if (after <= 1) {
        ctx.check(value != static_cast<uint32_t>(level), "THERMAL showed the pin %lld cycles after it changed",
                  static_cast<long long>(after));
      }
      if (after >= 3) {
        ctx.check(value == static_cast<uint32_t>(level), "THERMAL %u, %lld cycles after the pin went to %d", value,
                  static_cast<long long>(after), level);
      }
      change = 1 << 30;
      level = !level;
      ctx.step(4);
    }
  }
}
