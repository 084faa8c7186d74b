// Phase region registers
#include <cmath>
#include <cstdint>
#include <vector>

#include "scn_phase_regs_bench.h"

namespace {

using namespace wk;

struct PhaseRegister {
  const char* name;
  uint16_t addr;
  uint32_t mask;
  uint32_t reset;
  bool locked;
};

std::vector<PhaseRegister> settings_registers() {
  PhaseLoop loop;
  return {
      {"PHASE_CTRL", WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE, 0, false},
      {"PHASE_SITE_EN", WK_PCU_PHASE_SITE_EN, WK_PCU_PHASE_SITE_EN_MASK & all_sites(), 0, false},
      {"STRETCH_LEAD", WK_PCU_STRETCH_LEAD, WK_PCU_STRETCH_LEAD_MASK, 0, false},
      {"STRETCH_WIDTH", WK_PCU_STRETCH_WIDTH, WK_PCU_STRETCH_WIDTH_MASK, WK_PCU_STRETCH_WIDTH_RESET, false},
      {"PHASE_LOOP", WK_PCU_PHASE_LOOP,
       WK_PCU_PHASE_LOOP_DCS_MASK | WK_PCU_PHASE_LOOP_LPO_MASK | WK_PCU_PHASE_LOOP_KPO_MASK |
           WK_PCU_PHASE_LOOP_KIO_MASK,
       phase_loop_word(loop), true},
      {"PHASE_RANGE", WK_PCU_PHASE_RANGE, WK_PCU_PHASE_RANGE_MASK, WK_PCU_PHASE_RANGE_RESET, true},
      {"PHASE_AMP", WK_PCU_PHASE_AMP, WK_PCU_PHASE_AMP_MASK, WK_PCU_PHASE_AMP_RESET, true},
      {"PHASE_SETTLE", WK_PCU_PHASE_SETTLE, WK_PCU_PHASE_SETTLE_MASK, WK_PCU_PHASE_SETTLE_RESET, true},
      {"PHASE_LOCK", WK_PCU_PHASE_LOCK, WK_PCU_PHASE_LOCK_LOCKN_MASK | WK_PCU_PHASE_LOCK_UNLOCKN_MASK,
       phase_lock_word(loop), true},
  };
}

// Write every locked register with ENABLE set: each write must fail and leave the value
void expect_locked_refused(Context& ctx, const std::vector<PhaseRegister>& regs, const char* what) {
  for (const PhaseRegister& r : regs) {
    if (!r.locked) continue;
    const uint32_t before = ctx.read(r.addr);
    ctx.write_err(r.addr, ~before);
    ctx.expect_read(r.addr, before, 0xFFFFFFFFu, r.name);
    ctx.write_err(r.addr, before);
  }
  ctx.info("%s: every loop setting refused with ENABLE set", what);
}

}  // namespace

