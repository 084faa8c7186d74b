// Tone sources and meters of the phase loop scenarios
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <functional>
#include <random>
#include <vector>

#include "phase_util.h"

namespace wk {

constexpr int kPhaseDecim = 4;
constexpr int kPhaseBlock = 256;
constexpr uint64_t kPhaseBlockCycles = kPhaseBlock * kPhaseDecim;
constexpr int kPhaseBootVid = 150;

// Lock within 16,384 cycles of the start condition, plus the settle count
constexpr uint64_t kLockFigure = 16384;

// Tones in the sensor codes over each site's home-domain voltage. Every tone
// keeps a phase accumulator, so a frequency change or glide is phase-continuous.
// The code follows cos, so the supply minimum of a tone is at half a turn.
struct PhaseTones {
  struct Tone {
    double hz = 25e6;
    double amplitude = 0.0;  // codes
    uint32_t sites = 0xFFFFFFFFu;
    double target_hz = 0.0;  // 0: no glide
    double glide_hz = 0.0;   // change per cycle towards target_hz
    double phase = 0.0;      // turns, of the next sample
    double sample_phase = 0.0;
    double sample_hz = 0.0;
  };
  std::vector<Tone> tones;
  double noise_codes = 0.0;
  std::vector<int> force_code = std::vector<int>(kNumSites, -1);

  int add(double hz, double amplitude, uint32_t sites = 0xFFFFFFFFu) {
    Tone tone;
    tone.hz = hz;
    tone.amplitude = amplitude;
    tone.sites = sites;
    tones.push_back(tone);
    return static_cast<int>(tones.size()) - 1;
  }

  void glide(int k, double target_hz, uint64_t cycles) {
    tones[k].target_hz = target_hz;
    tones[k].glide_hz = std::fabs(target_hz - tones[k].hz) / static_cast<double>(std::max<uint64_t>(cycles, 1));
  }

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this, &ctx](PortSample& s) {
      std::normal_distribution<double> gauss(0.0, 1.0);
      for (Tone& t : tones) {
        t.sample_phase = t.phase;
        t.sample_hz = t.hz;
      }
      for (int i = 0; i < kNumSites; ++i) {
        double value = (ctx.plants.domain_volts(ctx.plants.sites[i].home) - kSenseBaseVolts) / kSenseLsbVolts;
        for (const Tone& t : tones) {
          if ((t.sites >> (i % 32)) & 1u) value += t.amplitude * std::cos(2.0 * M_PI * t.sample_phase);
        }
        if (noise_codes > 0.0) value += noise_codes * gauss(ctx.rng);
        int code = std::clamp(static_cast<int>(std::lround(value)), 0, 1023);
        if (force_code[i] >= 0) code = force_code[i];
        s.sense_code[i] = static_cast<uint16_t>(code);
        s.sense_valid[i] = true;
      }

      // Advance each tone, gliding towards its target
      for (Tone& t : tones) {
        t.phase = std::fmod(t.phase + t.hz / kClockHz, 1.0);
        if (t.target_hz > 0.0) {
          const double gap = t.target_hz - t.hz;
          if (std::fabs(gap) <= t.glide_hz) {
            t.hz = t.target_hz;
            t.target_hz = 0.0;
          } else {
            t.hz += gap > 0 ? t.glide_hz : -t.glide_hz;
          }
        }
      }
    });
  }
};

// Windows of o_clk_stretch judged against the tone of each domain: the
// distance of each window's centre from the tone's minimum, and its length
struct StretchMeter {
  struct Domain {
    int tone = -1;  // -1: not judged
    double width = 64;
    bool in_run = false;
    double sum_cos = 0.0, sum_sin = 0.0;
    int run_cycles = 0;
    double run_hz = 0.0;
    uint64_t windows = 0, aligned = 0, duty_ok = 0, high_cycles = 0;
    double worst_cycles = 0.0, offset_sum = 0.0;
  };
  std::vector<Domain> domains = std::vector<Domain>(kNumDomains);
  bool measuring = false;
  const PhaseTones* tones = nullptr;

