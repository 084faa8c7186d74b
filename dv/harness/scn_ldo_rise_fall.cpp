// Order of rail, lanes and frequency through level rises and falls
#include "ldo_util.h"

namespace {

using namespace wk;

int find(const LaneTrace& trace, size_t from, const std::function<bool(const LaneTrace::Sample&)>& pred) {
  for (size_t i = from; i < trace.samples.size(); ++i) {
    if (pred(trace.samples[i])) return static_cast<int>(i);
  }
  return -1;
}

// Rise: rail up, acknowledge, rising lanes in bypass for LDO_SWITCH cycles, then the frequency
void check_rise(Context& ctx, const LaneTrace& trace, const VfTable& table, int from, int to, const LdoSetup& setup,
                const std::vector<int>& trims) {
  const int d = trace.domain;
  const int tv = find(trace, 0, [&](const LaneTrace::Sample& x) { return x.vr_transfer && x.vr_code == table[to].vid; });
  const int ta = tv < 0 ? -1 : find(trace, tv, [](const LaneTrace::Sample& x) { return x.vr_response; });
  const int tf = find(trace, 0, [](const LaneTrace::Sample& x) { return x.cg_valid; });
  if (tv < 0 || ta < 0 || tf < 0) {
    ctx.check(false, "domain %d rise %d to %d: voltage command %d, response %d, frequency command %d not all seen", d,
              from, to, tv, ta, tf);
    return;
  }
  ctx.check(tf > ta, "domain %d rise: frequency command in sample %d before the rail's response in %d", d, tf, ta);

  const std::vector<int> cores = cores_of(d);
  int last_entry = -1;
  for (size_t k = 0; k < cores.size(); ++k) {
    const int c = cores[k];
    const int trim = trims[c] >= 0 ? trims[c] : 0;
    const int before = expected_setpoint(table[from].vid, trim, setup.vid_min);
    const int after = expected_setpoint(table[to].vid, trim, setup.vid_min);
    const bool regulating = trace.samples[tv].regulate[k];
    if (!regulating) continue;
    if (after <= before) {
      // A setpoint held at the floor keeps regulating
      const int out = find(trace, tv, [&](const LaneTrace::Sample& x) { return !x.regulate[k]; });
      ctx.check(out < 0 || out > tf, "domain %d rise: core %d left regulation in sample %d with its setpoint held", d, c,
                out);
      continue;
    }
    const int entry = find(trace, ta, [&](const LaneTrace::Sample& x) { return !x.regulate[k]; });
    const int early = find(trace, tv, [&](const LaneTrace::Sample& x) { return !x.regulate[k]; });
    ctx.check(early == entry, "domain %d rise: core %d went to bypass in sample %d, before the response in %d", d, c,
              early, ta);
    if (entry < 0 || entry > ta + 4) {
      ctx.check(false, "domain %d rise: core %d not in bypass within four samples of the response (%d, %d)", d, c, entry,
                ta);
      continue;
    }
    ctx.check(trace.samples[entry].vid[k] == after, "domain %d rise: core %d presents %d in bypass, expected %d", d, c,
              trace.samples[entry].vid[k], after);
    for (int i = entry; i < entry + setup.switch_time && i < static_cast<int>(trace.samples.size()); ++i) {
      if (trace.samples[i].regulate[k]) {
        ctx.check(false, "domain %d rise: core %d regulates again after %d bypass cycles", d, c, i - entry);
        break;
      }
    }
    ctx.check(tf >= entry + setup.switch_time,
              "domain %d rise: frequency command in sample %d, core %d in bypass only from %d (LDO_SWITCH %d)", d, tf, c,
              entry, setup.switch_time);
    last_entry = std::max(last_entry, entry);
  }

  // The wait ends once the last lane has served its switch time
  const int due = last_entry < 0 ? ta : last_entry + setup.switch_time;
  ctx.check(tf <= due + 8, "domain %d rise: frequency command in sample %d, the held VID allowed it from about %d", d, tf,
            due);
}

// Fall: frequency down, voltage command issued, setpoints down at once without bypass, rail down
void check_fall(Context& ctx, const LaneTrace& trace, const VfTable& table, int from, int to, const LdoSetup& setup,
                const std::vector<int>& trims) {
  const int d = trace.domain;
  const int tf = find(trace, 0, [&](const LaneTrace::Sample& x) { return x.cg_transfer && x.cg_code == table[to].ratio; });
  const int tv = find(trace, 0, [&](const LaneTrace::Sample& x) { return x.vr_valid; });
  const int ta = tv < 0 ? -1 : find(trace, tv, [](const LaneTrace::Sample& x) { return x.vr_response; });
  if (tf < 0 || tv < 0 || ta < 0) {
    ctx.check(false, "domain %d fall %d to %d: frequency command %d, voltage command %d, response %d not all seen", d,
              from, to, tf, tv, ta);
    return;
  }
  ctx.check(tv > tf && trace.samples[tv].vr_code == table[to].vid,
            "domain %d fall: voltage command %d in sample %d, frequency command in %d", d, trace.samples[tv].vr_code, tv,
            tf);

  const std::vector<int> cores = cores_of(d);
  for (size_t k = 0; k < cores.size(); ++k) {
    const int c = cores[k];
    const int trim = trims[c] >= 0 ? trims[c] : 0;
    if (!trace.samples[tv].regulate[k]) continue;
    if (!headroom_holds(table[to].vid, trim, setup.vid_min, setup.headroom)) continue;
    const int after = expected_setpoint(table[to].vid, trim, setup.vid_min);
    const int moved = find(trace, tv, [&](const LaneTrace::Sample& x) { return x.vid[k] == after; });
    ctx.check(moved >= 0 && moved <= tv + 3, "domain %d fall: core %d presents %d from sample %d, voltage command in %d",
              d, c, after, moved, tv);
    for (int i = tf; i <= ta + 2 && i < static_cast<int>(trace.samples.size()); ++i) {
      if (!trace.samples[i].regulate[k]) {
        ctx.check(false, "domain %d fall: core %d left regulation in sample %d", d, c, i);
        break;
      }
    }
  }
}

}  // namespace

