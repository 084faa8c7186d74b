// LDO set-up, lane reads and fault injection shared by the LDO scenarios
#pragma once

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "core_load.h"
#include "pdn.h"
#include "scenario_util.h"
#include "sense_cal.h"

namespace wk {

// Global LDO settings
struct LdoSetup {
  bool enable = true;
  int droop_level = 0;
  int headroom = 4;
  int switch_time = 12;
  int vid_min = 0;
};

inline uint32_t ldo_ctrl_word(bool enable, int droop_level) {
  return (enable ? WK_PCU_LDO_CTRL_ENABLE : 0u) | (static_cast<uint32_t>(droop_level & 3) << WK_PCU_LDO_CTRL_DROOP_LEVEL_SHIFT);
}

inline uint32_t ldo_core_word(bool enable, int trim) {
  return (enable ? WK_PCU_LDO_CORE_ENABLE : 0u) | ((static_cast<uint32_t>(trim) << WK_PCU_LDO_CORE_TRIM_SHIFT) & WK_PCU_LDO_CORE_TRIM_MASK);
}

// Write the global settings, the enable last
inline void program_ldo(Context& ctx, const LdoSetup& setup) {
  ctx.write_ok(WK_PCU_LDO_HEADROOM, static_cast<uint32_t>(setup.headroom));
  ctx.write_ok(WK_PCU_LDO_SWITCH, static_cast<uint32_t>(setup.switch_time));
  ctx.write_ok(WK_PCU_LDO_VID_MIN, static_cast<uint32_t>(setup.vid_min));
  ctx.write_ok(WK_PCU_LDO_CTRL, ldo_ctrl_word(setup.enable, setup.droop_level));
}

inline void set_lane(Context& ctx, int core, bool enable, int trim) {
  ctx.write_ok(WK_PCU_LDO_CORE(core), ldo_core_word(enable, trim));
}

// Enable every core with its trim; a negative trim leaves the core disabled
inline void set_lanes(Context& ctx, const std::vector<int>& trims) {
  for (int c = 0; c < kNumCores && c < static_cast<int>(trims.size()); ++c) {
    set_lane(ctx, c, trims[c] >= 0, trims[c] >= 0 ? trims[c] : 0);
  }
}

// Trims spread over each domain: disabled, below the headroom, moderate, deep and the maximum
inline std::vector<int> mixed_trims(int headroom) {
  const int pattern[] = {-1, headroom > 0 ? headroom - 1 : 0, headroom, 9, 17, 30, 45, kLdoTrimMax};
  std::vector<int> trims(kNumCores);
  for (int c = 0; c < kNumCores; ++c) {
    int rank = 0;
    for (int k = 0; k < c; ++k) rank += domain_of_core(k) == domain_of_core(c);
    trims[c] = pattern[(rank + domain_of_core(c)) % 8];
  }
  return trims;
}

// Keep the plant inside the settings: switch time within LDO_SWITCH, dropout within the headroom
inline void match_plant(Context& ctx, const LdoSetup& setup, double dropout = 2.0, double slew = 0.5) {
  LdoPlant& ldo = ctx.plants.ldo;
  ldo.switch_cycles = setup.switch_time;
  ldo.dropout = std::min<double>(dropout, setup.headroom);
  ldo.slew = slew;
}

// Rail coupling: in every cycle, once `pdn` has stepped and sensed, hand the LDO plant each
// domain's rail as the PDN delivers it (the regulator's voltage less the package droop and the
// local drop of the domain's current) and drive the plant's dropout detector for that cycle.
// Call it after the PdnLoop or other owner of `pdn` has attached its hooks, so that the PDN steps
// first, and keep `pdn` alive while the context steps.
inline void couple_ldo_rail(Context& ctx, const Pdn& pdn) {
  ctx.before_edge.push_back([&ctx, &pdn](PortSample& s) {
    std::vector<int> rails(kNumDomains);
    std::vector<double> drop(kNumDomains);
    for (int d = 0; d < kNumDomains; ++d) {
      rails[d] = ctx.plants.vr[d].value;
      drop[d] = (ctx.plants.domain_volts(d) - pdn.rail_volts(d)) / kVidVolts;
    }
    ctx.plants.ldo.sense_rail(s, rails, drop);
  });
}

// A package PDN that feeds the LDO rails alone, driven by the stock plants' core currents, for
// scenarios whose sensor codes come from the scenario rather than from a PDN. Returns the PDN.
inline std::shared_ptr<Pdn> couple_ldo_rail_stock(Context& ctx, const PdnSettings& settings) {
  struct Rail {
    Pdn pdn;
    std::vector<uint16_t> code = std::vector<uint16_t>(kNumSites);
    std::vector<bool> valid = std::vector<bool>(kNumSites);
  };
  auto rail = std::make_shared<Rail>();
  rail->pdn.configure(settings);
  ctx.before_edge.push_back([&ctx, rail](PortSample&) {
    double total = 0.0;
    std::array<double, kNumDomains> volts{};
    for (int d = 0; d < kNumDomains; ++d) {
      total += ctx.plants.domain_amps[d];
      volts[d] = ctx.plants.domain_volts(d);
    }
    rail->pdn.step(total);
    rail->pdn.sense(ctx.rng, -1, volts, ctx.plants.domain_amps, rail->code, rail->valid);
  });
  couple_ldo_rail(ctx, rail->pdn);
  return std::shared_ptr<Pdn>(rail, &rail->pdn);
}

// Rail figures of the coupled LDO plant, per cycle: the deepest drop of each domain's rail, and
// of the rails under regulating cores, and the cycles with a regulating core in dropout
struct RailWatch {
  std::vector<double> deepest = std::vector<double>(kNumDomains, -1e9);
  double deepest_regulating = -1e9;
  double least_spare = 1e9;  // rail less setpoint less dropout, lowest over regulating cores
  uint64_t regulating_cycles = 0;
  uint64_t short_cycles = 0;
  uint64_t pin_cycles = 0;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this, &ctx](const PortSample& s) {
      if (!s.rst_n) return;
      const LdoPlant& ldo = ctx.plants.ldo;
      for (int d = 0; d < kNumDomains; ++d) deepest[d] = std::max(deepest[d], ldo.rail_drop[d]);
      for (int c = 0; c < kNumCores; ++c) {
        if (s.ldo_fault[c]) ++pin_cycles;
        if (!s.ldo_regulate[c]) continue;
        const int d = domain_of_core(c);
        const double spare = ctx.plants.rail_during[d] - ldo.rail_drop[d] - s.ldo_vid[c] - ldo.dropout;
        ++regulating_cycles;
        if (spare < 0.0) ++short_cycles;
        least_spare = std::min(least_spare, spare);
        deepest_regulating = std::max(deepest_regulating, ldo.rail_drop[d]);
      }
    });
  }
};

