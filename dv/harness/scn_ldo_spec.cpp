// LDO lanes around disables, switch-time writes, reset and refaults
#include <algorithm>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "ldo_util.h"
#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kTrim = 8;
constexpr int kLevel = 3;
constexpr uint32_t kKnownBits = WK_PCU_DOMAIN_STATE_VID_KNOWN | WK_PCU_DOMAIN_STATE_RATIO_KNOWN;

// Port samples by DUT cycle, kept while recording
struct Trace {
  std::map<int64_t, PortSample> samples;
  bool recording = false;

  const PortSample* at(int64_t dut) const {
    const auto found = samples.find(dut);
    return found == samples.end() ? nullptr : &found->second;
  }
};

std::shared_ptr<Trace> attach_trace(Context& ctx) {
  auto trace = std::make_shared<Trace>();
  ctx.after_edge.push_back([trace, &ctx](const PortSample& s) {
    if (trace->recording && s.rst_n) trace->samples[ctx.dut_cycle()] = s;
  });
  return trace;
}

std::vector<int> every_core() {
  std::vector<int> cores(kNumCores);
  for (int c = 0; c < kNumCores; ++c) cores[c] = c;
  return cores;
}

// Each core shows this regulate bit and setpoint in DUT cycles first to last; one report per core
void expect_ports(Context& ctx, const Trace& trace, const std::vector<int>& cores, int64_t first, int64_t last,
                  bool regulate, int vid, const char* what) {
  for (int c : cores) {
    for (int64_t k = first; k <= last; ++k) {
      const PortSample* s = trace.at(k);
      if (!s) {
        ctx.check(false, "%s: no sample of DUT cycle %lld", what, static_cast<long long>(k));
        return;
      }
      if (s->ldo_regulate[c] != regulate || s->ldo_vid[c] != vid) {
        ctx.check(false, "%s: core %d in DUT cycle %lld shows regulate %d, VID %d; expected %d, %d", what, c,
                  static_cast<long long>(k), static_cast<int>(s->ldo_regulate[c]), s->ldo_vid[c], regulate, vid);
        break;
      }
    }
  }
}

uint32_t read_at(Context& ctx, int64_t first_access, uint16_t addr) {
  const ApbResult result = access_at(ctx, first_access, first_access + 1, false, addr);
  ctx.check(!result.error, "read of 0x%04x in DUT cycle %lld returned PSLVERR", addr,
            static_cast<long long>(first_access));
  return result.rdata;
}

uint16_t fault_register(int core) { return core >= 32 ? WK_PCU_LDO_FAULT_HI : WK_PCU_LDO_FAULT; }

bool all_regulating(Context& ctx, const std::vector<int>& cores) {
  for (int c : cores)
    if (!ctx.last().ldo_regulate[c]) return false;
  return true;
}

// Lowest VID of the table whose ratio reaches `ratio`, or -1 when level 0's ratio covers it
int vid_for_ratio(const VfTable& table, int ratio) {
  if (ratio <= table[0].ratio) return -1;
  int need = 1 << 20;
  for (const VfPoint& point : table)
    if (point.ratio >= ratio) need = std::min(need, static_cast<int>(point.vid));
  return need;
}

}  // namespace

