// Phase-aligned stretch at a pumped resonance
#include <algorithm>
#include <cmath>
#include <string>

#include "align_meter.h"
#include "phase_util.h"

namespace {

using namespace wk;

constexpr uint64_t kLockFigure = 16384;
constexpr double kCoverageFigure = 0.95;
constexpr double kWithinFigure = 0.95;

// Domains that some site in `sites` reaches through its mask
uint32_t domains_of(Context& ctx, uint32_t sites) {
  uint32_t domains = 0;
  for (int s = 0; s < kNumSites; ++s)
    if ((sites >> s) & 1u) domains |= 1u << ctx.plants.sites[s].home;
  return domains;
}

// Arm comparator 2 of every site so that it trips `trip` of the tone amplitude below the mean
void arm_reactive(Context& ctx, PdnLoop& loop, int nominal_vid, double trip) {
  const double gain = kLoopGain / 4096.0;
  for (int s = 0; s < kNumSites; ++s) {
    const double mean_codes = (loop.site_meters[s].mean() - kSenseBaseVolts) / kSenseLsbVolts;
    const double tone_codes = loop.site_meters[s].tone_amplitude() / kSenseLsbVolts;
    const double mean_cal = (mean_codes - kLoopOffset) * gain;
    const double trip_cal = mean_cal - trip * tone_codes * gain;
    const int thresh = std::clamp(static_cast<int>(std::lround(16.0 * nominal_vid - trip_cal)), 0, 4095);
    ctx.write_ok(WK_PCU_SITE_THRESH(s), 4095u | (static_cast<uint32_t>(thresh) << WK_PCU_SITE_THRESH2_SHIFT));
    if (s == 0)
      ctx.info("reactive: site 0 mean %.1f, tone %.1f calibrated units, THRESH2 %d (trip point %.1f)", mean_cal,
               tone_codes * gain, thresh, 16.0 * nominal_vid - thresh);
  }
}

void disarm_reactive(Context& ctx) {
  for (int s = 0; s < kNumSites; ++s) ctx.write_ok(WK_PCU_SITE_THRESH(s), 4095u | (4095u << WK_PCU_SITE_THRESH2_SHIFT));
}

}  // namespace