// Lane state as LDO_CORE_STATE shows it
struct LaneState {
  int setpoint = 0;
  bool regulate = false;
  bool fault = false;
  bool switched = false;
  int held = 0;
};

inline LaneState decode_lane(uint32_t word) {
  LaneState lane;
  lane.setpoint = static_cast<int>(word & 0xff);
  lane.regulate = (word >> 8) & 1;
  lane.fault = (word >> 9) & 1;
  lane.switched = (word >> 10) & 1;
  lane.held = static_cast<int>((word >> 16) & 0xff);
  return lane;
}

inline LaneState read_lane(Context& ctx, int core) { return decode_lane(ctx.read(WK_PCU_LDO_CORE_STATE(core))); }

inline int read_held_vid(Context& ctx, int domain) {
  return static_cast<int>(ctx.read(WK_PCU_LDO_HELD_VID(domain)) & 0xff);
}

inline uint64_t read_fault_bits(Context& ctx) {
  uint64_t bits = ctx.read(WK_PCU_LDO_FAULT);
  if (kNumCores > 32) bits |= static_cast<uint64_t>(ctx.read(WK_PCU_LDO_FAULT_HI)) << 32;
  return bits;
}

inline void clear_fault_bits(Context& ctx, uint64_t bits) {
  if (bits & 0xffffffffull) ctx.write_ok(WK_PCU_LDO_FAULT, static_cast<uint32_t>(bits));
  if (kNumCores > 32 && (bits >> 32)) ctx.write_ok(WK_PCU_LDO_FAULT_HI, static_cast<uint32_t>(bits >> 32));
}

// Fault pins: a pulse of some cycles on several cores in the same cycle, or a pin held
inline void inject_faults(Context& ctx, const std::vector<int>& cores, int cycles) {
  ctx.plants.ldo.pulse(cores, cycles);
}

inline void hold_fault(Context& ctx, int core, bool high) { ctx.plants.ldo.hold(core, high); }

// Setpoint the specification gives for a nominal VID, trim and floor
inline int expected_setpoint(int nominal, int trim, int floor) {
  return std::max(floor, nominal > trim ? nominal - trim : 0);
}

// Whether a lane at this nominal VID has its headroom
inline bool headroom_holds(int nominal, int trim, int floor, int headroom) {
  return expected_setpoint(nominal, trim, floor) + headroom <= nominal;
}

