// DVFS voltage step under a locked tracker
#include "align_meter.h"
#include "scn_phase_tones.h"

namespace {

using namespace wk;

// Move the home domain of site 0 to a level while polling lock, then keep polling
// with the alignment meter running
void step_and_measure(Context& ctx, FlaggedResonance& res, AlignMeter& meter, int level, uint32_t sites,
                      uint32_t domains, const char* label) {
  const int64_t asked = ctx.dut_cycle();
  set_domain_requests(ctx, 0, level);
  uint64_t unlocked = 0;
  const uint64_t end = ctx.cycle() + 20000;
  while (!domain_at(ctx, res.bringup.table, 0, level) && ctx.cycle() < end)
    unlocked += watch_locked(ctx, sites, 1, label);
  if (!domain_at(ctx, res.bringup.table, 0, level)) ctx.fail("%s: domain 0 did not reach level %d", label, level);
  ctx.info("%s: domain 0 at level %d (VID %d) %lld cycles after the request", label, level, ctx.plants.vr[0].value,
           static_cast<long long>(ctx.dut_cycle() - asked));

  // Let the blocker recover, then measure
  unlocked += watch_locked(ctx, sites, 2048, label);
  meter.start();
  unlocked += watch_locked(ctx, sites, static_cast<uint64_t>(ctx.opt.get_int("measure", 16384)), label);
  meter.stop();
  meter.print(label, domains);
  for (int d = 0; d < kNumDomains; ++d) {
    if (!((domains >> d) & 1u)) continue;
    const AlignMeter::Figures& f = meter.figures(d);
    ctx.check(f.periods >= 100, "%s: domain %d judged %llu periods", label, d,
              static_cast<unsigned long long>(f.periods));
    ctx.check(f.coverage() >= 0.95, "%s: domain %d stretch in force at %.1f%% of minima, below 95%%", label, d,
              100.0 * f.coverage());
    ctx.check(f.within_share() >= 0.95, "%s: domain %d window centre within tolerance at %.1f%%, below 95%%", label,
              d, 100.0 * f.within_share());
  }
  ctx.info("%s: centre less minimum, half cycles:%s", label, meter.histogram_text(domains).c_str());
  ctx.check(unlocked == 0, "%s: %llu reads of PHASE_STATE without LOCKED", label,
            static_cast<unsigned long long>(unlocked));
}

}  // namespace

WK_SCENARIO(phase_dvfs_step, "a voltage step of about 400 codes on the home domain of locked sites, down and up: "
            "lock kept and the window on the supply minimum after each step", 400000) {
  using namespace wk;
  ResonanceSetup setup;
  setup.spectrum.f_res = ctx.opt.get_double("f_res", 6.25e6);
  setup.spectrum.block = kPhaseBlock;
  setup.snr_db = ctx.opt.get_double("snr", 20.0);
  setup.level = 5;
  setup.detect = phase_detect();
  FlaggedResonance res(setup);
  res.start(ctx);
  const uint32_t sites = all_sites();
  uint32_t domains = 0;
  for (int s = 0; s < kNumSites; ++s) domains |= 1u << ctx.plants.sites[s].home;

  // Flag every site, then enable the trackers
  res.detect(ctx);
  if (!res.wait_flags(ctx, sites, 16 * res.block_cycles())) ctx.fail("not every site flagged the resonance");
  AlignMeter meter(ctx, res.loop(), setup.spectrum.f_res);
  const PhaseSetup phase = phase_setup(ctx, sites);
  enable_phase(ctx, phase);
  const int64_t enabled = ctx.dut_cycle();
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PHASE_LOST);
  if (!expect_lock(ctx, sites, enabled, kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "enable"))
    ctx.fail("trackers did not lock");
  for (int s = 0; s < kNumSites; ++s) {
    const PhaseStatus status = read_phase(ctx, s);
    ctx.info("site %d: bin %d, F %.4f MHz, Iv %d", s, status.bin, status.freq_hz() / 1e6, status.amp_i);
  }

  // Steps of the regulator, not ramps
  ctx.plants.vr[0].slew = false;
  PhaseEvents events;
  events.drain(ctx);
  events.clear();
  clear_phase_lost_irq(ctx);
  step_and_measure(ctx, res, meter, 5, sites, domains, "before the steps");
  step_and_measure(ctx, res, meter, 0, sites, domains, "after the step down");
  step_and_measure(ctx, res, meter, 5, sites, domains, "after the step up");

  // No lock event and no lost interrupt through the steps
  events.drain(ctx);
  for (int s = 0; s < kNumSites; ++s) {
    ctx.check(events.count(s, false) == 0, "site %d logged %d lock lost events", s, events.count(s, false));
    ctx.check(events.count(s, true) == 0, "site %d logged %d lock gained events", s, events.count(s, true));
  }
  ctx.check(!phase_lost_irq(ctx), "IRQ_STATUS.PHASE_LOST set through the steps");
  ctx.check(!ctx.last().irq, "o_irq high with only PHASE_LOST enabled");
}
