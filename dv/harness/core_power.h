// Core activity and load for the power scenarios
#pragma once

#include <array>
#include <cmath>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "alloc_ref.h"
#include "scenario_util.h"

namespace wk {

constexpr int kNumEventClasses = 4;

// Turns a load level per core into activity counts on i_core_events, in closed
// loop with the block: a core runs slower at a lower clock ratio, does less
// while throttled, and scales its work down when its grant is below the power
// of the level its domain's clock runs at, as during a ramp down.
class CorePower {
 public:
  CorePower();

  // Work offered by each core, 0 to 1
  std::vector<double> load;

  // Mean count per cycle of each class at full load and full speed, at most 3
  std::array<double, kNumEventClasses> full_counts = {3.0, 2.0, 1.0, 0.5};

  // Closed-loop terms, each can be turned off by a scenario
  bool follow_ratio = true;
  bool follow_grant = true;
  bool follow_throttle = true;

  // Relative spread of the per-cycle counts (0: a smooth sigma-delta stream)
  double jitter = 0.1;

  void set_load(double value);
  void set_load(int core, double value) { load[core] = value; }

  // Hooks the model into the context; the hook lives as long as this object
  void attach(Context& ctx);

  // Share of the offered work a core ran in the last cycle
  double running(int core) const { return running_[core]; }
  // Share a core's last grant allows at its present level, 1 when it covers it
  double grant_share(int core) const { return grant_share_[core]; }
  // Events of one class driven since the last clear
  uint64_t events(int core, int event_class) const { return counts_[core][event_class]; }
  uint64_t cycles() const { return cycles_; }
  void clear_counts();

  // Drive one cycle's events from the sample's outputs and the plants
  void drive(Context& ctx, PortSample& s);

 private:
  std::vector<std::array<double, kNumEventClasses>> residue_;
  std::vector<std::array<uint64_t, kNumEventClasses>> counts_;
  std::vector<double> running_;
  std::vector<double> grant_share_;
  uint64_t cycles_ = 0;
  bool seeded_ = false;
};

// Register offsets of the telemetry and capping regions
constexpr uint16_t kTelemWeight = 0x6000;
constexpr uint16_t kTelemWindow = 0x6004;
constexpr uint16_t kThermCtrl = 0x6008;
constexpr uint16_t kThermLimit = 0x600C;
constexpr uint16_t kThermStatus = 0x6010;
constexpr uint16_t kTelemPeriods = 0x6014;
constexpr uint16_t kEnergyLo = 0x6018;
constexpr uint16_t kEnergyHi = 0x601C;
constexpr uint16_t kPeriodEnergy = 0x6020;
constexpr uint16_t kPeriodCurrent = 0x6024;
constexpr uint16_t kPowerShort = 0x6028;
constexpr uint16_t kPowerLong = 0x602C;
constexpr uint16_t kCurrentAvg = 0x6030;
inline uint16_t domain_energy_addr(int d) { return static_cast<uint16_t>(0x6100 + 4 * d); }
inline uint16_t cap_limit_addr(int j) { return static_cast<uint16_t>(0x7000 + 16 * j); }
inline uint16_t cap_kp_addr(int j) { return static_cast<uint16_t>(0x7004 + 16 * j); }
inline uint16_t cap_ki_addr(int j) { return static_cast<uint16_t>(0x7008 + 16 * j); }
inline uint16_t cap_output_addr(int j) { return static_cast<uint16_t>(0x700C + 16 * j); }
inline uint16_t cap_integral_addr(int j) { return static_cast<uint16_t>(0x7050 + 4 * j); }
constexpr uint16_t kCapEmergency = 0x7040;
constexpr uint16_t kCapStatus = 0x7044;
constexpr uint32_t kCapEnable = 1u << 31;
constexpr uint32_t kBudgetField = (1u << 22) - 1;

// Units of the power scenarios: the harness reads one power unit as 10 mW and
// one current unit as 100 mA
constexpr double kWattsPerUnit = 0.01;
constexpr double kAmpsPerUnit = 0.1;
inline uint32_t watts_to_units(double watts) { return static_cast<uint32_t>(std::lround(watts / kWattsPerUnit)); }
inline uint32_t amps_to_units(double amps) { return static_cast<uint32_t>(std::lround(amps / kAmpsPerUnit)); }

// Window setting nearest to a length in milliseconds
int window_setting(double ms);
// Cycles of one window
uint64_t window_cycles(int setting);

// Class weights and a VF table whose POWER matches what the core model draws
// at full load on each level
constexpr uint32_t kPowerWeights = 8 | (6 << 4) | (4 << 8) | (2 << 12);
VfTable power_table();

// Settings of a capping run
struct PowerSetup {
  double pl_short_w = 180.0;
  double pl_long_w = 0.0;   // 0: limiter off
  double cur_limit_a = 0.0;  // 0: limiter off
  int window_short = 0;
  int window_long = 20;
  int window_current = 0;
  uint32_t ceiling = 30000;
  uint32_t emergency = 5000;
  uint32_t kp = 0x400;
  int level = 7;
  uint32_t weights = kPowerWeights;
  VfTable table = power_table();
};

PowerSetup power_setup_from(Context& ctx);
// Table, weights, windows, limits and gains, then enable; returns after the apply, or with wait_apply clear
// as soon as the settings are written and committed
void power_bring_up(Context& ctx, const PowerSetup& setup, bool wait_apply = true);

// One reading of the averages, the budget and the grants
struct PowerSample {
  uint64_t cycle = 0;
  uint32_t power_short = 0;
  uint32_t power_long = 0;
  uint32_t current_avg = 0;
  uint32_t budget = 0;
  int binding = 0;
  std::array<uint32_t, kNumDomains> grants{};
};

// Reads the averages at a fixed interval, prints a line each time, and checks
// at every edge that the grants stay within the budget of their pass
class PowerMonitor {
 public:
  PowerMonitor(Context& ctx, const PowerSetup& setup);

