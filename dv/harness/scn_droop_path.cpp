// First-droop path scenarios
#include <algorithm>
#include <array>
#include <map>
#include <memory>

#include "ldo_util.h"
#include "log_util.h"
#include "phase_util.h"
#include "sense_cal.h"

namespace {

using namespace wk;

constexpr int kBootVid = 150;
constexpr int kBoundCycles = 5;

struct SiteSetup {
  int home = 0;
  uint8_t mask = 1;
  uint16_t thresh1 = 80;
  uint16_t thresh2 = 160;
  uint16_t hyst1 = 32;
  uint16_t hyst2 = 32;
  int offset = kCalOffset;
  uint32_t gain = kCalGain;
  bool enable = true;
};

void program_site(Context& ctx, int site, const SiteSetup& c) {
  ctx.write_ok(WK_PCU_SITE_CAL(site), (uint32_t(c.offset) & WK_PCU_SITE_CAL_OFFSET_MASK) |
                                          (c.gain << WK_PCU_SITE_CAL_GAIN_SHIFT));
  ctx.write_ok(WK_PCU_SITE_THRESH(site), c.thresh1 | (uint32_t(c.thresh2) << WK_PCU_SITE_THRESH2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_HYST(site), c.hyst1 | (uint32_t(c.hyst2) << WK_PCU_SITE_HYST2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_MASK(site), c.mask);
  ctx.write_ok(WK_PCU_SITE_CTRL(site),
               (c.enable ? WK_PCU_SITE_CTRL_ENABLE : 0) | (uint32_t(c.home) << WK_PCU_SITE_CTRL_HOME_SHIFT));
}

void program_times(Context& ctx, int esc, int hold) {
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, esc);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, hold);
}

// Sensor codes driven by the scenario in place of the PDN
struct Sensors {
  std::vector<uint16_t> code;
  std::vector<bool> valid;

  // Crossings whose throttle latency is being measured
  struct Crossing {
    int level;
    uint8_t domains;
    int64_t sampled = -1;
  };
  std::vector<Crossing> armed;
  std::vector<Crossing> open;
  std::map<int64_t, uint64_t> histogram;
  int64_t worst = 0;
  uint64_t late = 0;

  // Droop bypass of the regulating cores of a crossing's domains, timed against their throttle
  struct Bypass {
    int core;
    int64_t sampled;
    int64_t throttled = -1;
    int64_t bypassed = -1;
  };
  bool watch_ldo = false;
  int droop_level = 1;
  std::vector<Bypass> bypasses;
  std::map<int64_t, uint64_t> ldo_histogram;
  int64_t ldo_worst = 0;
  uint64_t ldo_apart = 0;

  // With --opt phase=1: a tone on every quiet site, the stretch latency of level-2 crossings, and the
  // stretched cycles with every throttle at 0, which only the predicted request can give
  double tone_codes = 0.0;
  double tone_hz = 0.0;
  int quiet = -1;
  uint64_t samples = 0;
  bool watch_stretch = false;
  std::vector<Crossing> stretch_open;
  std::map<int64_t, uint64_t> stretch_histogram;
  int64_t stretch_worst = 0;
  uint64_t stretch_late = 0;
  uint64_t predicted_cycles = 0;

  Sensors() : code(kNumSites, 320), valid(kNumSites, true) {}

  // A crossing on domains without cores has no throttle to time, so it is not armed
  void cross(int site, int new_code, int level, uint8_t domains) {
    code[site] = static_cast<uint16_t>(new_code);
    bool has_core = false;
    for (int core = 0; core < kNumCores; ++core) has_core |= ((domains >> domain_of_core(core)) & 1) != 0;
    if (has_core) armed.push_back({level, domains, -1});
  }

  bool reached(const PortSample& s, const Crossing& c) const {
    for (int core = 0; core < kNumCores; ++core)
      if (((c.domains >> domain_of_core(core)) & 1) && s.core_throttle[core] < c.level) return false;
    return true;
  }

  void before(PortSample& s) {
    for (int site = 0; site < kNumSites; ++site) {
      s.sense_code[site] = code[site];
      s.sense_valid[site] = valid[site];
      if (tone_codes > 0.0 && code[site] == quiet) {
        const double wave = tone_codes * std::sin(2.0 * M_PI * tone_hz * static_cast<double>(samples) / kClockHz);
        s.sense_code[site] = static_cast<uint16_t>(std::clamp<long>(std::lround(quiet + wave), 0, 1023));
      }
    }
    ++samples;
    for (Crossing& c : armed) {
      c.sampled = static_cast<int64_t>(s.cycle);
      open.push_back(c);
      if (watch_stretch && c.level == 2) stretch_open.push_back(c);
      if (!watch_ldo || c.level < droop_level) continue;
      for (int core = 0; core < kNumCores; ++core) {
        if (!((c.domains >> domain_of_core(core)) & 1) || !s.ldo_regulate[core]) continue;
        bool known = false;
        for (const Bypass& b : bypasses) known |= b.core == core && b.sampled == c.sampled;
        if (!known) bypasses.push_back({core, c.sampled});
      }
    }
    armed.clear();
  }

  void after(const PortSample& s) {
    if (watch_stretch) {
      for (size_t i = 0; i < stretch_open.size();) {
        const int64_t latency = static_cast<int64_t>(s.cycle) - stretch_open[i].sampled;
        bool stretched = true;
        for (int d = 0; d < kNumDomains; ++d)
          if (((stretch_open[i].domains >> d) & 1) && !s.clk_stretch[d]) stretched = false;
        if (latency > 0 && (stretched || latency > 3 * kBoundCycles)) {
          if (!stretched) ++stretch_late;
          stretch_histogram[stretched ? latency : -1] += 1;
          stretch_worst = std::max(stretch_worst, latency);
          stretch_open.erase(stretch_open.begin() + static_cast<long>(i));
        } else {
          ++i;
        }
      }
      bool quiet_throttle = open.empty() && armed.empty();
      for (int core = 0; core < kNumCores && quiet_throttle; ++core) quiet_throttle = s.core_throttle[core] == 0;
      for (int d = 0; d < kNumDomains && quiet_throttle; ++d) predicted_cycles += s.clk_stretch[d] ? 1 : 0;
    }
    for (size_t i = 0; i < open.size();) {
      const int64_t latency = static_cast<int64_t>(s.cycle) - open[i].sampled;
      if (latency > 0 && (reached(s, open[i]) || latency > 3 * kBoundCycles)) {
        if (!reached(s, open[i])) ++late;
        histogram[reached(s, open[i]) ? latency : -1] += 1;
        worst = std::max(worst, latency);
        open.erase(open.begin() + static_cast<long>(i));
      } else {
        ++i;
      }
    }

    // Latency counts the sampling edge, as the throttle's does
    for (size_t i = 0; i < bypasses.size();) {
      Bypass& b = bypasses[i];
      const int64_t cycle = static_cast<int64_t>(s.cycle);
      if (b.throttled < 0 && s.core_throttle[b.core] > 0) b.throttled = cycle;
      if (b.bypassed < 0 && !s.ldo_regulate[b.core]) b.bypassed = cycle;
      if ((b.throttled >= 0 && b.bypassed >= 0) || cycle - b.sampled > 3 * kBoundCycles) {
        const int64_t latency = b.bypassed < 0 ? -1 : b.bypassed - b.sampled;
        if (b.bypassed < 0 || b.bypassed != b.throttled) ++ldo_apart;
        ldo_histogram[latency] += 1;
        ldo_worst = std::max(ldo_worst, latency < 0 ? 3 * kBoundCycles + 1 : latency);
        bypasses.erase(bypasses.begin() + static_cast<long>(i));
      } else {
        ++i;
      }
    }
  }
};

std::shared_ptr<Sensors> attach_sensors(Context& ctx) {
  auto sensors = std::make_shared<Sensors>();
  ctx.before_edge.push_back([sensors](PortSample& s) { sensors->before(s); });
  ctx.after_edge.push_back([sensors](const PortSample& s) { sensors->after(s); });
  return sensors;
}

void report_latency(Context& ctx, const Sensors& sensors) {
  uint64_t total = 0;
  for (const auto& entry : sensors.histogram) total += entry.second;
  ctx.info("throttle latency over %llu crossings, in edges counting the sampling edge:",
           static_cast<unsigned long long>(total));
  for (const auto& entry : sensors.histogram) {
    if (entry.first < 0) {
      ctx.info("  not reached within %d edges: %llu", 3 * kBoundCycles,
               static_cast<unsigned long long>(entry.second));
    } else {
      ctx.info("  %lld edges: %llu", static_cast<long long>(entry.first),
               static_cast<unsigned long long>(entry.second));
    }
  }
  ctx.check(total > 0, "no crossing was measured");
  ctx.check(sensors.late == 0 && sensors.worst <= kBoundCycles,
            "throttle latency %lld edges exceeds the bound of %d (%llu crossings not reached)",
            static_cast<long long>(sensors.worst), kBoundCycles, static_cast<unsigned long long>(sensors.late));
}

void report_stretch_latency(Context& ctx, const Sensors& sensors) {
  uint64_t total = 0;
  for (const auto& entry : sensors.stretch_histogram) total += entry.second;
  ctx.info("stretch latency over %llu level-2 crossings, in edges counting the sampling edge:",
           static_cast<unsigned long long>(total));
  for (const auto& entry : sensors.stretch_histogram) {
    if (entry.first < 0) {
      ctx.info("  not stretched within %d edges: %llu", 3 * kBoundCycles, static_cast<unsigned long long>(entry.second));
    } else {
      ctx.info("  %lld edges: %llu", static_cast<long long>(entry.first), static_cast<unsigned long long>(entry.second));
    }
  }
  ctx.info("stretched domain cycles with every throttle at 0: %llu",
           static_cast<unsigned long long>(sensors.predicted_cycles));
  ctx.check(total > 0, "no level-2 crossing was measured");
  ctx.check(sensors.stretch_late == 0 && sensors.stretch_worst <= kBoundCycles,
            "stretch latency %lld edges exceeds the bound of %d (%llu crossings not stretched)",
            static_cast<long long>(sensors.stretch_worst), kBoundCycles,
            static_cast<unsigned long long>(sensors.stretch_late));
  ctx.check(sensors.predicted_cycles > 0, "no predicted stretch while the throttle was at 0");
}

void report_bypass_latency(Context& ctx, const Sensors& sensors) {
  uint64_t total = 0;
  for (const auto& entry : sensors.ldo_histogram) total += entry.second;
  ctx.info("droop bypass latency over %llu regulating core crossings, in edges counting the sampling edge:",
           static_cast<unsigned long long>(total));
  for (const auto& entry : sensors.ldo_histogram) {
    if (entry.first < 0) {
      ctx.info("  not in bypass within %d edges: %llu", 3 * kBoundCycles, static_cast<unsigned long long>(entry.second));
    } else {
      ctx.info("  %lld edges: %llu", static_cast<long long>(entry.first), static_cast<unsigned long long>(entry.second));
    }
  }
  ctx.info("worst droop bypass latency: %lld edges (bound %d)", static_cast<long long>(sensors.ldo_worst),
           kBoundCycles);
  ctx.check(total > 0, "no regulating core was measured through a crossing");
  ctx.check(sensors.ldo_apart == 0, "%llu core crossings reached bypass at another edge than the throttle",
            static_cast<unsigned long long>(sensors.ldo_apart));
  ctx.check(sensors.ldo_worst <= kBoundCycles, "droop bypass latency %lld edges exceeds the bound of %d",
            static_cast<long long>(sensors.ldo_worst), kBoundCycles);
}

// Every core of each masked domain at the level, every other core at 0
void expect_levels(Context& ctx, const std::array<int, kNumDomains>& level, const char* what) {
  const PortSample& s = ctx.last();
  for (int core = 0; core < kNumCores; ++core) {
    const int d = domain_of_core(core);
    if (s.core_throttle[core] != level[d]) {
      ctx.check(false, "%s: core %d throttle %d, expected %d", what, core, s.core_throttle[core], level[d]);
      break;
    }
  }
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.check(s.clk_stretch[d] == (level[d] >= 2), "%s: domain %d stretch %d with level %d", what, d,
              int(s.clk_stretch[d]), level[d]);
  }
}