  void attach(Context& ctx, const PhaseTones& source) {
    tones = &source;
    ctx.after_edge.push_back([this](const PortSample& s) {
      for (int d = 0; d < kNumDomains; ++d) {
        Domain& m = domains[d];
        if (m.tone < 0) continue;
        const PhaseTones::Tone& t = tones->tones[m.tone];
        if (s.clk_stretch[d]) {
          if (measuring) ++m.high_cycles;
          if (!m.in_run) {
            m.in_run = true;
            m.sum_cos = m.sum_sin = 0.0;
            m.run_cycles = 0;
          }
          m.sum_cos += std::cos(2.0 * M_PI * t.sample_phase);
          m.sum_sin += std::sin(2.0 * M_PI * t.sample_phase);
          m.run_hz = t.sample_hz;
          ++m.run_cycles;
        } else if (m.in_run) {
          m.in_run = false;
          if (measuring) finish(m);
        }
      }
    });
  }

  // Start a measurement; a window open at the start is not counted
  void start() {
    for (Domain& m : domains) {
      m.windows = m.aligned = m.duty_ok = m.high_cycles = 0;
      m.worst_cycles = m.offset_sum = 0.0;
      m.in_run = false;
    }
    measuring = true;
  }

  void stop() { measuring = false; }

  void finish(Domain& m) {
    const double period = kClockHz / m.run_hz;
    const double centre = std::atan2(m.sum_sin, m.sum_cos) / (2.0 * M_PI);
    double offset = centre - 0.5;
    offset -= std::floor(offset + 0.5);
    const double offset_cycles = offset * period;
    const double limit = std::max(1.0, period / 16.0);
    const double length = m.width / 256.0 * period;
    ++m.windows;
    if (std::fabs(offset_cycles) <= limit) ++m.aligned;
    if (std::fabs(m.run_cycles - length) <= 1.0) ++m.duty_ok;
    m.worst_cycles = std::max(m.worst_cycles, std::fabs(offset_cycles));
    m.offset_sum += offset_cycles;
  }

  // Report one domain and check at least 95% of windows aligned and of the right length
  void judge(Context& ctx, int d, const char* label, uint64_t min_windows) {
    const Domain& m = domains[d];
    const double aligned = m.windows ? 100.0 * m.aligned / m.windows : 0.0;
    const double duty = m.windows ? 100.0 * m.duty_ok / m.windows : 0.0;
    ctx.info("%s: domain %d, %llu windows, %.1f%% centred within max(1 cycle, 1/16 period) of the minimum, "
             "mean offset %.2f cycles, worst %.2f, %.1f%% of length W/256 of a period within a cycle",
             label, d, static_cast<unsigned long long>(m.windows), aligned,
             m.windows ? m.offset_sum / m.windows : 0.0, m.worst_cycles, duty);
    ctx.check(m.windows >= min_windows, "%s: domain %d had %llu stretch windows, expected at least %llu", label, d,
              static_cast<unsigned long long>(m.windows), static_cast<unsigned long long>(min_windows));
    ctx.check(aligned >= 95.0, "%s: domain %d windows centred on the minimum in %.1f%% of periods, below 95%%",
              label, d, aligned);
    ctx.check(duty >= 95.0, "%s: domain %d window length off by more than a cycle in %.1f%% of periods", label, d,
              100.0 - duty);
  }
};

// Phase lock events and the lost interrupt, read from the log and IRQ_STATUS
struct PhaseEvents {
  struct Event {
    int site = 0;
    int bin = 0;
    bool gained = false;
    uint32_t time = 0;
  };
  std::vector<Event> events;

  // Pop every entry in the log and keep the phase lock entries
  void drain(Context& ctx) {
    for (uint32_t n = ctx.read(WK_PCU_LOG_COUNT) & WK_PCU_LOG_COUNT_MASK; n > 0; --n) {
      const LogEntry e = pop_log(ctx);
      if (e.type != WK_PCU_EVENT_PHASE_LOCK) continue;
      events.push_back({e.index, static_cast<int>(e.data & WK_PCU_LOG_ENTRY_PHASE_BIN_MASK),
                        (e.data & WK_PCU_LOG_ENTRY_PHASE_GAINED) != 0, e.time});
    }
  }

  int count(int site, bool gained) const {
    int n = 0;
    for (const Event& e : events) n += e.site == site && e.gained == gained;
    return n;
  }

  const Event* last(int site, bool gained) const {
    const Event* found = nullptr;
    for (const Event& e : events)
      if (e.site == site && e.gained == gained) found = &e;
    return found;
  }

  void clear() { events.clear(); }
};