// Settled lanes against the specification: setpoint, regulate bit, held VID of every lane and
// domain, the ports and the plant, for the given level of each domain
inline void expect_settled_lanes(Context& ctx, const VfTable& table, const std::vector<int>& levels,
                                 const LdoSetup& setup, const std::vector<int>& trims, const char* when) {
  std::vector<int> domain_held(kNumDomains, 255);
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    const int nominal = table[levels[d]].vid;
    const int trim = trims[c] >= 0 ? trims[c] : 0;
    const int setpoint = expected_setpoint(nominal, trim, setup.vid_min);
    const bool regulate = setup.enable && trims[c] >= 0 && headroom_holds(nominal, trim, setup.vid_min, setup.headroom);
    const int held = regulate ? nominal : 255;
    domain_held[d] = std::min(domain_held[d], held);

    // A regulating lane's bypass count is 0, so it reads switched only with LDO_SWITCH 0
    const bool switched = !regulate || setup.switch_time == 0;
    const LaneState lane = read_lane(ctx, c);
    ctx.check(lane.setpoint == setpoint && lane.regulate == regulate && !lane.fault && lane.switched == switched &&
                  lane.held == held,
              "%s: core %d (trim %d, N %d) reads setpoint %d, regulate %d, fault %d, switched %d, held %d; "
              "expected %d, %d, 0, %d, %d",
              when, c, trims[c], nominal, lane.setpoint, lane.regulate, lane.fault, lane.switched, lane.held,
              setpoint, regulate, switched, held);
    const PortSample& s = ctx.last();
    ctx.check(s.ldo_regulate[c] == regulate && s.ldo_vid[c] == setpoint,
              "%s: core %d ports show regulate %d, VID %d; expected %d, %d", when, c,
              static_cast<int>(s.ldo_regulate[c]), s.ldo_vid[c], regulate, setpoint);
    const double target = regulate ? setpoint : ctx.plants.vr[d].value;
    ctx.check(std::abs(ctx.plants.ldo.out[c] - target) < 0.01, "%s: core %d plant at %.2f, expected %.2f", when, c,
              ctx.plants.ldo.out[c], target);
  }
  for (int d = 0; d < kNumDomains; ++d) {
    const int held = read_held_vid(ctx, d);
    ctx.check(held == domain_held[d], "%s: LDO_HELD_VID of domain %d reads %d, expected %d", when, d, held,
              domain_held[d]);
  }
}

// Step to a level in every domain, wait for the plants and for the LDOs to settle
inline bool settle_at(Context& ctx, const VfTable& table, const std::vector<int>& levels, uint64_t max_cycles = 20000) {
  for (int d = 0; d < kNumDomains; ++d) set_domain_requests(ctx, d, levels[d]);
  ctx.wait_strobe();
  if (!wait_domains_at(ctx, table, levels, max_cycles)) return false;
  ctx.step(static_cast<uint64_t>(kLdoTrimMax / std::max(ctx.plants.ldo.slew, 0.05)) + 300);
  return true;
}

// Bring the block up with the LDOs programmed and the plant at the rails
inline void ldo_bring_up(Context& ctx, const Bringup& b, const LdoSetup& setup, const std::vector<int>& trims,
                         double dropout = 2.0) {
  bring_up(ctx, b);
  match_plant(ctx, setup, dropout);
  set_lanes(ctx, trims);
  program_ldo(ctx, setup);
}

// Print per-core setpoints, states, plant voltages and trims, and each domain's held VID, read
// over APB; the held VID column of a core is its lane's H
inline void print_lanes(Context& ctx, const char* heading) {
  std::printf("  %s (cycle %llu)\n", heading, static_cast<unsigned long long>(ctx.cycle()));
  std::printf("    domain  rail  ratio  held\n");
  for (int d = 0; d < kNumDomains; ++d) {
    const int held = read_held_vid(ctx, d);
    std::printf("    %6d  %4d  %5d  %4d\n", d, ctx.plants.vr[d].value, ctx.plants.cg[d].value, held);
  }
  std::printf("    core  domain  trim  setpoint  state      held  plant   in force\n");
  for (int c = 0; c < kNumCores; ++c) {
    const LaneState lane = read_lane(ctx, c);
    const char* state = lane.fault ? "fault" : lane.regulate ? "regulate" : lane.switched ? "bypass" : "switching";
    std::printf("    %4d  %6d  %4d  %8d  %-9s  %4d  %6.1f  %8d\n", c, domain_of_core(c),
                ctx.checks.ldo_regs.core_enable[c] ? ctx.checks.ldo_regs.trim[c] : -1, lane.setpoint, state,
                lane.held, ctx.plants.ldo.out[c], ctx.checks.trim_in_force[c]);
  }
  std::fflush(stdout);
}

// Sample-by-sample record of one domain's commands and its cores' regulate bits
struct LaneTrace {
  struct Sample {
    uint64_t cycle;
    bool vr_valid, vr_transfer, vr_response, cg_valid, cg_transfer;
    int vr_code, cg_code;
    std::vector<bool> regulate;
    std::vector<int> vid;
  };
  int domain = 0;
  std::vector<Sample> samples;

  void attach(Context& ctx, int d) {
    domain = d;
    ctx.after_edge.push_back([this](const PortSample& s) {
      Sample x;
      x.cycle = s.cycle;
      x.vr_valid = s.vr_cmd_valid[domain];
      x.vr_transfer = s.vr_cmd_valid[domain] && s.vr_cmd_ready[domain];
      x.vr_response = s.vr_rsp_valid[domain];
      x.cg_valid = s.cg_cmd_valid[domain];
      x.cg_transfer = s.cg_cmd_valid[domain] && s.cg_cmd_ready[domain];
      x.vr_code = s.vr_cmd_vid[domain];
      x.cg_code = s.cg_cmd_ratio[domain];
      for (int c = 0; c < kNumCores; ++c) {
        if (domain_of_core(c) != domain) continue;
        x.regulate.push_back(s.ldo_regulate[c]);
        x.vid.push_back(s.ldo_vid[c]);
      }
      samples.push_back(x);
    });
  }