WK_SCENARIO(ldo_spec_dvfs_disable,
            "DVFS disable with lanes regulating: the lanes bypass one edge after the write, the known bits and the "
            "nominal VID clear one edge after it, or at the answer or error of a command still outstanding",
            200000) {
  LdoSetup setup;
  Bringup b;
  b.level = kLevel;
  ldo_bring_up(ctx, b, setup, std::vector<int>(kNumCores, kTrim));
  if (!settle_at(ctx, b.table, all_levels(kLevel))) ctx.fail("domains did not reach level %d", kLevel);
  expect_settled_lanes(ctx, b.table, all_levels(kLevel), setup, std::vector<int>(kNumCores, kTrim), "settled");

  const int nominal = b.table[kLevel].vid;
  const int boot = b.table[0].vid;
  const int before = expected_setpoint(nominal, kTrim, setup.vid_min);
  const int after = expected_setpoint(boot, kTrim, setup.vid_min);
  const int last_domain = domain_of_core(kNumCores - 1);
  const std::vector<int> cores = every_core();
  auto trace = attach_trace(ctx);
  trace->recording = true;

  // Disable with nothing outstanding
  {
    const char* what = "disable, nothing outstanding";
    ctx.info("%s: setpoint %d from N %d, then %d from the boot VID %d", what, before, nominal, after, boot);
    const int64_t w = ctx.dut_cycle() + 4;
    write_at(ctx, w, WK_PCU_DVFS_CTRL, 0);
    const uint32_t state = read_at(ctx, w + 2, WK_PCU_DOMAIN_STATE(last_domain));
    ctx.check(!(state & kKnownBits), "%s: DOMAIN_STATE of domain %d read in DUT cycle w + 2 keeps known bits (0x%08x)",
              what, last_domain, state);

    // Expect H at N from the edge after the write, the boot VID from the next, 255 once LDO_SWITCH is served
    const int early = static_cast<int>(read_at(ctx, w + 5, WK_PCU_LDO_HELD_VID(0)) & 0xff);
    const int last = static_cast<int>(read_at(ctx, w + 1 + setup.switch_time, WK_PCU_LDO_HELD_VID(0)) & 0xff);
    const int freed = static_cast<int>(read_at(ctx, w + 4 + setup.switch_time, WK_PCU_LDO_HELD_VID(0)) & 0xff);
    ctx.info("%s: held VID %d, %d, %d in DUT cycles w + 5, w + %d, w + %d", what, early, last, freed,
             1 + setup.switch_time, 4 + setup.switch_time);
    ctx.check(early == boot && last == boot && freed == 255,
              "%s: held VID of domain 0 reads %d, %d, %d; expected %d, %d, 255", what, early, last, freed, boot,
              boot);
    ctx.step(4);
    expect_ports(ctx, *trace, cores, w - 2, w + 1, true, before, what);
    expect_ports(ctx, *trace, cores, w + 2, w + 2, false, before, what);
    expect_ports(ctx, *trace, cores, w + 3, ctx.dut_cycle(), false, after, what);
  }

  // Enable again and settle
  set_dvfs_enable(ctx, true);
  if (!settle_at(ctx, b.table, all_levels(kLevel))) ctx.fail("domains did not settle after the enable");
  expect_settled_lanes(ctx, b.table, all_levels(kLevel), setup, std::vector<int>(kNumCores, kTrim),
                       "after the enable");

  // Disable while domain 0 has a voltage command outstanding
  {
    const char* what = "disable, command outstanding";
    trace->samples.clear();
    ctx.plants.vr[0].step_cycles = 20;
    set_domain_requests(ctx, 0, kLevel + 1);
    if (!ctx.wait_until([&]() { return ctx.last().vr_cmd_valid[0] && ctx.last().vr_cmd_ready[0]; }, 10000)) {
      ctx.fail("%s: domain 0 issued no voltage command", what);
    }
    const int64_t transfer = ctx.dut_cycle();
    const int64_t w = transfer + 6;
    write_at(ctx, w, WK_PCU_DVFS_CTRL, 0);
    const uint32_t busy = read_at(ctx, w + 2, WK_PCU_DOMAIN_STATE(0));
    const uint32_t idle = read_at(ctx, w + 5, WK_PCU_DOMAIN_STATE(last_domain));
    ctx.check((busy & kKnownBits) == kKnownBits, "%s: domain 0 lost a known bit before its answer (0x%08x)", what,
              busy);
    ctx.check(last_domain == 0 || !(idle & kKnownBits), "%s: domain %d keeps a known bit (0x%08x)", what,
              last_domain, idle);
    if (!ctx.wait_until([&]() { return ctx.last().vr_rsp_valid[0]; }, 2000)) {
      ctx.fail("%s: no answer to the voltage command", what);
    }
    const int64_t answer = ctx.dut_cycle();
    ctx.info("%s: transfer in DUT cycle %lld, write w = %lld, answer %lld", what, static_cast<long long>(transfer),
             static_cast<long long>(w), static_cast<long long>(answer));
    ctx.check(answer > w + 10, "%s: the answer came %lld cycles after the write, too soon to tell the edges apart",
              what, static_cast<long long>(answer - w));
    const uint32_t done = read_at(ctx, answer + 2, WK_PCU_DOMAIN_STATE(0));
    ctx.check(!(done & kKnownBits), "%s: domain 0 keeps a known bit after its answer (0x%08x)", what, done);
    ctx.step(4);

    // Expect domain 0's N at the acknowledged VID through the answer and the boot VID after it
    std::vector<int> first_domain, others;
    for (int c : cores) (domain_of_core(c) == 0 ? first_domain : others).push_back(c);
    expect_ports(ctx, *trace, cores, w - 2, w + 1, true, before, what);
    expect_ports(ctx, *trace, first_domain, w + 2, answer + 1, false, before, what);
    expect_ports(ctx, *trace, first_domain, answer + 2, ctx.dut_cycle(), false, after, what);
    expect_ports(ctx, *trace, others, w + 2, w + 2, false, before, what);
    expect_ports(ctx, *trace, others, w + 3, ctx.dut_cycle(), false, after, what);
  }

  // Enable again with domain 0 one level up
  ctx.plants.vr[0].step_cycles = 4;
  set_dvfs_enable(ctx, true);
  std::vector<int> levels = all_levels(kLevel);
  levels[0] = kLevel + 1;
  if (!settle_at(ctx, b.table, levels)) ctx.fail("domains did not settle after the second enable");
  expect_settled_lanes(ctx, b.table, levels, setup, std::vector<int>(kNumCores, kTrim), "after the second enable");

  // Disable while domain 0's voltage command is outstanding, then answer it with an error. A disabled
  // domain's known bits clear at the edge of the error, so N takes the boot VID there and not the
  // lower VID that a fault otherwise keeps.
  {
    const char* what = "disable, command fails";
    trace->samples.clear();
    ctx.plants.vr[0].step_cycles = 20;
    Inject error;
    error.error = true;
    ctx.plants.vr[0].inject(error);
    set_domain_requests(ctx, 0, kLevel + 2);
    if (!ctx.wait_until([&]() { return ctx.last().vr_cmd_valid[0] && ctx.last().vr_cmd_ready[0]; }, 10000)) {
      ctx.fail("%s: domain 0 issued no voltage command", what);
    }
    const int64_t w = ctx.dut_cycle() + 6;
    write_at(ctx, w, WK_PCU_DVFS_CTRL, 0);
    if (!ctx.wait_until([&]() { return ctx.last().vr_rsp_valid[0]; }, 2000)) {
      ctx.fail("%s: no answer to the voltage command", what);
    }
    const int64_t answer = ctx.dut_cycle();
    ctx.check(ctx.last().vr_rsp_error[0], "%s: the answer carried no error", what);
    const uint32_t state = read_at(ctx, answer + 2, WK_PCU_DOMAIN_STATE(0));
    ctx.info("%s: write w = %lld, error answer %lld, DOMAIN_STATE 0x%08x", what, static_cast<long long>(w),
             static_cast<long long>(answer), state);
    ctx.check((state & WK_PCU_DOMAIN_STATE_FAULT) && !(state & kKnownBits),
              "%s: DOMAIN_STATE of domain 0 reads 0x%08x after the error, expected the fault and no known bit", what,
              state);
    ctx.step(4);
    std::vector<int> first_domain;
    for (int c : cores)
      if (domain_of_core(c) == 0) first_domain.push_back(c);
    const int raised = expected_setpoint(b.table[kLevel + 1].vid, kTrim, setup.vid_min);
    expect_ports(ctx, *trace, first_domain, w - 2, w + 1, true, raised, what);
    expect_ports(ctx, *trace, first_domain, w + 2, answer + 1, false, raised, what);
    expect_ports(ctx, *trace, first_domain, answer + 2, ctx.dut_cycle(), false, after, what);
  }
  trace->recording = false;

  // Clear the fault and enable again with domain 0 two levels up
  ctx.plants.vr[0].step_cycles = 4;
  ctx.write_ok(WK_PCU_DVFS_FAULT, 1);
  set_dvfs_enable(ctx, true);
  levels[0] = kLevel + 2;
  if (!settle_at(ctx, b.table, levels)) ctx.fail("domains did not settle after the fault clear");
  expect_settled_lanes(ctx, b.table, levels, setup, std::vector<int>(kNumCores, kTrim), "after the fault clear");
  report_core_rule(ctx);
}

