// Closed-loop resonance: ripple with damping off and on
#include <cmath>
#include <cstdio>

#include "loop_util.h"

namespace {

using namespace wk;

struct Figures {
  double droop_pp = 0.0;
  double droop_tone = 0.0;
  double site_pp = 0.0;
  double delivered = 0.0;
  std::array<uint64_t, 4> throttle_cycles{};
};

Figures measure(Context& ctx, PdnLoop& loop, uint64_t cycles) {
  loop.start_window();
  ctx.step(cycles);
  loop.measuring = false;
  Figures f;
  f.droop_pp = loop.droop_meter.peak_to_peak();
  f.droop_tone = loop.droop_meter.tone_amplitude();
  f.site_pp = loop.site_meters[0].peak_to_peak();
  f.delivered = loop.totals.delivered_share();
  f.throttle_cycles = loop.totals.throttle_cycles;
  return f;
}

void print_figures(Context& ctx, const char* label, const Figures& f) {
  const double total = static_cast<double>(f.throttle_cycles[0] + f.throttle_cycles[1] + f.throttle_cycles[2] +
                                           f.throttle_cycles[3]);
  ctx.info("%s: package ripple %.2f mV p-p, %.2f mV at the resonance, site 0 %.2f mV p-p, delivered activity "
           "%.1f%%, throttle 1 on %.1f%% of core-cycles",
           label, f.droop_pp * 1e3, f.droop_tone * 1e3, f.site_pp * 1e3, f.delivered * 100.0,
           total > 0 ? 100.0 * f.throttle_cycles[1] / total : 0.0);
}

void print_bins(Context& ctx, const LoopSpectrum& setup) {
  for (int s = 0; s < kNumSites; ++s) {
    std::string line;
    char text[64];
    for (int b = 0; b < kNumBins; ++b) {
      const uint32_t word = ctx.read(bin_power_addr(s, b));
      std::snprintf(text, sizeof text, " %.2fMHz:%.1fdB%s", bin_hz(setup, b) / 1e6,
                    word_db(static_cast<int16_t>(word & 0xFFFF)), (word >> 24) & 1 ? "" : "(not ok)");
      line += text;
    }
    const uint32_t wide = ctx.read(wide_power_addr(s));
    ctx.info("site %d bins%s wideband %.1fdB", s, line.c_str(), word_db(static_cast<int16_t>(wide & 0xFFFF)));
  }
}

}  // namespace

WK_SCENARIO(resonance, "vector loop at the PDN resonance, ripple with damping off and on", 20000000) {
  using namespace wk;
  LoopSpectrum spectrum;
  spectrum.f_res = ctx.opt.get_double("f_res", 37.5e6);
  spectrum.decim = static_cast<int>(ctx.opt.get_int("decim", 4));
  spectrum.block = static_cast<int>(ctx.opt.get_int("block", 1024));
  spectrum.window = ctx.opt.get_int("window", 0) != 0;

  PdnSettings pdn;
  pdn.f_res = spectrum.f_res;
  pdn.q = ctx.opt.get_double("q", 6.0);
  pdn.r_ohms = ctx.opt.get_double("r_pkg", pdn.r_ohms);
  pdn.noise_codes = ctx.opt.get_double("noise", 0.0);
  CoreLoadSettings load;
  load.loop_hz = ctx.opt.get_double("loop_hz", spectrum.f_res);
  load.low = ctx.opt.get_double("low", load.low);
  load.spread_cycles = ctx.opt.get_double("spread", 0.0);

  const uint64_t block_cycles = static_cast<uint64_t>(spectrum.block) * spectrum.decim;
  const uint64_t window = std::max<uint64_t>(32768, ctx.opt.get_int("blocks", 8) * block_cycles);
  ctx.info("resonance %.3f MHz, Q %.1f, package R %.3f mOhm, decimation %d, block %d, "
           "window %llu cycles",
           pdn.f_res / 1e6, pdn.q, pdn.r_ohms * 1e3, spectrum.decim, spectrum.block,
           static_cast<unsigned long long>(window));

  // Bring the domains to the working level with the loop idle
  Bringup setup;
  setup.level = static_cast<int>(ctx.opt.get_int("level", 5));
  bring_up(ctx, setup);
  if (!wait_domains_at(ctx, setup.table, all_levels(setup.level), 200000))
    ctx.fail("domains did not reach level %d", setup.level);
  program_quiet_sites(ctx);

  // Close the loop through the PDN
  PdnLoop loop(ctx, pdn, load);
  ctx.info("PDN peak impedance %.3f mOhm at %.3f MHz, %.3f mOhm at DC", loop.pdn.peak_impedance() * 1e3,
           pdn.f_res / 1e6, loop.pdn.impedance(0.0) * 1e3);

  // Spectrum path, where the build has it
  const bool have_spectrum = mapped(ctx, kSpecCtrl);
  if (have_spectrum) {
    if (!program_loop_spectrum(ctx, spectrum)) ctx.fail("spectrum settings were not applied");
  } else {
    ctx.info("the spectrum registers are not mapped in this build");
  }

  // Damping off
  ctx.step(2 * block_cycles);
  const Figures off = measure(ctx, loop, window);
  print_figures(ctx, "damping off", off);
  if (have_spectrum) print_bins(ctx, spectrum);

  // Damping on needs detection and damping in the build
  const bool have_damping = mapped(ctx, WK_PCU_REGION_DAMP) && mapped(ctx, WK_PCU_REGION_RESDET);
  if (!have_damping) {
    ctx.check(false, "damping and detection are not mapped in this build, so the damping-on run cannot be made");
    return;
  }
  const Figures on = measure(ctx, loop, window);
  print_figures(ctx, "damping on", on);

  // Target
  const double reduction = 20.0 * std::log10(off.droop_pp / std::max(on.droop_pp, 1e-12));
  const double cut = 100.0 * (1.0 - on.delivered / std::max(off.delivered, 1e-12));
  ctx.info("ripple reduction %.2f dB (target at least 6), delivered activity cut %.1f%% (target at most 15)",
           reduction, cut);
  ctx.check(reduction >= 6.0, "damping lowered the ripple by %.2f dB, below 6 dB", reduction);
  ctx.check(cut <= 15.0, "damping cut delivered activity by %.1f%%, above 15%%", cut);
}
