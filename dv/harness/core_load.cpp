// Core activity model and its closed loop with the PDN
#include "core_load.h"

#include <algorithm>
#include <cmath>
#include <random>

#include "harness.h"

namespace wk {

namespace {

constexpr double kSampleHz = 400e6;
constexpr int kClasses = 4;
constexpr int kCountMax = 3;

}  // namespace

CoreLoad::CoreLoad()
    : offset_(kNumCores, 0.0), residue_(kNumCores), demanded_(kNumCores, 0.0), delivered_(kNumCores, 0.0),
      backlog_(kNumCores, 0.0) {
  for (auto& r : residue_) r.fill(0.0);
}

void CoreLoad::configure(const CoreLoadSettings& settings, uint64_t seed) {
  settings_ = settings;
  std::mt19937_64 rng(seed ^ 0xC0AEull);
  std::uniform_real_distribution<double> spread(0.0, std::max(0.0, settings_.spread_cycles));
  for (int c = 0; c < kNumCores; ++c) {
    offset_[c] = settings_.spread_cycles > 0.0 ? spread(rng) : 0.0;
    backlog_[c] = 0.0;
    // Stagger the quantizer residues so that classes do not step together
    for (int k = 0; k < kClasses; ++k) residue_[c][k] = 0.25 * k;
  }
  cycles_ = 0;
}

double CoreLoad::throttle_scale(int level) {
  static const double kScale[4] = {1.0, 0.6, 0.3, 0.05};
  return kScale[level & 3];
}

void CoreLoad::step(const std::vector<uint8_t>& throttle, const std::array<int, kNumDomains>& ratio,
                    std::vector<uint8_t>& events, std::array<double, kNumDomains>& domain_amps) {
  domain_amps.fill(0.0);
  total_amps_ = 0.0;
  for (int c = 0; c < kNumCores; ++c) {
    // Position in the loop period
    double want = settings_.high;
    if (settings_.loop_hz > 0.0) {
      const double period = kSampleHz / settings_.loop_hz;
      const double phase = std::fmod(static_cast<double>(cycles_) + offset_[c], period) / period;
      want = phase < settings_.duty ? settings_.high : settings_.low;
    }
    demanded_[c] = want;

    // Execute what the throttle allows, oldest work first
    const double capacity = throttle_scale(throttle[c]);
    const double offered = backlog_[c] + want;
    const double got = std::min(offered, capacity);
    backlog_[c] = std::min(offered - got, std::max(0.0, settings_.backlog_cycles));

    // Quantize the delivered activity into event counts, carrying the residue
    uint8_t word = 0;
    int total = 0;
    for (int k = 0; k < kClasses; ++k) {
      double& r = residue_[c][k];
      r += got * kCountMax;
      const int count = std::clamp(static_cast<int>(std::floor(r)), 0, kCountMax);
      r -= count;
      total += count;
      word |= static_cast<uint8_t>(count << (2 * k));
    }
    events[c] = word;
    delivered_[c] = static_cast<double>(total) / (kClasses * kCountMax);

    // Current follows the counted activity
    const int d = c * kNumDomains / kNumCores;
    const double amps =
        settings_.amps_idle + delivered_[c] * (settings_.amps_full + settings_.amps_per_ratio * ratio[d]);
    domain_amps[d] += amps;
    total_amps_ += amps;
  }
  ++cycles_;
}

// Closed loop

PdnLoop::PdnLoop(Context& ctx, const PdnSettings& pdn_settings, const CoreLoadSettings& load)
    : droop_meter(load.loop_hz), site_meters(kNumSites, RippleMeter(load.loop_hz)), ctx_(ctx) {
  pdn.configure(pdn_settings);
  cores.configure(load, ctx.opt.seed);
  for (int s = 0; s < kNumSites; ++s) pdn.sensors[s].home = ctx.plants.sites[s].home;

  ctx.before_edge.push_back([this](PortSample& s) {
    if (!running) return;
    std::array<int, kNumDomains> ratio{};
    std::array<double, kNumDomains> volts{};
    for (int d = 0; d < kNumDomains; ++d) {
      ratio[d] = ctx_.plants.cg[d].value;
      volts[d] = ctx_.plants.domain_volts(d);
    }
    std::array<double, kNumDomains> amps{};
    cores.step(s.core_throttle, ratio, s.core_events, amps);
    pdn.step(cores.total_amps());
    const int64_t dut_cycle = s.rst_n ? ctx_.mirror.dut_cycle + 1 : -1;
    pdn.sense(ctx_.rng, dut_cycle, volts, amps, s.sense_code, s.sense_valid);

    if (measuring) {
      droop_meter.add(pdn.droop());
      for (int i = 0; i < kNumSites; ++i) site_meters[i].add(pdn.sensors[i].volts);
      for (int c = 0; c < kNumCores; ++c) {
        totals.demanded += cores.demanded(c);
        totals.delivered += cores.delivered(c);
        ++totals.throttle_cycles[s.core_throttle[c] & 3];
      }
      ++totals.cycles;
    }
  });
  ctx.after_edge.push_back([this](const PortSample& s) {
    if (on_edge) on_edge(s);
  });
}

void PdnLoop::start_window() {
  droop_meter.restart();
  for (RippleMeter& m : site_meters) m.restart();
  totals = LoadTotals();
  measuring = true;
}

}  // namespace wk