WK_SCENARIO(ldo_spec_switch,
            "LDO_SWITCH written during a bypass: lowered below and above the count served so far, and raised, "
            "with the lane regulating again at the edge the new value gives",
            200000) {
  LdoSetup setup;
  setup.switch_time = 20;
  Bringup b;
  b.level = kLevel;
  ldo_bring_up(ctx, b, setup, std::vector<int>(kNumCores, kTrim));

  // Keep the plant within the smallest LDO_SWITCH written here
  ctx.plants.ldo.switch_cycles = 4;
  if (!settle_at(ctx, b.table, all_levels(kLevel))) ctx.fail("domains did not reach level %d", kLevel);
  expect_settled_lanes(ctx, b.table, all_levels(kLevel), setup, std::vector<int>(kNumCores, kTrim), "settled");

  const int core = 0;
  const int setpoint = expected_setpoint(b.table[kLevel].vid, kTrim, setup.vid_min);
  auto trace = attach_trace(ctx);

  struct Trial {
    int from;
    int to;
    int write_offset;  // edge of the LDO_SWITCH write after the disable edge x
  };
  const Trial trials[] = {{20, 4, 8}, {20, 12, 6}, {4, 16, 4}};
  for (const Trial& trial : trials) {
    const std::string name = "LDO_SWITCH " + std::to_string(trial.from) + " to " + std::to_string(trial.to) +
                             " at x + " + std::to_string(trial.write_offset);
    const char* what = name.c_str();
    ctx.write_ok(WK_PCU_LDO_SWITCH, static_cast<uint32_t>(trial.from));
    ctx.step(8);
    trace->samples.clear();
    trace->recording = true;

    // Turn the core off at x and on at x + 2, so the lane may regulate from edge x + 3
    const int64_t x = ctx.dut_cycle() + 4;
    const int64_t z = x + trial.write_offset;
    write_at(ctx, x, WK_PCU_LDO_CORE(core), ldo_core_word(false, kTrim));
    write_at(ctx, x + 2, WK_PCU_LDO_CORE(core), ldo_core_word(true, kTrim));
    write_at(ctx, z, WK_PCU_LDO_SWITCH, static_cast<uint32_t>(trial.to));

    // Find the entry edge: B before edge e is e - x - 1, judged against the old value up to edge z
    // and the new one after it
    int64_t entry = -1;
    for (int64_t e = x + 3; entry < 0; ++e) {
      const int in_force = e <= z ? trial.from : trial.to;
      if (e - x - 1 >= in_force) entry = e;
    }
    ctx.info("%s: bypass from edge x + 1, regulation expected at edge x + %lld", what,
             static_cast<long long>(entry - x));

    // Read SWITCHED against the present value in the cycle that the entry edge ends. The read's setup
    // phase must come after the LDO_SWITCH write, so the shortest trial skips it.
    if (entry - 2 >= ctx.dut_cycle()) {
      const LaneState lane = decode_lane(read_at(ctx, entry, WK_PCU_LDO_CORE_STATE(core)));
      ctx.check(!lane.regulate && lane.switched && lane.setpoint == setpoint,
                "%s: in DUT cycle x + %lld core %d reads regulate %d, switched %d, setpoint %d; expected 0, 1, %d",
                what, static_cast<long long>(entry - x), core, lane.regulate, lane.switched, lane.setpoint,
                setpoint);
    }
    if (!ctx.wait_until([&]() { return ctx.dut_cycle() > entry + 2; }, 200)) ctx.fail("%s: stalled", what);
    expect_ports(ctx, *trace, {core}, x - 1, x + 1, true, setpoint, what);
    expect_ports(ctx, *trace, {core}, x + 2, entry, false, setpoint, what);
    expect_ports(ctx, *trace, {core}, entry + 1, ctx.dut_cycle(), true, setpoint, what);
    trace->recording = false;
    if (trial.to < trial.from) {
      ctx.check(entry < x + 1 + trial.from, "%s: the bypass was not shortened", what);
    }
  }
  ctx.expect_read(WK_PCU_LDO_SWITCH, 16, 0xff, "LDO_SWITCH after the trials");
  report_core_rule(ctx);
}