WK_SCENARIO(stretch, "phase lock and stretch alignment with the supply minima at a pumped resonance, predicted and reactive", 20000000) {
  using namespace wk;
  ResonanceSetup setup;
  setup.spectrum.f_res = ctx.opt.get_double("f_res", 37.5e6);
  setup.spectrum.decim = static_cast<int>(ctx.opt.get_int("decim", 4));
  setup.spectrum.block = static_cast<int>(ctx.opt.get_int("block", 1024));
  setup.q = ctx.opt.get_double("q", 6.0);
  setup.snr_db = ctx.opt.get_double("snr", 20.0);
  const double offset_bins = ctx.opt.get_double("offset", 0.5);
  setup.bin_offset_hz = offset_bins * kClockHz / setup.spectrum.decim / setup.spectrum.block;
  const uint32_t lead = static_cast<uint32_t>(ctx.opt.get_int("lead", 0));
  // A probe may program STRETCH_LEAD off the clock generators' latency
  const int lead_offset = static_cast<int>(ctx.opt.get_int("lead_offset", 0));
  const uint32_t width = static_cast<uint32_t>(ctx.opt.get_int("width", WK_PCU_STRETCH_WIDTH_RESET));
  const bool report_only = ctx.opt.get_int("report", 0) != 0 || ctx.opt.get_int("lead_offset", 0) != 0;
  const uint64_t periods = static_cast<uint64_t>(ctx.opt.get_int("periods", 2000));
  const double trip = ctx.opt.get_double("trip", 0.5);
  const uint64_t lock_limit = static_cast<uint64_t>(ctx.opt.get_int("lock_limit", 4 * kLockFigure));
  const uint32_t sites = (1u << kNumSites) - 1u;
  const uint32_t domains = domains_of(ctx, sites);
  ctx.info("stretch: resonance %.4f MHz, Q %.1f, R %d, N %d, bin 0 %.2f bin spacings above, lead %u, width %u, "
           "tone-to-noise %.1f dB%s",
           setup.spectrum.f_res / 1e6, setup.q, setup.spectrum.decim, setup.spectrum.block, offset_bins, lead, width,
           setup.snr_db, report_only ? ", lock time reported with no figure" : "");
  if (lead_offset != 0)
    ctx.info("probe: STRETCH_LEAD is the clock generators' latency %+d, so no figure is checked", lead_offset);

  // Resonance up, clock generators at the lead, trackers enabled ahead of the flags
  FlaggedResonance res(setup);
  res.start(ctx);
  ctx.plants.stretch_latency = lead;
  AlignMeter meter(ctx, res.loop(), setup.spectrum.f_res);
  const bool have_phase = phase_mapped(ctx);
  ctx.check(have_phase, "the phase region is not mapped, so no prediction can be measured");
  PhaseLoop loop_settings;
  loop_settings.dcs = static_cast<uint32_t>(ctx.opt.get_int("dcs", loop_settings.dcs));
  if (have_phase) {
    if (loop_settings.dcs != WK_PCU_PHASE_LOOP_DCS_RESET) {
      ctx.info("stretch: DC shift %u in place of its reset value", loop_settings.dcs);
      write_phase_loop(ctx, loop_settings);
    }
    PhaseSetup phase;
    phase.sites = sites;
    phase.lead = static_cast<uint32_t>(std::max(0, static_cast<int>(lead) + lead_offset));
    phase.width = width;
    enable_phase(ctx, phase);
  }

  // Flags
  res.detect(ctx);
  if (!res.wait_flags(ctx, sites, 64 * res.block_cycles()))
    ctx.fail("not every site flagged within 64 blocks of the detection settings");
  std::vector<int64_t> flag_at = res.flags.rose;
  for (int s = 0; s < kNumSites; ++s)
    ctx.info("site %d flagged %lld cycles after detection was programmed", s,
             static_cast<long long>(flag_at[s] - res.detect_start));

  // Lock, polled through PHASE_STATE and PHASE_FREQ, every locked poll judged against the tone
  const uint32_t seed = phase_seed_of(word_of(res.bin0_hz(), setup.spectrum.decim), setup.spectrum.decim);
  FalseLockJudge judge(setup.spectrum.f_res, phase_lock_band_hz(loop_settings, seed));
  ctx.info("false lock: F %.2f kHz or more from the tone when lock is gained, or windows off the minima",
           judge.band_hz() / 1e3);
  bool locked = false;
  if (have_phase) {
    std::vector<int64_t> locked_at(kNumSites, -1);
    const uint64_t end = ctx.cycle() + lock_limit;
    locked = true;
    while (ctx.cycle() < end) {
      bool all = true;
      for (int s = 0; s < kNumSites; ++s) {
        PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s)));
        status.freq = ctx.read(WK_PCU_PHASE_FREQ(s));
        judge.judge(s, status, ctx.dut_cycle());
        if (locked_at[s] >= 0) continue;
        if (status.locked) {
          locked_at[s] = ctx.dut_cycle();
          flag_at[s] = res.flags.rose[s];
        } else {
          all = false;
        }
      }
      if (all) break;
    }
    for (int s = 0; s < kNumSites; ++s) {
      const PhaseStatus status = read_phase(ctx, s);
      if (locked_at[s] < 0) {
        locked = false;
        ctx.check(false, "site %d not locked %llu cycles after its flag (state 0x%x, bin %d, F %.4f MHz, I %d)", s,
                  static_cast<unsigned long long>(lock_limit), ctx.read(WK_PCU_PHASE_STATE(s)), status.bin,
                  status.freq_hz() / 1e6, status.amp_i);
        continue;
      }
      const int64_t lock_time = locked_at[s] - flag_at[s];
      ctx.info("site %d: lock %lld cycles after the flag, seed bin %d (seed %.4f MHz), F %.4f MHz at lock, "
               "%.4f MHz now, I %d", s,
               static_cast<long long>(lock_time), status.bin, seed * kClockHz / kTurn / 1e6,
               judge.site(s).at_lock_hz / 1e6, status.freq_hz() / 1e6, status.amp_i);
      if (!report_only)
        ctx.check(lock_time <= static_cast<int64_t>(kLockFigure), "site %d locked %lld cycles after its flag, above %llu",
                  s, static_cast<long long>(lock_time), static_cast<unsigned long long>(kLockFigure));
    }
  }

  // Predicted stretch after lock
  const uint64_t window = static_cast<uint64_t>(std::ceil(periods * meter.period()));
  if (locked) {
    judge.poll(ctx, sites, static_cast<uint64_t>(ctx.opt.get_int("after_lock", 1024)));
    meter.start();
    judge.poll(ctx, sites, window);
    meter.stop();
    meter.print("predicted", domains);
    ctx.info("predicted: distance of the window centre from the minimum, cycles:count%s",
             meter.histogram_text(domains).c_str());
  }
  std::vector<AlignMeter::Figures> predicted(kNumDomains);
  for (int d = 0; d < kNumDomains; ++d) predicted[d] = meter.figures(d);

  // Reactive stretch alone: trackers off, comparator 2 armed
  const bool reactive = ctx.opt.get_int("reactive", 1) != 0;
  if (have_phase) disable_phase(ctx);
  if (reactive) {
    arm_reactive(ctx, res.loop(), res.bringup.table[setup.level].vid, trip);
    ctx.step(1024);
    meter.start();
    ctx.step(window);
    meter.stop();
    disarm_reactive(ctx);
    meter.print("reactive", domains);
    ctx.info("reactive: distance of the window centre from the minimum, cycles:count%s",
             meter.histogram_text(domains).c_str());
  } else {
    ctx.info("reactive: not measured in this run");
  }

  // Side by side, and the alignment figure
  for (int d = 0; d < kNumDomains; ++d) {
    if (!((domains >> d) & 1u)) continue;
    const AlignMeter::Figures& p = predicted[d];
    const AlignMeter::Figures& r = meter.figures(d);
    if (reactive)
      ctx.info("domain %d: minima covered %.1f%% predicted, %.1f%% reactive; centre within %.2f cycles %.1f%% "
               "predicted, %.1f%% reactive",
               d, 100.0 * p.coverage(), 100.0 * r.coverage(), meter.tolerance(), 100.0 * p.within_share(),
               100.0 * r.within_share());
    else
      ctx.info("domain %d: minima covered %.1f%% predicted; centre within %.2f cycles %.1f%% predicted", d,
               100.0 * p.coverage(), meter.tolerance(), 100.0 * p.within_share());
    if (report_only || !locked) continue;
    ctx.check(p.periods >= periods / 2, "domain %d: only %llu minima judged", d,
              static_cast<unsigned long long>(p.periods));
    ctx.check(p.coverage() >= kCoverageFigure, "domain %d: stretch in force at %.1f%% of minima, below 95%%", d,
              100.0 * p.coverage());
    ctx.check(p.within_share() >= kWithinFigure,
              "domain %d: window centre within %.2f cycles of the minimum in %.1f%% of periods, below 95%%", d,
              meter.tolerance(), 100.0 * p.within_share());
  }

  // False locks: F outside the lock band when lock is gained, or windows that miss the minima
  for (int s = 0; s < kNumSites; ++s) {
    const FalseLockJudge::Site& site = judge.site(s);
    ctx.info("site %d: %llu lock(s), %llu loss(es), F at worst %.2f kHz from the tone over %llu locked polls", s,
             static_cast<unsigned long long>(site.locks), static_cast<unsigned long long>(site.losses),
             site.worst_hz / 1e3, static_cast<unsigned long long>(site.polls));
    ctx.check(site.false_locks == 0,
              "site %d: false lock, F %.4f MHz at lock at cycle %lld lies %.2f kHz from the %.4f MHz tone, outside the "
              "lock band of %.2f kHz (%llu of %llu locks)",
              s, site.first_false_hz / 1e6, static_cast<long long>(site.first_false),
              std::fabs(site.first_false_hz - judge.tone_hz()) / 1e3, judge.tone_hz() / 1e6, judge.band_hz() / 1e3,
              static_cast<unsigned long long>(site.false_locks), static_cast<unsigned long long>(site.locks));
  }
  if (lead_offset != 0) {
    ctx.info("probe: the windows are moved off the minima on purpose, so they are not judged for false lock");
  } else if (report_only && locked) {
    for (int d = 0; d < kNumDomains; ++d) {
      if (!((domains >> d) & 1u)) continue;
      ctx.check(predicted[d].coverage() >= kCoverageFigure,
                "domain %d: false lock, the stretch in force covers %.1f%% of the supply minima, below 95%%", d,
                100.0 * predicted[d].coverage());
    }
  }
  if (report_only) ctx.info("report only: the lock time and the centre figure were not checked");
}