std::array<int, kNumDomains> levels_from(uint8_t mask, int level) {
  std::array<int, kNumDomains> out{};
  for (int d = 0; d < kNumDomains; ++d) out[d] = ((mask >> d) & 1) ? level : 0;
  return out;
}

// Above every release point the scenarios program
int quiet_code() { return code_at_or_above(16 * kBootVid + 64); }

void common_setup(Context& ctx) {
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, kBootVid);
}

void check_model(Context& ctx, const char* stage) {
  ctx.info("%s: model errors %d", stage, ctx.model.errors());
}

// Level history of one domain taken from core throttles
struct LevelTrace {
  int domain = 0;
  int core = 0;
  int last = 0;
  std::vector<std::pair<uint64_t, int>> changes;
};

std::shared_ptr<LevelTrace> attach_trace(Context& ctx, int domain) {
  auto trace = std::make_shared<LevelTrace>();
  trace->domain = domain;
  for (int core = 0; core < kNumCores; ++core)
    if (domain_of_core(core) == domain) {
      trace->core = core;
      break;
    }
  ctx.after_edge.push_back([trace](const PortSample& s) {
    const int level = s.core_throttle[trace->core];
    if (level != trace->last) {
      trace->changes.push_back({s.cycle, level});
      trace->last = level;
    }
  });
  return trace;
}

int first_core_domain() { return domain_of_core(0); }

}  // namespace

WK_SCENARIO(droop_sites, "every site and both comparators reach the throttle of their masked domains", 400000) {
  common_setup(ctx);
  program_times(ctx, 0, 4);
  auto sensors = attach_sensors(ctx);
  const int quiet = quiet_code();
  const int64_t reference = 16 * kBootVid;

  // Program every site, some with two domains in their mask
  std::vector<SiteSetup> setup(kNumSites);
  for (int site = 0; site < kNumSites; ++site) {
    setup[site].home = site % kNumDomains;
    setup[site].mask = static_cast<uint8_t>(1u << (site % kNumDomains));
    if (site % 3 == 1) setup[site].mask |= static_cast<uint8_t>(1u << ((site + 3) % kNumDomains));
    sensors->code[site] = static_cast<uint16_t>(quiet);
    program_site(ctx, site, setup[site]);
  }
  ctx.step(16);
  expect_levels(ctx, levels_from(0, 0), "quiet");

  for (int site = 0; site < kNumSites; ++site) {
    const SiteSetup& c = setup[site];
    for (int comparator = 1; comparator <= 2; ++comparator) {
      const int64_t trip = reference - (comparator == 1 ? c.thresh1 : c.thresh2);
      const int code = code_below(trip);
      ctx.info("site %d comparator %d: code %d (calibrated %lld, trip point %lld), mask 0x%02x", site,
               comparator, code, static_cast<long long>(cal_of(code)), static_cast<long long>(trip), c.mask);
      sensors->cross(site, code, comparator, c.mask);
      ctx.step(8);
      expect_levels(ctx, levels_from(c.mask, comparator), "crossing");
      const uint32_t status = ctx.read(WK_PCU_SITE_STATUS(site));
      ctx.check(int(status & WK_PCU_SITE_STATUS_LEVEL_MASK) == comparator, "site %d SITE_STATUS level %u, expected %d",
                site, status & WK_PCU_SITE_STATUS_LEVEL_MASK, comparator);
      const uint32_t levels = ctx.read(WK_PCU_DROOP_LEVEL);
      for (int d = 0; d < kNumDomains; ++d) {
        const int expected = ((c.mask >> d) & 1) ? comparator : 0;
        ctx.check(int((levels >> (2 * d)) & 3) == expected, "DROOP_LEVEL domain %d reads %u, expected %d", d,
                  (levels >> (2 * d)) & 3, expected);
      }

      // Release through the hold time
      sensors->code[site] = static_cast<uint16_t>(quiet);
      ctx.step(24);
      expect_levels(ctx, levels_from(0, 0), "released");
    }
  }
  report_latency(ctx, *sensors);
  check_model(ctx, "droop_sites");
}

