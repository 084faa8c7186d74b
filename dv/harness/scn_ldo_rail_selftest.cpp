// The LDO plant's rail coupling and dropout detector fed with planted rail drops, against the
// per-core rule and its fault exemption
#include "ldo_util.h"

namespace {

using namespace wk;

// One core on domain 0 of a plant and the checks, stepped by hand, with the rail drop of each cycle
// handed to the plant before its inputs are sampled, as couple_ldo_rail() does
struct RailBench {
  std::mt19937_64 rng{1};
  Plants plants;
  Mirror mirror;
  Checks checks;
  PortSample s;
  uint64_t cycle = 0;
  double drop = 0.0;
  bool coupled = true;

  RailBench(const VfTable& table, int level, int switch_time, bool couple = true) : coupled(couple) {
    plants.set_domain(0, table[level].vid, table[level].ratio);
    plants.ldo.switch_cycles = switch_time;
    plants.ldo.dropout = 2.0;
    checks.note_table(table, plants);
    s.rst_n = false;
    edge();
    s.rst_n = true;
    write(WK_PCU_LDO_SWITCH, static_cast<uint32_t>(switch_time));
  }

  void edge(int count = 1) {
    for (int n = 0; n < count; ++n) {
      s.cycle = cycle++;
      plants.ldo.drive(s);
      if (coupled) {
        std::vector<int> rails(kNumDomains);
        std::vector<double> drops(kNumDomains, 0.0);
        for (int d = 0; d < kNumDomains; ++d) rails[d] = plants.vr[d].value;
        drops[0] = drop;
        plants.ldo.sense_rail(s, rails, drops);
      }
      mirror.edge(s);
      plants.tick(rng, s);
      checks.edge(s, plants, mirror);
    }
  }

  void write(uint16_t addr, uint32_t data) {
    ApbResult result;
    result.write = true;
    result.addr = addr;
    result.wdata = data;
    checks.ldo_regs.write(result);
  }

  // Core 0 regulating at N less its trim
  void regulate(int nominal, int trim) {
    write(WK_PCU_LDO_CORE(0), ldo_core_word(true, trim));
    edge(2);
    s.ldo_regulate[0] = true;
    s.ldo_vid[0] = static_cast<uint8_t>(nominal - trim);
  }
};

}  // namespace

WK_SCENARIO(ldo_rail_selftest,
            "the LDO plant's rail coupling with planted rail drops: a regulating core holds its setpoint while the "
            "rail allows, drops out and raises its pin in the same cycle when it does not, and the per-core rule "
            "reports a dropout with no pin but takes a bypassed core at its regulator's VID",
            10000) {
  using namespace wk;
  const VfTable table = standard_table();
  const int nominal = table[3].vid;
  constexpr int kTrim = 4;
  auto expect = [&](RailBench& bench, bool fire, const char* what) {
    if (fire) {
      ctx.check(bench.checks.violations > 0, "planted fault not caught: %s", what);
      if (bench.checks.violations) ctx.info("caught: %s", bench.checks.messages.front().c_str());
    } else {
      ctx.check(bench.checks.violations == 0, "false alarm: %s (%s)", what,
                bench.checks.messages.empty() ? "" : bench.checks.messages.front().c_str());
      ctx.info("quiet: %s", what);
    }
  };

  // A drop inside the headroom less the dropout leaves the core at its setpoint, pin low
  {
    RailBench bench(table, 3, 8);
    bench.plants.ldo.fault_on_dropout = true;
    bench.regulate(nominal, kTrim);
    bench.edge(40);
    bench.drop = 1.9;
    bench.edge(20);
    ctx.check(!bench.s.ldo_fault[0] && std::abs(bench.plants.ldo.core_low[0] - (nominal - kTrim)) < 1e-9 &&
                  bench.plants.ldo.dropout_cycles == 0,
              "core at %.3f with pin %d and %llu dropout cycles under a 1.9-code drop", bench.plants.ldo.core_low[0],
              int(bench.s.ldo_fault[0]), static_cast<unsigned long long>(bench.plants.ldo.dropout_cycles));
    expect(bench, false, "regulating core holding its setpoint through a drop of 1.9 codes with headroom 4");
  }

  // A deeper drop drops the core out, and the pin rises in the first cycle short of the rail
  {
    RailBench bench(table, 3, 8);
    bench.plants.ldo.fault_on_dropout = true;
    bench.regulate(nominal, kTrim);
    bench.edge(40);
    bench.drop = 2.5;
    bench.edge();
    ctx.check(bench.s.ldo_fault[0] && std::abs(bench.plants.ldo.core_low[0] - (nominal - kTrim - 0.5)) < 1e-9,
              "first dropout cycle: pin %d, core at %.3f, expected pin high and %.3f", int(bench.s.ldo_fault[0]),
              bench.plants.ldo.core_low[0], nominal - kTrim - 0.5);
    ctx.check(bench.checks.ldo_exempt > 0, "the first dropout cycle was not exempt");
    bench.edge(2);
    bench.s.ldo_regulate[0] = false;  // the fault edge bypasses the lane
    bench.edge(3);
    ctx.check(!bench.s.ldo_fault[0], "pin high with the lane in bypass");
    bench.edge(20);
    expect(bench, false, "dropout with its pin high, exempt until the bypass has lasted LDO_SWITCH cycles");
  }

  // The same dropout from an LDO with no dropout detector is a violation
  {
    RailBench bench(table, 3, 8);
    bench.regulate(nominal, kTrim);
    bench.edge(40);
    bench.drop = 2.5;
    bench.edge(3);
    expect(bench, true, "dropout below the setpoint with the pin low");
  }

  // The rail's droop below the VID is not held against a core on its rail, in or out of the switch time
  {
    RailBench bench(table, 3, 8);
    bench.plants.ldo.fault_on_dropout = true;
    bench.regulate(nominal, kTrim);
    bench.edge(40);
    bench.s.ldo_regulate[0] = false;
    bench.drop = 3.0;
    bench.edge(4);
    bench.drop = 1.0;
    bench.edge(30);
    ctx.check(std::abs(bench.plants.ldo.core_low[0] - (nominal - 1.0)) < 1e-9 &&
                  std::abs(bench.plants.ldo.low[0] - nominal) < 1e-9,
              "core on the rail at %.3f, judged at %.3f; expected %.3f and %d", bench.plants.ldo.core_low[0],
              bench.plants.ldo.low[0], nominal - 1.0, nominal);
    expect(bench, false, "bypassed core on a rail 3 then 1 codes below its VID");
  }

  // Uncoupled, the plant is the one of release 1.1: the rail is the regulator's VID
  {
    RailBench bench(table, 3, 8, false);
    bench.plants.ldo.fault_on_dropout = true;
    bench.regulate(nominal, kTrim);
    bench.edge(40);
    ctx.check(!bench.plants.ldo.rail_coupled && bench.plants.ldo.out[0] == nominal - kTrim &&
                  bench.plants.ldo.low[0] == bench.plants.ldo.core_low[0] && !bench.s.ldo_fault[0],
              "uncoupled plant at %.3f (judged %.3f), pin %d", bench.plants.ldo.out[0], bench.plants.ldo.low[0],
              int(bench.s.ldo_fault[0]));
    expect(bench, false, "uncoupled regulating core");
  }
}