WK_SCENARIO(ldo_spec_reset,
            "reset with lanes regulating and the clock generators reset with the block: the per-core rule holds "
            "through the LDOs' switch time, which the ratio before the reset would have broken",
            200000) {
  LdoSetup setup;
  setup.switch_time = 16;
  const std::vector<int> trims = mixed_trims(setup.headroom);
  const int level = 5;
  Bringup b;
  b.level = level;
  ldo_bring_up(ctx, b, setup, trims);
  if (!settle_at(ctx, b.table, all_levels(level))) ctx.fail("domains did not reach level %d", level);
  expect_settled_lanes(ctx, b.table, all_levels(level), setup, trims, "settled");
  ctx.check(ctx.plants.ldo.switch_cycles == setup.switch_time && ctx.plants.ldo.bypass == LdoPlant::Bypass::Step,
            "the plant does not take the whole switch time to reach the rail");

  int regulating = 0;
  for (int c = 0; c < kNumCores; ++c) regulating += ctx.last().ldo_regulate[c];
  ctx.info("reset with %d lanes regulating at level %d, LDO_SWITCH %d", regulating, level, setup.switch_time);
  ctx.check(regulating > 0, "no lane regulated before the reset");

  // Count core cycles that the ratio before the reset would have left short
  const int need_before = vid_for_ratio(b.table, b.table[level].ratio);
  uint64_t short_cycles = 0;
  bool quiet = true;
  ctx.after_edge.push_back([&](const PortSample& s) {
    for (int c = 0; c < kNumCores; ++c) {
      if (ctx.plants.ldo.low[c] < need_before) ++short_cycles;
      quiet = quiet && !s.ldo_regulate[c];
    }
  });

  // Take the first reset edge, then drop the clock generators to their reset ratio with the block
  const uint64_t violations = ctx.checks.violations;
  const uint64_t judged = ctx.checks.ldo_checked + ctx.checks.ldo_exempt;
  ctx.hold_reset(true);
  ctx.step(1);
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.check(ctx.plants.cg[d].idle(), "clock generator of domain %d busy at the reset", d);
    ctx.plants.cg[d].value = b.table[0].ratio;
  }
  short_cycles = 0;
  quiet = true;
  const int window = setup.switch_time + 8;
  ctx.step(4);
  ctx.hold_reset(false);
  ctx.step(static_cast<uint64_t>(window - 4));
  ctx.after_edge.pop_back();

  const uint64_t judged_now = ctx.checks.ldo_checked + ctx.checks.ldo_exempt - judged;
  ctx.info("after the reset edge: %llu core cycles below VID %d that ratio %d needs, %llu core cycles judged",
           static_cast<unsigned long long>(short_cycles), need_before, b.table[level].ratio,
           static_cast<unsigned long long>(judged_now));
  ctx.check(quiet, "a lane regulated after the reset edge");
  ctx.check(short_cycles > 0, "no core stayed below the old ratio's VID, so the reset exercised nothing");
  ctx.check(judged_now == static_cast<uint64_t>(window + 1) * kNumCores,
            "the per-core rule judged %llu core cycles, expected %llu", static_cast<unsigned long long>(judged_now),
            static_cast<unsigned long long>((window + 1) * kNumCores));
  ctx.check(ctx.checks.violations == violations, "the per-core rule or another invariant failed after the reset");
  ctx.expect_read(WK_PCU_LDO_SWITCH, 0, 0xff, "LDO_SWITCH after the reset");

  // Bring everything up again
  ldo_bring_up(ctx, b, setup, trims);
  if (!settle_at(ctx, b.table, all_levels(level))) ctx.fail("domains did not reach level %d after the reset", level);
  expect_settled_lanes(ctx, b.table, all_levels(level), setup, trims, "after the reset");
  report_core_rule(ctx);
}

