// Plant models: PDN, sensors, cores, regulators, clock generators
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <random>
#include <vector>

#include "ldo_plant.h"
#include "ports.h"

namespace wk {

struct VfPoint {
  uint8_t vid = 0;
  uint8_t ratio = 0;
  uint16_t power = 0;
  uint16_t scale = 0;
};

using VfTable = std::array<VfPoint, kNumLevels>;

// Lowest VID that supports a ratio under the table, -1 when every VID does
int vf_vid_needed(const VfTable& table, int ratio);
bool vf_supports(const VfTable& table, int vid, int ratio);

constexpr double kSenseBaseVolts = 0.5;
constexpr double kSenseLsbVolts = 0.78125e-3;
constexpr double kVidVolts = 5e-3;

int cores_in_domain(int domain);

// What happens to one accepted command
struct Inject {
  bool error = false;
  bool no_answer = false;
  bool apply = true;
  uint32_t late = 0;
};

// Regulator or clock-generator command responder for one domain
class Responder {
 public:
  enum class ReadyMode { Always, Random, Delay, Never };

  // Settings
  ReadyMode ready_mode = ReadyMode::Always;
  double ready_probability = 0.5;
  uint32_t ready_delay = 0;
  uint32_t step_cycles = 4;  // cycles per code step when slewing
  bool slew = true;          // false: jump after lock_delay
  uint32_t lock_delay = 8;
  uint32_t response_delay = 2;
  int floor_code = 0;        // never produces a code below this
  double error_probability = 0.0;

  // Physical code in force
  int value = 0;

  uint64_t accepted = 0;
  uint64_t answered = 0;
  uint64_t errors_sent = 0;
  uint64_t strays_sent = 0;

  void inject(const Inject& next) { injections_.push_back(next); }
  void stray(int code, bool error, uint32_t delay = 0) { strays_.push_back({code, error, delay}); }
  bool idle() const { return jobs_.empty() && strays_.empty(); }
  size_t pending() const { return jobs_.size(); }
  void clear_injections() { injections_.clear(); }

  void drive(std::mt19937_64& rng, bool cmd_valid, bool& ready, bool& rsp_valid, uint8_t& rsp_code,
             bool& rsp_error);
  void tick(std::mt19937_64& rng, bool cmd_valid, uint8_t cmd_code, bool ready_driven);

 private:
  struct Job {
    int code = 0;
    Inject inject;
    bool reached = false;
    uint32_t timer = 0;
    uint32_t wait = 0;
  };
  struct Stray {
    int code = 0;
    bool error = false;
    uint32_t delay = 0;
  };

  std::deque<Job> jobs_;
  std::deque<Inject> injections_;
  std::deque<Stray> strays_;
  uint32_t valid_cycles_ = 0;
  bool respond_now_ = false;
  bool stray_now_ = false;
  Stray stray_out_;
  bool ready_now_ = false;
};

// One sensor site: PDN of its home domain and the sensor front end
struct Site {
  int home = 0;
  double noise_codes = 0.0;
  double miss_probability = 0.0;
  int64_t miss_from = -1;
  int64_t miss_to = -1;
  int64_t stuck_from = -1;
  int64_t stuck_to = -1;
  int extra_droop_codes = 0;

  // Second-order PDN state
  double x1 = 0, x2 = 0, y1 = 0, y2 = 0;
  double droop_volts = 0;
  uint16_t last_code = 0;
};

class Plants {
 public:
  Plants();

  // PDN settings
  double f_res = 37.5e6;
  double q = 6.0;
  double r_ohms = 1.0e-3;

  // Core settings
  double amps_base = 0.2;
  double amps_per_ratio = 0.08;

  std::vector<Site> sites;
  std::vector<uint8_t> req_level;
  std::vector<bool> boost_req;
  std::vector<double> activity;
  std::array<Responder, kNumDomains> vr;
  std::array<Responder, kNumDomains> cg;
  std::array<uint16_t, kNumDomains> temp{};
  bool therm_trip = false;

  // Per-cycle domain current, amps
  std::array<double, kNumDomains> domain_amps{};

  // Core LDOs on the regulator rails
  LdoPlant ldo;

  // Rail VID and ratio in force during the cycle that the last edge ended
  std::vector<int> rail_during = std::vector<int>(kNumDomains);
  std::vector<int> ratio_during = std::vector<int>(kNumDomains);

  // Clock-generator stretch: cycles from the cycle in which o_clk_stretch rises
  // to the first stretched cycle, the same on the fall
  uint32_t stretch_latency = 0;
  std::array<uint64_t, kNumDomains> stretched_cycles{};
  // Stretch in force in a harness cycle; the record covers the last kStretchDepth cycles
  bool stretch_known(uint64_t cycle) const {
    return cycle < stretch_known_ && cycle + kStretchDepth >= stretch_known_;
  }
  bool stretched(int domain, uint64_t cycle) const {
    return stretch_known(cycle) && stretch_record_[domain][cycle % kStretchDepth] != 0;
  }

  void set_pdn(double f_res_hz, double q_value, double r);
  // Advance one site's PDN by a cycle with the given load current; returns the droop in volts
  double pdn_step(Site& site, double amps);
  void set_vf_floor(const VfTable& table);
  void set_domain(int domain, int vid, int ratio);
  double domain_volts(int domain) const { return vr[domain].value * kVidVolts; }

  // Fill the plant-driven inputs for the cycle about to be sampled
  void drive(std::mt19937_64& rng, PortSample& s, int64_t dut_cycle);
  // Observe the edge that ends the cycle in s
  void tick(std::mt19937_64& rng, const PortSample& s);

 private:
  double b0_ = 0, b1_ = 0, b2_ = 0, a1_ = 0, a2_ = 0;
  uint64_t lfsr_ = 0x9E3779B97F4A7C15ull;

  static constexpr uint64_t kStretchDepth = 1u << 16;
  std::vector<std::vector<uint8_t>> stretch_record_ =
      std::vector<std::vector<uint8_t>>(kNumDomains, std::vector<uint8_t>(kStretchDepth, 0));
  uint64_t stretch_known_ = 0;
};

}  // namespace wk