WK_SCENARIO(droop_hysteresis, "trip and release points of both comparators, measured by code sweeps", 400000) {
  common_setup(ctx);
  program_times(ctx, 0, 0);
  auto sensors = attach_sensors(ctx);
  const int quiet = quiet_code();
  const int64_t reference = 16 * kBootVid;
  const int home = 0;
  const uint8_t mask = 1u << first_core_domain();

  struct Case {
    int comparator;
    uint16_t thresh;
    uint16_t hyst;
    int offset;
    uint32_t gain;
  };
  const Case cases[] = {
      {1, 80, 40, kCalOffset, kCalGain},  {2, 160, 25, kCalOffset, kCalGain}, {1, 37, 0, kCalOffset, kCalGain},
      {2, 300, 4095, kCalOffset, kCalGain}, {1, 4095, 3, 1023, 0x1000},
  };

  for (const Case& t : cases) {
    SiteSetup c;
    c.home = home;
    c.mask = mask;
    c.offset = t.offset;
    c.gain = t.gain;
    // The other comparator trips only on negative samples, its trip point being 0
    c.thresh1 = t.comparator == 1 ? t.thresh : 4095;
    c.thresh2 = t.comparator == 2 ? t.thresh : 4095;
    c.hyst1 = t.comparator == 1 ? t.hyst : 0;
    c.hyst2 = t.comparator == 2 ? t.hyst : 0;
    const bool negative = t.offset > 0;
    sensors->code[0] = static_cast<uint16_t>(negative ? 1023 : quiet);
    program_site(ctx, 0, c);
    ctx.step(12);

    const int64_t trip = std::max<int64_t>(0, reference - t.thresh);
    const int64_t release = trip + t.hyst;

    // Sweep down until the throttle shows
    int code = sensors->code[0];
    int64_t tripped_at = -1;
    while (code > 0) {
      code -= 1;
      sensors->code[0] = static_cast<uint16_t>(code);
      ctx.step(8);
      if (ctx.last().core_throttle[0] >= t.comparator) {
        tripped_at = cal_of(code, t.offset, t.gain);
        break;
      }
    }
    // Sweep up until it releases
    int64_t released_at = -1;
    while (tripped_at >= 0 && code < 1023) {
      code += 1;
      sensors->code[0] = static_cast<uint16_t>(code);
      ctx.step(8);
      if (ctx.last().core_throttle[0] == 0) {
        released_at = cal_of(code, t.offset, t.gain);
        break;
      }
    }
    const int64_t expected_trip = cal_of(code_below(trip, t.offset, t.gain), t.offset, t.gain);
    const int64_t expected_release =
        release > cal_of(1023, t.offset, t.gain) ? -1 : cal_of(code_at_or_above(release, t.offset, t.gain), t.offset, t.gain);
    ctx.info("comparator %d thresh %u hyst %u: tripped at calibrated %lld (trip point %lld), released at %lld "
             "(release point %lld)",
             t.comparator, t.thresh, t.hyst, static_cast<long long>(tripped_at), static_cast<long long>(trip),
             static_cast<long long>(released_at), static_cast<long long>(release));
    ctx.check(tripped_at == expected_trip, "comparator %d tripped at %lld, expected the first sample below %lld (%lld)",
              t.comparator, static_cast<long long>(tripped_at), static_cast<long long>(trip),
              static_cast<long long>(expected_trip));
    ctx.check(released_at == expected_release, "comparator %d released at %lld, expected %lld", t.comparator,
              static_cast<long long>(released_at), static_cast<long long>(expected_release));

    // Inside the band the flag holds
    if (t.hyst > 2 && release <= cal_of(1023, t.offset, t.gain)) {
      sensors->code[0] = static_cast<uint16_t>(code_below(trip, t.offset, t.gain));
      ctx.step(8);
      sensors->code[0] = static_cast<uint16_t>(code_below(release, t.offset, t.gain));
      ctx.step(200);
      ctx.check(ctx.last().core_throttle[0] == t.comparator, "flag did not hold inside the hysteresis band");
    }
    sensors->code[0] = static_cast<uint16_t>(negative ? 1023 : quiet);
    ctx.step(12);
  }
  check_model(ctx, "droop_hysteresis");
}

WK_SCENARIO(droop_escalation, "hold, escalation and release timing of a domain", 400000) {
  common_setup(ctx);
  auto sensors = attach_sensors(ctx);
  const int quiet = quiet_code();
  const int64_t reference = 16 * kBootVid;
  const int domain = first_core_domain();
  SiteSetup c;
  c.home = domain;
  c.mask = static_cast<uint8_t>(1u << domain);
  const int level1 = code_below(reference - c.thresh1);
  const int level2 = code_below(reference - c.thresh2);
  sensors->code[0] = static_cast<uint16_t>(quiet);
  program_site(ctx, 0, c);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_DROOP_ESCALATE);
  auto trace = attach_trace(ctx, domain);

  auto intervals = [&](size_t from) {
    std::vector<std::pair<int64_t, int>> out;
    for (size_t i = from; i < trace->changes.size(); ++i) {
      const int64_t gap = i == 0 ? 0 : int64_t(trace->changes[i].first) - int64_t(trace->changes[i - 1].first);
      out.push_back({gap, trace->changes[i].second});
    }
    return out;
  };
  auto expect_steps = [&](size_t from, const std::vector<std::pair<int64_t, int>>& expected, const char* what) {
    const auto seen = intervals(from);
    std::string text;
    for (const auto& step : seen) text += " " + std::to_string(step.second) + "(+" + std::to_string(step.first) + ")";
    ctx.info("%s: level changes%s", what, text.c_str());
    ctx.check(seen.size() == expected.size(), "%s: %zu level changes, expected %zu", what, seen.size(), expected.size());
    for (size_t i = 0; i < std::min(seen.size(), expected.size()); ++i) {
      ctx.check(seen[i].second == expected[i].second, "%s: change %zu to level %d, expected %d", what, i,
                seen[i].second, expected[i].second);
      if (expected[i].first >= 0)
        ctx.check(seen[i].first == expected[i].first, "%s: change %zu after %lld cycles, expected %lld", what, i,
                  static_cast<long long>(seen[i].first), static_cast<long long>(expected[i].first));
    }
  };

  // Steady level 2 with escalation 20 and hold 20 must settle at 3
  program_times(ctx, 20, 20);
  ctx.step(8);
  size_t mark = trace->changes.size();
  sensors->code[0] = static_cast<uint16_t>(level2);
  ctx.step(3000);
  expect_steps(mark, {{-1, 2}, {20, 3}}, "steady level 2, escalation 20, hold 20");
  ctx.check(ctx.last().irq, "o_irq is low after escalation to level 3 with DROOP_ESCALATE enabled");
  ctx.check(ctx.read(WK_PCU_DROOP_ESC_STATUS) == (1u << domain), "DROOP_ESC_STATUS does not show the domain");
  ctx.check((ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_DROOP_ESCALATE) != 0, "IRQ_STATUS.DROOP_ESCALATE clear");

  // Input at level 1: release below the base, then escalate again from 1
  mark = trace->changes.size();
  sensors->code[0] = static_cast<uint16_t>(level1);
  ctx.step(200);
  expect_steps(mark, {{-1, 2}, {20, 1}, {20, 2}, {20, 3}}, "input falls to level 1");

  // Input at 0: one step per hold time
  mark = trace->changes.size();
  sensors->code[0] = static_cast<uint16_t>(quiet);
  ctx.step(200);
  expect_steps(mark, {{-1, 2}, {20, 1}, {20, 0}}, "input falls to 0");

  // Clear the status, then escalation off: a steady level 1 holds
  ctx.write_ok(WK_PCU_DROOP_ESC_STATUS, 0xFF);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DROOP_ESCALATE);
  ctx.step(2);
  ctx.check(!ctx.last().irq, "o_irq still high after the status was cleared");
  program_times(ctx, 0, 0);
  mark = trace->changes.size();
  sensors->code[0] = static_cast<uint16_t>(level1);
  ctx.step(1000);
  sensors->code[0] = static_cast<uint16_t>(quiet);
  ctx.step(20);
  expect_steps(mark, {{-1, 1}, {1000, 0}}, "escalation 0, hold 0");

  // Short escalation and long hold, with level 2 pulses shorter than the hold
  program_times(ctx, 5, 100);
  mark = trace->changes.size();
  for (int pulse = 0; pulse < 4; ++pulse) {
    sensors->code[0] = static_cast<uint16_t>(level2);
    ctx.step(3);
    sensors->code[0] = static_cast<uint16_t>(quiet);
    ctx.step(40);
  }
  ctx.step(400);
  ctx.info("pulsed level 2 with escalation 5 and hold 100: %zu level changes", trace->changes.size() - mark);
  ctx.check(trace->last == 0, "domain did not return to 0 after the pulses");
  check_model(ctx, "droop_escalation");
}

