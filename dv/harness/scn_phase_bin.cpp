// Bin changes under a locked tracker
#include "scn_phase_tones.h"

namespace {

using namespace wk;

// Every site's tracker locked on a tone, with the meter on every site's home domain
struct LockedTone {
  PhaseTones tones;
  StretchMeter meter;
  PhaseEvents events;
  uint32_t sites = all_sites();
  uint32_t domains = 0;
  int tone = 0;

  void start(Context& ctx, double hz, const std::function<double(int, int)>& bins) {
    tone = tones.add(hz, ctx.opt.get_double("amplitude", 40.0));
    tones.noise_codes = ctx.opt.get_double("noise", 2.0);
    start_phase_tones(ctx, tones);
    meter.attach(ctx, tones);
    for (int s = 0; s < kNumSites; ++s) {
      const int d = ctx.plants.sites[s].home;
      domains |= 1u << d;
      meter.domains[d].tone = tone;
    }
    program_phase_bins(ctx, bins, 4096);
    program_detect(ctx, phase_detect());
    if (!ctx.wait_until([&]() { return ctx.model.resdet().site_flag(0); }, 16 * kPhaseBlockCycles))
      ctx.fail("site 0 did not flag the tone");
    ctx.step(2 * kPhaseBlockCycles);
    const PhaseSetup phase = phase_setup(ctx, sites);
    enable_phase(ctx, phase);
    const int64_t enabled = ctx.dut_cycle();
    if (!expect_lock(ctx, sites, enabled, kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "enable"))
      ctx.fail("trackers did not lock");
    events.drain(ctx);
    events.clear();
    clear_phase_lost_irq(ctx);
  }

  void judge(Context& ctx, const char* label, uint64_t least) {
    for (int d = 0; d < kNumDomains; ++d)
      if ((domains >> d) & 1u) meter.judge(ctx, d, label, least);
  }

  // No lost or gained event and no lost interrupt since the lock
  void expect_no_events(Context& ctx, const char* label) {
    events.drain(ctx);
    for (int s = 0; s < kNumSites; ++s) {
      ctx.check(events.count(s, false) == 0, "%s: site %d logged %d lock lost events", label, s,
                events.count(s, false));
      ctx.check(events.count(s, true) == 0, "%s: site %d logged %d lock gained events", label, s,
                events.count(s, true));
    }
    ctx.check(!phase_lost_irq(ctx), "%s: IRQ_STATUS.PHASE_LOST set", label);
  }
};

void print_site0(Context& ctx, const char* label) {
  const PhaseStatus status = read_phase(ctx, 0);
  ctx.info("%s: site 0 running %d locked %d bin %d, F %.4f MHz, Iv %d, RES_BIN_FLAGS 0x%x", label, status.running,
           status.locked, status.bin, status.freq_hz() / 1e6, status.amp_i, ctx.read(WK_PCU_RES_BIN_FLAGS(0)));
}

}  // namespace

