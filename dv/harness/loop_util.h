// Set-up shared by the detection, damping, log and sweep scenarios
#pragma once

#include <cmath>
#include <cstdint>
#include <string>

#include "core_load.h"
#include "scenario_util.h"

namespace wk {

// Spectrum region entries
inline uint16_t bin_word_addr(int site, int bin) { return static_cast<uint16_t>(0x3400 + 4 * (16 * site + bin)); }
inline uint16_t bin_power_addr(int site, int bin) { return static_cast<uint16_t>(0x3800 + 4 * (16 * site + bin)); }
inline uint16_t wide_power_addr(int site) { return static_cast<uint16_t>(0x3C00 + 4 * site); }

constexpr double kClockHz = 400e6;
constexpr int kLoopOffset = -640;
constexpr uint32_t kLoopGain = 0x2800;

// Spectrum settings of a run
struct LoopSpectrum {
  int decim = 4;
  int block = 1024;
  bool window = false;
  double f_res = 37.5e6;
};

inline int block_log_of(int block) {
  int log = 0;
  while ((1 << log) < block) ++log;
  return log;
}

inline uint32_t word_of(double hz, int decim) {
  const double rate = kClockHz / decim;
  return static_cast<uint32_t>(std::lround(hz / rate * 16777216.0)) & 0xFFFFFFu;
}

inline double hz_of(uint32_t word, int decim) { return word / 16777216.0 * kClockHz / decim; }

// Power word to dB, 256 LSB per factor of two
inline double word_db(int16_t word) { return word * 10.0 * std::log10(2.0) / 256.0; }

// Bin 0 on the resonance, the rest spread over the passband
inline double bin_hz(const LoopSpectrum& setup, int bin) {
  if (bin == 0) return setup.f_res;
  const double rate = kClockHz / setup.decim;
  if (kNumBins == 2) return 0.1 * rate;
  return rate * (0.05 + 0.35 * (bin - 1) / (kNumBins - 2));
}

// Detection settings: thresholds are power words relative to the site's wideband average
struct DetectSetup {
  int shift = 2;
  int16_t set_thresh = -768;
  int set_count = 2;
  int16_t clear_thresh = -1280;
  int clear_count = 2;
};

inline void program_detect(Context& ctx, const DetectSetup& d) {
  ctx.write_ok(WK_PCU_RES_CTRL, static_cast<uint32_t>(d.shift));
  ctx.write_ok(WK_PCU_RES_SET, static_cast<uint16_t>(d.set_thresh) | (static_cast<uint32_t>(d.set_count) << 16));
  ctx.write_ok(WK_PCU_RES_CLEAR,
               static_cast<uint16_t>(d.clear_thresh) | (static_cast<uint32_t>(d.clear_count) << 16));
}

// Damping settings of every domain: a loose normal set and a tight set
struct DampSetup {
  uint32_t rate = 1023, peak_rate = 1023, depth = 0xFFFFF, peak_depth = 0xFFFFF;
  uint32_t tight_rate = 7, tight_peak_rate = 1023, tight_depth = 16, tight_peak_depth = 0xFFFFF;
  uint32_t length = 8, length_spread = 3, delay_spread = 1;
  uint8_t enable = 0xFF;
};

inline void program_damp(Context& ctx, const DampSetup& p) {
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.write_ok(WK_PCU_DAMP_RATE(d, 0), p.rate | (p.peak_rate << WK_PCU_DAMP_RATE_PEAK_SHIFT));
    ctx.write_ok(WK_PCU_DAMP_MAIN_DEPTH(d, 0), p.depth);
    ctx.write_ok(WK_PCU_DAMP_PEAK_DEPTH(d, 0), p.peak_depth);
    ctx.write_ok(WK_PCU_DAMP_RATE(d, 1), p.tight_rate | (p.tight_peak_rate << WK_PCU_DAMP_RATE_PEAK_SHIFT));
    ctx.write_ok(WK_PCU_DAMP_MAIN_DEPTH(d, 1), p.tight_depth);
    ctx.write_ok(WK_PCU_DAMP_PEAK_DEPTH(d, 1), p.tight_peak_depth);
  }
  ctx.write_ok(WK_PCU_DAMP_PULSE, p.length | (p.length_spread << WK_PCU_DAMP_PULSE_LSPREAD_SHIFT) |
                                      (p.delay_spread << WK_PCU_DAMP_PULSE_DSPREAD_SHIFT));
  ctx.write_ok(WK_PCU_DAMP_CTRL, p.enable);
}

// Cycle at which each site's flag last rose in the model, -1 before
struct FlagWatch {
  std::vector<int64_t> rose = std::vector<int64_t>(kNumSites, -1);
  std::vector<int64_t> fell = std::vector<int64_t>(kNumSites, -1);
  uint32_t sets = 0, clears = 0;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this, &ctx](const PortSample&) {
      const ResdetRef& r = ctx.model.resdet();
      for (int s = 0; s < kNumSites; ++s) {
        if ((r.set_events() >> s) & 1u) {
          rose[s] = ctx.dut_cycle();
          ++sets;
        }
        if ((r.clear_events() >> s) & 1u) {
          fell[s] = ctx.dut_cycle();
          ++clears;
        }
      }
    });
  }
};