WK_SCENARIO(droop_conflict, "sites with overlapping masks resolve to the highest level", 400000) {
  if (kNumSites < 2) ctx.fail("droop_conflict needs at least two sites, this build has %d", kNumSites);
  common_setup(ctx);
  program_times(ctx, 0, 6);
  auto sensors = attach_sensors(ctx);
  const int quiet = quiet_code();
  const int64_t reference = 16 * kBootVid;
  const int64_t trip1 = reference - 80;
  const int64_t trip2 = reference - 160;

  SiteSetup a;
  a.home = 0;
  a.mask = 0x03;
  SiteSetup b;
  b.home = 1;
  b.mask = 0x06;
  for (int site = 0; site < kNumSites; ++site) sensors->code[site] = static_cast<uint16_t>(quiet);
  program_site(ctx, 0, a);
  program_site(ctx, 1, b);
  ctx.step(10);

  // Site 0 light, site 1 heavy: the shared domain takes heavy
  sensors->cross(0, code_below(trip1), 1, 0x01);
  sensors->cross(1, code_below(trip2), 2, 0x06);
  ctx.step(10);
  expect_levels(ctx, {1, 2, 2, 0, 0, 0, 0, 0}, "light and heavy");

  // Heavy site releases: the shared domain falls to light after the hold
  sensors->code[1] = static_cast<uint16_t>(quiet);
  ctx.step(30);
  expect_levels(ctx, {1, 1, 0, 0, 0, 0, 0, 0}, "heavy released");

  // Swap: site 0 heavy on top of a light domain
  sensors->cross(0, code_below(trip2), 2, 0x03);
  sensors->cross(1, code_below(trip1), 1, 0x06);
  ctx.step(10);
  expect_levels(ctx, {2, 2, 1, 0, 0, 0, 0, 0}, "swapped");
  sensors->code[0] = sensors->code[1] = static_cast<uint16_t>(quiet);
  ctx.step(40);
  expect_levels(ctx, {0, 0, 0, 0, 0, 0, 0, 0}, "both released");

  // Every site on one domain, each at its own level in turn
  const int shared = kNumDomains - 1;
  for (int site = 0; site < kNumSites; ++site) {
    SiteSetup c;
    c.home = site % kNumDomains;
    c.mask = static_cast<uint8_t>((1u << shared) | (1u << (site % kNumDomains)));
    program_site(ctx, site, c);
  }
  ctx.step(10);
  for (int round = 0; round < 40; ++round) {
    std::array<int, kNumDomains> expected{};
    int highest = 0;
    for (int site = 0; site < kNumSites; ++site) {
      const int level = static_cast<int>(ctx.rng() % 3);
      sensors->code[site] =
          static_cast<uint16_t>(level == 0 ? quiet : code_below(level == 1 ? trip1 : trip2));
      highest = std::max(highest, level);
    }
    ctx.step(8);
    for (int site = 0; site < kNumSites; ++site) {
      const int d = site % kNumDomains;
      const int level = sensors->code[site] == quiet ? 0 : (cal_of(sensors->code[site]) < trip2 ? 2 : 1);
      expected[d] = std::max(expected[d], level);
    }
    expected[shared] = std::max(expected[shared], highest);
    // Levels only fall through the hold, so check the rises only
    const PortSample& s = ctx.last();
    for (int core = 0; core < kNumCores; ++core)
      ctx.check(s.core_throttle[core] >= expected[domain_of_core(core)], "round %d: core %d throttle %d below %d",
                round, core, s.core_throttle[core], expected[domain_of_core(core)]);
    for (int site = 0; site < kNumSites; ++site) sensors->code[site] = static_cast<uint16_t>(quiet);
    ctx.step(40);
  }
  report_latency(ctx, *sensors);
  check_model(ctx, "droop_conflict");
}

WK_SCENARIO(droop_bound,
            "throttle latency of every crossing from a quiet supply, with a histogram; with --opt ldo=1 also the "
            "droop bypass latency of every regulating core; with --opt phase=1 a tone on every quiet site, every "
            "tracker locked first, and the stretch latency of every level-2 crossing",
            2000000) {
  common_setup(ctx);
  program_times(ctx, 0, 0);
  auto sensors = attach_sensors(ctx);

  // Running sequencers at the boot VID, so that the lanes can regulate and the trip points stay put
  const bool ldo = ctx.opt.get_int("ldo", 0) != 0;
  std::vector<int> regulating;
  if (ldo) {
    Bringup bringup;
    bringup.level = 2;
    for (int l = 0; l < kNumLevels; ++l) bringup.table[l].vid = static_cast<uint8_t>(kBootVid + 12 * (l - 2));
    LdoSetup setup;
    setup.droop_level = static_cast<int>(ctx.opt.get_int("droop_level", 1));
    ldo_bring_up(ctx, bringup, setup, mixed_trims(setup.headroom));
    // Empty domains keep the boot VID as their nominal VID, so it must match level 2 too
    common_setup(ctx);
    ctx.check(wait_domains_at(ctx, bringup.table, all_levels(2), 20000), "domains did not settle at level 2");
    ctx.step(2 * setup.switch_time + 8);
    for (int core = 0; core < kNumCores; ++core)
      if (ctx.last().ldo_regulate[core]) regulating.push_back(core);
    ctx.info("LDO control on, droop level %d: %zu of %d cores regulate", setup.droop_level, regulating.size(),
             kNumCores);
    ctx.check(!regulating.empty(), "no lane regulates");
    sensors->watch_ldo = true;
    sensors->droop_level = setup.droop_level;
  }
  // With --opt phase=1 the quiet code sits a tone's amplitude higher, so the tone's troughs stay quiet
  const bool phase = ctx.opt.get_int("phase", 0) != 0;
  const double tone_codes = ctx.opt.get_double("tone", 12.0);
  const int quiet = quiet_code() + (phase ? static_cast<int>(std::ceil(tone_codes)) + 1 : 0);
  const int64_t reference = 16 * kBootVid;
  std::vector<SiteSetup> setup(kNumSites);
  for (int site = 0; site < kNumSites; ++site) {
    setup[site].home = static_cast<int>(ctx.rng() % kNumDomains);
    setup[site].mask = static_cast<uint8_t>(ctx.rng() & 0xFF);
    if (setup[site].mask == 0) setup[site].mask = 1;
    setup[site].thresh1 = static_cast<uint16_t>(20 + ctx.rng() % 200);
    setup[site].thresh2 = static_cast<uint16_t>(setup[site].thresh1 + 10 + ctx.rng() % 200);
    setup[site].hyst1 = static_cast<uint16_t>(ctx.rng() % 64);
    setup[site].hyst2 = static_cast<uint16_t>(ctx.rng() % 64);
    sensors->code[site] = static_cast<uint16_t>(quiet);
    program_site(ctx, site, setup[site]);
  }
  ctx.step(10);

  // Flag the tone at every site and lock every tracker before the crossings
  if (phase) {
    sensors->tone_codes = tone_codes;
    sensors->tone_hz = kToneHz;
    sensors->quiet = quiet;
    sensors->watch_stretch = true;
    program_short_blocks(ctx);
    PhaseSetup phase_setup;
    phase_setup.lead = static_cast<uint32_t>(ctx.opt.get_int("lead", 0));
    phase_setup.width = static_cast<uint32_t>(ctx.opt.get_int("width", WK_PCU_STRETCH_WIDTH_RESET));
    enable_phase(ctx, phase_setup);
    std::vector<int64_t> locked_at;
    const bool locked = wait_phase_lock(ctx, phase_setup.sites, 60000, locked_at);
    ctx.info("phase prediction on: %.1f codes at %.2f MHz on every quiet site, lead %u, width %u, %s", tone_codes,
             kToneHz / 1e6, phase_setup.lead, phase_setup.width, locked ? "every tracker locked" : "not all locked");
    ctx.check(locked, "not every tracker locked before the crossings");
  }

  const int crossings = static_cast<int>(ctx.opt.get_int("crossings", 3000));
  for (int n = 0; n < crossings; ++n) {
    // One or more sites cross in the same cycle
    const int count = 1 + static_cast<int>(ctx.rng() % std::min(3, kNumSites));
    std::vector<int> order(kNumSites);
    for (int site = 0; site < kNumSites; ++site) order[site] = site;
    std::shuffle(order.begin(), order.end(), ctx.rng);
    for (int k = 0; k < count; ++k) {
      const int site = order[k];
      const int level = 1 + static_cast<int>(ctx.rng() % 2);
      const int64_t trip = reference - (level == 1 ? setup[site].thresh1 : setup[site].thresh2);
      int code = code_below(trip);
      code -= static_cast<int>(ctx.rng() % 4);
      if (level == 1) code = std::max(code, code_at_or_above(reference - setup[site].thresh2));
      sensors->cross(site, std::max(code, 0), level, setup[site].mask);
    }
    ctx.step(1 + ctx.rng() % 8);
    for (int site = 0; site < kNumSites; ++site) sensors->code[site] = static_cast<uint16_t>(quiet);
    // Let the crossing reach the outputs, then wait for every domain to fall back to 0
    ctx.step(2 * kBoundCycles);
    ctx.wait_until(
        [&]() {
          for (int core = 0; core < kNumCores; ++core)
            if (ctx.last().core_throttle[core] != 0) return false;
          return true;
        },
        200);
    if (ldo) {
      ctx.wait_until(
          [&]() {
            for (int core : regulating)
              if (!ctx.last().ldo_regulate[core]) return false;
            return true;
          },
          200);
    }
    ctx.step(1 + ctx.rng() % 3);
    if (n % 500 == 499) ctx.info("%d crossings, model errors %d", n + 1, ctx.model.errors());
  }
  report_latency(ctx, *sensors);
  if (ldo) {
    report_bypass_latency(ctx, *sensors);
    report_core_rule(ctx);
  }
  if (phase) {
    report_stretch_latency(ctx, *sensors);
    int locked = 0, running = 0;
    for (int site = 0; site < kNumSites; ++site) {
      const PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(site)));
      locked += status.locked ? 1 : 0;
      running += status.running ? 1 : 0;
    }
    ctx.info("trackers after the crossings: %d of %d locked, %d running", locked, kNumSites, running);
  }
  check_model(ctx, "droop_bound");
}

