// Telemetry reference model
#include "telem_ref.h"

#include <algorithm>
#include <cmath>

namespace wk {

namespace {

constexpr uint64_t kPeriod = 4000;
constexpr uint64_t kResultDelay = 40;
constexpr int kWindowSettings = 32;
constexpr uint64_t kAverageMask = (1ull << 46) - 1;

// Reset values of the region
constexpr uint8_t kWeightReset = 1;
constexpr uint8_t kWindowReset[3] = {0, 20, 0};
constexpr uint16_t kTripTempReset = 1023;

// Coefficients from the window rule, worked out in double precision
std::array<WindowCoef, kWindowSettings> build_coefs() {
  std::array<WindowCoef, kWindowSettings> table{};
  for (int w = 0; w < kWindowSettings; ++w) {
    const double a = -std::expm1(-1.0 / window_periods(w));
    uint32_t shift = 0;
    while (a * std::ldexp(1.0, 16 + shift) < 32768.0) ++shift;
    table[w] = {static_cast<uint32_t>(std::lround(a * std::ldexp(1.0, 16 + shift))), shift};
  }
  return table;
}

}  // namespace

double window_periods(int setting) { return 100.0 * std::pow(64000.0, setting / 31.0); }

WindowCoef window_coef(int setting) {
  static const std::array<WindowCoef, kWindowSettings> table = build_coefs();
  return table[setting & (kWindowSettings - 1)];
}

TelemRef::TelemRef() { reset(); }

void TelemRef::reset() {
  weight_shadow_.fill(kWeightReset);
  weight_active_.fill(kWeightReset);
  for (int k = 0; k < kAverages; ++k) window_shadow_[k] = window_active_[k] = kWindowReset[k];
  therm_enable_ = 0;
  trip_temp_ = kTripTempReset;
  hyst_ = 0;
  current_.assign(kNumCores, 0);
  sum_.fill(0);
  closed_.fill(0);
  result_pending_ = false;
  result_edge_ = 0;
  domain_energy_.fill(0);
  period_energy_ = period_current_ = 0;
  energy_ = 0;
  energy_high_copy_ = 0;
  average_.fill(0);
  periods_ = 0;
  last_close_ = 0;
  hot_ = 0;
  trip_ = false;
  thermal_event_ = false;
  thermal_data_ = 0;
}

void TelemRef::edge(const PortSample& s, const TelemEdge& in) {
  const uint64_t phase = in.cycle % kPeriod;

  // Temperature flags, then the trip with the synchronized pin
  uint8_t hot = 0;
  for (int d = 0; d < kNumDomains; ++d) {
    if (!((therm_enable_ >> d) & 1)) continue;
    const uint32_t t = s.domain_temp[d] & 0x3FF;
    bool flag = (hot_ >> d) & 1;
    if (!flag && t >= trip_temp_) flag = true;
    else if (flag && t + hyst_ < trip_temp_) flag = false;
    if (flag) hot |= static_cast<uint8_t>(1u << d);
  }
  const bool trip = hot != 0 || in.sync_pin;
  thermal_event_ = hot != hot_ || trip != trip_;
  hot_ = hot;
  trip_ = trip;
  thermal_data_ = static_cast<uint16_t>(hot_ | (trip_ ? 0x100 : 0));

  // Estimate of the counts sampled at this edge, with the weights before any apply
  for (int c = 0; c < kNumCores; ++c) {
    uint32_t estimate = 0;
    for (int k = 0; k < 4; ++k) estimate += ((s.core_events[c] >> (2 * k)) & 3u) * weight_active_[k];
    current_[c] = static_cast<uint16_t>(estimate);
    sum_[domain_of_core(c)] += estimate;
  }

  // The period's counts end with cycle S - 2
  if (phase == kPeriod - 3) {
    closed_ = sum_;
    sum_.fill(0);
  }

  // Close the period at the strobe edge with the scales of the strobe cycle
  if (phase == kPeriod - 1) {
    uint64_t energy = 0, raw = 0;
    for (int d = 0; d < kNumDomains; ++d) {
      energy += static_cast<uint64_t>(closed_[d]) * in.scale[d] / 4096;
      raw += closed_[d];
      next_domain_[d] = closed_[d];
    }
    next_energy_ = static_cast<uint32_t>(energy);
    next_current_ = static_cast<uint32_t>(raw / 16);
    result_pending_ = true;
    result_edge_ = in.cycle + kResultDelay;
  }

  // Results, with the windows in force after the apply at the strobe edge
  if (result_pending_ && in.cycle == result_edge_) {
    result_pending_ = false;
    domain_energy_ = next_domain_;
    period_energy_ = next_energy_;
    period_current_ = next_current_;
    energy_ += next_energy_;
    const uint32_t input[kAverages] = {next_energy_, next_energy_, next_current_};
    for (int k = 0; k < kAverages; ++k) {
      const WindowCoef coef = window_coef(window_active_[k]);
      const int64_t target = static_cast<int64_t>(input[k]) << 16;
      const int64_t y = static_cast<int64_t>(average_[k]);
      const uint64_t gap = static_cast<uint64_t>(target >= y ? target - y : y - target);
      const unsigned __int128 product = static_cast<unsigned __int128>(gap) * coef.mantissa;
      const uint64_t delta = static_cast<uint64_t>(product >> (16 + coef.shift));
      average_[k] = (target >= y ? average_[k] + delta : average_[k] - delta) & kAverageMask;
    }
    ++periods_;
    last_close_ = in.cycle;
  }
}

void TelemRef::apply() {
  weight_active_ = weight_shadow_;
  window_active_ = window_shadow_;
}

bool TelemRef::read(uint16_t offset, uint32_t* value) const {
  if (offset >= 0x100 && offset < 0x100 + 4 * kNumDomains && (offset & 3) == 0) {
    *value = domain_energy_[(offset - 0x100) / 4] & 0x7FFFFF;
    return true;
  }
  switch (offset) {
    case 0x000:
      *value = weight_shadow_[0] | (weight_shadow_[1] << 4) | (weight_shadow_[2] << 8) | (weight_shadow_[3] << 12);
      return true;
    case 0x004:
      *value = window_shadow_[0] | (window_shadow_[1] << 8) | (static_cast<uint32_t>(window_shadow_[2]) << 16);
      return true;
    case 0x008: *value = therm_enable_; return true;
    case 0x00C: *value = trip_temp_ | (static_cast<uint32_t>(hyst_) << 16); return true;
    case 0x010: *value = hot_ | (trip_ ? 0x100u : 0u); return true;
    case 0x014: *value = periods_; return true;
    case 0x018: *value = static_cast<uint32_t>(energy_); return true;
    case 0x01C: *value = energy_high_copy_; return true;
    case 0x020: *value = period_energy_; return true;
    case 0x024: *value = period_current_; return true;
    case 0x028: *value = average(0); return true;
    case 0x02C: *value = average(1); return true;
    case 0x030: *value = average(2); return true;
  }
  return false;
}

bool TelemRef::writable(uint16_t offset) const { return offset <= 0x00C; }

void TelemRef::write(uint16_t offset, uint32_t data) {
  switch (offset) {
    case 0x000:
      for (int k = 0; k < 4; ++k) weight_shadow_[k] = static_cast<uint8_t>((data >> (4 * k)) & 0xF);
      break;
    case 0x004:
      for (int k = 0; k < kAverages; ++k) window_shadow_[k] = static_cast<uint8_t>((data >> (8 * k)) & 0x1F);
      break;
    case 0x008: therm_enable_ = static_cast<uint8_t>(data & 0xFF); break;
    case 0x00C:
      trip_temp_ = static_cast<uint16_t>(data & 0x3FF);
      hyst_ = static_cast<uint16_t>((data >> 16) & 0x3FF);
      break;
  }
}

}  // namespace wk
