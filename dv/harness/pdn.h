// Package power-delivery network and sensor sites
#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <vector>

#include "ports.h"

namespace wk {

struct PdnSettings {
  double f_res = 37.5e6;    // resonance, Hz
  double q = 6.0;           // quality factor of the resonance
  double r_ohms = 0.02e-3;  // series resistance of the package path
  double r_local = 0.02e-3; // resistance from the package node to a site, per home-domain amp
  double noise_codes = 0.0; // sensor noise, rms codes
};

// One site's sensor front end, with injected faults in DUT cycles
struct PdnSensor {
  int home = 0;
  double coupling = 1.0;  // share of the package droop this site sees
  int64_t stuck_from = -1;
  int64_t stuck_to = -1;
  int64_t miss_from = -1;
  int64_t miss_to = -1;
  int extra_droop_codes = 0;

  double volts = 0.0;
  uint16_t code = 0;
};

// Series R-L from the regulator into the die capacitance: the impedance seen by
// the cores is Z(s) = (R + sL) / (LC s^2 + RC s + 1), with L and C chosen so that
// the resonance and Q are the ones asked for. Its peak is about Q^2 R.
class Pdn {
 public:
  Pdn();

  void configure(const PdnSettings& settings);
  const PdnSettings& settings() const { return settings_; }
  // Change the sensor noise without touching the PDN state
  void set_noise_codes(double codes) { settings_.noise_codes = codes; }

  // Impedance magnitude at a frequency, from the continuous model
  double impedance(double hz) const;
  double peak_impedance() const { return impedance(settings_.f_res); }

  // Advance one cycle with the total core current; returns the package droop in volts
  double step(double total_amps);
  double droop() const { return droop_; }
  void clear_state();

  // Sensor codes of every site for this cycle
  void sense(std::mt19937_64& rng, int64_t dut_cycle, const std::array<double, kNumDomains>& domain_volts,
             const std::array<double, kNumDomains>& domain_amps, std::vector<uint16_t>& code,
             std::vector<bool>& valid);

  // Rail of a domain in the cycle that the last sense() was for: the domain's regulator voltage
  // less the whole package droop and the local drop of the domain's own current, in volts
  double rail_volts(int domain) const {
    return rail_in_volts_[domain] - droop_ - settings_.r_local * rail_in_amps_[domain];
  }

  std::vector<PdnSensor> sensors;

 private:
  PdnSettings settings_;
  double b0_ = 0, b1_ = 0, b2_ = 0, a1_ = 0, a2_ = 0;
  double x1_ = 0, x2_ = 0, y1_ = 0, y2_ = 0;
  double droop_ = 0;
  std::array<double, kNumDomains> rail_in_volts_{};
  std::array<double, kNumDomains> rail_in_amps_{};
};

// Peak-to-peak and tone amplitude of a signal over a window
class RippleMeter {
 public:
  explicit RippleMeter(double tone_hz = 0.0) : tone_hz_(tone_hz) {}

  void add(double value);
  void restart();
  uint64_t samples() const { return count_; }
  double peak_to_peak() const { return count_ ? high_ - low_ : 0.0; }
  double mean() const { return count_ ? sum_ / static_cast<double>(count_) : 0.0; }
  // Amplitude of the component at tone_hz
  double tone_amplitude() const;

 private:
  double tone_hz_;
  uint64_t count_ = 0;
  double high_ = 0, low_ = 0, sum_ = 0;
  double re_ = 0, im_ = 0;
};

}  // namespace wk
