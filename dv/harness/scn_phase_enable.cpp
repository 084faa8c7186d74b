// Trackers enabled on sites that are already flagged
#include "scn_phase_tones.h"

namespace {

using namespace wk;

// Complete a write and return the DUT cycle of the edge that completed it
int64_t write_edge(Context& ctx, uint16_t addr, uint32_t data) {
  const ApbResult result = ctx.access(true, addr, data);
  if (result.error) ctx.fail("write of 0x%x to 0x%04x failed", data, addr);
  return result.dut_cycle;
}

// No site of `sites` may run before SETTLE cycles from `since`; then each must lock in the figure
void expect_settle_then_lock(Context& ctx, uint32_t sites, int64_t since, const char* label) {
  uint64_t early = 0;
  const int64_t settle_end = since + static_cast<int64_t>(WK_PCU_PHASE_SETTLE_RESET) - 4;
  while (ctx.dut_cycle() < settle_end) {
    for (int s = 0; s < kNumSites && ctx.dut_cycle() < settle_end; ++s) {
      if (!((sites >> s) & 1u)) continue;
      const PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s)));
      if ((status.running || status.settled) && ctx.dut_cycle() < settle_end && ++early <= 3)
        ctx.check(false, "%s: site %d running %d settled %d at DUT cycle %lld, %lld cycles after the start", label, s,
                  status.running, status.settled, static_cast<long long>(ctx.dut_cycle()),
                  static_cast<long long>(ctx.dut_cycle() - since));
    }
  }
  expect_lock(ctx, sites, since, kLockFigure + WK_PCU_PHASE_SETTLE_RESET, label);
}

}  // namespace

WK_SCENARIO(phase_enable_flagged, "trackers enabled on flagged sites by the site enable, by one site's re-enable "
            "and by the global enable: none runs before the settle count and each locks within the figure", 400000) {
  using namespace wk;
  const double hz = ctx.opt.get_double("f", 25e6);
  const double offset = ctx.opt.get_double("offset", 0.5) * phase_bin_spacing();
  PhaseTones tones;
  tones.add(hz, ctx.opt.get_double("amplitude", 40.0));
  tones.noise_codes = ctx.opt.get_double("noise", 2.0);
  start_phase_tones(ctx, tones);
  program_phase_bins(ctx, [&](int, int b) { return b == 0 ? hz + offset : 0.0; }, 4096);
  ctx.info("tone %.4f MHz, bin 0 at %.4f MHz", hz / 1e6, (hz + offset) / 1e6);
  program_detect(ctx, phase_detect());
  const uint32_t sites = all_sites();

  // Every site flagged for some blocks with the trackers globally enabled but no site enabled
  const PhaseSetup phase = phase_setup(ctx, sites);
  ctx.write_ok(WK_PCU_STRETCH_LEAD, phase.lead);
  ctx.write_ok(WK_PCU_STRETCH_WIDTH, phase.width);
  ctx.write_ok(WK_PCU_PHASE_SITE_EN, 0);
  ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PHASE_LOST);
  if (!ctx.wait_until(
          [&]() {
            for (int s = 0; s < kNumSites; ++s)
              if (!ctx.model.resdet().site_flag(s)) return false;
            return true;
          },
          16 * kPhaseBlockCycles))
    ctx.fail("not every site flagged the tone");
  ctx.step(4 * kPhaseBlockCycles);
  for (int s = 0; s < kNumSites; ++s) {
    const PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s)));
    ctx.check(!status.running && !status.settled, "site %d running %d settled %d with its enable clear", s,
              status.running, status.settled);
  }
  ctx.check(!ctx.last().clk_stretch[0], "o_clk_stretch of domain 0 high with no tracker enabled");

  // Site enables written on flagged sites
  ctx.info("PHASE_SITE_EN set on flagged sites");
  const int64_t site_edge = write_edge(ctx, WK_PCU_PHASE_SITE_EN, sites);
  expect_settle_then_lock(ctx, sites, site_edge, "site enable");

  // One site disabled and enabled again while flagged
  PhaseEvents events;
  events.drain(ctx);
  events.clear();
  clear_phase_lost_irq(ctx);
  ctx.info("site 0 disabled and enabled again");
  write_edge(ctx, WK_PCU_PHASE_SITE_EN, sites & ~1u);
  ctx.step(1000);
  ctx.check(!decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(0))).locked, "site 0 still locked after its disable");
  ctx.check(phase_lost_irq(ctx), "IRQ_STATUS.PHASE_LOST clear after a locked site was disabled");
  events.drain(ctx);
  ctx.check(events.count(0, false) == 1, "site 0 logged %d lock lost events at its disable, expected 1",
            events.count(0, false));
  for (int s = 1; s < kNumSites; ++s)
    ctx.check(events.count(s, false) == 0, "site %d logged a lock lost event at site 0's disable", s);
  clear_phase_lost_irq(ctx);
  const int64_t again = write_edge(ctx, WK_PCU_PHASE_SITE_EN, sites);
  expect_settle_then_lock(ctx, 1u, again, "site 0 re-enable");

  // The global enable cleared and set again
  ctx.info("PHASE_CTRL.ENABLE cleared and set with every site enabled");
  expect_lock(ctx, sites, again, kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "before the global disable");
  write_edge(ctx, WK_PCU_PHASE_CTRL, 0);
  ctx.step(1000);
  events.drain(ctx);
  for (int s = 0; s < kNumSites; ++s)
    ctx.check(events.count(s, false) == (s == 0 ? 2 : 1), "site %d logged %d lock lost events in all", s,
              events.count(s, false));
  const int64_t global_edge = write_edge(ctx, WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
  expect_settle_then_lock(ctx, sites, global_edge, "global enable");
}
