// Harness invariant checks fed with planted faults
#include <cmath>

#include "scenario_util.h"

namespace {

struct Bench {
  wk::Plants plants;
  wk::Mirror mirror;
  wk::Checks checks;
  wk::Model model{1};
  wk::PortSample s;
  uint64_t cycle = 0;

  Bench() {
    checks.model = &model;
    s.rst_n = false;
    edge();
    s.rst_n = true;
  }

  void edge() {
    s.cycle = cycle++;
    mirror.edge(s);
    checks.edge(s, plants, mirror);
    model.edge(s);
  }

  // An APB write on the pins, which the model takes as the block would
  void write(uint16_t addr, uint32_t data) {
    s.psel = true;
    s.pwrite = true;
    s.paddr = addr;
    s.pwdata = data;
    s.pstrb = 0xF;
    edge();
    s.penable = true;
    edge();
    s.psel = false;
    s.penable = false;
    edge();
  }
};

}  // namespace

WK_SCENARIO(harness_selftest, "the harness invariants fire on planted faults", 1000) {
  using namespace wk;
  const VfTable table = standard_table();
  auto expect_fire = [&](Bench& bench, const char* what) {
    ctx.check(bench.checks.violations > 0, "planted fault not caught: %s", what);
    if (bench.checks.violations) ctx.info("caught: %s", bench.checks.messages.front().c_str());
  };
  auto expect_quiet = [&](Bench& bench, const char* what) {
    ctx.check(bench.checks.violations == 0, "false alarm: %s (%s)", what,
              bench.checks.messages.empty() ? "" : bench.checks.messages.front().c_str());
  };

  // Frequency above what the voltage supports
  {
    Bench bench;
    bench.plants.set_domain(0, table[0].vid, table[0].ratio);
    bench.checks.note_table(table, bench.plants);
    bench.edge();
    expect_quiet(bench, "level 0 codes");
    bench.plants.set_domain(0, table[2].vid, table[3].ratio);
    bench.edge();
    expect_fire(bench, "ratio of level 3 on the voltage of level 2");
  }

  // Table change: excused until supported, but the voltage may not fall meanwhile
  {
    Bench bench;
    bench.plants.set_domain(1, table[5].vid, table[5].ratio);
    bench.checks.note_table(table, bench.plants);
    VfTable raised = table;
    for (int l = 3; l < kNumLevels; ++l) raised[l].vid = static_cast<uint8_t>(raised[l].vid + 10);
    bench.checks.note_table(raised, bench.plants);
    bench.edge();
    expect_quiet(bench, "unsupported state left by a table change");
    bench.plants.vr[1].value -= 1;
    bench.edge();
    expect_fire(bench, "voltage lowered before the frequency was brought into the new table");
  }

  // Grants above the budget of their pass
  {
    Bench bench;
    bench.write(WK_PCU_BUDGET_CEIL, 100);
    bench.write(WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
    while (!bench.mirror.strobe) bench.edge();
    for (int i = 0; i < 1100; ++i) bench.edge();
    expect_quiet(bench, "zero grants");
    bench.s.core_grant[0] = 60;
    bench.s.core_grant[kNumCores - 1] = 41;
    bench.edge();
    expect_fire(bench, "grants of 101 against a budget of 100");
  }

  // Grants changed at the last edge of the pass window, s + 1,000, and at s + 1,001
  for (int late = 0; late < 2; ++late) {
    Bench bench;
    bench.write(WK_PCU_BUDGET_CEIL, 100);
    bench.write(WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
    while (!bench.mirror.strobe) bench.edge();
    for (int k = 0; k < 1000 + late; ++k) bench.edge();
    bench.s.core_grant[0] = 5;
    bench.edge();
    if (late) {
      expect_fire(bench, "grants changed at s + 1,001");
    } else {
      expect_quiet(bench, "grants changed at s + 1,000");
    }
  }

  // Command changed or dropped before ready, and both ports valid at once
  {
    Bench bench;
    bench.s.vr_cmd_valid[2] = true;
    bench.s.vr_cmd_vid[2] = 130;
    bench.edge();
    bench.s.vr_cmd_vid[2] = 131;
    bench.edge();
    expect_fire(bench, "regulator code changed before ready");
  }
  {
    Bench bench;
    bench.s.cg_cmd_valid[3] = true;
    bench.edge();
    bench.s.cg_cmd_valid[3] = false;
    bench.edge();
    expect_fire(bench, "clock command withdrawn before ready");
  }
  {
    Bench bench;
    bench.s.vr_cmd_valid[4] = true;
    bench.s.cg_cmd_valid[4] = true;
    bench.edge();
    expect_fire(bench, "both ports of one domain valid");
  }

  // Outputs after a reset edge
  {
    Bench bench;
    bench.s.rst_n = false;
    bench.edge();
    bench.s.rst_n = true;
    bench.s.core_throttle[0] = 2;
    bench.edge();
    expect_fire(bench, "throttle high after a reset edge");
  }

  // APB read data outside a completed read
  {
    Bench bench;
    bench.s.prdata = 0x1;
    bench.edge();
    expect_fire(bench, "PRDATA not 0 while PREADY is low");
  }

  // PDN: unity DC gain and a peak of Q at the resonance
  {
    Plants plants;
    plants.set_pdn(37.5e6, 6.0, 1.0e-3);
    Site site;
    double out = 0;
    for (int n = 0; n < 4000; ++n) out = plants.pdn_step(site, 10.0);
    const double dc = out;
    ctx.check(std::fabs(dc - 10.0e-3) < 1e-6, "PDN DC droop %g V for 10 A on 1 mOhm", dc);
    Site ringing;
    double peak = 0;
    for (int n = 0; n < 8000; ++n) {
      out = plants.pdn_step(ringing, std::sin(2.0 * M_PI * 37.5e6 * n / 400e6));
      if (n > 6000) peak = std::max(peak, std::fabs(out));
    }
    ctx.check(std::fabs(peak / 1.0e-3 - 6.0) < 0.3, "PDN gain %g at the resonance, expected Q = 6", peak / 1.0e-3);
    ctx.info("PDN: DC droop %.4f mV for 10 A, gain %.2f at 37.5 MHz", dc * 1e3, peak / 1.0e-3);
  }
}