WK_SCENARIO(droop_during_ramp, "a droop during a voltage ramp trips against the lower of the two VIDs", 200000) {
  const VfTable table = standard_table();
  const int domain = first_core_domain();
  const uint8_t mask = static_cast<uint8_t>(1u << domain);
  auto sensors = attach_sensors(ctx);
  const int quiet = code_at_or_above(16 * table[kNumLevels - 1].vid + 64);
  for (int site = 0; site < kNumSites; ++site) sensors->code[site] = static_cast<uint16_t>(quiet);

  // Table, budget and sequencers, every domain at level 2
  program_vf(ctx, table);
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, table[0].vid);
  program_alloc(ctx, 1000000, 0, std::vector<uint16_t>(kNumCores, 0), std::vector<uint8_t>(kNumCores, 1));
  for (int d = 0; d < kNumDomains; ++d) set_domain_requests(ctx, d, 2);
  set_dvfs_enable(ctx, true);
  program_times(ctx, 0, 0);
  SiteSetup c;
  c.home = domain;
  c.mask = mask;
  c.thresh1 = 80;
  c.thresh2 = 4095;
  c.hyst1 = 0;
  c.hyst2 = 0;
  program_site(ctx, 0, c);
  std::vector<int> levels(kNumDomains, 2);
  ctx.check(wait_domains_at(ctx, table, levels, 20000), "domains did not settle at level 2");
  ctx.info("domains at level 2, nominal VID of domain %d is %d", domain, ctx.model.nominal_vid(domain));

  // Count regulator responses of the domain
  auto responses = std::make_shared<uint64_t>(0);
  ctx.after_edge.push_back([responses, domain](const PortSample& s) {
    if (s.vr_rsp_valid[domain]) ++*responses;
  });

  // Probe: a code between the two trip points must not trip, one below the lower must
  auto probe = [&](int low_vid, int high_vid, const char* what, int round) {
    const int64_t low_trip = 16 * low_vid - c.thresh1;
    const int64_t high_trip = 16 * high_vid - c.thresh1;
    const int between = code_at_or_above((low_trip + high_trip) / 2);
    const int below = code_below(low_trip - 8);
    const uint64_t answered = *responses;
    sensors->code[0] = static_cast<uint16_t>(between);
    ctx.step(8);
    const int quiet_level = ctx.last().core_throttle[0];
    sensors->cross(0, below, 1, mask);
    ctx.step(8);
    const int droop_level = ctx.last().core_throttle[0];
    sensors->code[0] = static_cast<uint16_t>(quiet);
    ctx.step(8);
    if (round % 16 == 0)
      ctx.info("%s probe %d: nominal %d, calibrated %lld gives throttle %d, %lld gives %d", what, round,
               ctx.model.nominal_vid(domain), static_cast<long long>(cal_of(between)), quiet_level,
               static_cast<long long>(cal_of(below)), droop_level);
    // A probe that spans the completion sees the reference move, so it is not judged
    if (*responses != answered) return;
    ctx.check(quiet_level == 0, "%s: sample %lld above the trip point of VID %d throttled", what,
              static_cast<long long>(cal_of(between)), low_vid);
    ctx.check(droop_level >= 1, "%s: sample %lld below the trip point of VID %d did not throttle", what,
              static_cast<long long>(cal_of(below)), low_vid);
  };

  // Ramp up from level 2 to 6 on a slow regulator
  ctx.plants.vr[domain].step_cycles = 40;
  set_domain_requests(ctx, domain, 6);
  ctx.check(ctx.wait_until([&]() { return bool(ctx.last().vr_cmd_valid[domain]); }, 9000),
            "no voltage command for the raise");
  const uint64_t before_up = *responses;
  int rounds = 0;
  while (*responses == before_up && rounds < 400) {
    probe(table[2].vid, table[6].vid, "rising ramp", rounds);
    ++rounds;
  }
  ctx.info("%d probes during the rising ramp", rounds);
  ctx.check(rounds >= 3, "the rising ramp ended after %d probes", rounds);
  ctx.wait_until([&]() { return *responses > before_up; }, 5000);
  ctx.step(8);

  // Reference at the new VID once the command completes
  const int64_t new_trip = 16 * table[6].vid - c.thresh1;
  sensors->cross(0, code_below(new_trip - 8), 1, mask);
  ctx.step(8);
  ctx.check(ctx.last().core_throttle[0] >= 1, "after the ramp a sample below the new trip point did not throttle");
  sensors->code[0] = static_cast<uint16_t>(quiet);
  ctx.step(8);

  // Ramp down to level 1: the reference drops when the voltage command is issued
  set_domain_requests(ctx, domain, 1);
  ctx.check(ctx.wait_until([&]() { return bool(ctx.last().vr_cmd_valid[domain]); }, 9000),
            "no voltage command for the fall");
  const uint64_t before_down = *responses;
  rounds = 0;
  while (*responses == before_down && rounds < 400) {
    probe(table[1].vid, table[6].vid, "falling ramp", rounds);
    ++rounds;
  }
  ctx.info("%d probes during the falling ramp", rounds);
  ctx.check(rounds >= 3, "the falling ramp ended after %d probes", rounds);
  ctx.wait_until([&]() { return *responses > before_down; }, 5000);
  ctx.step(20);
  check_model(ctx, "droop_during_ramp");
}

WK_SCENARIO(droop_vr_offered,
            "first droops while the domain's voltage command waits for ready, on a raise and on a lower", 400000) {
  const VfTable table = standard_table();
  const int domain = first_core_domain();
  const uint8_t mask = static_cast<uint8_t>(1u << domain);
  auto sensors = attach_sensors(ctx);
  const int quiet = code_at_or_above(16 * table[kNumLevels - 1].vid + 64);
  for (int site = 0; site < kNumSites; ++site) sensors->code[site] = static_cast<uint16_t>(quiet);
  Responder& regulator = ctx.plants.vr[domain];

  // Every domain at level 2, one site on the traced domain
  Bringup b;
  b.table = table;
  b.level = 2;
  bring_up(ctx, b);
  program_times(ctx, 0, 0);
  SiteSetup c;
  c.home = domain;
  c.mask = mask;
  c.hyst1 = 0;
  c.hyst2 = 0;
  program_site(ctx, 0, c);
  ctx.check(wait_domains_at(ctx, table, all_levels(2), 20000), "domains did not settle at level 2");
  const uint64_t vf_from = ctx.checks.vf_edges;
  const uint64_t cycle_from = ctx.cycle();

  // Count throttled edges of the domain while its voltage command is offered and not taken
  auto offered = std::make_shared<uint64_t>(0);
  ctx.after_edge.push_back([offered, domain](const PortSample& s) {
    if (s.vr_cmd_valid[domain] && !s.vr_cmd_ready[domain] && s.core_throttle[0] > 0) ++*offered;
  });

  // Cross comparator 1, then 2, then both at once, each time from a quiet supply
  auto cross_while_offered = [&](int low_vid, const char* what) {
    const int64_t trip1 = 16 * low_vid - c.thresh1;
    const int64_t trip2 = 16 * low_vid - c.thresh2;
    const int light = code_below(trip1);
    const int heavy = code_below(trip2);
    const uint64_t accepted = regulator.accepted;
    for (int round = 0; round < 6; ++round) {
      ctx.step(1 + ctx.rng() % 16);
      ctx.check(ctx.last().vr_cmd_valid[domain] && !ctx.last().vr_cmd_ready[domain],
                "%s round %d: the voltage command is not waiting for ready", what, round);
      ctx.check(ctx.model.nominal_vid(domain) == low_vid, "%s round %d: model nominal VID %d, expected %d", what,
                round, ctx.model.nominal_vid(domain), low_vid);
      if (round % 2 == 0) {
        sensors->cross(0, light, 1, mask);
        ctx.step(2 * kBoundCycles);
        expect_levels(ctx, levels_from(mask, 1), what);
        sensors->cross(0, heavy, 2, mask);
      } else {
        sensors->cross(0, heavy, 2, mask);
      }
      ctx.step(2 * kBoundCycles);
      expect_levels(ctx, levels_from(mask, 2), what);
      sensors->code[0] = static_cast<uint16_t>(quiet);
      ctx.step(8);
      expect_levels(ctx, levels_from(0, 0), what);
    }
    ctx.check(regulator.accepted == accepted, "%s: the regulator took the command while its ready was low", what);
    ctx.info("%s: 6 rounds against VID %d (trip points %lld and %lld), voltage command still offered", what, low_vid,
             static_cast<long long>(trip1), static_cast<long long>(trip2));
  };

  // Release ready and follow the command to its answer and the level to its end
  auto complete = [&](int level, const char* what) {
    const uint64_t answered = regulator.answered;
    const int commanded = ctx.last().vr_cmd_vid[domain];
    regulator.ready_mode = Responder::ReadyMode::Always;
    ctx.check(ctx.wait_until([&]() { return regulator.answered > answered; }, 5000), "%s: no answer after ready",
              what);
    ctx.step(2);
    const uint32_t state = domain_state(ctx, domain);
    ctx.check(state_field(state, WK_PCU_DOMAIN_STATE_VID_MASK, WK_PCU_DOMAIN_STATE_VID_SHIFT) == commanded &&
                  (state & WK_PCU_DOMAIN_STATE_VID_KNOWN) && !(state & WK_PCU_DOMAIN_STATE_FAULT),
              "%s: DOMAIN_STATE 0x%08x after the answer, expected VID %d known and no fault", what, state, commanded);
    std::vector<int> levels = all_levels(2);
    levels[domain] = level;
    ctx.check(wait_domains_at(ctx, table, levels, 20000), "%s: domain %d did not reach level %d", what, domain, level);
    ctx.info("%s: VID %d completed, domain at level %d, nominal VID %d", what, commanded, level,
             ctx.model.nominal_vid(domain));
  };

  // Raise from level 2 to 6: the voltage command comes first
  regulator.ready_mode = Responder::ReadyMode::Never;
  set_domain_requests(ctx, domain, 6);
  ctx.check(ctx.wait_until([&]() { return bool(ctx.last().vr_cmd_valid[domain]); }, 9000),
            "no voltage command for the raise");
  ctx.check(ctx.last().vr_cmd_vid[domain] == table[6].vid, "raise commands VID %d, expected %d",
            ctx.last().vr_cmd_vid[domain], table[6].vid);
  cross_while_offered(table[2].vid, "raise");
  complete(6, "raise");

  // Lower from level 6 to 1: the frequency command goes, then the voltage command waits
  regulator.ready_mode = Responder::ReadyMode::Never;
  set_domain_requests(ctx, domain, 1);
  ctx.check(ctx.wait_until([&]() { return bool(ctx.last().vr_cmd_valid[domain]); }, 9000),
            "no voltage command for the lower");
  ctx.check(ctx.plants.cg[domain].value == table[1].ratio, "the lower offers its voltage before ratio %d is in force",
            table[1].ratio);
  ctx.check(ctx.last().vr_cmd_vid[domain] == table[1].vid, "lower commands VID %d, expected %d",
            ctx.last().vr_cmd_vid[domain], table[1].vid);
  cross_while_offered(table[1].vid, "lower");
  complete(1, "lower");

  // The plant's frequency within its voltage at every edge since the settle
  const uint64_t edges = ctx.cycle() - cycle_from;
  ctx.info("frequency-voltage check ran at %llu of %llu edges with %llu violations, %llu throttled edges with the "
           "voltage command offered",
           static_cast<unsigned long long>(ctx.checks.vf_edges - vf_from), static_cast<unsigned long long>(edges),
           static_cast<unsigned long long>(ctx.checks.violations), static_cast<unsigned long long>(*offered));
  ctx.check(ctx.checks.vf_edges - vf_from == edges, "the frequency-voltage check skipped edges");
  ctx.check(*offered > 0, "no throttled edge with the voltage command offered");
  report_latency(ctx, *sensors);
  check_model(ctx, "droop_vr_offered");
}

