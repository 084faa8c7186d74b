// Tone frequency jump
#include "scn_phase_tones.h"

WK_SCENARIO(phase_jump, "the tone jumps from bin 0 to bin 1 of every site: each tracker loses lock on bin 0, "
            "then restarts on bin 1 and locks with the window on the new tone", 300000) {
  using namespace wk;
  if (kNumBins < 2) ctx.fail("phase_jump needs two bins");
  const double from = ctx.opt.get_double("f0", 25e6);
  const double to = ctx.opt.get_double("f1", 12.5e6);
  PhaseTones tones;
  const int tone = tones.add(from, ctx.opt.get_double("amplitude", 40.0));
  tones.noise_codes = ctx.opt.get_double("noise", 2.0);
  start_phase_tones(ctx, tones);
  StretchMeter meter;
  meter.attach(ctx, tones);
  uint32_t domains = 0;
  for (int s = 0; s < kNumSites; ++s) {
    domains |= 1u << ctx.plants.sites[s].home;
    meter.domains[ctx.plants.sites[s].home].tone = tone;
  }
  program_phase_bins(ctx, [&](int, int b) { return b == 0 ? from : b == 1 ? to : 0.0; }, 4096);
  program_detect(ctx, phase_detect());
  const uint32_t sites = all_sites();
  if (!ctx.wait_until([&]() { return ctx.model.resdet().site_flag(0); }, 16 * kPhaseBlockCycles))
    ctx.fail("site 0 did not flag the tone");
  const PhaseSetup phase = phase_setup(ctx, sites);
  enable_phase(ctx, phase);
  if (!expect_lock(ctx, sites, ctx.dut_cycle(), kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "enable"))
    ctx.fail("trackers did not lock");
  PhaseEvents events;
  events.drain(ctx);
  events.clear();
  clear_phase_lost_irq(ctx);

  // Jump, then wait for each site to lose lock and lock again on bin 1
  ctx.info("tone jumps from %.4f to %.4f MHz", from / 1e6, to / 1e6);
  tones.tones[tone].hz = to;
  const int64_t jumped = ctx.dut_cycle();
  std::vector<int64_t> lost(kNumSites, -1), relocked(kNumSites, -1);
  const uint64_t end = ctx.cycle() + 20 * kPhaseBlockCycles + kLockFigure + WK_PCU_PHASE_SETTLE_RESET;
  auto done = [&]() {
    for (int s = 0; s < kNumSites; ++s)
      if (relocked[s] < 0) return false;
    return true;
  };
  while (!done() && ctx.cycle() < end) {
    for (int s = 0; s < kNumSites; ++s) {
      const PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s)));
      if (lost[s] < 0 && !status.locked) lost[s] = ctx.dut_cycle();
      if (lost[s] >= 0 && relocked[s] < 0 && status.locked && status.bin == 1) relocked[s] = ctx.dut_cycle();
    }
  }
  for (int s = 0; s < kNumSites; ++s) {
    ctx.info("site %d: unlocked %lld cycles after the jump, locked on bin 1 %lld cycles after it", s,
             static_cast<long long>(lost[s] - jumped), static_cast<long long>(relocked[s] - jumped));
    ctx.check(lost[s] >= 0, "site %d never read unlocked after the jump", s);
    ctx.check(relocked[s] >= 0, "site %d did not lock on bin 1 after the jump", s);
  }

  // Events: a loss on bin 0, then a gain on bin 1, per site
  events.drain(ctx);
  for (int s = 0; s < kNumSites; ++s) {
    const PhaseEvents::Event* loss = events.last(s, false);
    const PhaseEvents::Event* gain = events.last(s, true);
    ctx.check(events.count(s, false) == 1 && events.count(s, true) == 1,
              "site %d logged %d lost and %d gained events, expected one each", s, events.count(s, false),
              events.count(s, true));
    if (loss && gain) {
      ctx.check(loss->bin == 0 && gain->bin == 1, "site %d lost on bin %d and gained on bin %d", s, loss->bin,
                gain->bin);
      ctx.check(loss->time < gain->time, "site %d gained lock before it lost it", s);
    }
  }
  ctx.check(phase_lost_irq(ctx), "IRQ_STATUS.PHASE_LOST clear after the losses");

  // The window follows the new tone
  const PhaseStatus status = read_phase(ctx, 0);
  ctx.info("site 0 after the jump: bin %d, F %.4f MHz, Iv %d", status.bin, status.freq_hz() / 1e6, status.amp_i);
  meter.start();
  const uint64_t unlocked = watch_locked(ctx, sites, 16384, "after the jump");
  meter.stop();
  ctx.check(unlocked == 0, "%llu reads of PHASE_STATE without LOCKED", static_cast<unsigned long long>(unlocked));
  for (int d = 0; d < kNumDomains; ++d)
    if ((domains >> d) & 1u) meter.judge(ctx, d, "new tone", min_windows(to, 16384));
}
