// Per-core rule and LDO plant fed with planted faults
#include "ldo_util.h"

namespace {

using namespace wk;

struct LdoBench {
  std::mt19937_64 rng{1};
  Plants plants;
  Mirror mirror;
  Checks checks;
  PortSample s;
  uint64_t cycle = 0;

  explicit LdoBench(const VfTable& table, int level) {
    plants.set_domain(0, table[level].vid, table[level].ratio);
    checks.note_table(table, plants);
    s.rst_n = false;
    edge();
    s.rst_n = true;
  }

  void edge(int count = 1) {
    for (int n = 0; n < count; ++n) {
      s.cycle = cycle++;
      plants.ldo.drive(s);
      mirror.edge(s);
      plants.tick(rng, s);
      checks.edge(s, plants, mirror);
    }
  }

  // A register write as the APB observer reports it, completing at the next edge
  void write(uint16_t addr, uint32_t data) {
    ApbResult result;
    result.write = true;
    result.addr = addr;
    result.wdata = data;
    checks.ldo_regs.write(result);
  }

  // Core 0 regulating at a setpoint with its trim and LDO_SWITCH written
  void regulate(int setpoint, int trim, int switch_time) {
    write(WK_PCU_LDO_CORE(0), ldo_core_word(true, trim));
    write(WK_PCU_LDO_SWITCH, static_cast<uint32_t>(switch_time));
    edge(2);
    s.ldo_regulate[0] = true;
    s.ldo_vid[0] = static_cast<uint8_t>(setpoint);
  }
};

}  // namespace

WK_SCENARIO(ldo_selftest, "the per-core rule and the bypass checks fire on planted faults", 10000) {
  using namespace wk;
  const VfTable table = standard_table();
  const int nominal = table[3].vid;
  auto expect = [&](LdoBench& bench, bool fire, const char* what) {
    if (fire) {
      ctx.check(bench.checks.violations > 0, "planted fault not caught: %s", what);
      if (bench.checks.violations) ctx.info("caught: %s", bench.checks.messages.front().c_str());
    } else {
      ctx.check(bench.checks.violations == 0, "false alarm: %s (%s)", what,
                bench.checks.messages.empty() ? "" : bench.checks.messages.front().c_str());
      ctx.info("quiet: %s", what);
    }
  };

  // A core regulating at the rail less its trim is exactly sufficient
  {
    LdoBench bench(table, 3);
    bench.regulate(nominal - 10, 10, 8);
    bench.edge(200);
    expect(bench, false, "regulating with the setpoint at N less the trim");
    ctx.check(bench.checks.ldo_trimmed > 0 && bench.checks.ldo_min_margin < 0.5,
              "the rule did not judge the regulating core at its setpoint (margin %.2f)", bench.checks.ldo_min_margin);
  }

  // The same setpoint with a smaller trim written is short
  {
    LdoBench bench(table, 3);
    bench.regulate(nominal - 10, 5, 8);
    bench.edge(200);
    expect(bench, true, "setpoint below N less the trim in force");
  }

  // Bypass shorter than LDO_SWITCH
  {
    LdoBench bench(table, 3);
    bench.regulate(nominal - 10, 10, 8);
    bench.edge(40);
    bench.s.ldo_regulate[0] = false;
    bench.edge(3);
    bench.s.ldo_regulate[0] = true;
    bench.edge(2);
    expect(bench, true, "regulation again after three bypass cycles with LDO_SWITCH 8");
  }

  // Setpoint raised while regulating
  {
    LdoBench bench(table, 3);
    bench.regulate(nominal - 10, 10, 8);
    bench.edge(40);
    bench.s.ldo_vid[0] = static_cast<uint8_t>(nominal - 8);
    bench.edge(2);
    expect(bench, true, "setpoint raised without bypass");
  }

  // An LDO slower to reach the rail than LDO_SWITCH leaves the core short once the trim lapses
  {
    LdoBench bench(table, 3);
    bench.plants.ldo.switch_cycles = 20;
    bench.regulate(nominal - 10, 10, 8);
    bench.edge(60);
    bench.s.ldo_regulate[0] = false;
    bench.edge(8);
    expect(bench, false, "bypass within LDO_SWITCH with the last trim in force");
    bench.edge(4);
    expect(bench, true, "core still below the rail after LDO_SWITCH cycles of bypass");
  }

  // A fault pin that sags the core is exempt until the bypass has lasted LDO_SWITCH cycles
  {
    LdoBench bench(table, 3);
    bench.plants.ldo.fault_sag = 3.0;
    bench.plants.ldo.switch_cycles = 8;
    bench.regulate(nominal - 10, 10, 8);
    bench.edge(60);
    bench.plants.ldo.pulse(0, 3);
    bench.edge(3);
    bench.s.ldo_regulate[0] = false;
    bench.edge(8);
    expect(bench, false, "faulted core sagging below its setpoint inside the exemption");
    bench.edge(20);
    expect(bench, false, "faulted core at the rail after its bypass");
  }
}