  void clear() { samples.clear(); }
};

// Cores of a domain in order
inline std::vector<int> cores_of(int domain) {
  std::vector<int> cores;
  for (int c = 0; c < kNumCores; ++c) {
    if (domain_of_core(c) == domain) cores.push_back(c);
  }
  return cores;
}

// End-of-scenario line on the per-core rule, failing when it never judged a trimmed core
inline void report_core_rule(Context& ctx, bool need_trimmed = true) {
  ctx.info("per-core rule: %llu core cycles judged, %llu with a trim in force, %llu exempt, lowest margin %.2f codes",
           static_cast<unsigned long long>(ctx.checks.ldo_checked),
           static_cast<unsigned long long>(ctx.checks.ldo_trimmed),
           static_cast<unsigned long long>(ctx.checks.ldo_exempt), ctx.checks.ldo_min_margin);
  ctx.check(ctx.checks.ldo_checked > 0, "the per-core rule judged no core cycle");
  if (need_trimmed) ctx.check(ctx.checks.ldo_trimmed > 0, "the per-core rule judged no core with a trim in force");
}

// First droop on the package PDN with the LDO rails coupled (ldo_rail_hold, ldo_rail_dropout).
// The cores of every domain step from idle to full activity together. Site 0 watches the domain
// of core 0, whose lanes alone regulate, with its first comparator; a crossing sampled at edge X
// throttles the domain and bypasses its regulating lanes at edge X + 4, the fifth edge counting
// the sampling edge, and the lanes regulate through every cycle up to the one that edge ends.
namespace rail_droop {

// One sample: site 0's code, the watched domain's rail drop, and every core's ports and voltage
struct Sample {
  uint64_t cycle = 0;
  int64_t dut = 0;
  bool irq = false;
  uint16_t code = 0;
  double drop = 0.0;
  std::vector<uint8_t> throttle;
  std::vector<bool> regulate;
  std::vector<bool> pin;
  std::vector<uint8_t> vid;
  std::vector<double> core_low;
};

struct Trace {
  int domain = 0;
  bool recording = false;
  std::vector<Sample> samples;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this, &ctx](const PortSample& s) {
      if (!recording) return;
      Sample x;
      x.cycle = s.cycle;
      x.dut = ctx.mirror.dut_cycle;
      x.irq = s.irq;
      x.code = s.sense_code[0];
      x.drop = ctx.plants.ldo.rail_drop[domain];
      x.throttle = s.core_throttle;
      x.regulate = s.ldo_regulate;
      x.pin = s.ldo_fault;
      x.vid = s.ldo_vid;
      x.core_low = ctx.plants.ldo.core_low;
      samples.push_back(std::move(x));
    });
  }

  const Sample* at(int64_t cycle) const {
    if (samples.empty() || cycle < static_cast<int64_t>(samples.front().cycle)) return nullptr;
    const size_t index = static_cast<size_t>(cycle - static_cast<int64_t>(samples.front().cycle));
    return index < samples.size() ? &samples[index] : nullptr;
  }

  // Edge at which the core left regulation, from `from` on, or -1
  int64_t bypass_edge(int core, int64_t from) const {
    if (samples.empty()) return -1;
    for (int64_t k = std::max<int64_t>(from, static_cast<int64_t>(samples.front().cycle)); at(k + 1); ++k)
      if (at(k)->regulate[core] && !at(k + 1)->regulate[core]) return k;
    return -1;
  }

  // First sample with the core's pin high, or -1
  int64_t pin_rise(int core) const {
    for (const Sample& x : samples)
      if (x.pin[core]) return static_cast<int64_t>(x.cycle);
    return -1;
  }
};

// What one droop did
struct Run {
  int64_t step = -1;       // first sample with the full load
  int64_t crossing = -1;   // first sample whose site-0 code reads below the trip point
  double idle_drop = 0.0;  // rail drop of the domain before the step, codes
  double before = 0.0;     // deepest drop from the step through sample crossing + 4, codes
  double deepest = 0.0;    // deepest drop of the run, codes
  int64_t deepest_at = -1; // its sample, relative to the step
  int64_t site_low = 0;    // deepest calibrated site-0 reading below the reference, LSBs
};

struct Bench {
  Context& ctx;
  int domain = domain_of_core(0);
  std::vector<int> lanes = cores_of(domain_of_core(0));
  VfTable table = standard_table();
  int level = 5;
  int switch_time = 12;
  double dropout = 2.0;
  int thresh = 4095;
  int hyst = 2;
  PdnSettings pdn;
  CoreLoadSettings idle;
  CoreLoadSettings busy;
  std::unique_ptr<PdnLoop> loop;
  Trace trace;

