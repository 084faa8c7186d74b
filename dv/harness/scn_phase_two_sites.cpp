// Two resonances on one domain
#include "scn_phase_tones.h"

WK_SCENARIO(phase_two_sites, "sites 0 and 1 lock to different tones and both map to domain 0, each alone to "
            "another domain: o_clk_stretch of domain 0 is the OR of the two at every edge", 300000) {
  using namespace wk;
  if (kNumSites < 2 || kNumDomains < 4) ctx.fail("phase_two_sites needs at least two sites, this build has %d", kNumSites);
  const double hz0 = ctx.opt.get_double("f0", 25e6);
  const double hz1 = ctx.opt.get_double("f1", 37.5e6);
  PhaseTones tones;
  const int tone0 = tones.add(hz0, ctx.opt.get_double("amplitude", 40.0), 1u << 0);
  const int tone1 = tones.add(hz1, ctx.opt.get_double("amplitude", 40.0), 1u << 1);
  tones.noise_codes = ctx.opt.get_double("noise", 2.0);
  start_phase_tones(ctx, tones);
  program_phase_bins(ctx, [&](int s, int b) { return b != 0 ? 0.0 : s == 0 ? hz0 : s == 1 ? hz1 : 0.0; }, 4096);

  // Site 0 to domains 0 and 2, site 1 to domains 0 and 3
  ctx.write_ok(WK_PCU_SITE_MASK(0), 0x5u);
  ctx.write_ok(WK_PCU_SITE_MASK(1), 0x9u);
  StretchMeter meter;
  meter.attach(ctx, tones);
  meter.domains[2].tone = tone0;
  meter.domains[3].tone = tone1;
  program_detect(ctx, phase_detect());
  if (!ctx.wait_until([&]() { return ctx.model.resdet().site_flag(0) && ctx.model.resdet().site_flag(1); },
                      16 * kPhaseBlockCycles))
    ctx.fail("sites 0 and 1 did not flag their tones");
  const PhaseSetup phase = phase_setup(ctx, 3u);
  enable_phase(ctx, phase);
  if (!expect_lock(ctx, 3u, ctx.dut_cycle(), kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "enable"))
    ctx.fail("sites 0 and 1 did not lock");
  for (int s = 0; s < 2; ++s) {
    const PhaseStatus status = read_phase(ctx, s);
    ctx.info("site %d: bin %d, F %.4f MHz, Iv %d", s, status.bin, status.freq_hz() / 1e6, status.amp_i);
  }

  // Compare domain 0 with the OR of domains 2 and 3 at every edge
  uint64_t mismatches = 0, union_cycles = 0, both = 0, cycles = 0;
  uint64_t other = 0;
  ctx.after_edge.push_back([&](const PortSample& s) {
    const bool either = s.clk_stretch[2] || s.clk_stretch[3];
    ++cycles;
    union_cycles += either;
    both += s.clk_stretch[2] && s.clk_stretch[3];
    if (s.clk_stretch[0] != either && ++mismatches <= 3)
      ctx.check(false, "DUT cycle %lld: domain 0 stretch %d, domain 2 %d, domain 3 %d",
                static_cast<long long>(ctx.dut_cycle()), int(s.clk_stretch[0]), int(s.clk_stretch[2]),
                int(s.clk_stretch[3]));
    for (int d = 0; d < kNumDomains; ++d)
      if (d != 0 && d != 2 && d != 3 && s.clk_stretch[d]) ++other;
  });
  meter.start();
  const uint64_t unlocked = watch_locked(ctx, 3u, 16384, "two sites");
  meter.stop();
  ctx.info("%llu cycles: domain 0 should stretch in %llu, both windows together in %llu", 
           static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(union_cycles),
           static_cast<unsigned long long>(both));
  meter.judge(ctx, 2, "site 0 alone", min_windows(hz0, 16384));
  meter.judge(ctx, 3, "site 1 alone", min_windows(hz1, 16384));
  ctx.check(mismatches == 0, "domain 0 differed from the OR of its two sites in %llu cycles",
            static_cast<unsigned long long>(mismatches));
  ctx.check(both > 0 && both < union_cycles, "the two windows never overlapped or always did");
  ctx.check(other == 0, "%llu stretch cycles on domains with no enabled site", static_cast<unsigned long long>(other));
  ctx.check(unlocked == 0, "%llu reads of PHASE_STATE without LOCKED", static_cast<unsigned long long>(unlocked));
}