  std::vector<PowerSample> samples;
  uint64_t grant_edges = 0;

  PowerSample sample();
  void run(uint64_t cycles, uint64_t interval);

 private:
  Context& ctx_;
  PowerSetup setup_;
};

const char* binding_name(int binding);

// Runs before * window on the present load with the short limiter off, enables the limiter at the next
// strobe, calls step in that cycle and runs after * window more, sampling reports times a window.
// Returns the cycle of the step.
uint64_t run_short_limit_step(Context& ctx, PowerMonitor& monitor, const PowerSetup& setup, double before,
                              double after, int reports, const std::function<void()>& step);

// Settling of the short-window average after a step, from the monitor's samples
struct Settling {
  double windows = 0.0;      // from the step to the last sample outside the band
  double peak_percent = 0.0;
  double final_units = 0.0;
  double final_percent = 0.0;
  bool inside_at_end = false;
};

Settling settling_of(const std::vector<PowerSample>& samples, uint64_t step_cycle, uint64_t window, double limit,
                     double band);

// Prints the settling line; with judge set, fails a run that ends outside the band or settles after the
// deadline
void report_settling(Context& ctx, const Settling& settled, double limit, double band, double deadline, bool judge);

// Every allocation pass against the reference allocation of its own inputs: the budget the capping model
// gives in the cycle the pass starts, the requests of that cycle, and the minimums, weights and quantum
// the scenario applied. The grants and boost acknowledges on the port are compared once the 1,000 cycles
// in which the pass's results must show have passed.
class PassCheck {
 public:
  explicit PassCheck(Context& ctx);

  // Settings in force; arm only after the strobe that applied them
  std::vector<uint16_t> min = std::vector<uint16_t>(kNumCores, 0);
  std::vector<uint8_t> weight = std::vector<uint8_t>(kNumCores, 1);
  uint16_t quantum = 0;
  bool armed = false;

  uint64_t passes = 0;
  uint64_t scaled = 0;
  uint64_t binding = 0;  // passes whose budget was below the sum of demands
  uint64_t boosts = 0;   // boosts admitted over every pass compared
  uint64_t mismatches = 0;
  AllocResult last;

 private:
  void edge(const PortSample& s);

  Context& ctx_;
  AllocInput input_;
  AllocResult expected_;
  int stage_ = 0;  // 0 idle, 1 inputs due, 2 result due
  int64_t compare_at_ = -1;
};

}  // namespace wk
