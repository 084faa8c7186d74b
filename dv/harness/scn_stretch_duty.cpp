// Duty of the predicted request
#include <algorithm>
#include <cmath>

#include "align_meter.h"
#include "phase_util.h"

WK_SCENARIO(stretch_duty, "predicted request high for W/256 of each period at a locked site's domain, none elsewhere", 4000000) {
  using namespace wk;
  ResonanceSetup setup;
  setup.spectrum.f_res = ctx.opt.get_double("f_res", 12.5e6);
  setup.spectrum.decim = static_cast<int>(ctx.opt.get_int("decim", 4));
  setup.spectrum.block = static_cast<int>(ctx.opt.get_int("block", 256));
  setup.q = ctx.opt.get_double("q", 6.0);
  setup.snr_db = ctx.opt.get_double("snr", 20.0);
  const uint64_t periods = static_cast<uint64_t>(ctx.opt.get_int("periods", 400));
  const double period = kClockHz / setup.spectrum.f_res;

  // One enabled site per even domain, so that odd domains have no enabled mask site
  uint32_t sites = 0;
  for (int s = 0; s < std::min(kNumSites, kNumDomains); s += 2) sites |= 1u << s;
  uint32_t lit = 0;
  for (int s = 0; s < kNumSites; ++s)
    if ((sites >> s) & 1u) lit |= 1u << ctx.plants.sites[s].home;
  ctx.info("duty: resonance %.4f MHz (%.2f cycles a period), sites 0x%x enabled, domains 0x%x reached",
           setup.spectrum.f_res / 1e6, period, sites, lit);

  FlaggedResonance res(setup);
  res.start(ctx);
  if (!phase_mapped(ctx)) ctx.fail("the phase region is not mapped, so no request can be measured");
  PhaseSetup phase;
  phase.sites = sites;
  enable_phase(ctx, phase);
  res.detect(ctx);
  if (!res.wait_flags(ctx, sites, 64 * res.block_cycles())) ctx.fail("the enabled sites did not flag within 64 blocks");

  // Lock of every enabled site
  std::vector<int64_t> locked_at;
  if (!wait_phase_lock(ctx, sites, 200000, locked_at)) ctx.fail("the enabled sites did not lock within 200,000 cycles");
  for (int s = 0; s < kNumSites; ++s) {
    if (!((sites >> s) & 1u)) continue;
    const PhaseStatus status = read_phase(ctx, s);
    ctx.info("site %d locked at cycle %lld, F %.4f MHz, I %d", s, static_cast<long long>(locked_at[s]),
             status.freq_hz() / 1e6, status.amp_i);
  }

  // Run length against W/256 of a period at several widths
  StretchRuns runs(ctx);
  for (const uint32_t width : {64u, 128u, 16u, 200u}) {
    ctx.write_ok(WK_PCU_STRETCH_WIDTH, width);
    ctx.step(256);
    runs.start();
    const uint64_t window = static_cast<uint64_t>(std::ceil(periods * period));
    ctx.step(window);
    runs.stop();
    const double expected = width * period / 256.0;
    for (int d = 0; d < kNumDomains; ++d) {
      const StretchRuns::Runs& r = runs.runs(d);
      if ((lit >> d) & 1u) {
        ctx.info("width %u, domain %d: %llu runs in %.0f periods, %d to %d cycles long, expected %.2f, high %.2f%% "
                 "(expected %.2f%%)",
                 width, d, static_cast<unsigned long long>(r.count), window / period, r.shortest, r.longest, expected,
                 100.0 * r.high_cycles / std::max<uint64_t>(r.cycles, 1), 100.0 * width / 256.0);
        ctx.check(r.count + 2 >= static_cast<uint64_t>(window / period) && r.count <= window / period + 1,
                  "width %u, domain %d: %llu runs in %.1f periods", width, d, static_cast<unsigned long long>(r.count),
                  window / period);
        ctx.check(r.count > 0 && r.shortest >= expected - 1.0 && r.longest <= expected + 1.0,
                  "width %u, domain %d: runs of %d to %d cycles, expected %.2f within one", width, d, r.shortest,
                  r.longest, expected);
      } else {
        ctx.check(r.high_cycles == 0, "width %u, domain %d without a locked mask site: o_clk_stretch high %llu cycles",
                  width, d, static_cast<unsigned long long>(r.high_cycles));
      }
    }
  }

  // No droop level anywhere, and no stretch ever on the unreached domains
  ctx.expect_read(WK_PCU_DROOP_LEVEL, 0, 0xFFFF, "DROOP_LEVEL with the comparators out of reach");
  for (int d = 0; d < kNumDomains; ++d) {
    if ((lit >> d) & 1u) continue;
    ctx.check(ctx.plants.stretched_cycles[d] == 0, "domain %d without a locked mask site was stretched %llu cycles", d,
              static_cast<unsigned long long>(ctx.plants.stretched_cycles[d]));
  }
}