WK_SCENARIO(phase_regs_access,
            "phase region reset values, unused and site-enable bits above the build's sites, unmapped holes, the "
            "0x10C column and sites at or above NUM_SITES, read-only writes, partial strobes, and loop settings "
            "refused while ENABLE is set and taken while it is clear",
            200000) {
  const std::vector<PhaseRegister> regs = settings_registers();
  ctx.step(4);

  // Reset values
  ctx.info("reset values, %d sites", kNumSites);
  for (const PhaseRegister& r : regs) ctx.expect_read(r.addr, r.reset, 0xFFFFFFFFu, r.name);
  for (int s = 0; s < kNumSites; ++s) {
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_STATE(s)), 0, 0xFFFFFFFFu, "PHASE_STATE");
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_FREQ(s)), 0, 0xFFFFFFFFu, "PHASE_FREQ");
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_AMP_I(s)), 0, 0xFFFFFFFFu, "PHASE_AMP_I");
  }
  ctx.expect_read(WK_PCU_IRQ_STATUS, 0, WK_PCU_IRQ_PHASE_LOST, "IRQ_STATUS.PHASE_LOST after reset");

  // Unmapped: holes, the fourth word of every site and sites past the build
  ctx.info("unmapped phase addresses");
  std::vector<uint16_t> unmapped = {0xC024, 0xC028, 0xC030, 0xC080, 0xC0FC, 0xC200, 0xC204, 0xC400, 0xCFFC};
  for (int s = 0; s < 16; ++s) unmapped.push_back(static_cast<uint16_t>(WK_PCU_PHASE_AMP_I(s) + 4));
  for (int s = kNumSites; s < 16; ++s) {
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_PHASE_STATE(s)));
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_PHASE_FREQ(s)));
    unmapped.push_back(static_cast<uint16_t>(WK_PCU_PHASE_AMP_I(s)));
  }
  for (uint16_t addr : unmapped) {
    ctx.expect_read_err(addr);
    ctx.write_err(addr, 0xFFFFFFFFu);
  }
  for (const PhaseRegister& r : regs) ctx.expect_read(r.addr, r.reset, 0xFFFFFFFFu, r.name);

  // Read-only status, with the feature off and on
  ctx.info("writes to read-only status");
  for (int enable = 0; enable < 2; ++enable) {
    ctx.write_ok(WK_PCU_PHASE_CTRL, enable ? WK_PCU_PHASE_CTRL_ENABLE : 0);
    for (int s = 0; s < kNumSites; ++s) {
      ctx.write_err(static_cast<uint16_t>(WK_PCU_PHASE_STATE(s)), 0xFFFFFFFFu);
      ctx.write_err(static_cast<uint16_t>(WK_PCU_PHASE_FREQ(s)), 0x12345678u);
      ctx.write_err(static_cast<uint16_t>(WK_PCU_PHASE_AMP_I(s)), 0x7FFFFFFFu);
      ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_FREQ(s)), 0, 0xFFFFFFFFu, "PHASE_FREQ after a write");
    }
  }
  ctx.write_ok(WK_PCU_PHASE_CTRL, 0);

  // Partial strobes
  ctx.info("partial write strobes");
  for (const PhaseRegister& r : regs) {
    ctx.write_err(r.addr, ~r.reset, 0x1);
    ctx.write_err(r.addr, ~r.reset, 0x7);
    ctx.expect_read(r.addr, r.reset, 0xFFFFFFFFu, r.name);
  }

  // Unused bits and site enables past the build
  ctx.info("unused bits, site enables of %d sites", kNumSites);
  for (const PhaseRegister& r : regs) {
    if (r.addr == WK_PCU_PHASE_CTRL) continue;
    ctx.write_ok(r.addr, 0xFFFFFFFFu);
    ctx.expect_read(r.addr, r.mask, 0xFFFFFFFFu, r.name);
    ctx.write_ok(r.addr, r.reset);
  }
  ctx.write_ok(WK_PCU_PHASE_CTRL, 0xFFFFFFFEu);
  ctx.expect_read(WK_PCU_PHASE_CTRL, 0, 0xFFFFFFFFu, "PHASE_CTRL with only unused bits written");
  ctx.write_ok(WK_PCU_PHASE_SITE_EN, 0xFFFF0000u | ~all_sites());
  ctx.expect_read(WK_PCU_PHASE_SITE_EN, 0, 0xFFFFFFFFu, "PHASE_SITE_EN with bits past the build written");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PHASE_LOST);
  ctx.expect_read(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PHASE_LOST, 0xFFFFFFFFu, "IRQ_ENABLE bit 12");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 0);

  // Loop settings locked by ENABLE, with lead, width and site enables still open
  ctx.info("loop settings with ENABLE set");
  ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
  expect_locked_refused(ctx, regs, "ENABLE set after reset");
  const uint32_t lead = 1 + static_cast<uint32_t>(ctx.rng() % 255);
  const uint32_t width = static_cast<uint32_t>(ctx.rng() % 256);
  ctx.write_ok(WK_PCU_STRETCH_LEAD, lead);
  ctx.write_ok(WK_PCU_STRETCH_WIDTH, width);
  ctx.write_ok(WK_PCU_PHASE_SITE_EN, all_sites() & 0x5A5Au);
  ctx.expect_read(WK_PCU_STRETCH_LEAD, lead, 0xFFFFFFFFu, "STRETCH_LEAD written with ENABLE set");
  ctx.expect_read(WK_PCU_STRETCH_WIDTH, width, 0xFFFFFFFFu, "STRETCH_WIDTH written with ENABLE set");
  ctx.expect_read(WK_PCU_PHASE_SITE_EN, all_sites() & 0x5A5Au, 0xFFFFFFFFu, "PHASE_SITE_EN written with ENABLE set");

  // The same writes with ENABLE clear, random words of every field
  ctx.info("loop settings with ENABLE clear");
  for (int round = 0; round < 8; ++round) {
    ctx.write_ok(WK_PCU_PHASE_CTRL, 0);
    std::vector<uint32_t> written;
    for (const PhaseRegister& r : regs) {
      if (!r.locked) continue;
      const uint32_t word = round == 0 ? 0u : round == 1 ? 0xFFFFFFFFu : static_cast<uint32_t>(ctx.rng());
      ctx.write_ok(r.addr, word);
      written.push_back(word & r.mask);
    }
    size_t k = 0;
    for (const PhaseRegister& r : regs)
      if (r.locked) ctx.expect_read(r.addr, written[k++], 0xFFFFFFFFu, r.name);

    // A disable completes before the next write, which is then taken
    ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
    expect_locked_refused(ctx, regs, "ENABLE set again");
    ctx.write_ok(WK_PCU_PHASE_CTRL, 0);
    ctx.write_ok(WK_PCU_PHASE_AMP, 0x1234u);
    ctx.expect_read(WK_PCU_PHASE_AMP, 0x1234u, 0xFFFFFFFFu, "PHASE_AMP written right after a disable");
    ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
    ctx.write_err(WK_PCU_PHASE_AMP, 0x4321u);
    ctx.expect_read(WK_PCU_PHASE_AMP, 0x1234u, 0xFFFFFFFFu, "PHASE_AMP written right after an enable");
  }

  // Restore the reset values
  ctx.write_ok(WK_PCU_PHASE_CTRL, 0);
  for (const PhaseRegister& r : regs) ctx.write_ok(r.addr, r.reset);
  for (const PhaseRegister& r : regs) ctx.expect_read(r.addr, r.reset, 0xFFFFFFFFu, r.name);
  ctx.info("model errors %d", ctx.model.errors());
}

