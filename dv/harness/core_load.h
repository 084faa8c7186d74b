// Core activity model and its closed loop with the PDN
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "pdn.h"
#include "ports.h"

namespace wk {

class Context;

// A vector loop on every core: the work it offers alternates between a high
// and a low level at loop_hz. Throttle caps what a core can execute in the cycle
// it is seen (1, 0.6, 0.3 or 0.05 of full activity). Work that does not fit is
// kept as a backlog and executed in later cycles, up to backlog_cycles of
// full-activity work; beyond that the loop slips and the work is lost. With
// backlog_cycles at 0 every throttled share is lost.
struct CoreLoadSettings {
  double loop_hz = 37.5e6;   // 0 holds every core at the high level
  double high = 1.0;         // activity in the busy half of the loop
  double low = 0.3;          // activity in the quiet half
  double duty = 0.5;         // busy share of the loop period
  double spread_cycles = 0;  // largest random phase offset between cores
  double amps_idle = 0.1;    // per core, independent of activity
  double amps_full = 1.2;    // per core at activity 1 and ratio 0
  double amps_per_ratio = 0.03;
  double backlog_cycles = 8.0;
};

class CoreLoad {
 public:
  CoreLoad();

  void configure(const CoreLoadSettings& settings, uint64_t seed);
  const CoreLoadSettings& settings() const { return settings_; }

  // Throttle scale of each level
  static double throttle_scale(int level);

  // One cycle: demanded activity from the loop, delivered after the throttle in
  // force, event counts for i_core_events and current per domain
  void step(const std::vector<uint8_t>& throttle, const std::array<int, kNumDomains>& ratio,
            std::vector<uint8_t>& events, std::array<double, kNumDomains>& domain_amps);

  double total_amps() const { return total_amps_; }
  double demanded(int core) const { return demanded_[core]; }
  double delivered(int core) const { return delivered_[core]; }
  double backlog(int core) const { return backlog_[core]; }
  uint64_t cycles() const { return cycles_; }

 private:
  CoreLoadSettings settings_;
  std::vector<double> offset_;
  std::vector<std::array<double, 4>> residue_;
  std::vector<double> demanded_;
  std::vector<double> delivered_;
  std::vector<double> backlog_;
  double total_amps_ = 0.0;
  uint64_t cycles_ = 0;
};

// Totals over a measurement window
struct LoadTotals {
  double demanded = 0.0;
  double delivered = 0.0;
  uint64_t cycles = 0;
  std::array<uint64_t, 4> throttle_cycles{};  // core-cycles at each level
  double delivered_share() const { return demanded > 0.0 ? delivered / demanded : 0.0; }
};

// Binds the PDN and the cores to the harness: every cycle the cores see the
// throttle before the edge, their current drives the PDN, and the PDN sets
// the sensor codes and event counts the DUT samples at that edge.
class PdnLoop {
 public:
  PdnLoop(Context& ctx, const PdnSettings& pdn, const CoreLoadSettings& load);

  Pdn pdn;
  CoreLoad cores;
  bool running = true;  // false: sensors and events as the stock plants drive them

  // Measurement windows
  RippleMeter droop_meter;
  std::vector<RippleMeter> site_meters;
  LoadTotals totals;
  bool measuring = false;
  void start_window();

  // Extra work per cycle, after the edge
  std::function<void(const PortSample&)> on_edge;

 private:
  Context& ctx_;
};

}  // namespace wk