inline bool phase_lost_irq(Context& ctx) { return (ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_PHASE_LOST) != 0; }

inline void clear_phase_lost_irq(Context& ctx) { ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_PHASE_LOST); }

// Poll PHASE_STATE of the sites for a span and count reads that did not show
// LOCKED; a loss lasts at least LOCKN cycles, far longer than a polling round
inline uint64_t watch_locked(Context& ctx, uint32_t sites, uint64_t cycles, const char* label) {
  const uint64_t end = ctx.cycle() + cycles;
  uint64_t unlocked = 0;
  while (ctx.cycle() < end) {
    for (int s = 0; s < kNumSites; ++s) {
      if (!((sites >> s) & 1u)) continue;
      const PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s)));
      if (!status.locked && ++unlocked <= 3)
        ctx.check(false, "%s: site %d read unlocked at DUT cycle %lld", label, s,
                  static_cast<long long>(ctx.dut_cycle()));
    }
  }
  return unlocked;
}

// Spectrum at R = 4 and N = 256 with each bin placed by `hz` (0 leaves it
// disabled), then commit and wait out the apply
inline void program_phase_bins(Context& ctx, const std::function<double(int site, int bin)>& hz,
                               uint64_t old_block_cycles) {
  const uint32_t ctrl = static_cast<uint32_t>(block_log_of(kPhaseBlock)) | (static_cast<uint32_t>(kPhaseDecim) << 8);
  ctx.write_ok(WK_PCU_SPEC_CTRL, ctrl);
  for (int s = 0; s < kNumSites; ++s) {
    for (int b = 0; b < kNumBins; ++b) {
      const double f = hz(s, b);
      ctx.write_ok(bin_word_addr(s, b), f > 0.0 ? word_of(f, kPhaseDecim) | (1u << 31) : 0u);
    }
  }
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
  ctx.step(old_block_cycles + kNumSites * kNumBins + 64);
}

inline double phase_bin_spacing() { return kClockHz / kPhaseDecim / kPhaseBlock; }

// Detection on short blocks: two blocks to set and to clear
inline DetectSetup phase_detect() {
  DetectSetup detect;
  detect.shift = 1;
  detect.set_count = 2;
  detect.clear_count = 2;
  detect.clear_thresh = -1024;
  return detect;
}

// Domains held at the boot VID, every site calibrated and quiet, the tones attached
inline void start_phase_tones(Context& ctx, PhaseTones& tones) {
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, kPhaseBootVid, 20);
  tones.attach(ctx);
  program_quiet_sites(ctx);
}

// Wait for lock of every site in `sites`, report the time from `since` and fail past the limit
inline bool expect_lock(Context& ctx, uint32_t sites, int64_t since, uint64_t limit, const char* label) {
  std::vector<int64_t> locked_at;
  const bool all = wait_phase_lock(ctx, sites, limit + 2048, locked_at);
  for (int s = 0; s < kNumSites; ++s) {
    if (!((sites >> s) & 1u)) continue;
    if (locked_at[s] < 0) {
      ctx.check(false, "%s: site %d not locked %llu cycles after DUT cycle %lld", label, s,
                static_cast<unsigned long long>(limit + 2048), static_cast<long long>(since));
      continue;
    }
    const int64_t took = locked_at[s] - since;
    ctx.info("%s: site %d locked %lld cycles after DUT cycle %lld", label, s, static_cast<long long>(took),
             static_cast<long long>(since));
    ctx.check(took <= static_cast<int64_t>(limit), "%s: site %d took %lld cycles to lock, limit %llu", label, s,
              static_cast<long long>(took), static_cast<unsigned long long>(limit));
  }
  return all;
}

// Nine tenths of the periods of a tone in a span, the least count of windows to judge
inline uint64_t min_windows(double hz, uint64_t cycles) {
  return static_cast<uint64_t>(0.9 * hz / kClockHz * static_cast<double>(cycles));
}

// Sites to enable, with lead and width from --lead and --width
inline PhaseSetup phase_setup(Context& ctx, uint32_t sites) {
  PhaseSetup setup;
  setup.sites = sites;
  setup.lead = static_cast<uint32_t>(ctx.opt.get_int("lead", 0));
  setup.width = static_cast<uint32_t>(ctx.opt.get_int("width", WK_PCU_STRETCH_WIDTH_RESET));
  return setup;
}

}  // namespace wk
