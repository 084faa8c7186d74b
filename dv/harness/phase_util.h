// Set-up shared by the phase scenarios
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <memory>
#include <vector>

#include "loop_util.h"

namespace wk {

constexpr double kTurn = 4294967296.0;

// Loop settings, at their reset values
struct PhaseLoop {
  uint32_t dcs = WK_PCU_PHASE_LOOP_DCS_RESET;
  uint32_t lpo = WK_PCU_PHASE_LOOP_LPO_RESET;
  uint32_t kpo = WK_PCU_PHASE_LOOP_KPO_RESET;
  uint32_t kio = WK_PCU_PHASE_LOOP_KIO_RESET;
  uint32_t range = WK_PCU_PHASE_RANGE_RESET;
  uint32_t amp = WK_PCU_PHASE_AMP_RESET;
  uint32_t settle = WK_PCU_PHASE_SETTLE_RESET;
  uint32_t lock_count = WK_PCU_PHASE_LOCK_LOCKN_RESET;
  uint32_t unlock_count = WK_PCU_PHASE_LOCK_UNLOCKN_RESET;
};

// Settings that take effect at once
struct PhaseSetup {
  uint32_t sites = (1u << kNumSites) - 1u;
  uint32_t lead = 0;
  uint32_t width = WK_PCU_STRETCH_WIDTH_RESET;
};

// Status of one tracker as PHASE_STATE, PHASE_FREQ and PHASE_AMP_I read it
struct PhaseStatus {
  bool running = false;
  bool locked = false;
  bool settled = false;
  bool seeding = false;
  int bin = 0;
  uint32_t freq = 0;
  int32_t amp_i = 0;

  double freq_hz() const { return freq * kClockHz / kTurn; }
};

// Every site of the build
inline uint32_t all_sites() { return kNumSites >= 32 ? 0xFFFFFFFFu : (1u << kNumSites) - 1u; }

// Register words of the loop settings
inline uint32_t phase_loop_word(const PhaseLoop& loop) {
  return (loop.dcs << WK_PCU_PHASE_LOOP_DCS_SHIFT) | (loop.lpo << WK_PCU_PHASE_LOOP_LPO_SHIFT) |
         (loop.kpo << WK_PCU_PHASE_LOOP_KPO_SHIFT) | (loop.kio << WK_PCU_PHASE_LOOP_KIO_SHIFT);
}

inline uint32_t phase_lock_word(const PhaseLoop& loop) {
  return (loop.lock_count << WK_PCU_PHASE_LOCK_LOCKN_SHIFT) | (loop.unlock_count << WK_PCU_PHASE_LOCK_UNLOCKN_SHIFT);
}

// Write the loop settings; the feature must be disabled
inline void write_phase_loop(Context& ctx, const PhaseLoop& loop) {
  ctx.write_ok(WK_PCU_PHASE_LOOP, phase_loop_word(loop));
  ctx.write_ok(WK_PCU_PHASE_RANGE, loop.range);
  ctx.write_ok(WK_PCU_PHASE_AMP, loop.amp);
  ctx.write_ok(WK_PCU_PHASE_SETTLE, loop.settle);
  ctx.write_ok(WK_PCU_PHASE_LOCK, phase_lock_word(loop));
}

// Write lead, width and site enables, then set the global enable
inline void enable_phase(Context& ctx, const PhaseSetup& setup) {
  ctx.write_ok(WK_PCU_STRETCH_LEAD, setup.lead);
  ctx.write_ok(WK_PCU_STRETCH_WIDTH, setup.width);
  ctx.write_ok(WK_PCU_PHASE_SITE_EN, setup.sites);
  ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
}

inline void disable_phase(Context& ctx) { ctx.write_ok(WK_PCU_PHASE_CTRL, 0); }

inline PhaseStatus decode_phase_state(uint32_t word) {
  PhaseStatus status;
  status.running = (word & WK_PCU_PHASE_STATE_RUNNING) != 0;
  status.locked = (word & WK_PCU_PHASE_STATE_LOCKED) != 0;
  status.settled = (word & WK_PCU_PHASE_STATE_SETTLED) != 0;
  status.seeding = (word & WK_PCU_PHASE_STATE_SEEDING) != 0;
  status.bin = static_cast<int>((word & WK_PCU_PHASE_STATE_BIN_MASK) >> WK_PCU_PHASE_STATE_BIN_SHIFT);
  return status;
}

inline PhaseStatus read_phase(Context& ctx, int site) {
  PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(site)));
  status.freq = ctx.read(WK_PCU_PHASE_FREQ(site));
  status.amp_i = static_cast<int32_t>(ctx.read(WK_PCU_PHASE_AMP_I(site)));
  return status;
}