// Sites enabled with the sensor calibration and their comparators out of reach
inline void program_quiet_sites(Context& ctx) {
  for (int s = 0; s < kNumSites; ++s) {
    ctx.write_ok(WK_PCU_SITE_CAL(s), (uint32_t(kLoopOffset) & WK_PCU_SITE_CAL_OFFSET_MASK) |
                                         (kLoopGain << WK_PCU_SITE_CAL_GAIN_SHIFT));
    ctx.write_ok(WK_PCU_SITE_THRESH(s), 4095u | (4095u << WK_PCU_SITE_THRESH2_SHIFT));
    ctx.write_ok(WK_PCU_SITE_HYST(s), 0);
    ctx.write_ok(WK_PCU_SITE_MASK(s), 1u << ctx.plants.sites[s].home);
    ctx.write_ok(WK_PCU_SITE_CTRL(s),
                 WK_PCU_SITE_CTRL_ENABLE | (uint32_t(ctx.plants.sites[s].home) << WK_PCU_SITE_CTRL_HOME_SHIFT));
  }
}

// True when a read of the address completes without PSLVERR
inline bool mapped(Context& ctx, uint16_t addr) { return !ctx.access(false, addr).error; }

// Program block length, ratio and every bin, then commit and wait for the apply
inline bool program_loop_spectrum(Context& ctx, const LoopSpectrum& setup, uint64_t old_block_cycles = 4096) {
  const uint32_t ctrl = static_cast<uint32_t>(block_log_of(setup.block)) | (setup.window ? 1u << 4 : 0u) |
                        (static_cast<uint32_t>(setup.decim) << 8);
  if (ctx.write(WK_PCU_SPEC_CTRL, ctrl)) return false;
  for (int s = 0; s < kNumSites; ++s)
    for (int b = 0; b < kNumBins; ++b)
      ctx.write_ok(bin_word_addr(s, b), word_of(bin_hz(setup, b), setup.decim) | (1u << 31));
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);

  // Wait out the apply, at most one block of the settings in force after the commit pass
  ctx.step(static_cast<uint64_t>(old_block_cycles) + kNumSites * kNumBins + 64);
  return true;
}

}  // namespace wk

namespace wk {

// Sensor codes made of tones and noise on top of each site's domain voltage,
// in place of the PDN, for detection and log cases that need a known input
struct ToneSensors {
  struct Tone {
    double hz = 0.0;
    double amplitude = 0.0;  // codes
    uint32_t sites = 0xFFFFFFFFu;
  };
  std::vector<Tone> tones;
  double noise_codes = 0.0;
  std::vector<int64_t> stuck_from = std::vector<int64_t>(kNumSites, -1);
  std::vector<int64_t> stuck_to = std::vector<int64_t>(kNumSites, -1);
  std::vector<uint16_t> held = std::vector<uint16_t>(kNumSites, 0);
  std::vector<int> droop_codes = std::vector<int>(kNumSites, 0);
  uint64_t samples = 0;

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this, &ctx](PortSample& s) {
      std::normal_distribution<double> gauss(0.0, 1.0);
      const int64_t dut_cycle = s.rst_n ? ctx.mirror.dut_cycle + 1 : -1;
      for (int i = 0; i < kNumSites; ++i) {
        const double volts = ctx.plants.domain_volts(ctx.plants.sites[i].home);
        double value = (volts - kSenseBaseVolts) / kSenseLsbVolts;
        for (const Tone& t : tones) {
          if ((t.sites >> (i % 32)) & 1u)
            value += t.amplitude * std::sin(2.0 * M_PI * t.hz * static_cast<double>(samples) / kClockHz);
        }
        if (noise_codes > 0.0) value += noise_codes * gauss(ctx.rng);
        value -= droop_codes[i];
        const uint16_t code = static_cast<uint16_t>(std::clamp(static_cast<int>(std::lround(value)), 0, 1023));
        if (!(dut_cycle >= stuck_from[i] && dut_cycle < stuck_to[i])) held[i] = code;
        s.sense_code[i] = held[i];
        s.sense_valid[i] = true;
      }
      ++samples;
    });
  }
};

}  // namespace wk

namespace wk {

// One event log entry as software reads it
struct LogEntry {
  uint8_t type = 0;
  uint8_t index = 0;
  uint16_t data = 0;
  uint32_t time = 0;
};

// Split LOG_DATA_LO and LOG_DATA_HI into an entry
inline LogEntry log_entry(uint32_t low, uint32_t high) {
  LogEntry e;
  e.type = static_cast<uint8_t>(low >> 24);
  e.index = static_cast<uint8_t>(low >> 16);
  e.data = static_cast<uint16_t>(low);
  e.time = high;
  return e;
}

// Pop the oldest entry: LOG_DATA_LO first, then LOG_DATA_HI
inline LogEntry pop_log(Context& ctx) {
  const uint32_t low = ctx.read(WK_PCU_LOG_DATA_LO);
  return log_entry(low, ctx.read(WK_PCU_LOG_DATA_HI));
}

// Sensor codes that change every cycle, or hold still on the sites in `stuck`
struct FaultSensors {
  uint32_t stuck = 0;
  uint64_t samples = 0;

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this](PortSample& s) {
      for (int i = 0; i < kNumSites; ++i) {
        s.sense_code[i] = static_cast<uint16_t>((stuck >> (i % 32)) & 1u ? 500 : 500 + samples % 7);
        s.sense_valid[i] = true;
      }
      ++samples;
    });
  }
};

// Sites enabled with their comparators out of reach and stuck detection on
inline void program_fault_sites(Context& ctx, uint32_t stuck_limit, uint32_t good_limit) {
  ctx.write_ok(WK_PCU_FAULT_STUCK_LIMIT, stuck_limit);
  ctx.write_ok(WK_PCU_FAULT_GOOD_LIMIT, good_limit);
  program_quiet_sites(ctx);
}

}  // namespace wk
