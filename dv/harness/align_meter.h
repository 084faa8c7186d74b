// Stretch alignment with the supply minima
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "core_load.h"
#include "ports.h"

namespace wk {

class Context;

// Finds each resonance period's supply minimum of every domain in the PDN
// model and judges the clock generators' stretch in force around it. The
// window centre is the middle of the run of stretched cycles nearest the
// minimum, and its distance is centre less minimum, in cycles.
class AlignMeter {
 public:
  struct Figures {
    uint64_t periods = 0;
    uint64_t covered = 0;    // stretch in force at the minimum
    uint64_t within = 0;     // window centre within the tolerance of the minimum
    uint64_t no_window = 0;  // no stretched cycle within two periods of the minimum
    uint64_t unknown = 0;    // stretch record no longer held for the minimum
    std::map<int, uint64_t> histogram;  // distance in half cycles
    double coverage() const { return periods ? static_cast<double>(covered) / periods : 0.0; }
    double within_share() const { return periods ? static_cast<double>(within) / periods : 0.0; }
  };

  AlignMeter(Context& ctx, PdnLoop& loop, double tone_hz);

  double period() const { return period_; }
  double tolerance() const;

  // Count the periods whose minimum falls between start and stop
  void start();
  void stop();
  bool running() const { return running_; }

  const Figures& figures(int domain) const { return figures_[domain]; }
  void print(const char* label, uint32_t domains) const;
  // Histogram of the domains in `domains`, one line
  std::string histogram_text(uint32_t domains) const;

 private:
  void edge(uint64_t cycle);
  void judge(int domain, uint64_t minimum);

  static constexpr uint64_t kDepth = 1u << 16;

  Context& ctx_;
  PdnLoop& loop_;
  double period_;
  bool running_ = false;
  uint64_t first_ = 0;
  std::array<double, kNumDomains> next_centre_{};
  std::array<bool, kNumDomains> anchored_{};
  std::vector<std::vector<double>> volts_ =
      std::vector<std::vector<double>>(kNumDomains, std::vector<double>(kDepth, 0.0));
  std::array<Figures, kNumDomains> figures_;
};

// Runs of o_clk_stretch per domain: count, length and the start of each run
class StretchRuns {
 public:
  explicit StretchRuns(Context& ctx);

  void start();
  void stop() { running_ = false; }

  struct Runs {
    uint64_t count = 0;
    uint64_t high_cycles = 0;
    uint64_t cycles = 0;
    int shortest = 1 << 30;
    int longest = 0;
    std::vector<int> lengths;
  };
  const Runs& runs(int domain) const { return runs_[domain]; }

 private:
  bool running_ = false;
  std::array<int, kNumDomains> open_{};
  std::array<Runs, kNumDomains> runs_;
};

}  // namespace wk
