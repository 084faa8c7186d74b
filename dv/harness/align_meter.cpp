// Stretch alignment with the supply minima
#include "align_meter.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "harness.h"

namespace wk {

namespace {

constexpr double kSampleHz = 400e6;

}  // namespace

AlignMeter::AlignMeter(Context& ctx, PdnLoop& loop, double tone_hz)
    : ctx_(ctx), loop_(loop), period_(kSampleHz / tone_hz) {
  ctx.after_edge.push_back([this](const PortSample& s) { edge(s.cycle); });
}

double AlignMeter::tolerance() const { return std::max(1.0, period_ / 16.0); }

void AlignMeter::start() {
  running_ = true;
  first_ = ctx_.cycle();
  anchored_.fill(false);
  for (Figures& f : figures_) f = Figures();
}

void AlignMeter::stop() { running_ = false; }

void AlignMeter::edge(uint64_t cycle) {
  for (int d = 0; d < kNumDomains; ++d) volts_[d][cycle % kDepth] = loop_.pdn.rail_volts(d);
  if (!running_) return;

  const uint64_t span = static_cast<uint64_t>(std::ceil(period_));
  for (int d = 0; d < kNumDomains; ++d) {
    // Anchor on the lowest cycle of the first whole period
    if (!anchored_[d]) {
      if (cycle < first_ + span) continue;
      uint64_t low = first_;
      for (uint64_t c = first_; c < first_ + span; ++c)
        if (volts_[d][c % kDepth] < volts_[d][low % kDepth]) low = c;
      next_centre_[d] = static_cast<double>(low) + period_;
      anchored_[d] = true;
      continue;
    }

    // Judge a period once the stretch record two periods past it is known
    const uint64_t from = static_cast<uint64_t>(std::llround(next_centre_[d] - period_ / 2.0));
    const uint64_t to = static_cast<uint64_t>(std::llround(next_centre_[d] + period_ / 2.0));
    if (cycle < to + 2 * span) continue;
    uint64_t low = from;
    for (uint64_t c = from; c < to; ++c)
      if (volts_[d][c % kDepth] < volts_[d][low % kDepth]) low = c;
    judge(d, low);
    next_centre_[d] = static_cast<double>(low) + period_;
  }
}

void AlignMeter::judge(int domain, uint64_t minimum) {
  Figures& f = figures_[domain];
  const Plants& plants = ctx_.plants;
  ++f.periods;
  if (!plants.stretch_known(minimum)) {
    ++f.unknown;
    return;
  }
  if (plants.stretched(domain, minimum)) ++f.covered;

  // Find the run of stretched cycles nearest the minimum
  const uint64_t span = static_cast<uint64_t>(std::ceil(period_));
  const uint64_t reach = 8 * span;
  const uint64_t scan_from = minimum > 2 * span ? minimum - 2 * span : 0;
  const uint64_t scan_to = minimum + 2 * span;
  bool found = false;
  uint64_t best_first = 0, best_last = 0, best_gap = 0;
  double best_offset = 0.0;
  uint64_t c = scan_from;
  while (c <= scan_to) {
    if (!plants.stretched(domain, c)) {
      ++c;
      continue;
    }
    uint64_t first = c, last = c;
    while (first > 0 && first + reach > minimum && plants.stretched(domain, first - 1)) --first;
    while (last < minimum + reach && plants.stretched(domain, last + 1)) ++last;
    const uint64_t gap = minimum < first ? first - minimum : minimum > last ? minimum - last : 0;
    const double offset = std::fabs((static_cast<double>(first) + static_cast<double>(last)) / 2.0 -
                                    static_cast<double>(minimum));
    if (!found || gap < best_gap || (gap == best_gap && offset < best_offset)) {
      found = true;
      best_first = first;
      best_last = last;
      best_gap = gap;
      best_offset = offset;
    }
    c = last + 1;
  }
  if (!found) {
    ++f.no_window;
    return;
  }

  // Distance of the window centre from the minimum
  const double distance =
      (static_cast<double>(best_first) + static_cast<double>(best_last)) / 2.0 - static_cast<double>(minimum);
  ++f.histogram[static_cast<int>(std::lround(2.0 * distance))];
  if (std::fabs(distance) <= tolerance()) ++f.within;
}

void AlignMeter::print(const char* label, uint32_t domains) const {
  for (int d = 0; d < kNumDomains; ++d) {
    if (!((domains >> d) & 1u)) continue;
    const Figures& f = figures_[d];
    ctx_.info("%s: domain %d, %llu minima, stretch in force at %.1f%%, centre within %.2f cycles at %.1f%%, "
              "no window %llu, record lost %llu",
              label, d, static_cast<unsigned long long>(f.periods), 100.0 * f.coverage(), tolerance(),
              100.0 * f.within_share(), static_cast<unsigned long long>(f.no_window),
              static_cast<unsigned long long>(f.unknown));
  }
}

std::string AlignMeter::histogram_text(uint32_t domains) const {
  std::map<int, uint64_t> total;
  for (int d = 0; d < kNumDomains; ++d) {
    if (!((domains >> d) & 1u)) continue;
    for (const auto& [key, count] : figures_[d].histogram) total[key] += count;
  }
  std::string text;
  char item[48];
  for (const auto& [key, count] : total) {
    std::snprintf(item, sizeof item, " %+.1f:%llu", key / 2.0, static_cast<unsigned long long>(count));
    text += item;
  }
  return text.empty() ? " (no windows)" : text;
}

// Runs of o_clk_stretch

StretchRuns::StretchRuns(Context& ctx) {
  ctx.after_edge.push_back([this](const PortSample& s) {
    if (!running_) return;
    for (int d = 0; d < kNumDomains; ++d) {
      Runs& r = runs_[d];
      const bool high = s.clk_stretch[d];
      ++r.cycles;
      r.high_cycles += high ? 1 : 0;

      // Skip a run already open at the start
      if (open_[d] < 0) {
        if (!high) open_[d] = 0;
        continue;
      }
      if (high) {
        ++open_[d];
      } else if (open_[d] > 0) {
        ++r.count;
        r.shortest = std::min(r.shortest, open_[d]);
        r.longest = std::max(r.longest, open_[d]);
        if (r.lengths.size() < 100000) r.lengths.push_back(open_[d]);
        open_[d] = 0;
      }
    }
  });
}

void StretchRuns::start() {
  running_ = true;
  open_.fill(-1);
  for (Runs& r : runs_) r = Runs();
}

}  // namespace wk