  explicit Bench(Context& c) : ctx(c) {
    level = static_cast<int>(ctx.opt.get_int("level", 5));
    switch_time = static_cast<int>(ctx.opt.get_int("switch", 12));
    dropout = ctx.opt.get_double("dropout", 2.0);
    pdn.f_res = ctx.opt.get_double("f_res", 37.5e6);
    pdn.q = ctx.opt.get_double("q", 6.0);
    // The default 0.02 mOhm at 32 cores, scaled so that every build steps the same droop
    pdn.r_ohms = ctx.opt.get_double("r_pkg", 0.02e-3 * 32.0 / kNumCores);
    idle.loop_hz = 0.0;
    idle.high = ctx.opt.get_double("idle", 0.1);
    busy = idle;
    busy.high = ctx.opt.get_double("busy", 1.0);
    trace.domain = domain;
  }

  int nominal() const { return table[level].vid; }
  int64_t reference() const { return 16 * static_cast<int64_t>(nominal()); }

  // Sites calibrated with their comparators out of reach and no domain in their masks, the
  // LDO fault interrupt enabled, the lanes of the watched domain at `trim` with `headroom`
  void start(int headroom, int trim) {
    Bringup bringup;
    bringup.table = table;
    bringup.level = level;
    bring_up(ctx, bringup);
    if (!wait_domains_at(ctx, table, all_levels(level), 200000)) ctx.fail("domains did not reach level %d", level);
    for (int s = 0; s < kNumSites; ++s) {
      ctx.write_ok(WK_PCU_SITE_CAL(s), (uint32_t(kCalOffset) & WK_PCU_SITE_CAL_OFFSET_MASK) |
                                           (kCalGain << WK_PCU_SITE_CAL_GAIN_SHIFT));
      ctx.write_ok(WK_PCU_SITE_THRESH(s), 4095u | (4095u << WK_PCU_SITE_THRESH2_SHIFT));
      ctx.write_ok(WK_PCU_SITE_HYST(s), 0);
      ctx.write_ok(WK_PCU_SITE_MASK(s), 0);
      ctx.write_ok(WK_PCU_SITE_CTRL(s), WK_PCU_SITE_CTRL_ENABLE |
                                            (uint32_t(ctx.plants.sites[s].home) << WK_PCU_SITE_CTRL_HOME_SHIFT));
    }
    ctx.write_ok(WK_PCU_DROOP_ESC_TIME, 0);
    ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 0);
    ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_LDO_FAULT);

    LdoSetup setup;
    setup.headroom = headroom;
    setup.switch_time = switch_time;
    setup.droop_level = 1;
    match_plant(ctx, setup, dropout);
    ctx.plants.ldo.fault_on_dropout = true;
    for (int c : lanes) set_lane(ctx, c, true, trim);
    program_ldo(ctx, setup);

    // Close the loop through the PDN, then couple the rails to it
    loop = std::make_unique<PdnLoop>(ctx, pdn, idle);
    couple_ldo_rail(ctx, loop->pdn);
    trace.attach(ctx);
  }

  // Site 0 on the watched domain with its first comparator at `t`
  void arm(int t) {
    thresh = t;
    ctx.write_ok(WK_PCU_SITE_THRESH(0), uint32_t(thresh) | (4095u << WK_PCU_SITE_THRESH2_SHIFT));
    ctx.write_ok(WK_PCU_SITE_HYST(0), uint32_t(hyst));
    ctx.write_ok(WK_PCU_SITE_MASK(0), 1u << domain);
  }

  void set_lanes_to(int headroom, int trim, int deep_trim) {
    ctx.write_ok(WK_PCU_LDO_HEADROOM, static_cast<uint32_t>(headroom));
    for (size_t i = 0; i < lanes.size(); ++i)
      set_lane(ctx, lanes[i], true, i + 1 == lanes.size() && lanes.size() > 1 ? deep_trim : trim);
  }

  bool all_regulating() const {
    for (int c : lanes)
      if (!ctx.last().ldo_regulate[c]) return false;
    return true;
  }

  // Idle load until the PDN and the lanes are quiet
  void settle() {
    loop->cores.configure(idle, ctx.opt.seed);
    ctx.step(1500);
  }

  // The load step, recorded for `cycles` cycles, then idle again
  Run droop(uint64_t cycles = 400) {
    Run run;
    trace.samples.clear();
    trace.recording = true;
    ctx.step(4);
    run.idle_drop = trace.samples.back().drop;
    loop->cores.configure(busy, ctx.opt.seed);
    run.step = static_cast<int64_t>(ctx.cycle());  // sample of the next cycle
    ctx.step(cycles);
    trace.recording = false;
    loop->cores.configure(idle, ctx.opt.seed);
    const int64_t trip = reference() - thresh;
    run.site_low = 0;
    for (const Sample& x : trace.samples) {
      const int64_t k = static_cast<int64_t>(x.cycle);
      if (k < run.step) continue;
      run.site_low = std::max<int64_t>(run.site_low, reference() - cal_of(x.code));
      if (run.crossing < 0 && cal_of(x.code) < trip) run.crossing = k;
      if (x.drop > run.deepest) {
        run.deepest = x.drop;
        run.deepest_at = k - run.step;
      }
    }
    if (run.crossing >= 0)
      for (int64_t k = run.step; k <= run.crossing + 4 && trace.at(k); ++k) run.before = std::max(run.before, trace.at(k)->drop);
    return run;
  }

  void report(const char* what, const Run& run) const {
    ctx.info("%s: idle rail drop %.3f codes; crossing %lld cycles after the step; deepest drop before the edge-5 "
             "bypass %.3f codes (%.2f mV), deepest of the droop %.3f codes (%.2f mV) %lld cycles after the step; "
             "site 0 down %lld LSBs",
             what, run.idle_drop, static_cast<long long>(run.crossing < 0 ? -1 : run.crossing - run.step), run.before,
             run.before * kVidVolts * 1e3, run.deepest, run.deepest * kVidVolts * 1e3,
             static_cast<long long>(run.deepest_at), static_cast<long long>(run.site_low));
  }
};