WK_SCENARIO(ldo_spec_held,
            "LDO_CTRL.ENABLE cleared with lanes regulating: each held VID stays at N until the bypass has lasted "
            "LDO_SWITCH cycles and reads 255 from the next edge, at LDO_SWITCH 12, 1 and 0",
            200000) {
  LdoSetup setup;
  Bringup b;
  b.level = kLevel;
  ldo_bring_up(ctx, b, setup, std::vector<int>(kNumCores, kTrim));

  // Let the plant reach the rail at once, within every LDO_SWITCH used here
  ctx.plants.ldo.switch_cycles = 0;
  if (!settle_at(ctx, b.table, all_levels(kLevel))) ctx.fail("domains did not reach level %d", kLevel);
  expect_settled_lanes(ctx, b.table, all_levels(kLevel), setup, std::vector<int>(kNumCores, kTrim), "settled");

  const int nominal = b.table[kLevel].vid;
  const int setpoint = expected_setpoint(nominal, kTrim, setup.vid_min);
  const std::vector<int> cores = every_core();
  auto trace = attach_trace(ctx);

  // Skip the read in DUT cycle w + 1 at LDO_SWITCH 0, whose setup phase would be the write's access cycle
  for (const int switch_time : {12, 1, 0}) {
    ctx.write_ok(WK_PCU_LDO_SWITCH, static_cast<uint32_t>(switch_time));
    for (const int offset : {1, 2}) {
      if (switch_time == 0 && offset == 1) continue;
      const std::string name = "LDO_SWITCH " + std::to_string(switch_time) + ", read at w + " +
                               std::to_string(switch_time + offset);
      const char* what = name.c_str();
      ctx.step(8);
      trace->samples.clear();
      trace->recording = true;
      const int64_t w = ctx.dut_cycle() + 4;
      write_at(ctx, w, WK_PCU_LDO_CTRL, ldo_ctrl_word(false, setup.droop_level));

      // Read the lane early in the bypass, where it keeps N, when there is room for the next read
      if (switch_time >= 4) {
        const LaneState lane = decode_lane(read_at(ctx, w + 2, WK_PCU_LDO_CORE_STATE(0)));
        ctx.check(!lane.regulate && !lane.switched && lane.held == nominal && lane.setpoint == setpoint,
                  "%s: core 0 reads regulate %d, switched %d, held %d, setpoint %d in DUT cycle w + 2", what,
                  lane.regulate, lane.switched, lane.held, lane.setpoint);
      }

      // Expect N up to DUT cycle w + 1 + LDO_SWITCH and 255 from the next
      const int held = static_cast<int>(read_at(ctx, w + switch_time + offset, WK_PCU_LDO_HELD_VID(0)) & 0xff);
      const int expected = offset == 1 ? nominal : 255;
      ctx.info("%s: held VID %d", what, held);
      ctx.check(held == expected, "%s: held VID of domain 0 reads %d, expected %d", what, held, expected);
      if (offset == 1) {
        const int later = static_cast<int>(read_at(ctx, w + switch_time + 4, WK_PCU_LDO_HELD_VID(0)) & 0xff);
        ctx.check(later == 255, "%s: held VID of domain 0 reads %d three cycles later, expected 255", what, later);
      }
      for (int d = 0; d < kNumDomains; ++d) {
        const int domain_held = read_held_vid(ctx, d);
        ctx.check(domain_held == 255, "%s: held VID of domain %d reads %d after the bypass was served", what, d,
                  domain_held);
      }
      expect_ports(ctx, *trace, cores, w - 2, w + 1, true, setpoint, what);
      expect_ports(ctx, *trace, cores, w + 2, ctx.dut_cycle(), false, setpoint, what);
      trace->recording = false;

      ctx.write_ok(WK_PCU_LDO_CTRL, ldo_ctrl_word(true, setup.droop_level));
      ctx.check(ctx.wait_until([&]() { return all_regulating(ctx, cores); }, 200),
                "%s: the lanes did not regulate after the enable", what);
    }
  }
  report_core_rule(ctx);
}

