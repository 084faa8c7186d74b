// Damping takes the ripple under the amplitude threshold
#include <cmath>

#include "scn_phase_tones.h"

WK_SCENARIO(phase_damp_unlock, "trackers locked on the resonance with damping off; damping on lowers the ripple "
            "under the amplitude threshold, so every tracker loses lock and no domain stretches", 400000) {
  using namespace wk;
  ResonanceSetup setup;
  setup.spectrum.f_res = ctx.opt.get_double("f_res", 37.5e6);
  setup.spectrum.block = kPhaseBlock;
  setup.snr_db = ctx.opt.get_double("snr", 30.0);
  setup.level = 5;
  setup.detect = phase_detect();
  FlaggedResonance res(setup);
  res.start(ctx);
  const uint32_t sites = all_sites();

  // Damping as the resonance scenario sets it, left off
  DampSetup damp;
  damp.tight_rate = 8;
  damp.length = static_cast<uint32_t>(std::clamp<int64_t>(std::lround(1.5 * kClockHz / setup.spectrum.f_res), 1, 255));
  damp.enable = 0;
  program_damp(ctx, damp);

  // Place the amplitude threshold at 0.6 of the Iv that the plant's undamped tone gives (255.5 times
  // its calibrated amplitude), so that damping must take the ripple below 0.3 of it to unlock
  const double expected_iv = 255.5 * 2.5 * res.tone_codes;
  PhaseLoop loop;
  loop.amp = static_cast<uint32_t>(ctx.opt.get_int("amp", std::lround(0.6 * expected_iv)));
  write_phase_loop(ctx, loop);
  ctx.info("tone %.2f codes at site 0 with damping off, so Iv near %.0f against AMP %u", res.tone_codes, expected_iv,
           loop.amp);

  res.detect(ctx);
  if (!res.wait_flags(ctx, sites, 16 * res.block_cycles())) ctx.fail("not every site flagged the resonance");
  const PhaseSetup phase = phase_setup(ctx, sites);
  enable_phase(ctx, phase);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PHASE_LOST);
  if (!expect_lock(ctx, sites, ctx.dut_cycle(), kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "damping off"))
    ctx.fail("trackers did not lock with damping off");
  for (int s = 0; s < kNumSites; ++s) {
    const PhaseStatus status = read_phase(ctx, s);
    ctx.info("site %d with damping off: bin %d, F %.4f MHz, Iv %d", s, status.bin, status.freq_hz() / 1e6,
             status.amp_i);
  }
  PhaseEvents events;
  events.drain(ctx);
  events.clear();
  clear_phase_lost_irq(ctx);

  // Stretch per domain and the last stretched cycle, from here on
  std::vector<uint64_t> stretched(kNumDomains, 0);
  int64_t last_stretch = -1;
  ctx.after_edge.push_back([&](const PortSample& s) {
    for (int d = 0; d < kNumDomains; ++d) {
      if (!s.clk_stretch[d]) continue;
      ++stretched[d];
      last_stretch = ctx.dut_cycle();
    }
  });
  ctx.step(4096);
  for (int s = 0; s < kNumSites; ++s)
    ctx.check(stretched[ctx.plants.sites[s].home] > 0, "domain %d did not stretch while site %d was locked",
              ctx.plants.sites[s].home, s);

  // Damping on; poll until every site reads unlocked
  ctx.info("damping on");
  ctx.write_ok(WK_PCU_DAMP_CTRL, 0xFF);
  const int64_t damped = ctx.dut_cycle();
  res.loop().start_window();
  std::vector<int64_t> unlocked_at(kNumSites, -1);
  const uint64_t end = ctx.cycle() + 32 * res.block_cycles();
  auto all_unlocked = [&]() {
    for (int s = 0; s < kNumSites; ++s)
      if (unlocked_at[s] < 0) return false;
    return true;
  };
  while (!all_unlocked() && ctx.cycle() < end) {
    for (int s = 0; s < kNumSites; ++s)
      if (unlocked_at[s] < 0 && !decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s))).locked)
        unlocked_at[s] = ctx.dut_cycle();
  }
  for (int s = 0; s < kNumSites; ++s) {
    ctx.info("site %d unlocked %lld cycles after damping went on", s, static_cast<long long>(unlocked_at[s] - damped));
    ctx.check(unlocked_at[s] >= 0, "site %d still locked %llu cycles after damping went on", s,
              static_cast<unsigned long long>(32 * res.block_cycles()));
  }

  // Prediction stops: no stretch after the losses, measured over eight blocks
  const int64_t settled = ctx.dut_cycle() + 4;
  ctx.step(8 * res.block_cycles());
  res.loop().measuring = false;
  const double damped_codes = res.loop().site_meters[0].tone_amplitude() / kSenseLsbVolts;
  ctx.info("tone %.2f codes at site 0 with damping on, so Iv near %.0f; last stretched cycle %lld", damped_codes,
           255.5 * 2.5 * damped_codes, static_cast<long long>(last_stretch));
  ctx.check(2.0 * 255.5 * 2.5 * damped_codes < loop.amp,
            "the damped tone gives Iv near %.0f, not under half of AMP %u, so the case was not reached",
            255.5 * 2.5 * damped_codes, loop.amp);
  ctx.check(last_stretch < settled, "o_clk_stretch high in DUT cycle %lld, after every tracker had lost lock",
            static_cast<long long>(last_stretch));
  for (int s = 0; s < kNumSites; ++s) {
    const PhaseStatus status = read_phase(ctx, s);
    ctx.info("site %d with damping on: running %d locked %d bin %d, Iv %d", s, status.running, status.locked,
             status.bin, status.amp_i);
    ctx.check(!status.locked, "site %d locked again with damping on", s);
  }
  events.drain(ctx);
  for (int s = 0; s < kNumSites; ++s)
    ctx.check(events.count(s, false) == 1 && events.count(s, true) == 0,
              "site %d logged %d lost and %d gained events with damping on, expected one loss", s,
              events.count(s, false), events.count(s, true));
  ctx.check(phase_lost_irq(ctx), "IRQ_STATUS.PHASE_LOST clear after the losses");
}
