// Package power-delivery network and sensor sites
#include "pdn.h"

#include <algorithm>
#include <cmath>
#include <complex>

#include "plants.h"

namespace wk {

namespace {

constexpr double kSampleHz = 400e6;

}  // namespace

Pdn::Pdn() : sensors(kNumSites) {
  for (int s = 0; s < kNumSites; ++s) sensors[s].home = s % kNumDomains;
  configure(settings_);
}

void Pdn::configure(const PdnSettings& settings) {
  settings_ = settings;
  const double w0 = 2.0 * M_PI * settings_.f_res;
  const double r = settings_.r_ohms;
  const double l = settings_.q * r / w0;
  const double c = 1.0 / (settings_.q * r * w0);

  // Bilinear transform prewarped to the resonance
  const double k = w0 / std::tan(w0 / (2.0 * kSampleHz));
  const double n0 = r, n1 = l;
  const double d0 = 1.0, d1 = r * c, d2 = l * c;
  const double a0 = d2 * k * k + d1 * k + d0;
  b0_ = (n1 * k + n0) / a0;
  b1_ = (2.0 * n0) / a0;
  b2_ = (n0 - n1 * k) / a0;
  a1_ = (2.0 * d0 - 2.0 * d2 * k * k) / a0;
  a2_ = (d2 * k * k - d1 * k + d0) / a0;
  clear_state();
}

double Pdn::impedance(double hz) const {
  const double w = 2.0 * M_PI * hz;
  const double w0 = 2.0 * M_PI * settings_.f_res;
  const double r = settings_.r_ohms;
  const double l = settings_.q * r / w0;
  const double c = 1.0 / (settings_.q * r * w0);
  const std::complex<double> s(0.0, w);
  return std::abs((r + s * l) / (l * c * s * s + r * c * s + 1.0));
}

void Pdn::clear_state() {
  x1_ = x2_ = y1_ = y2_ = 0.0;
  droop_ = 0.0;
}

double Pdn::step(double total_amps) {
  const double out = b0_ * total_amps + b1_ * x1_ + b2_ * x2_ - a1_ * y1_ - a2_ * y2_;
  x2_ = x1_;
  x1_ = total_amps;
  y2_ = y1_;
  y1_ = out;
  droop_ = out;
  return out;
}

void Pdn::sense(std::mt19937_64& rng, int64_t dut_cycle, const std::array<double, kNumDomains>& domain_volts,
                const std::array<double, kNumDomains>& domain_amps, std::vector<uint16_t>& code,
                std::vector<bool>& valid) {
  rail_in_volts_ = domain_volts;
  rail_in_amps_ = domain_amps;
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int i = 0; i < kNumSites; ++i) {
    PdnSensor& site = sensors[i];
    site.volts = domain_volts[site.home] - site.coupling * droop_ - settings_.r_local * domain_amps[site.home];

    // Quantize as the sensor does
    double value = (site.volts - kSenseBaseVolts) / kSenseLsbVolts - site.extra_droop_codes;
    if (settings_.noise_codes > 0.0) value += settings_.noise_codes * gauss(rng);
    const int rounded = std::clamp(static_cast<int>(std::lround(value)), 0, 1023);

    // Injected faults hold the code or drop the valid bit
    const bool stuck = dut_cycle >= site.stuck_from && dut_cycle < site.stuck_to;
    if (!stuck) site.code = static_cast<uint16_t>(rounded);
    code[i] = site.code;
    valid[i] = !(dut_cycle >= site.miss_from && dut_cycle < site.miss_to);
  }
}

// Ripple meter

void RippleMeter::restart() {
  count_ = 0;
  high_ = low_ = sum_ = 0.0;
  re_ = im_ = 0.0;
}

void RippleMeter::add(double value) {
  if (count_ == 0) {
    high_ = low_ = value;
  } else {
    high_ = std::max(high_, value);
    low_ = std::min(low_, value);
  }
  if (tone_hz_ > 0.0) {
    const double angle = 2.0 * M_PI * tone_hz_ * static_cast<double>(count_) / kSampleHz;
    re_ += value * std::cos(angle);
    im_ -= value * std::sin(angle);
  }
  sum_ += value;
  ++count_;
}

double RippleMeter::tone_amplitude() const {
  if (count_ == 0) return 0.0;
  return 2.0 * std::hypot(re_, im_) / static_cast<double>(count_);
}

}  // namespace wk