// Whole scenario: find the droop, measure its depth before the edge-5 bypass with the lanes well
// inside their headroom, then run the same droop with LDO_HEADROOM at the dropout plus that depth
// (enough) or one code less, and judge it
inline void run(Context& ctx, bool enough) {
  Bench bench(ctx);
  constexpr int kWideHeadroom = 15;
  bench.start(kWideHeadroom, kWideHeadroom);
  const int nominal = bench.nominal();
  ctx.info("PDN %.2f MHz, Q %.1f, package R %.4f mOhm, r_local %.4f mOhm; level %d (VID %d, ratio %d); domain %d "
           "with %zu lanes; LDO_SWITCH %d, plant dropout %.1f codes",
           bench.pdn.f_res / 1e6, bench.pdn.q, bench.pdn.r_ohms * 1e3, bench.pdn.r_local * 1e3, bench.level, nominal,
           bench.table[bench.level].ratio, bench.domain, bench.lanes.size(), bench.switch_time, bench.dropout);
  if (bench.lanes.empty()) ctx.fail("domain %d has no core", bench.domain);

  // The droop with no comparator in reach sets the first threshold at half its depth at the site
  bench.settle();
  ctx.check(bench.all_regulating(), "the lanes do not regulate at headroom %d", kWideHeadroom);
  const Run open = bench.droop();
  bench.report("droop with the comparators out of reach", open);
  const int thresh = static_cast<int>(ctx.opt.get_int("thresh", std::max<int64_t>(4, open.site_low / 2)));
  bench.arm(thresh);
  ctx.info("first threshold of site 0: %d LSBs (%.2f mV), hysteresis %d", thresh, thresh * kVidVolts / 16 * 1e3,
           bench.hyst);

  // The same droop with the domain throttled and its lanes bypassed at edge 5: its depth before then
  bench.settle();
  const Run cal = bench.droop();
  bench.report("calibration droop", cal);
  if (cal.crossing < 0) ctx.fail("the calibration droop did not cross the threshold");
  const int depth = static_cast<int>(std::ceil(cal.before - 1e-9));
  const int headroom = static_cast<int>(std::lround(bench.dropout)) + depth - (enough ? 0 : 1);
  ctx.check(depth >= 2 && cal.before > depth - 1 + cal.idle_drop,
            "a depth of %.3f codes leaves no room for a headroom below it above the idle drop %.3f; raise r_pkg",
            cal.before, cal.idle_drop);
  const int deep_trim = headroom + depth + 2;
  ctx.info("LDO_HEADROOM %d: dropout %.1f plus %d codes, %s the %.3f-code depth before the edge-5 bypass; "
           "lanes at trim %d%s",
           headroom, bench.dropout, headroom - static_cast<int>(std::lround(bench.dropout)),
           enough ? "covering" : "short of", cal.before, headroom,
           bench.lanes.size() > 1 ? (", the last at trim " + std::to_string(deep_trim)).c_str() : "");

  // The test droop, from the same idle state as the calibration droop
  bench.set_lanes_to(headroom, headroom, deep_trim);
  ctx.check(read_fault_bits(ctx) == 0, "LDO_FAULT set before the test droop");
  bench.settle();
  ctx.check(bench.all_regulating(), "the lanes do not regulate at headroom %d", headroom);
  for (int c : bench.lanes)
    ctx.check(ctx.last().ldo_vid[c] == nominal - (c == bench.lanes.back() && bench.lanes.size() > 1 ? deep_trim : headroom),
              "core %d setpoint %d before the droop", c, ctx.last().ldo_vid[c]);
  RailWatch watch;
  watch.attach(ctx);
  const uint64_t judged_from = ctx.checks.ldo_checked + ctx.checks.ldo_exempt;
  const uint64_t exempt_from = ctx.checks.ldo_exempt;
  const uint64_t violations_from = ctx.checks.violations;
  const uint64_t dropout_from = ctx.plants.ldo.dropout_cycles;
  const uint64_t cycle_from = ctx.cycle();
  const Run run = bench.droop();
  bench.report("test droop", run);
  const Trace& t = bench.trace;
  const int64_t x = run.crossing;
  ctx.check(x - run.step == cal.crossing - cal.step, "the test droop crossed %lld cycles after its step, the "
            "calibration droop %lld", static_cast<long long>(x - run.step), static_cast<long long>(cal.crossing - cal.step));
  if (x < 0 || !t.at(x + 6)) ctx.fail("the test droop did not cross");
  if (enough)
    ctx.check(std::abs(run.before - cal.before) < 1e-9, "the test droop reached %.4f codes before the edge-5 bypass, "
              "the calibration droop %.4f", run.before, cal.before);

  // Per lane: bypass edge, dropout cycles, lowest voltage below the setpoint while regulating
  std::vector<int> faulted;
  for (int c : bench.lanes) {
    const bool deep = c == bench.lanes.back() && bench.lanes.size() > 1;
    ctx.check(t.at(x)->regulate[c], "core %d not regulating when the crossing was sampled", c);
    int64_t short_cycles = 0, pin_apart = 0;
    double below = 0.0;
    int64_t first_short = -1;
    for (const Sample& y : t.samples) {
      if (!y.regulate[c]) {
        if (y.pin[c]) ++pin_apart;
        continue;
      }
      const bool is_short = y.core_low[c] < y.vid[c] - 1e-9;
      below = std::max(below, y.vid[c] - y.core_low[c]);
      if (is_short && first_short < 0) first_short = static_cast<int64_t>(y.cycle);
      if (is_short) ++short_cycles;
      if (is_short != y.pin[c]) ++pin_apart;
    }
    const int64_t rise = t.pin_rise(c);
    const int64_t bypass = t.bypass_edge(c, x - 20);
    ctx.info("core %d (trim %d): %lld regulating cycles below the setpoint, at most %.3f codes; pin %s; bypass at "
             "edge %lld of the crossing",
             c, deep ? deep_trim : headroom, static_cast<long long>(short_cycles), below,
             rise < 0 ? "low throughout" : ("high from edge " + std::to_string(rise - x + 1)).c_str(),
             static_cast<long long>(bypass - x + 1));
    ctx.check(pin_apart == 0, "core %d: the fault pin and the dropout disagree in %lld samples", c,
              static_cast<long long>(pin_apart));
    if (enough || deep) {
      ctx.check(short_cycles == 0 && rise < 0, "core %d dropped out in %lld cycles with headroom %d", c,
                static_cast<long long>(short_cycles), headroom);
      ctx.check(bypass == x + 4, "core %d left regulation at edge %lld of the crossing, expected 5", c,
                static_cast<long long>(bypass - x + 1));
      ctx.check(t.at(x + 4)->throttle[c] == 0 && t.at(x + 5)->throttle[c] >= 1,
                "core %d throttle %d then %d around the edge-5 bypass", c, t.at(x + 4)->throttle[c],
                t.at(x + 5)->throttle[c]);
      continue;
    }
    // Short of its headroom: it drops out before the bypass, and raises its pin in that cycle
    ctx.check(first_short >= 0 && first_short <= x + 4, "core %d did not drop out before the edge-5 bypass", c);
    if (rise < 0) continue;
    faulted.push_back(c);
    ctx.check(rise == first_short, "core %d pin rose in sample %lld, its dropout began in %lld", c,
              static_cast<long long>(rise), static_cast<long long>(first_short));
    // The fault edge is two edges after the first high sample; the lane leaves regulation there or at
    // the droop's edge 5, whichever is first, and the core stalls from the fault edge until the bypass
    // has lasted LDO_SWITCH cycles
    const int64_t f = rise + 2;
    const int64_t start = std::min<int64_t>(f, x + 4);
    ctx.check(bypass == start, "core %d left regulation at edge %lld, expected %lld (fault edge %lld, droop edge %lld)", c,
              static_cast<long long>(bypass), static_cast<long long>(start), static_cast<long long>(f),
              static_cast<long long>(x + 4));
    const int64_t served = start + bench.switch_time;
    const int stall_expected = static_cast<int>(std::max<int64_t>(0, served - f));
    int stall = 0;
    for (int64_t k = f + 1; t.at(k) && t.at(k)->throttle[c] == 3; ++k) ++stall;
    ctx.check(t.at(f)->throttle[c] != 3, "core %d throttle 3 before its fault edge", c);
    ctx.check(stall == stall_expected, "core %d stalled %d edges from its fault edge, expected %d", c, stall,
              stall_expected);
    ctx.info("core %d: dropout from sample %lld (edge %lld of the crossing), fault edge %lld, stall %d edges", c,
             static_cast<long long>(first_short), static_cast<long long>(first_short - x + 1),
             static_cast<long long>(f - x + 1), stall);
  }

  // Interrupt, sticky bits, lane states and the log
  const uint64_t want = [&]() {
    uint64_t bits = 0;
    for (int c : faulted) bits |= 1ull << c;
    return bits;
  }();
  int64_t first_fault = -1;
  for (int c : faulted) {
    const int64_t f = t.pin_rise(c) + 2;
    if (first_fault < 0 || f < first_fault) first_fault = f;
  }
  if (first_fault >= 0) {
    ctx.check(!t.at(first_fault)->irq && t.at(first_fault + 1)->irq, "o_irq %d then %d around the first fault edge",
              int(t.at(first_fault)->irq), int(t.at(first_fault + 1)->irq));
  } else {
    for (const Sample& y : t.samples) {
      if (y.irq) {
        ctx.check(false, "o_irq high in sample %lld with no LDO fault", static_cast<long long>(y.cycle));
        break;
      }
    }
  }
  const uint64_t bits = read_fault_bits(ctx);
  ctx.check(bits == want, "LDO_FAULT reads 0x%llx, expected 0x%llx", static_cast<unsigned long long>(bits),
            static_cast<unsigned long long>(want));
  const uint32_t irq_status = ctx.read(WK_PCU_IRQ_STATUS);
  ctx.check(((irq_status & WK_PCU_IRQ_LDO_FAULT) != 0) == !faulted.empty(), "IRQ_STATUS 0x%x with %zu faulted cores",
            irq_status, faulted.size());
  for (int c : bench.lanes) {
    const LaneState lane = read_lane(ctx, c);
    const bool f = (want >> c) & 1;
    // A faulted lane stays in bypass until the clear
    ctx.check(lane.fault == f && !(f && lane.regulate), "core %d LDO_CORE_STATE fault %d regulate %d, expected fault %d%s",
              c, int(lane.fault), int(lane.regulate), int(f), f ? " in bypass" : "");
  }
  std::vector<int> logged;
  for (int n = 0; n < 300; ++n) {
    const uint32_t low = ctx.read(WK_PCU_LOG_DATA_LO);
    const uint32_t time = ctx.read(WK_PCU_LOG_DATA_HI);
    const int type = static_cast<int>(low >> 24);
    if (type == 0) break;
    if (type != WK_PCU_EVENT_LDO_FAULT) continue;
    const int core = static_cast<int>((low >> 16) & 0xff);
    logged.push_back(core);
    const int64_t f = t.pin_rise(core) + 2;
    ctx.check(((want >> core) & 1) && t.at(f + 1) && time >= static_cast<uint32_t>(t.at(f + 1)->dut),
              "LDO log entry for core %d at time %u", core, time);
  }
  ctx.check(logged == faulted, "%zu LDO log entries for %zu faulted cores, or out of core order", logged.size(),
            faulted.size());
  ctx.info("%zu of %zu lanes faulted; LDO_FAULT 0x%llx, IRQ_STATUS 0x%x, %zu LDO log entries", faulted.size(),
           bench.lanes.size(), static_cast<unsigned long long>(bits), irq_status, logged.size());

  if (enough) {
    ctx.check(ctx.plants.ldo.dropout_cycles == dropout_from, "the plant counted %llu dropout cycles",
              static_cast<unsigned long long>(ctx.plants.ldo.dropout_cycles - dropout_from));
    ctx.check(watch.pin_cycles == 0, "an LDO fault pin was high in %llu core cycles",
              static_cast<unsigned long long>(watch.pin_cycles));
  } else {
    ctx.check(!faulted.empty(), "no lane faulted with headroom %d", headroom);
    clear_fault_bits(ctx, want);
    ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_LDO_FAULT);
  }

  // Every lane regulates again, and the rule judged every core at every edge
  ctx.check(ctx.wait_until([&]() { return bench.all_regulating(); }, 2000), "the lanes did not regulate again");
  bench.settle();
  const uint64_t judged = ctx.checks.ldo_checked + ctx.checks.ldo_exempt - judged_from;
  const uint64_t edges = ctx.cycle() - cycle_from;
  ctx.info("rails: least spare of a regulating lane %.3f codes (rail less setpoint less dropout), %llu regulating "
           "core cycles short of it, %llu with a pin high; deepest drop under a regulating lane %.3f codes",
           watch.least_spare, static_cast<unsigned long long>(watch.short_cycles),
           static_cast<unsigned long long>(watch.pin_cycles), watch.deepest_regulating);
  ctx.info("per-core rule judged %llu core cycles over %llu edges, %llu exempt, %llu violations",
           static_cast<unsigned long long>(judged), static_cast<unsigned long long>(edges),
           static_cast<unsigned long long>(ctx.checks.ldo_exempt - exempt_from),
           static_cast<unsigned long long>(ctx.checks.violations - violations_from));
  ctx.check(judged == edges * kNumCores, "the per-core rule skipped %lld core cycles",
            static_cast<long long>(edges * kNumCores) - static_cast<long long>(judged));
  if (enough) {
    ctx.check(ctx.checks.ldo_exempt == exempt_from, "the per-core rule exempted %llu core cycles with no fault",
              static_cast<unsigned long long>(ctx.checks.ldo_exempt - exempt_from));
  } else {
    ctx.check(ctx.checks.ldo_exempt > exempt_from, "the per-core rule exempted no core cycle");
  }
  report_core_rule(ctx);
}

}  // namespace rail_droop

}  // namespace wk
