// LDO set-up, lane reads and fault injection shared by the LDO scenarios
#pragma once

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "scenario_util.h"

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

}  // namespace wk