WK_SCENARIO(droop_reset, "reset in mid-droop, and an APB access in the first cycle after it", 200000) {
  auto sensors = attach_sensors(ctx);
  const int quiet = quiet_code();
  const int64_t reference = 16 * kBootVid;
  const int heavy = code_below(reference - 160);
  for (int site = 0; site < kNumSites; ++site) sensors->code[site] = static_cast<uint16_t>(quiet);

  auto arm = [&]() {
    common_setup(ctx);
    program_times(ctx, 10, 50);
    ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_MASK);
    SiteSetup c;
    c.mask = 0xFF;
    program_site(ctx, 0, c);
    ctx.step(10);
    sensors->cross(0, heavy, 2, 0xFF);
    ctx.step(40);
    expect_levels(ctx, levels_from(0xFF, 3), "escalated before reset");
  };

  // Queue transfers while in reset, so the first setup phase is in cycle 0
  struct Seen {
    std::vector<ApbResult> results;
  };
  auto seen = std::make_shared<Seen>();
  auto queue = [&](bool write, uint16_t addr, uint32_t data) {
    ApbOp op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.done = [seen](const ApbResult& r) { seen->results.push_back(r); };
    ctx.apb.push(op);
  };

  struct Episode {
    int reset_cycles;
    bool cut_transfer;
  };
  const Episode episodes[] = {{3, false}, {1, false}, {2, true}, {5, false}};
  for (const Episode& e : episodes) {
    arm();
    seen->results.clear();
    if (e.cut_transfer) {
      queue(false, WK_PCU_DROOP_LEVEL, 0);
      ctx.wait_until([&]() { return ctx.apb.in_access(); }, 10);
    }
    ctx.hold_reset(true);
    ctx.step(static_cast<uint64_t>(e.reset_cycles));
    // Outputs show the reset from the sample after the first reset edge
    if (e.reset_cycles >= 2) {
      expect_levels(ctx, levels_from(0, 0), "in reset");
      ctx.check(!ctx.last().irq, "o_irq high in reset");
    }
    const size_t first = seen->results.size();
    queue(false, WK_PCU_ID, 0);
    queue(true, WK_PCU_SITE_MASK(0), 0x5);
    queue(false, WK_PCU_SITE_MASK(0), 0);
    queue(false, WK_PCU_DROOP_LEVEL, 0);
    ctx.hold_reset(false);
    ctx.wait_until([&]() { return !ctx.apb.busy(); }, 50);
    ctx.check(seen->results.size() == first + 4, "%zu of 4 transfers after reset completed",
              seen->results.size() - first);
    if (seen->results.size() == first + 4) {
      const ApbResult& id = seen->results[first];
      ctx.info("reset of %d cycles%s: first read completed in DUT cycle %lld with 0x%08x", e.reset_cycles,
               e.cut_transfer ? " cutting a read" : "", static_cast<long long>(id.dut_cycle), id.rdata);
      ctx.check(id.dut_cycle == 2, "first read after reset completed in DUT cycle %lld, expected 2 (setup in 0)",
                static_cast<long long>(id.dut_cycle));
      ctx.check(!id.error && id.rdata == WK_PCU_ID_VALUE, "ID read in the first cycle gave 0x%08x error %d",
                id.rdata, int(id.error));
      ctx.check(!seen->results[first + 1].error, "SITE_MASK write after reset returned PSLVERR");
      ctx.check(seen->results[first + 2].rdata == 0x5, "SITE_MASK read back 0x%08x", seen->results[first + 2].rdata);
      ctx.check(seen->results[first + 3].rdata == 0, "DROOP_LEVEL after reset reads 0x%08x",
                seen->results[first + 3].rdata);
    }
    if (e.cut_transfer) ctx.check(first == 1 && seen->results[0].aborted, "the cut read was not reported as aborted");

    // The sensor still reads a droop, but every site is disabled after reset
    ctx.step(20);
    expect_levels(ctx, levels_from(0, 0), "after reset");
    sensors->code[0] = static_cast<uint16_t>(quiet);
    ctx.step(4);
  }
  check_model(ctx, "droop_reset");
}