// True when the phase region answers without PSLVERR
inline bool phase_mapped(Context& ctx) { return !ctx.access(false, WK_PCU_PHASE_CTRL).error; }

// Poll PHASE_STATE of every site in `sites` until each reads LOCKED. Fills the DUT
// cycle of the read that first saw each lock (-1 for none) and returns true when
// all locked within max_cycles.
inline bool wait_phase_lock(Context& ctx, uint32_t sites, uint64_t max_cycles, std::vector<int64_t>& locked_at) {
  locked_at.assign(kNumSites, -1);
  const uint64_t end = ctx.cycle() + max_cycles;
  while (ctx.cycle() < end) {
    bool all = true;
    for (int s = 0; s < kNumSites; ++s) {
      if (!((sites >> s) & 1u) || locked_at[s] >= 0) continue;
      if (ctx.read(WK_PCU_PHASE_STATE(s)) & WK_PCU_PHASE_STATE_LOCKED) {
        locked_at[s] = ctx.dut_cycle();
      } else {
        all = false;
      }
    }
    if (all) return true;
  }
  return false;
}

// Lock band of a tracker seeded at `seed`, in Hz: |F - f| < 2**(30 - KPS) + 2**28 / LT
inline double phase_lock_band_hz(const PhaseLoop& loop, uint32_t seed) {
  int base = 31;
  for (int bit = 31; bit >= 0; --bit) {
    if ((seed >> bit) & 1u) {
      base = 31 - bit;
      break;
    }
  }
  const int kp_shift = std::min(base + static_cast<int>(loop.kpo), 31);
  const int count_scale = std::min(std::max(base - 6, 0), 8);
  const double lock_cycles = std::max(1.0, std::ldexp(static_cast<double>(loop.lock_count), count_scale));
  const double band = std::ldexp(1.0, 30 - kp_shift) + std::ldexp(1.0, 28) / lock_cycles;
  return band * kClockHz / kTurn;
}

// Every lock seen at a poll, judged against the tone. A lock is false when F lies
// outside the lock band at the first poll that reads it locked.
class FalseLockJudge {
 public:
  struct Site {
    uint64_t locks = 0;   // polls that saw LOCKED rise
    uint64_t losses = 0;  // polls that saw LOCKED fall
    uint64_t polls = 0;   // polls that read LOCKED
    uint64_t false_locks = 0;
    double worst_hz = 0.0;     // F from the tone over every locked poll
    double at_lock_hz = 0.0;   // F at the first poll of the first lock
    int64_t first_false = -1;  // DUT cycle of the first false lock
    double first_false_hz = 0.0;
    bool was_locked = false;
  };

  FalseLockJudge(double tone_hz, double band_hz) : tone_hz_(tone_hz), band_hz_(band_hz), sites_(kNumSites) {}

  double tone_hz() const { return tone_hz_; }
  double band_hz() const { return band_hz_; }
  const Site& site(int s) const { return sites_[s]; }

  void judge(int s, const PhaseStatus& status, int64_t cycle) {
    Site& site = sites_[s];
    if (status.locked != site.was_locked) ++(status.locked ? site.locks : site.losses);
    if (status.locked) {
      const double distance = std::fabs(status.freq_hz() - tone_hz_);
      ++site.polls;
      site.worst_hz = std::max(site.worst_hz, distance);
      if (!site.was_locked) {
        if (site.locks == 1) site.at_lock_hz = status.freq_hz();
        if (distance >= band_hz_ && site.false_locks++ == 0) {
          site.first_false = cycle;
          site.first_false_hz = status.freq_hz();
        }
      }
    }
    site.was_locked = status.locked;
  }

  // Read PHASE_STATE and PHASE_FREQ of every site in `sites` until `cycles` have passed
  void poll(Context& ctx, uint32_t sites, uint64_t cycles) {
    const uint64_t end = ctx.cycle() + cycles;
    while (ctx.cycle() < end) {
      for (int s = 0; s < kNumSites; ++s) {
        if (!((sites >> s) & 1u)) continue;
        PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s)));
        status.freq = ctx.read(WK_PCU_PHASE_FREQ(s));
        judge(s, status, ctx.dut_cycle());
      }
    }
  }

 private:
  double tone_hz_;
  double band_hz_;
  std::vector<Site> sites_;
};

// Seed F0 that a tracker forms from a bin word at ratio R
inline uint32_t phase_seed_of(uint32_t word, int decim) {
  const uint64_t recip = ((1ull << 24) + static_cast<uint64_t>(decim) / 2) / static_cast<uint64_t>(decim);
  return static_cast<uint32_t>((static_cast<uint64_t>(word) * recip) >> 16);
}

