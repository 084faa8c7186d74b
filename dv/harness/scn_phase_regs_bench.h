// Tone bench of the phase register, reset, event and random scenarios
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "log_util.h"
#include "phase_util.h"

namespace wk {

constexpr double kBenchToneCodes = 20.0;
constexpr double kBenchNoiseCodes = 0.5;
constexpr uint64_t kBenchLockCycles = 60000;
constexpr int kBenchBootVid = 150;
constexpr int kBenchBootRatio = 20;

// Short blocks of log_util.h, bin 0 on 25 MHz
inline LoopSpectrum bench_spectrum() {
  LoopSpectrum spectrum;
  spectrum.decim = kShortDecim;
  spectrum.block = kShortBlock;
  spectrum.f_res = kToneHz;
  return spectrum;
}

// Bin 0 on even sites and the middle bin on odd ones
inline int bench_bin(int site) { return site % 2 == 1 ? kNumBins / 2 : 0; }

inline double bench_hz(int bin) { return bin_hz(bench_spectrum(), bin); }

// One tone per site on its bench bin, over light noise, and the bins and detection that flag them
struct PhaseBench {
  ToneSensors sensors;
  uint32_t tone_sites = 0;

  // Set the plants unless the scenario brought the domains up itself
  void start(Context& ctx, uint32_t sites, bool set_plants = true, uint32_t stuck_limit = 0,
             uint32_t good_limit = 0) {
    tone_sites = sites;
    if (set_plants) {
      for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, kBenchBootVid, kBenchBootRatio);
    }
    for (int s = 0; s < kNumSites; ++s) {
      ToneSensors::Tone tone;
      tone.hz = bench_hz(bench_bin(s));
      tone.amplitude = ((sites >> s) & 1u) ? kBenchToneCodes : 0.0;
      tone.sites = 1u << s;
      sensors.tones.push_back(tone);
    }
    sensors.noise_codes = kBenchNoiseCodes;
    sensors.attach(ctx);
    program_fault_sites(ctx, stuck_limit, good_limit);
    program_short_blocks(ctx);
  }

  void set_tone(int site, double amplitude) { sensors.tones[site].amplitude = amplitude; }

  // Tone phase of the sample driven in the cycle whose edge has just passed, in turns
  double phase_turns(int site) const {
    const double hz = sensors.tones[site].hz;
    const double x = hz * static_cast<double>(sensors.samples - 1) / kClockHz;
    return x - std::floor(x);
  }
};

// Enable the sites and wait until every one reads LOCKED
inline bool bench_lock(Context& ctx, uint32_t sites, const PhaseSetup& setup, uint64_t max_cycles,
                       std::vector<int64_t>& locked_at) {
  enable_phase(ctx, setup);
  const int64_t from = ctx.dut_cycle();
  const bool all = wait_phase_lock(ctx, sites, max_cycles, locked_at);
  std::string text;
  for (int s = 0; s < kNumSites; ++s) {
    if (!((sites >> s) & 1u)) continue;
    text += " " + std::to_string(s) + ":" +
            (locked_at[s] < 0 ? std::string("none") : std::to_string(locked_at[s] - from));
  }
  ctx.info("lock after enable, cycles per site:%s", text.c_str());
  return all;
}

// Runs of o_clk_stretch on one domain, timed against a site's tone
struct StretchRuns {
  struct Run {
    double centre_turns = 0.0;  // tone phase at the run's centre
    int length = 0;
  };
  int domain = 0;
  int site = 0;
  bool recording = false;
  std::vector<Run> runs;
  uint64_t high_cycles = 0;
  uint64_t cycles = 0;
  std::vector<uint64_t> other_high = std::vector<uint64_t>(kNumDomains, 0);

  void attach(Context& ctx, const PhaseBench& bench) {
    ctx.after_edge.push_back([this, &bench](const PortSample& s) {
      if (!recording) {
        length_ = 0;
        seen_low_ = false;
        return;
      }
      ++cycles;
      for (int d = 0; d < kNumDomains; ++d)
        if (d != domain && s.clk_stretch[d]) ++other_high[d];
      const double turns = bench.phase_turns(site);
      // Skip a run that was already high when the recording started
      if (!seen_low_) {
        seen_low_ = !s.clk_stretch[domain];
        if (!seen_low_) ++high_cycles;
        return;
      }
      if (s.clk_stretch[domain]) {
        ++high_cycles;
        if (length_ == 0) start_turns_ = turns;
        ++length_;
      } else if (length_ > 0) {
        // The centre lies (length - 1) / 2 cycles after the start
        const double step = bench.sensors.tones[site].hz / kClockHz;
        double centre = start_turns_ + step * (length_ - 1) / 2.0;
        centre -= std::floor(centre);
        runs.push_back({centre, length_});
        length_ = 0;
      }
    });
  }

  void restart() {
    runs.clear();
    high_cycles = 0;
    cycles = 0;
    std::fill(other_high.begin(), other_high.end(), 0);
    length_ = 0;
    seen_low_ = false;
  }

 private:
  int length_ = 0;
  bool seen_low_ = false;
  double start_turns_ = 0.0;
};

// Wrap to [-0.5, 0.5)
inline double wrap_turns(double x) { return x - std::floor(x + 0.5); }

}  // namespace wk
