// Helpers shared by scenarios
#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

#include "harness.h"

namespace wk {

// A monotonic table that spans the sensor range
inline VfTable standard_table() {
  VfTable table;
  for (int l = 0; l < kNumLevels; ++l) {
    table[l].vid = static_cast<uint8_t>(120 + 12 * l);
    table[l].ratio = static_cast<uint8_t>(10 + 5 * l);
    table[l].power = static_cast<uint16_t>(200 + 100 * l);
    table[l].scale = static_cast<uint16_t>(0x100 + l);
  }
  return table;
}

inline uint32_t vf_level_word(const VfPoint& p) {
  return WK_PCU_FIELD_PUT(p.vid, WK_PCU_VF_LEVEL_VID_MASK, WK_PCU_VF_LEVEL_VID_SHIFT) |
         WK_PCU_FIELD_PUT(p.ratio, WK_PCU_VF_LEVEL_RATIO_MASK, WK_PCU_VF_LEVEL_RATIO_SHIFT);
}

inline uint32_t vf_power_word(const VfPoint& p) {
  return WK_PCU_FIELD_PUT(p.power, WK_PCU_VF_POWER_POWER_MASK, WK_PCU_VF_POWER_POWER_SHIFT) |
         WK_PCU_FIELD_PUT(p.scale, WK_PCU_VF_POWER_SCALE_MASK, WK_PCU_VF_POWER_SCALE_SHIFT);
}

// Write the table and commit it; it applies at the next strobe
inline void program_vf(Context& ctx, const VfTable& table, bool commit = true) {
  for (int l = 0; l < kNumLevels; ++l) {
    ctx.write_ok(WK_PCU_VF_LEVEL(l), vf_level_word(table[l]));
    ctx.write_ok(WK_PCU_VF_POWER(l), vf_power_word(table[l]));
  }
  if (commit) ctx.write_ok(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
}

inline void set_dvfs_enable(Context& ctx, bool on) {
  ctx.write_ok(WK_PCU_DVFS_CTRL, on ? WK_PCU_DVFS_CTRL_ENABLE : 0);
}

inline void set_timeouts(Context& ctx, uint32_t accept, uint32_t response) {
  ctx.write_ok(WK_PCU_DVFS_ACCEPT_TIMEOUT, accept);
  ctx.write_ok(WK_PCU_DVFS_RESPONSE_TIMEOUT, response);
}

inline void commit_loop(Context& ctx) { ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP); }

// Budget, quantum, per-core minimums and weights, then commit
inline void program_alloc(Context& ctx, uint32_t budget, uint32_t quantum,
                          const std::vector<uint16_t>& mins, const std::vector<uint8_t>& weights) {
  ctx.write_ok(WK_PCU_BUDGET_CEIL, budget);
  ctx.write_ok(WK_PCU_BOOST_QUANTUM, quantum);
  for (int c = 0; c < kNumCores; ++c) {
    if (c < static_cast<int>(mins.size())) ctx.write_ok(WK_PCU_CORE_MIN(c), mins[c]);
    if (c < static_cast<int>(weights.size())) ctx.write_ok(WK_PCU_CORE_WEIGHT(c), weights[c]);
  }
  commit_loop(ctx);
}

inline uint32_t domain_state(Context& ctx, int d) { return ctx.read(WK_PCU_DOMAIN_STATE(d)); }

inline int state_field(uint32_t word, uint32_t mask, uint32_t shift) {
  return static_cast<int>((word & mask) >> shift);
}

// Quiet: both plants idle at the level's codes and no command valid
inline bool domain_at(Context& ctx, const VfTable& table, int d, int level) {
  const PortSample& s = ctx.last();
  return ctx.plants.vr[d].value == table[level].vid && ctx.plants.cg[d].value == table[level].ratio &&
         ctx.plants.vr[d].idle() && ctx.plants.cg[d].idle() && !s.vr_cmd_valid[d] &&
         !s.cg_cmd_valid[d];
}

inline bool wait_domains_at(Context& ctx, const VfTable& table, const std::vector<int>& levels,
                            uint64_t max_cycles) {
  return ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (cores_in_domain(d) == 0) continue;
          if (!domain_at(ctx, table, d, levels[d])) return false;
        }
        return true;
      },
      max_cycles);
}