WK_SCENARIO(droop_random,
            "random droop traffic and register changes on running sequencers with random retargets, levels and the "
            "frequency-voltage invariant checked every cycle",
            5000000) {
  auto sensors = attach_sensors(ctx);
  const uint64_t length = static_cast<uint64_t>(ctx.opt.get_int("length", 150000));
  auto pick = [&](uint64_t n) { return static_cast<int>(ctx.rng() % n); };
  const int boot = 100 + pick(100);
  const VfTable table = standard_table();

  auto random_site = [&](int site) {
    SiteSetup c;
    c.home = pick(kNumDomains);
    c.mask = static_cast<uint8_t>(pick(256));
    c.thresh1 = static_cast<uint16_t>(10 + pick(300));
    c.thresh2 = static_cast<uint16_t>(10 + pick(400));
    c.hyst1 = static_cast<uint16_t>(pick(80));
    c.hyst2 = static_cast<uint16_t>(pick(80));
    c.offset = kCalOffset + pick(17) - 8;
    c.gain = kCalGain + pick(0x101) - 0x80;
    c.enable = pick(10) != 0;
    return c;
  };
  std::vector<int> home(kNumSites);
  for (int site = 0; site < kNumSites; ++site) {
    const SiteSetup c = random_site(site);
    home[site] = c.home;
    program_site(ctx, site, c);
  }
  program_times(ctx, pick(3) == 0 ? 0 : pick(60), pick(60));
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, pick(2) ? 0 : 4 + pick(40));
  ctx.write_ok(WK_PCU_FAULT_STUCK_LIMIT, pick(2) ? 0 : 8 + pick(60));
  ctx.write_ok(WK_PCU_FAULT_GOOD_LIMIT, pick(12));
  ctx.write_ok(WK_PCU_IRQ_ENABLE, pick(16));

  // Sequencers on the standard table with random timeouts, enabled once the table is applied
  Bringup bringup;
  bringup.table = table;
  bringup.level = pick(kNumLevels);
  bringup.enable = false;
  bringup.accept_timeout = 30 + pick(150);
  bringup.response_timeout = pick(4) == 0 ? 0 : 400 + pick(1500);
  bring_up(ctx, bringup);
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, boot);
  const int64_t reference = 16 * boot;

  // LDO lanes with random settings, inside what the plant needs: a dropout of 2 codes and a switch time of 4
  const bool ldo = ctx.opt.get_int("ldo", 0) != 0;
  constexpr int kPlantSwitch = 4;
  constexpr int kPlantDropout = 2;
  auto ldo_settings = [&]() {
    LdoSetup setup;
    setup.droop_level = pick(4);
    setup.headroom = kPlantDropout + pick(7);
    setup.switch_time = kPlantSwitch + pick(3) * pick(20);
    setup.vid_min = pick(2) ? 0 : table[0].vid - 30 + pick(40);
    return setup;
  };
  auto random_lane = [&](int core) { set_lane(ctx, core, pick(8) != 0, pick(3) ? 4 + pick(12) : pick(64)); };
  if (ldo) {
    const LdoSetup setup = ldo_settings();
    match_plant(ctx, setup, kPlantDropout);
    ctx.plants.ldo.switch_cycles = kPlantSwitch;
    ctx.plants.ldo.fault_sag = 0.5;
    for (int core = 0; core < kNumCores; ++core) random_lane(core);
    program_ldo(ctx, setup);
    ctx.info("LDO control on: droop level %d, headroom %d, switch %d, floor %d", setup.droop_level, setup.headroom,
             setup.switch_time, setup.vid_min);
  }

  // With --opt ldo_rail=1 the LDO rails droop: a package PDN of their own, driven by the cores' current, takes
  // each rail below its regulator's VID, and a regulating lane short of its setpoint plus the dropout raises its
  // fault pin in that cycle. The sensor codes stay the scenario's own.
  const bool ldo_rail = ldo && ctx.opt.get_int("ldo_rail", 0) != 0;
  std::shared_ptr<Pdn> rail_pdn;
  auto rail_watch = std::make_shared<RailWatch>();
  const uint64_t rail_dropout_from = ctx.plants.ldo.dropout_cycles;
  if (ldo_rail) {
    PdnSettings rail;
    rail.r_ohms = ctx.opt.get_double("rail_r", 0.15e-3 * 32.0 / kNumCores);
    rail_pdn = couple_ldo_rail_stock(ctx, rail);
    ctx.plants.ldo.fault_on_dropout = true;
    rail_watch->attach(ctx);
    ctx.info("LDO rails coupled to a package PDN of %.2f MHz, Q %.1f, %.4f mOhm; fault on dropout",
             rail.f_res / 1e6, rail.q, rail.r_ohms * 1e3);
  }

  // Regulators and clock generators that hesitate, slew slowly and sometimes answer late
  auto random_plant = [&](Responder& r, bool voltage) {
    const int kind = pick(4);
    r.ready_mode = kind == 1   ? Responder::ReadyMode::Random
                   : kind == 2 ? Responder::ReadyMode::Delay
                               : Responder::ReadyMode::Always;
    r.ready_probability = 0.05 + 0.01 * pick(90);
    r.ready_delay = static_cast<uint32_t>(pick(bringup.accept_timeout ? bringup.accept_timeout + 60 : 200));
    r.response_delay = static_cast<uint32_t>(1 + pick(20));
    if (voltage) {
      r.step_cycles = static_cast<uint32_t>(1 + pick(30));
    } else {
      r.lock_delay = static_cast<uint32_t>(2 + pick(60));
    }
    if (pick(8) == 0) {
      Inject late;
      late.late = static_cast<uint32_t>(200 + pick(2500));
      r.inject(late);
    } else if (pick(40) == 0) {
      Inject error;
      error.error = true;
      error.apply = pick(2) == 0;
      r.inject(error);
    }
  };
  for (int d = 0; d < kNumDomains; ++d) {
    random_plant(ctx.plants.vr[d], true);
    random_plant(ctx.plants.cg[d], false);
  }
  set_dvfs_enable(ctx, true);
  ctx.info("boot VID %d, timeouts %u and %u, first requested level %d", boot, bringup.accept_timeout,
           bringup.response_timeout, bringup.level);

  // Where droops land on the command ports, per domain with cores
  struct Landing {
    uint64_t offered = 0;   // regulator command valid, not taken
    uint64_t ramping = 0;   // regulator command taken, answer not yet given
    uint64_t clock = 0;     // clock command valid or unanswered
    uint64_t faulted = 0;   // domain in fault
    uint64_t timeouts = 0;  // faults entered without an error answer
    uint64_t timeouts_throttled = 0;
    uint64_t errors = 0;
  };
  auto landing = std::make_shared<Landing>();
  auto was_fault = std::make_shared<std::array<bool, kNumDomains>>();
  ctx.after_edge.push_back([landing, was_fault, &ctx](const PortSample& s) {
    for (int d = 0; d < kNumDomains; ++d) {
      if (cores_in_domain(d) == 0) continue;
      const bool throttled = ctx.model.domain_level(d) > 0;
      const bool fault = ctx.model.dvfs_fault(d);
      if (fault && !(*was_fault)[d]) {
        if (s.vr_rsp_error[d] && s.vr_rsp_valid[d]) {
          ++landing->errors;
        } else if (s.cg_rsp_error[d] && s.cg_rsp_valid[d]) {
          ++landing->errors;
        } else {
          ++landing->timeouts;
          if (throttled) ++landing->timeouts_throttled;
        }
      }
      (*was_fault)[d] = fault;
      if (!throttled) continue;
      if (s.vr_cmd_valid[d] && !s.vr_cmd_ready[d]) ++landing->offered;
      if (ctx.plants.vr[d].pending() > 0) ++landing->ramping;
      if (s.cg_cmd_valid[d] || ctx.plants.cg[d].pending() > 0) ++landing->clock;
      if (fault) ++landing->faulted;
    }
  });
  const uint64_t vf_from = ctx.checks.vf_edges;
  const uint64_t cycle_from = ctx.cycle();
  const uint64_t judged_from = ctx.checks.ldo_checked + ctx.checks.ldo_exempt;
  const uint64_t exempt_from = ctx.checks.ldo_exempt;

  // Per-site traffic: a noisy supply at the home domain's voltage, with droops, gaps and stuck spells
  struct Lane {
    int mode = 0;
    int left = 0;
    int depth = 0;
  };
  std::vector<Lane> lanes(kNumSites);
  std::array<int, 256> center{};
  for (int vid = 0; vid < 256; ++vid) center[vid] = code_at_or_above(16 * vid);
  uint64_t level3_cycles = 0;
  uint64_t transfers = 0;
  uint64_t retargets = 0;
  uint64_t next_retarget = 0;
  auto trace = attach_trace(ctx, first_core_domain());

  const std::vector<uint16_t> readable = {WK_PCU_DROOP_LEVEL,        WK_PCU_DROOP_ESC_STATUS, WK_PCU_IRQ_STATUS,
                                          WK_PCU_FAULT_MISS_STATUS,  WK_PCU_FAULT_STUCK_STATUS,
                                          WK_PCU_FAULT_LIVE,         WK_PCU_DROOP_ESC_TIME,   WK_PCU_DROOP_HOLD_TIME};
  const std::vector<uint16_t> dvfs_readable = {WK_PCU_DVFS_STATUS, WK_PCU_DVFS_FAULT, WK_PCU_DVFS_STRAY};
  for (uint64_t n = 0; n < length; ++n) {
    for (int site = 0; site < kNumSites; ++site) {
      Lane& lane = lanes[site];
      if (lane.left-- <= 0) {
        lane.mode = pick(10);
        lane.left = 1 + pick(lane.mode < 5 ? 400 : 60);
        lane.depth = 5 + pick(200);
      }
      int code = center[ctx.plants.vr[home[site]].value & 0xFF] + pick(9) - 4;
      bool valid = pick(200) != 0;
      if (lane.mode >= 5 && lane.mode <= 7) code -= lane.depth;
      if (lane.mode == 8) valid = pick(4) == 0;
      if (lane.mode == 9) code = sensors->code[site];
      sensors->code[site] = static_cast<uint16_t>(std::clamp(code, 0, 1023));
      sensors->valid[site] = valid;
    }

    // Retarget a domain, or all of them, and give its plants new habits
    if (n >= next_retarget) {
      next_retarget = n + 200 + static_cast<uint64_t>(pick(5000));
      const int chosen = pick(kNumDomains + 1);
      for (int d = 0; d < kNumDomains; ++d) {
        if (chosen != kNumDomains && d != chosen) continue;
        set_domain_requests(ctx, d, pick(kNumLevels));
        random_plant(ctx.plants.vr[d], true);
        random_plant(ctx.plants.cg[d], false);
      }
      ++retargets;
    }

    // LDO faults of one to a few hundred cycles
    if (ldo && pick(4000) == 0) inject_faults(ctx, {pick(kNumCores)}, 1 + pick(3) * pick(100));

    // One register transfer at a time, some of them illegal
    if (ldo && !ctx.apb.busy() && pick(60) == 0) {
      ApbOp op;
      op.write = true;
      const LdoSetup setup = ldo_settings();
      switch (pick(9)) {
        case 0: op.addr = WK_PCU_LDO_CTRL; op.data = ldo_ctrl_word(pick(10) != 0, setup.droop_level); break;
        case 1: op.addr = WK_PCU_LDO_HEADROOM; op.data = static_cast<uint32_t>(setup.headroom); break;
        case 2: op.addr = WK_PCU_LDO_SWITCH; op.data = static_cast<uint32_t>(setup.switch_time); break;
        case 3: op.addr = WK_PCU_LDO_VID_MIN; op.data = static_cast<uint32_t>(setup.vid_min); break;
        case 4:
          op.addr = pick(2) || kNumCores <= 32 ? WK_PCU_LDO_FAULT : WK_PCU_LDO_FAULT_HI;
          op.data = pick(2) ? 0xFFFFFFFFu : static_cast<uint32_t>(ctx.rng());
          break;
        case 5: {
          const int core = pick(kNumCores);
          op.addr = WK_PCU_LDO_CORE(core);
          op.data = ldo_core_word(pick(8) != 0, pick(3) ? 4 + pick(12) : pick(64));
          break;
        }
        case 6: op.write = false; op.addr = WK_PCU_LDO_CORE_STATE(pick(kNumCores)); break;
        case 7: op.write = false; op.addr = WK_PCU_LDO_HELD_VID(pick(kNumDomains)); break;
        default: op.write = false; op.addr = pick(2) || kNumCores <= 32 ? WK_PCU_LDO_FAULT : WK_PCU_LDO_FAULT_HI; break;
      }
      ++transfers;
      ctx.apb.push(op);
    }
    if (!ctx.apb.busy() && pick(20) == 0) {
      ApbOp op;
      const int kind = pick(18);
      if (kind < 7) {
        op.addr = readable[pick(readable.size())];
        if (kind == 6) op.addr = WK_PCU_SITE_STATUS(pick(kNumSites));
      } else if (kind < 10) {
        op.write = true;
        const uint16_t w1c[] = {WK_PCU_DROOP_ESC_STATUS, WK_PCU_IRQ_STATUS, WK_PCU_FAULT_MISS_STATUS,
                                WK_PCU_FAULT_STUCK_STATUS};
        op.addr = w1c[pick(4)];
        op.data = static_cast<uint32_t>(ctx.rng());
      } else if (kind < 14) {
        op.write = true;
        const int site = pick(kNumSites);
        const SiteSetup c = random_site(site);
        switch (pick(8)) {
          case 0: op.addr = WK_PCU_SITE_THRESH(site); op.data = c.thresh1 | (uint32_t(c.thresh2) << 16); break;
          case 1: op.addr = WK_PCU_SITE_HYST(site); op.data = c.hyst1 | (uint32_t(c.hyst2) << 16); break;
          case 2: op.addr = WK_PCU_SITE_MASK(site); op.data = c.mask; break;
          case 3:
            op.addr = WK_PCU_SITE_CTRL(site);
            op.data = (c.enable ? 1u : 0u) | (uint32_t(c.home) << 4);
            home[site] = c.home;
            break;
          case 4: op.addr = WK_PCU_DROOP_ESC_TIME; op.data = pick(4) == 0 ? 0 : pick(60); break;
          case 5: op.addr = WK_PCU_DROOP_HOLD_TIME; op.data = pick(60); break;
          case 6: op.addr = WK_PCU_SITE_CAL(site); op.data = (uint32_t(c.offset) & 0x7FF) | (c.gain << 16); break;
          default: op.addr = WK_PCU_IRQ_ENABLE; op.data = static_cast<uint32_t>(pick(16)); break;
        }
      } else if (kind == 14) {
        op.write = true;
        op.addr = WK_PCU_DROOP_LEVEL;
        op.data = 0xFFFF;
        if (pick(2)) {
          op.addr = WK_PCU_DROOP_HOLD_TIME;
          op.strb = static_cast<uint8_t>(pick(15));
        }
      } else if (kind == 15) {
        op.addr = static_cast<uint16_t>(0x3000 + 4 * pick(64));
        op.write = pick(2) == 0;
      } else if (kind == 16) {
        // Clear faults, of every domain or of a random few
        op.write = true;
        op.addr = WK_PCU_DVFS_FAULT;
        op.data = pick(2) ? 0xFFu : static_cast<uint32_t>(pick(256));
      } else {
        op.addr = pick(2) ? dvfs_readable[pick(dvfs_readable.size())] : WK_PCU_DOMAIN_STATE(pick(kNumDomains));
      }
      ++transfers;
      ctx.apb.push(op);
    }

    ctx.step();
    for (int d = 0; d < kNumDomains; ++d)
      if (ctx.model.domain_level(d) == 3 && ctx.model.domain_escalated(d)) ++level3_cycles;
    if ((n + 1) % 50000 == 0)
      ctx.info("%llu cycles, %llu transfers, %llu retargets, model errors %d", static_cast<unsigned long long>(n + 1),
               static_cast<unsigned long long>(transfers), static_cast<unsigned long long>(retargets),
               ctx.model.errors());
  }
  ctx.wait_until([&]() { return !ctx.apb.busy(); }, 20);
  ctx.info("%llu cycles, %llu transfers, %zu level changes on the traced domain, %llu domain-cycles at level 3, "
           "model compares %llu",
           static_cast<unsigned long long>(length), static_cast<unsigned long long>(transfers),
           trace->changes.size(), static_cast<unsigned long long>(level3_cycles),
           static_cast<unsigned long long>(ctx.model.compares()));
  ctx.check(trace->changes.size() > 10, "the traced domain changed level only %zu times", trace->changes.size());

  // Where the droops landed, and the invariant at every edge since the sequencers were enabled
  const uint64_t edges = ctx.cycle() - cycle_from;
  ctx.info("throttled domain-cycles: %llu with a voltage command offered, %llu in a voltage ramp, %llu with a "
           "clock command out, %llu in fault",
           static_cast<unsigned long long>(landing->offered), static_cast<unsigned long long>(landing->ramping),
           static_cast<unsigned long long>(landing->clock), static_cast<unsigned long long>(landing->faulted));
  ctx.info("%llu timeouts (%llu of them on a throttled domain), %llu error answers, %llu commands seen, %llu "
           "retargets",
           static_cast<unsigned long long>(landing->timeouts),
           static_cast<unsigned long long>(landing->timeouts_throttled),
           static_cast<unsigned long long>(landing->errors), static_cast<unsigned long long>(ctx.model.commands_seen()),
           static_cast<unsigned long long>(retargets));
  ctx.info("frequency-voltage check ran at %llu of %llu edges, %llu violations",
           static_cast<unsigned long long>(ctx.checks.vf_edges - vf_from), static_cast<unsigned long long>(edges),
           static_cast<unsigned long long>(ctx.checks.violations));
  ctx.check(ctx.checks.vf_edges - vf_from == edges, "the frequency-voltage check skipped edges");
  ctx.check(landing->offered > 0 && landing->ramping > 0 && landing->clock > 0,
            "droops did not land on every kind of command");
  ctx.check(landing->timeouts_throttled > 0, "no timeout fell on a throttled domain");
  if (ldo) {
    ctx.info("LDO fault edges %llu, LDO events loaded %llu", static_cast<unsigned long long>(ctx.model.ldo().fault_edge_count()),
             static_cast<unsigned long long>(ctx.model.ldo().events_loaded()));
    ctx.check(ctx.model.ldo().fault_edge_count() > 0, "no LDO fault edge");
    report_core_rule(ctx);
  }
  if (ldo_rail) {
    const RailWatch& w = *rail_watch;
    const uint64_t judged = ctx.checks.ldo_checked + ctx.checks.ldo_exempt - judged_from;
    ctx.info("LDO rails: deepest drop %.3f codes under a regulating lane, least spare %.3f codes, %llu of %llu "
             "regulating core cycles in dropout, %llu core cycles with a pin high, %llu dropout cycles in the plant",
             w.deepest_regulating, w.least_spare, static_cast<unsigned long long>(w.short_cycles),
             static_cast<unsigned long long>(w.regulating_cycles), static_cast<unsigned long long>(w.pin_cycles),
             static_cast<unsigned long long>(ctx.plants.ldo.dropout_cycles - rail_dropout_from));
    ctx.info("per-core rule judged %llu core cycles over %llu edges, %llu exempt",
             static_cast<unsigned long long>(judged), static_cast<unsigned long long>(edges),
             static_cast<unsigned long long>(ctx.checks.ldo_exempt - exempt_from));
    ctx.check(judged == edges * kNumCores, "the per-core rule skipped %lld core cycles",
              static_cast<long long>(edges * kNumCores) - static_cast<long long>(judged));
    ctx.check(w.short_cycles > 0, "no regulating lane dropped out on its rail");
  }
  check_model(ctx, "droop_random");
}
