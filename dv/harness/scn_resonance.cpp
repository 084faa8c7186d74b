// Closed-loop resonance: ripple with damping off and on
#include <cmath>
#include <cstdio>

#include "ldo_util.h"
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
  load.backlog_cycles = ctx.opt.get_double("backlog", load.backlog_cycles);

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

  // With --opt ldo=1, LDO control on with mixed trims, the LDO rails coupled to the PDN and a regulating lane
  // short of its setpoint plus the dropout faulting; the per-core rule is then judged at every edge
  const bool ldo = ctx.opt.get_int("ldo", 0) != 0;
  auto rail_watch = std::make_shared<RailWatch>();
  uint64_t ldo_judged_from = 0, ldo_cycle_from = 0, ldo_exempt_from = 0;
  if (ldo) {
    LdoSetup ldo_setup;
    ldo_setup.headroom = static_cast<int>(ctx.opt.get_int("ldo_headroom", 8));
    ldo_setup.switch_time = static_cast<int>(ctx.opt.get_int("ldo_switch", 12));
    ldo_setup.droop_level = 1;
    match_plant(ctx, ldo_setup);
    ctx.plants.ldo.fault_on_dropout = true;
    set_lanes(ctx, mixed_trims(ldo_setup.headroom));
    program_ldo(ctx, ldo_setup);
    couple_ldo_rail(ctx, loop.pdn);
    rail_watch->attach(ctx);
    ldo_judged_from = ctx.checks.ldo_checked + ctx.checks.ldo_exempt;
    ldo_cycle_from = ctx.cycle();
    ldo_exempt_from = ctx.checks.ldo_exempt;
    ctx.info("LDO control on: headroom %d, switch %d, mixed trims, rails coupled to the PDN", ldo_setup.headroom,
             ldo_setup.switch_time);
  }
  auto ldo_report = [&]() {
    if (!ldo) return;
    const RailWatch& w = *rail_watch;
    const uint64_t judged = ctx.checks.ldo_checked + ctx.checks.ldo_exempt - ldo_judged_from;
    const uint64_t edges = ctx.cycle() - ldo_cycle_from;
    ctx.info("LDO rails: deepest drop %.3f codes under a regulating lane, least spare %.3f codes, %llu of %llu "
             "regulating core cycles in dropout, %llu core cycles with a pin high",
             w.deepest_regulating, w.least_spare, static_cast<unsigned long long>(w.short_cycles),
             static_cast<unsigned long long>(w.regulating_cycles), static_cast<unsigned long long>(w.pin_cycles));
    ctx.info("per-core rule judged %llu core cycles over %llu edges, %llu exempt", static_cast<unsigned long long>(judged),
             static_cast<unsigned long long>(edges),
             static_cast<unsigned long long>(ctx.checks.ldo_exempt - ldo_exempt_from));
    ctx.check(judged == edges * kNumCores, "the per-core rule skipped %lld core cycles",
              static_cast<long long>(edges * kNumCores) - static_cast<long long>(judged));
    ctx.check(w.regulating_cycles > 0, "no lane regulated");
    report_core_rule(ctx);
  };

  // Spectrum path, where the build has it
  const bool have_spectrum = mapped(ctx, WK_PCU_SPEC_CTRL);
  if (have_spectrum) {
    if (!program_loop_spectrum(ctx, spectrum)) ctx.fail("spectrum settings were not applied");
  } else {
    ctx.info("the spectrum registers are not mapped in this build");
  }

  // Detection, and damping with its tight set, left disabled for now
  const bool have_detect = have_spectrum && mapped(ctx, WK_PCU_RES_CTRL);
  const bool have_damping = mapped(ctx, WK_PCU_DAMP_CTRL);
  DampSetup damp;
  damp.tight_depth = static_cast<uint32_t>(ctx.opt.get_int("tight_depth", damp.tight_depth));
  // Pulses of one and a half loop periods, and a tight rate just above the loop's mean estimate
  damp.tight_rate = static_cast<uint32_t>(ctx.opt.get_int("tight_rate", 8));
  const int64_t pulse = std::lround(1.5 * kClockHz / load.loop_hz);
  damp.length = static_cast<uint32_t>(ctx.opt.get_int("pulse", std::clamp<int64_t>(pulse, 1, 255)));
  damp.length_spread = static_cast<uint32_t>(ctx.opt.get_int("pulse_spread", damp.length_spread));
  damp.delay_spread = static_cast<uint32_t>(ctx.opt.get_int("delay_spread", damp.delay_spread));
  FlagWatch flags;
  flags.attach(ctx);
  const int64_t loop_start = ctx.dut_cycle();
  if (have_detect) program_detect(ctx, DetectSetup());
  if (have_damping) {
    damp.enable = 0;
    program_damp(ctx, damp);
  }

  // Damping off
  ctx.step(2 * block_cycles);
  const Figures off = measure(ctx, loop, window);
  print_figures(ctx, "damping off", off);
  if (have_spectrum) print_bins(ctx, spectrum);

  // Detection times
  if (have_detect) {
    const uint32_t flagged = ctx.read(WK_PCU_RES_FLAGS);
    for (int s = 0; s < kNumSites; ++s) {
      if (flags.rose[s] >= 0)
        ctx.info("site %d flagged %lld cycles (%.2f us, %.1f blocks) after the loop started", s,
                 static_cast<long long>(flags.rose[s] - loop_start), (flags.rose[s] - loop_start) / 400.0,
                 static_cast<double>(flags.rose[s] - loop_start) / static_cast<double>(block_cycles));
    }
    ctx.check(flagged == (1u << kNumSites) - 1u, "RES_FLAGS 0x%x with the loop at the resonance", flagged);
  }

  // Damping on needs detection and damping in the build
  if (!have_detect || !have_damping) {
    ctx.check(false, "%s not mapped in this build, so the damping-on run cannot be made",
              have_detect ? "damping is" : have_damping ? "detection is" : "detection and damping are");
    ldo_report();
    return;
  }
  damp.enable = 0xFF;
  ctx.write_ok(WK_PCU_DAMP_CTRL, damp.enable);
  ctx.expect_read(WK_PCU_DAMP_TIGHT, 0xFF, 0xFF, "DAMP_TIGHT with every site flagged");
  ctx.step(2 * block_cycles);
  const Figures on = measure(ctx, loop, window);
  print_figures(ctx, "damping on", on);

  // Target
  const double reduction = 20.0 * std::log10(off.droop_pp / std::max(on.droop_pp, 1e-12));
  const double cut = 100.0 * (1.0 - on.delivered / std::max(off.delivered, 1e-12));
  ctx.info("ripple reduction %.2f dB (target at least 6), delivered activity cut %.1f%% (target at most 15)",
           reduction, cut);
  ctx.check(reduction >= 6.0, "damping lowered the ripple by %.2f dB, below 6 dB", reduction);
  ctx.check(cut <= 15.0, "damping cut delivered activity by %.1f%%, above 15%%", cut);
  ldo_report();
}