inline void set_domain_requests(Context& ctx, int d, int level) {
  for (int c = 0; c < kNumCores; ++c) {
    if (domain_of_core(c) == d) ctx.plants.req_level[c] = static_cast<uint8_t>(level);
  }
}

// Count commands each domain issues, for order checks
struct CommandLog {
  struct Entry {
    uint64_t cycle;
    int domain;
    bool voltage;
    int code;
  };
  std::vector<Entry> entries;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this](const PortSample& s) {
      for (int d = 0; d < kNumDomains; ++d) {
        if (s.vr_cmd_valid[d] && s.vr_cmd_ready[d]) entries.push_back({s.cycle, d, true, s.vr_cmd_vid[d]});
        if (s.cg_cmd_valid[d] && s.cg_cmd_ready[d]) entries.push_back({s.cycle, d, false, s.cg_cmd_ratio[d]});
      }
    });
  }

  std::vector<Entry> of(int d, uint64_t from = 0) const {
    std::vector<Entry> out;
    for (const Entry& e : entries) {
      if (e.domain == d && e.cycle >= from) out.push_back(e);
    }
    return out;
  }
};

// Table, budget and requests, then enable; returns after the apply strobe
struct Bringup {
  VfTable table = standard_table();
  uint32_t budget = 200000;
  int level = 0;
  bool enable = true;
  uint32_t accept_timeout = 0;
  uint32_t response_timeout = 0;
};

inline void bring_up(Context& ctx, const Bringup& b) {
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, b.table[0].vid, b.table[0].ratio);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(b.level);
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, b.table[0].vid);
  set_timeouts(ctx, b.accept_timeout, b.response_timeout);
  program_vf(ctx, b.table);
  program_alloc(ctx, b.budget, 0, {}, {});
  if (b.enable) set_dvfs_enable(ctx, true);
  ctx.wait_strobe();
}

inline std::vector<int> all_levels(int level) { return std::vector<int>(kNumDomains, level); }

// Start an APB transfer so that its setup phase is DUT cycle `when - 1`, and
// fail unless it completes at the edge that ends DUT cycle `done_cycle`
inline ApbResult access_at(Context& ctx, int64_t when, int64_t done_cycle, bool write, uint16_t addr,
                           uint32_t data = 0) {
  const char* kind = write ? "write" : "read";
  while (ctx.dut_cycle() < when - 2) ctx.step();
  if (ctx.dut_cycle() != when - 2 || ctx.apb.busy()) {
    ctx.fail("cannot place a %s at DUT cycle %lld", kind, static_cast<long long>(when));
  }
  ApbResult out;
  bool done = false;
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.done = [&](const ApbResult& result) {
    out = result;
    done = true;
  };
  ctx.apb.push(op);
  while (!done) ctx.step();
  if (out.dut_cycle != done_cycle) {
    ctx.fail("%s meant for DUT cycle %lld completed in %lld", kind, static_cast<long long>(when),
             static_cast<long long>(out.dut_cycle));
  }
  return out;
}

// Complete an APB write exactly at the edge that ends DUT cycle `when`
inline ApbResult write_at(Context& ctx, int64_t when, uint16_t addr, uint32_t data) {
  return access_at(ctx, when, when, true, addr, data);
}

// Poll a register until (value & mask) == want
inline bool poll(Context& ctx, uint16_t addr, uint32_t mask, uint32_t want, uint64_t max_cycles) {
  const uint64_t end = ctx.cycle() + max_cycles;
  while (ctx.cycle() < end) {
    if ((ctx.read(addr) & mask) == want) return true;
  }
  return false;
}

}  // namespace wk