// A resonance pumped by the core load at its own frequency, with damping off
struct ResonanceSetup {
  LoopSpectrum spectrum;
  double bin_offset_hz = 0.0;  // bin 0 sits this far above the resonance
  double q = 6.0;
  double snr_db = 0.0;  // 0: no sensor noise
  int level = 5;
  DetectSetup detect;
};

// Resonance and its sensing, from bring-up to the site flags
class FlaggedResonance {
 public:
  explicit FlaggedResonance(const ResonanceSetup& setup) : setup_(setup) {}

  const ResonanceSetup& setup() const { return setup_; }
  PdnLoop& loop() { return *loop_; }
  FlagWatch flags;
  Bringup bringup;
  double tone_codes = 0.0;   // tone amplitude at site 0, codes
  double noise_codes = 0.0;  // sensor noise set from snr_db, rms codes
  int64_t loop_start = -1;

  double bin0_hz() const { return setup_.spectrum.f_res + setup_.bin_offset_hz; }
  double bin_spacing_hz() const { return kClockHz / setup_.spectrum.decim / setup_.spectrum.block; }
  uint64_t block_cycles() const {
    return static_cast<uint64_t>(setup_.spectrum.block) * static_cast<uint64_t>(setup_.spectrum.decim);
  }

  // Bring the domains up, close the loop through the PDN, set the noise and program the bins
  void start(Context& ctx) {
    bringup.level = setup_.level;
    bring_up(ctx, bringup);
    if (!wait_domains_at(ctx, bringup.table, all_levels(setup_.level), 200000))
      ctx.fail("domains did not reach level %d", setup_.level);
    program_quiet_sites(ctx);
    if (mapped(ctx, WK_PCU_DAMP_CTRL)) ctx.write_ok(WK_PCU_DAMP_CTRL, 0);

    PdnSettings pdn;
    pdn.f_res = setup_.spectrum.f_res;
    pdn.q = setup_.q;
    CoreLoadSettings load;
    load.loop_hz = setup_.spectrum.f_res;
    loop_ = std::make_unique<PdnLoop>(ctx, pdn, load);
    loop_start = ctx.dut_cycle();
    flags.attach(ctx);

    // Measure the tone at site 0 without noise, then set the noise from the ratio
    ctx.step(4096);
    loop_->start_window();
    ctx.step(16384);
    loop_->measuring = false;
    tone_codes = loop_->site_meters[0].tone_amplitude() / kSenseLsbVolts;
    if (setup_.snr_db > 0.0) {
      const double tone_power = tone_codes * tone_codes / 2.0;
      const double quantization = 1.0 / 12.0;
      noise_codes = std::sqrt(std::max(0.0, tone_power / std::pow(10.0, setup_.snr_db / 10.0) - quantization));
      loop_->pdn.set_noise_codes(noise_codes);
    }
    ctx.info("resonance %.4f MHz, Q %.1f, tone %.1f codes at site 0, sensor noise %.2f codes rms (%.1f dB)",
             setup_.spectrum.f_res / 1e6, setup_.q, tone_codes, noise_codes, setup_.snr_db);

    // Bin 0 near the tone, the others spread over the passband
    const LoopSpectrum& spec = setup_.spectrum;
    const uint32_t ctrl = static_cast<uint32_t>(block_log_of(spec.block)) | (spec.window ? 1u << 4 : 0u) |
                          (static_cast<uint32_t>(spec.decim) << 8);
    ctx.write_ok(WK_PCU_SPEC_CTRL, ctrl);
    for (int s = 0; s < kNumSites; ++s) {
      for (int b = 0; b < kNumBins; ++b) {
        const double hz = b == 0 ? bin0_hz() : bin_hz(spec, b);
        ctx.write_ok(bin_word_addr(s, b), word_of(hz, spec.decim) | (1u << 31));
      }
    }
    ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
    ctx.step(4096 + kNumSites * kNumBins + 64);
  }

  // Program detection; the flags follow after a few blocks
  void detect(Context& ctx) {
    detect_start = ctx.dut_cycle();
    program_detect(ctx, setup_.detect);
  }

  // Wait until every site in `sites` has flagged; false on a time-out
  bool wait_flags(Context& ctx, uint32_t sites, uint64_t max_cycles) {
    return ctx.wait_until(
        [&]() {
          for (int s = 0; s < kNumSites; ++s)
            if (((sites >> s) & 1u) && flags.rose[s] < 0) return false;
          return true;
        },
        max_cycles);
  }

  int64_t detect_start = -1;

 private:
  ResonanceSetup setup_;
  std::unique_ptr<PdnLoop> loop_;
};

}  // namespace wk