WK_SCENARIO(resonance_plant, "PDN impedance at DC and at the resonance, and the core model's throttle and backlog", 1000) {
  using namespace wk;
  for (const double q : {3.0, 6.0, 10.0}) {
    PdnSettings settings;
    settings.f_res = 37.5e6;
    settings.q = q;
    Pdn pdn;
    pdn.configure(settings);

    // Check the DC droop of a steady current
    double out = 0.0;
    for (int n = 0; n < 20000; ++n) out = pdn.step(100.0);
    ctx.check(std::fabs(out - 100.0 * settings.r_ohms) < 1e-9, "Q %.0f: DC droop %g V for 100 A, expected %g", q,
              out, 100.0 * settings.r_ohms);

    // Check the gain at the resonance against the continuous impedance
    pdn.clear_state();
    RippleMeter meter(settings.f_res);
    for (int n = 0; n < 64000; ++n) {
      out = pdn.step(std::sin(2.0 * M_PI * settings.f_res * n / kClockHz));
      if (n >= 32000) meter.add(out);
    }
    const double gain = meter.tone_amplitude();
    ctx.info("Q %.0f: |Z| at %.1f MHz %.4f mOhm, continuous %.4f mOhm, DC %.4f mOhm", q, settings.f_res / 1e6,
             gain * 1e3, pdn.peak_impedance() * 1e3, pdn.impedance(0.0) * 1e3);
    ctx.check(std::fabs(gain / pdn.peak_impedance() - 1.0) < 0.01, "Q %.0f: resonance gain off by %.2f%%", q,
              100.0 * (gain / pdn.peak_impedance() - 1.0));
  }

  // Check delivered activity under each throttle level, with and without the backlog
  for (const double backlog : {0.0, 8.0}) {
    for (int level = 0; level < 4; ++level) {
      CoreLoadSettings settings;
      settings.loop_hz = 37.5e6;
      settings.high = 1.0;
      settings.low = 0.5;
      settings.backlog_cycles = backlog;
      CoreLoad cores;
      cores.configure(settings, 1);
      std::vector<uint8_t> throttle(kNumCores, static_cast<uint8_t>(level));
      std::vector<uint8_t> events(kNumCores, 0);
      std::array<int, kNumDomains> ratio{};
      std::array<double, kNumDomains> amps{};
      double demanded = 0.0, delivered = 0.0, counted = 0.0;
      for (int n = 0; n < 40000; ++n) {
        cores.step(throttle, ratio, events, amps);
        demanded += cores.demanded(0);
        delivered += cores.delivered(0);
        for (int k = 0; k < 4; ++k) counted += (events[0] >> (2 * k)) & 3;
      }
      const double share = delivered / demanded;
      const double expected = std::min(1.0, CoreLoad::throttle_scale(level) / (backlog > 0.0 ? 0.75 : 1.0));
      const double cap = CoreLoad::throttle_scale(level);
      const double lost = (std::min(1.0, cap) + std::min(0.5, cap)) / 1.5;
      ctx.info("backlog %.0f, throttle %d: delivered %.3f of demand", backlog, level, share);
      ctx.check(std::fabs(counted / 12.0 - delivered) < 1.0, "event counts %.0f do not match delivered activity %.1f",
                counted / 12.0, delivered);
      if (backlog > 0.0) {
        ctx.check(std::fabs(share - expected) < 0.01, "backlog %.0f throttle %d: share %.3f, expected %.3f", backlog,
                  level, share, expected);
      } else {
        ctx.check(std::fabs(share - lost) < 0.01, "no backlog, throttle %d: share %.3f, expected %.3f", level, share,
                  lost);
      }
    }
  }
}