WK_SCENARIO(phase_bin_reprogram, "the tracked bin's word changed by a spectrum commit while locked, twice: the "
            "flag drops and rises again, lock is kept and the window stays on the minimum", 300000) {
  using namespace wk;
  const double hz = ctx.opt.get_double("f", 25e6);
  const double spacing = phase_bin_spacing();
  LockedTone run;
  double bin0 = hz + 0.3 * spacing;
  auto bins = [&](int, int b) { return b == 0 ? bin0 : 0.0; };
  run.start(ctx, hz, bins);
  print_site0(ctx, "locked");

  // Re-centre bin 0 on the tone, then move it below
  for (const double offset : {0.0, -0.3}) {
    bin0 = hz + offset * spacing;
    ctx.info("bin 0 moved to %.4f MHz", bin0 / 1e6);
    run.meter.start();
    uint64_t unlocked = 0;
    bool dropped = false;
    for (int s = 0; s < kNumSites; ++s) ctx.write_ok(bin_word_addr(s, 0), word_of(bin0, kPhaseDecim) | (1u << 31));
    ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
    const uint64_t end = ctx.cycle() + 12 * kPhaseBlockCycles;
    while (ctx.cycle() < end) {
      unlocked += watch_locked(ctx, run.sites, 1, "reprogram");
      if (!(ctx.read(WK_PCU_RES_BIN_FLAGS(0)) & 1u)) dropped = true;
    }
    run.meter.stop();
    print_site0(ctx, "after the commit");
    ctx.check(dropped, "bin 0 of site 0 never read unflagged after its word changed, so the case was not reached");
    ctx.check((ctx.read(WK_PCU_RES_BIN_FLAGS(0)) & 1u) != 0, "bin 0 of site 0 did not flag again");
    ctx.check(unlocked == 0, "%llu reads of PHASE_STATE without LOCKED", static_cast<unsigned long long>(unlocked));
    ctx.check(read_phase(ctx, 0).bin == 0, "site 0 tracks bin %d", read_phase(ctx, 0).bin);
    run.judge(ctx, "after the word change", min_windows(hz, 12 * kPhaseBlockCycles));
  }
  run.expect_no_events(ctx, "bin reprogrammed");
}

WK_SCENARIO(phase_bin_between, "a tone glides from a quarter bin above bin 0 to exactly between bins 0 and 1, "
            "stays there, and glides on until the two flags have traded places: lock kept throughout", 400000) {
  using namespace wk;
  if (kNumBins < 2) ctx.fail("phase_bin_between needs two bins");
  const double base = ctx.opt.get_double("f", 25e6);
  const double spacing = phase_bin_spacing();
  LockedTone run;
  run.start(ctx, base + 0.25 * spacing, [&](int, int b) { return b == 0 ? base : b == 1 ? base + spacing : 0.0; });
  print_site0(ctx, "locked");
  ctx.check(read_phase(ctx, 0).bin == 0, "site 0 seeded on bin %d, expected 0", read_phase(ctx, 0).bin);

  // Glide to the middle, dwell, glide on; poll lock and both flags throughout
  const struct {
    double at;
    uint64_t glide;
    uint64_t dwell;
    const char* label;
  } legs[] = {{0.5, 4 * kPhaseBlockCycles, 12 * kPhaseBlockCycles, "exactly between"},
              {0.75, 4 * kPhaseBlockCycles, 12 * kPhaseBlockCycles, "a quarter below bin 1"}};
  uint64_t unlocked = 0;
  uint32_t seen_flags = 0;
  bool only0 = false, only1 = false, both = false;
  for (const auto& leg : legs) {
    run.tones.glide(run.tone, base + leg.at * spacing, leg.glide);
    run.meter.start();
    const uint64_t end = ctx.cycle() + leg.glide + leg.dwell;
    while (ctx.cycle() < end) {
      unlocked += watch_locked(ctx, run.sites, 1, leg.label);
      const uint32_t flags = ctx.read(WK_PCU_RES_BIN_FLAGS(0)) & 3u;
      seen_flags |= 1u << flags;
      only0 |= flags == 1u;
      only1 |= flags == 2u;
      both |= flags == 3u;
    }
    run.meter.stop();
    print_site0(ctx, leg.label);
    run.judge(ctx, leg.label, min_windows(base, leg.glide + leg.dwell));
  }
  ctx.info("flag patterns of site 0 seen: bin 0 alone %d, both %d, bin 1 alone %d", only0, both, only1);
  ctx.check(only0 && only1, "the flags of bins 0 and 1 did not trade places (patterns seen 0x%x)", seen_flags);
  ctx.check(unlocked == 0, "%llu reads of PHASE_STATE without LOCKED", static_cast<unsigned long long>(unlocked));
  ctx.check(read_phase(ctx, 0).bin == 0, "site 0 tracks bin %d after the trade, expected its seed bin 0",
            read_phase(ctx, 0).bin);
  run.expect_no_events(ctx, "tone between bins");
}