WK_SCENARIO(phase_regs_stretch,
            "STRETCH_LEAD and STRETCH_WIDTH changed while site 0 is locked: the window moves early by the lead and "
            "widens to W/256 of the period at once, with no request on another domain; loop settings refused under "
            "the locked tracker",
            2000000) {
  PhaseBench bench;
  bench.start(ctx, 1u);
  const int domain = ctx.plants.sites[0].home;
  const double hz = bench.sensors.tones[0].hz;
  const double period = kClockHz / hz;
  ctx.info("tone %.4f MHz on site 0 (bin %d), %.2f cycles a period, home domain %d", hz / 1e6, bench_bin(0),
           period, domain);

  auto runs = std::make_shared<StretchRuns>();
  runs->domain = domain;
  runs->site = 0;
  runs->attach(ctx, bench);

  PhaseSetup setup;
  setup.sites = 1u;
  std::vector<int64_t> locked_at;
  if (!bench_lock(ctx, 1u, setup, kBenchLockCycles, locked_at)) ctx.fail("site 0 did not lock");
  ctx.step(2048);

  // Settings under a locked tracker
  expect_locked_refused(ctx, settings_registers(), "site 0 locked");
  ctx.check(decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(0))).locked, "site 0 lost lock on refused writes");

  struct Step {
    uint32_t lead;
    uint32_t width;
  };
  const Step steps[] = {{0, 64}, {4, 64}, {4, 128}, {11, 32}, {3, 200}, {0, 0}, {20, 64}, {0, 64}};
  for (const Step& step : steps) {
    ctx.write_ok(WK_PCU_STRETCH_LEAD, step.lead);
    ctx.write_ok(WK_PCU_STRETCH_WIDTH, step.width);
    ctx.expect_read(WK_PCU_STRETCH_LEAD, step.lead, 0xFFFFFFFFu, "STRETCH_LEAD");
    ctx.expect_read(WK_PCU_STRETCH_WIDTH, step.width, 0xFFFFFFFFu, "STRETCH_WIDTH");

    // Let the shared multiplier refresh the lead, then record whole periods
    ctx.step(4 * kNumSites + 64);
    runs->restart();
    runs->recording = true;
    ctx.step(static_cast<uint64_t>(std::ceil(256 * period)));
    runs->recording = false;

    // Centre against the supply minimum of the sensor code, at 3/4 turn of the sine
    double sum_sin = 0.0, sum_cos = 0.0, length_sum = 0.0;
    int long_or_short = 0;
    const double width_cycles = step.width / 256.0 * period;
    for (const StretchRuns::Run& r : runs->runs) {
      const double a = 2.0 * M_PI * wrap_turns(r.centre_turns - 0.75);
      sum_sin += std::sin(a);
      sum_cos += std::cos(a);
      length_sum += r.length;
      if (std::fabs(r.length - width_cycles) > 1.0) ++long_or_short;
    }
    const double duty = runs->cycles ? static_cast<double>(runs->high_cycles) / runs->cycles : 0.0;
    uint64_t elsewhere = 0;
    for (uint64_t n : runs->other_high) elsewhere += n;
    ctx.info("lead %u width %u: %zu runs, duty %.4f (W/256 %.4f), mean length %.2f cycles (expected %.2f)", step.lead,
             step.width, runs->runs.size(), duty, step.width / 256.0,
             runs->runs.empty() ? 0.0 : length_sum / runs->runs.size(), width_cycles);
    ctx.check(elsewhere == 0, "lead %u width %u: %llu stretched cycles on domains other than %d", step.lead,
              step.width, static_cast<unsigned long long>(elsewhere), domain);
    ctx.check(decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(0))).locked, "lead %u width %u: site 0 not locked",
              step.lead, step.width);
    if (step.width == 0) {
      ctx.check(runs->high_cycles == 0, "width 0: %llu stretched cycles", static_cast<unsigned long long>(runs->high_cycles));
      continue;
    }
    if (runs->runs.empty()) {
      ctx.check(false, "lead %u width %u: no stretch run", step.lead, step.width);
      continue;
    }
    const double centre = std::atan2(sum_sin, sum_cos) / (2.0 * M_PI) * period;
    const double expected = wrap_turns(-static_cast<double>(step.lead) / period) * period;
    const double error = wrap_turns((centre - expected) / period) * period;
    ctx.info("lead %u width %u: window centre %+.2f cycles from the minimum, expected %+.2f, error %+.2f", step.lead,
             step.width, centre, expected, error);
    ctx.check(std::fabs(error) <= std::max(1.0, period / 16.0),
              "lead %u width %u: window centre %.2f cycles from where the lead puts it", step.lead, step.width, error);
    ctx.check(std::fabs(duty - step.width / 256.0) <= 1.01 / period,
              "lead %u width %u: duty %.4f, expected %.4f within one cycle a period", step.lead, step.width, duty,
              step.width / 256.0);
    ctx.check(long_or_short == 0, "lead %u width %u: %d of %zu runs more than one cycle off %.2f cycles", step.lead,
              step.width, long_or_short, runs->runs.size(), width_cycles);
  }
  ctx.info("model errors %d", ctx.model.errors());
}