WK_SCENARIO(ldo_spec_refault,
            "a core faults again after a clear while still in the LDO pending mask: one log entry, and "
            "IRQ_STATUS.LDO_FAULT set at both fault edges",
            200000) {
  LdoSetup setup;
  Bringup b;
  b.level = kLevel;
  ldo_bring_up(ctx, b, setup, std::vector<int>(kNumCores, kTrim));
  if (!settle_at(ctx, b.table, all_levels(kLevel))) ctx.fail("domains did not reach level %d", kLevel);
  const std::vector<int> cores = every_core();
  ctx.check(all_regulating(ctx, cores), "the lanes did not all regulate");

  // Empty the log and the interrupt status
  for (int n = 0; n < 200 && pop_log(ctx).type != 0; ++n) {
  }
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_MASK);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_LDO_FAULT);
  ctx.check(!ctx.last().irq, "o_irq high before the faults");

  // Raise every core's pin in DUT cycle p and the last core's again in p + 4
  const int core = kNumCores - 1;
  const int64_t p = ctx.dut_cycle() + 6;
  auto trace = attach_trace(ctx);
  trace->recording = true;
  ctx.before_edge.push_back([&ctx, p, core](PortSample& s) {
    const int64_t dut = ctx.dut_cycle() + 1;
    for (int c = 0; c < kNumCores; ++c) s.ldo_fault[c] = dut == p || (c == core && dut == p + 4);
  });

  // Keep the arbiter busy every other edge with strays to an empty domain when few cores are ahead
  if (kNumCores < 8) {
    int empty = -1;
    for (int d = 0; d < kNumDomains && empty < 0; ++d)
      if (cores_in_domain(d) == 0) empty = d;
    if (empty < 0) ctx.fail("no empty domain for the strays");
    const uint32_t delay = static_cast<uint32_t>(p - ctx.dut_cycle());
    for (int n = 0; n < 40; ++n) ctx.plants.vr[empty].stray(b.table[0].vid, false, delay);
    ctx.info("strays to domain %d from DUT cycle %lld", empty, static_cast<long long>(p));
  }

  // Clear the interrupt at p + 3 and the fault at p + 5, between fault edges p + 2 and p + 6
  write_at(ctx, p + 3, WK_PCU_IRQ_STATUS, WK_PCU_IRQ_LDO_FAULT);
  write_at(ctx, p + 5, fault_register(core), 1u << (core % 32));
  ctx.step(6);
  ctx.before_edge.pop_back();
  trace->recording = false;

  struct Expect {
    int64_t dut;
    bool irq;
  };
  for (const Expect& e : {Expect{p + 2, false}, Expect{p + 3, true}, Expect{p + 4, false}, Expect{p + 5, false},
                          Expect{p + 6, false}, Expect{p + 7, true}, Expect{p + 8, true}}) {
    const PortSample* s = trace->at(e.dut);
    ctx.check(s && s->irq == e.irq, "o_irq in DUT cycle p + %lld is %d, expected %d",
              static_cast<long long>(e.dut - p), s ? static_cast<int>(s->irq) : -1, e.irq);
  }
  const PortSample* bypass = trace->at(p + 3);
  ctx.check(bypass && !bypass->ldo_regulate[core] && bypass->core_throttle[core] == 3,
            "core %d not in bypass with throttle 3 after the first fault edge", core);
  const uint64_t all_bits = kNumCores >= 64 ? ~0ull : (1ull << kNumCores) - 1;
  const uint64_t bits = read_fault_bits(ctx);
  ctx.check(bits == all_bits, "LDO_FAULT reads 0x%016llx after the second fault edge, expected 0x%016llx",
            static_cast<unsigned long long>(bits), static_cast<unsigned long long>(all_bits));

  // Clear the faults and count one entry per core
  ctx.step(static_cast<uint64_t>(setup.switch_time) + 8);
  clear_fault_bits(ctx, all_bits);
  std::vector<int> entries(kNumCores);
  uint32_t refault_time = 0;
  int others = 0;
  for (int n = 0; n < 300; ++n) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type != WK_PCU_EVENT_LDO_FAULT) {
      ++others;
      continue;
    }
    if (e.index < kNumCores) ++entries[e.index];
    if (e.index == core) refault_time = e.time;
  }
  int total = 0;
  for (int c = 0; c < kNumCores; ++c) {
    total += entries[c];
    ctx.check(entries[c] == 1, "core %d has %d LDO entries, expected 1", c, entries[c]);
  }
  ctx.info("%d LDO entries, %d other entries; core %d entered its holding register at DUT cycle %u, p + %lld", total,
           others, core, refault_time, static_cast<long long>(refault_time - p));

  // Require a log that never filled, so no LDO entry was dropped there
  ctx.check(total + others < 128, "%d entries reached the log, which may have dropped some", total + others);

  // Require the core still pending at its second fault edge p + 6
  ctx.check(static_cast<int64_t>(refault_time) > p + 6,
            "core %d left the pending mask at DUT cycle %u, before its second fault edge", core, refault_time);
  ctx.check(ctx.wait_until([&]() { return all_regulating(ctx, cores); }, 200),
            "the lanes did not regulate after the clears");
  report_core_rule(ctx);
}
