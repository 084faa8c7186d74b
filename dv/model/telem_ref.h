// Telemetry reference model
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "ports.h"

namespace wk {

// Window coefficient of the running averages
struct WindowCoef {
  uint32_t mantissa;
  uint32_t shift;
};

WindowCoef window_coef(int setting);
// Window length in periods of 10 us
double window_periods(int setting);

// Inputs of one rising edge besides the port sample
struct TelemEdge {
  uint64_t cycle = 0;        // timestamp of the cycle this edge ends
  bool sync_pin = false;     // synchronizer output in that cycle
  std::array<uint16_t, kNumDomains> scale{};  // ENERGY_SCALE at each domain's target, in that cycle
};

class TelemRef {
 public:
  TelemRef();

  void reset();
  void edge(const PortSample& s, const TelemEdge& in);
  void apply();
  // An ENERGY_LO read captures at this edge
  void latch_high() { energy_high_copy_ = static_cast<uint32_t>(energy_ >> 32); }

  // Registers of the region, by offset
  bool read(uint16_t offset, uint32_t* value) const;
  bool writable(uint16_t offset) const;
  void write(uint16_t offset, uint32_t data);

  // Estimate held after the last edge, as the damping unit sees it
  uint16_t core_current(int core) const { return current_[core]; }

  // Results of the last closed period
  uint64_t energy() const { return energy_; }
  uint32_t period_energy() const { return period_energy_; }
  uint32_t period_current() const { return period_current_; }
  uint32_t average(int which) const { return static_cast<uint32_t>(average_[which] >> 16); }
  uint32_t periods() const { return periods_; }
  uint32_t domain_energy(int d) const { return domain_energy_[d]; }
  uint64_t last_close() const { return last_close_; }

  // Thermal state after the last edge
  bool trip() const { return trip_; }
  uint8_t hot() const { return hot_; }
  // A thermal event is high in the cycle after this edge
  bool thermal_event() const { return thermal_event_; }
  uint16_t thermal_event_data() const { return thermal_data_; }

  // Active settings
  int window(int which) const { return window_active_[which]; }

 private:
  static constexpr int kAverages = 3;

  // Settings, shadow and active
  std::array<uint8_t, 4> weight_shadow_{}, weight_active_{};
  std::array<uint8_t, kAverages> window_shadow_{}, window_active_{};
  uint8_t therm_enable_ = 0;
  uint16_t trip_temp_ = 0;
  uint16_t hyst_ = 0;

  // Per-cycle estimate and period sums
  std::vector<uint16_t> current_;
  std::array<uint32_t, kNumDomains> sum_{};
  std::array<uint32_t, kNumDomains> closed_{};

  // Period results waiting for their edge
  bool result_pending_ = false;
  uint64_t result_edge_ = 0;
  std::array<uint32_t, kNumDomains> next_domain_{};
  uint32_t next_energy_ = 0;
  uint32_t next_current_ = 0;

  // Period results
  std::array<uint32_t, kNumDomains> domain_energy_{};
  uint32_t period_energy_ = 0;
  uint32_t period_current_ = 0;
  uint64_t energy_ = 0;
  uint32_t energy_high_copy_ = 0;
  std::array<uint64_t, kAverages> average_{};
  uint32_t periods_ = 0;
  uint64_t last_close_ = 0;

  // Temperature and trip
  uint8_t hot_ = 0;
  bool trip_ = false;
  bool thermal_event_ = false;
  uint16_t thermal_data_ = 0;
};

}  // namespace wk
