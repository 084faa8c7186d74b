// Tone stopped just before a tracker takes its seed
#include "scn_phase_tones.h"

WK_SCENARIO(phase_tone_off, "a flagged bin whose tone stops just before the tracker's seed: the trackers seed and "
            "run, and no lock follows", 400000) {
  using namespace wk;
  const double hz = ctx.opt.get_double("f", 25e6);
  const double offset = ctx.opt.get_double("offset", 0.5) * phase_bin_spacing();
  const int64_t before = ctx.opt.get_int("before", 16);
  const uint64_t watch = static_cast<uint64_t>(ctx.opt.get_int("watch", 4 * kLockFigure));
  PhaseTones tones;
  const int tone = tones.add(hz, ctx.opt.get_double("amplitude", 40.0));
  tones.noise_codes = ctx.opt.get_double("noise", 2.0);
  start_phase_tones(ctx, tones);
  program_phase_bins(ctx, [&](int, int b) { return b == 0 ? hz + offset : 0.0; }, 4096);
  ctx.info("tone %.4f MHz, bin 0 at %.4f MHz, stopped %lld cycles before the trackers may start", hz / 1e6,
           (hz + offset) / 1e6, static_cast<long long>(before));
  program_detect(ctx, phase_detect());
  const uint32_t sites = all_sites();

  // Every site flagged with the trackers globally enabled and no site enabled
  const PhaseSetup phase = phase_setup(ctx, sites);
  ctx.write_ok(WK_PCU_STRETCH_LEAD, phase.lead);
  ctx.write_ok(WK_PCU_STRETCH_WIDTH, phase.width);
  ctx.write_ok(WK_PCU_PHASE_SITE_EN, 0);
  ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
  if (!ctx.wait_until(
          [&]() {
            for (int s = 0; s < kNumSites; ++s)
              if (!ctx.model.resdet().site_flag(s)) return false;
            return true;
          },
          16 * kPhaseBlockCycles))
    ctx.fail("not every site flagged the tone");
  ctx.step(2 * kPhaseBlockCycles);
  PhaseEvents events;
  events.drain(ctx);
  events.clear();

  // Enable the sites, then stop the tone a few cycles before the settle count runs out
  const ApbResult enable = ctx.access(true, WK_PCU_PHASE_SITE_EN, sites);
  ctx.check(!enable.error, "PHASE_SITE_EN refused");
  const int64_t stop_at = enable.dut_cycle + static_cast<int64_t>(WK_PCU_PHASE_SETTLE_RESET) - before;
  ctx.wait_until([&]() { return ctx.dut_cycle() >= stop_at; }, WK_PCU_PHASE_SETTLE_RESET + 16);
  tones.tones[tone].amplitude = 0.0;
  ctx.info("tone stopped at DUT cycle %lld, %lld cycles after the site enable", static_cast<long long>(ctx.dut_cycle()),
           static_cast<long long>(ctx.dut_cycle() - enable.dut_cycle));

  // Watch: each tracker must seed while its bin is flagged, and none may lock
  std::vector<int64_t> seeded(kNumSites, -1);
  uint64_t locked_reads = 0;
  const uint64_t end = ctx.cycle() + watch;
  while (ctx.cycle() < end) {
    for (int s = 0; s < kNumSites; ++s) {
      const PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s)));
      if (status.running && !status.seeding && seeded[s] < 0) seeded[s] = ctx.dut_cycle();
      if (status.locked && ++locked_reads <= 3)
        ctx.check(false, "site %d locked at DUT cycle %lld with no tone", s, static_cast<long long>(ctx.dut_cycle()));
    }
  }
  for (int s = 0; s < kNumSites; ++s) {
    ctx.check(seeded[s] >= 0, "site %d never seeded, so the case was not reached", s);
    if (seeded[s] >= 0)
      ctx.info("site %d tracking from DUT cycle %lld, %lld cycles after the tone stopped", s,
               static_cast<long long>(seeded[s]), static_cast<long long>(seeded[s] - stop_at));
  }

  // No gained entry in the log
  events.drain(ctx);
  for (int s = 0; s < kNumSites; ++s)
    ctx.check(events.count(s, true) == 0, "site %d logged %d lock gained entries with no tone", s,
              events.count(s, true));
  ctx.info("no lock in %llu cycles after the tone stopped", static_cast<unsigned long long>(watch));
}