WK_SCENARIO(ldo_rise_fall, "level rises and falls with mixed trims: rail, acknowledge, bypass, frequency, regulation",
            300000) {
  using namespace wk;
  LdoSetup setup;
  setup.headroom = 4;
  setup.switch_time = static_cast<int>(ctx.opt.get_int("switch", 40));
  setup.vid_min = 100;
  const std::vector<int> trims = mixed_trims(setup.headroom);
  if (ctx.opt.get_int("ramp", 0)) ctx.plants.ldo.bypass = LdoPlant::Bypass::Ramp;

  Bringup b;
  b.level = 1;
  ldo_bring_up(ctx, b, setup, trims);
  if (!settle_at(ctx, b.table, all_levels(1))) ctx.fail("domains did not reach level 1");
  expect_settled_lanes(ctx, b.table, all_levels(1), setup, trims, "level 1");

  // Domain whose held VID the first rise must hold back
  int probe = -1;
  for (int c = 0; c < kNumCores && probe < 0; ++c) {
    if (trims[c] >= 0 && headroom_holds(b.table[1].vid, trims[c], setup.vid_min, setup.headroom) &&
        expected_setpoint(b.table[4].vid, trims[c], setup.vid_min) > expected_setpoint(b.table[1].vid, trims[c], setup.vid_min))
      probe = domain_of_core(c);
  }

  struct Step {
    int from, to;
  };
  const Step steps[] = {{1, 4}, {4, 7}, {7, 2}, {2, 0}, {0, 7}, {7, 0}};
  for (const Step& step : steps) {
    ctx.info("level %d to %d", step.from, step.to);
    std::vector<LaneTrace> traces(kNumDomains);
    for (int d = 0; d < kNumDomains; ++d) traces[d].attach(ctx, d);
    for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(step.to);
    ctx.wait_strobe();

    // While the probe domain waits on its held VID, software sees it below the target
    if (step.from == 1 && probe >= 0) {
      const uint64_t answered = ctx.plants.vr[probe].answered;
      if (!ctx.wait_until([&]() { return ctx.plants.vr[probe].answered > answered; }, 3000))
        ctx.fail("domain %d's rise was not answered", probe);
      ctx.step(2);
      const int held = read_held_vid(ctx, probe);
      const uint32_t state = domain_state(ctx, probe);
      const int vid = state_field(state, WK_PCU_DOMAIN_STATE_VID_MASK, WK_PCU_DOMAIN_STATE_VID_SHIFT);
      ctx.info("domain %d waits: acknowledged VID %d, held VID %d, clock command valid %d", probe, vid, held,
               static_cast<int>(ctx.last().cg_cmd_valid[probe]));
      ctx.check(vid == b.table[4].vid && held < b.table[4].vid && !ctx.last().cg_cmd_valid[probe],
                "domain %d during the wait: acknowledged VID %d, held VID %d, clock command valid %d", probe, vid, held,
                static_cast<int>(ctx.last().cg_cmd_valid[probe]));
    }

    if (!wait_domains_at(ctx, b.table, all_levels(step.to), 20000)) ctx.fail("domains did not reach level %d", step.to);
    ctx.step(300);
    ctx.after_edge.clear();
    for (int d = 0; d < kNumDomains; ++d) {
      if (cores_in_domain(d) == 0) continue;
      if (step.to > step.from) {
        check_rise(ctx, traces[d], b.table, step.from, step.to, setup, trims);
      } else {
        check_fall(ctx, traces[d], b.table, step.from, step.to, setup, trims);
      }
    }
    expect_settled_lanes(ctx, b.table, all_levels(step.to), setup, trims, "settled");
  }
  report_core_rule(ctx);
}
