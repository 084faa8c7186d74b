// LDO lanes through a droop, a fault clear, an enable toggle and a resync in a voltage ramp
#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "ldo_util.h"
#include "sense_cal.h"

namespace {

using namespace wk;

constexpr int kSwitch = 12;
constexpr int kResyncSwitch = 40;
constexpr int kTrim = 6;
constexpr int kThresh = 80;
constexpr int kStepCycles = 3;
constexpr int kResponseDelay = 4;

// Ports of the ramping domain and the lanes of every core, per sample
struct RampTrace {
  struct Sample {
    uint64_t cycle = 0;
    int64_t dut = 0;
    bool vr_transfer = false;
    bool vr_answer = false;
    bool vr_error = false;
    bool cg_valid = false;
    int cg_code = 0;
    std::vector<uint8_t> throttle;
    std::vector<bool> regulate;
  };
  int domain = 0;
  std::vector<Sample> samples;
  int64_t transfer = -1;
  int64_t answer = -1;

  // Sensor of site 0: quiet, or below the trip point in [droop_from, droop_to)
  int quiet_code = 0;
  int droop_code = 0;
  int64_t droop_from = -1;
  int64_t droop_to = -1;

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this](PortSample& s) {
      const int64_t cycle = static_cast<int64_t>(s.cycle);
      s.sense_code[0] = static_cast<uint16_t>(cycle >= droop_from && cycle < droop_to ? droop_code : quiet_code);
      s.sense_valid[0] = true;
    });
    ctx.after_edge.push_back([this, &ctx](const PortSample& s) {
      Sample x;
      x.cycle = s.cycle;
      x.dut = ctx.mirror.dut_cycle;
      x.vr_transfer = s.vr_cmd_valid[domain] && s.vr_cmd_ready[domain];
      x.vr_answer = s.vr_rsp_valid[domain];
      x.vr_error = s.vr_rsp_error[domain];
      x.cg_valid = s.cg_cmd_valid[domain];
      x.cg_code = s.cg_cmd_ratio[domain];
      x.throttle = s.core_throttle;
      x.regulate = s.ldo_regulate;
      if (x.vr_transfer) transfer = static_cast<int64_t>(s.cycle);
      if (x.vr_answer) answer = static_cast<int64_t>(s.cycle);
      samples.push_back(std::move(x));
    });
  }

  const Sample* at(int64_t cycle) const {
    if (samples.empty() || cycle < static_cast<int64_t>(samples.front().cycle)) return nullptr;
    const size_t index = static_cast<size_t>(cycle - static_cast<int64_t>(samples.front().cycle));
    return index < samples.size() ? &samples[index] : nullptr;
  }

  // Edge at which the core's lane left regulation after `from`, or -1
  int64_t bypass_edge(int core, int64_t from) const {
    for (int64_t k = from; at(k); ++k)
      if (at(k - 1) && at(k - 1)->regulate[core] && !at(k)->regulate[core]) return k - 1;
    return -1;
  }

  // Edge at which the core's lane regulates again after a bypass that began at `bypass`, or -1
  int64_t return_edge(int core, int64_t bypass) const {
    for (int64_t k = bypass + 1; at(k); ++k)
      if (at(k)->regulate[core]) return k - 1;
    return -1;
  }

  // First sample after `from` with a clock-generator command to `code`, or -1
  int64_t clock_command(int64_t from, int code) const {
    for (int64_t k = from; at(k); ++k)
      if (at(k)->cg_valid && at(k)->cg_code == code) return k;
    return -1;
  }
};

enum class Kind { Calibrate, Droop, FaultClear, CoreToggle, GlobalToggle, Resync };

struct Trial {
  Kind kind;
  int offset = 0;  // droop: bypass edge less the answer edge
};

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::Calibrate: return "calibration ramp";
    case Kind::Droop: return "droop";
    case Kind::FaultClear: return "fault clear";
    case Kind::CoreToggle: return "core enable toggle";
    case Kind::GlobalToggle: return "global enable toggle";
    default: return "sequencer resync";
  }
}

}  // namespace

WK_SCENARIO(ldo_droop_ramp,
            "a droop with a short hold in a voltage ramp at every phase of the answer, and a fault clear, enable "
            "toggles and a sequencer resync in a ramp: lanes stay in bypass for LDO_SWITCH cycles and the held VID "
            "keeps the frequency down",
            600000) {
  const VfTable table = standard_table();
  const int domain = domain_of_core(0);
  const std::vector<int> lanes = cores_of(domain);
  const uint32_t dvfs_bit = 1u << domain;

  // Sequencers at level 2, every core regulating with trim 6, droop bypass at level 1
  Bringup bringup;
  bringup.level = 2;
  LdoSetup setup;
  setup.switch_time = kSwitch;
  setup.droop_level = 1;
  ldo_bring_up(ctx, bringup, setup, std::vector<int>(kNumCores, kTrim));
  ctx.plants.vr[domain].step_cycles = kStepCycles;
  ctx.plants.vr[domain].response_delay = kResponseDelay;

  // Site 0 watches the domain, comparator 1 only, no hold
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, 0);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 0);
  ctx.write_ok(WK_PCU_SITE_CAL(0), (uint32_t(kCalOffset) & WK_PCU_SITE_CAL_OFFSET_MASK) |
                                       (kCalGain << WK_PCU_SITE_CAL_GAIN_SHIFT));
  ctx.write_ok(WK_PCU_SITE_THRESH(0), kThresh | (4095u << WK_PCU_SITE_THRESH2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_HYST(0), 0);
  ctx.write_ok(WK_PCU_SITE_MASK(0), 1u << domain);
  ctx.write_ok(WK_PCU_SITE_CTRL(0),
               WK_PCU_SITE_CTRL_ENABLE | (uint32_t(domain) << WK_PCU_SITE_CTRL_HOME_SHIFT));

  auto trace = std::make_shared<RampTrace>();
  trace->domain = domain;
  trace->quiet_code = code_at_or_above(16 * table[kNumLevels - 1].vid + 64);
  trace->attach(ctx);
  auto all_regulating = [&]() {
    for (int c = 0; c < kNumCores; ++c)
      if (!ctx.last().ldo_regulate[c]) return false;
    return true;
  };
  int level = 2;
  ctx.check(wait_domains_at(ctx, table, all_levels(level), 20000), "domains did not settle at level 2");
  ctx.check(ctx.wait_until(all_regulating, 200), "the lanes did not all regulate at level 2");
  const uint64_t judged_from = ctx.checks.ldo_checked + ctx.checks.ldo_exempt;
  const uint64_t cycle_from = ctx.cycle();
  ctx.info("domain %d with %zu cores, LDO_SWITCH %d, trim %d, regulator %d cycles a code and %d to answer", domain,
           lanes.size(), kSwitch, kTrim, kStepCycles, kResponseDelay);

  std::vector<Trial> trials = {{Kind::Calibrate}};
  for (int offset : {-(kSwitch + 3), -kSwitch, -(kSwitch - 1), -8, -4, -2, -1, 0, 1})
    trials.push_back({Kind::Droop, offset});
  trials.push_back({Kind::FaultClear});
  trials.push_back({Kind::CoreToggle});
  trials.push_back({Kind::GlobalToggle});
  trials.push_back({Kind::Resync});

  int64_t delay = -1;  // answer edge less transfer edge of a one-level raise
  int64_t dut_offset = 0;
  for (const Trial& trial : trials) {
    // Back to level 2 from the top
    if (level == kNumLevels - 1) {
      set_domain_requests(ctx, domain, 2);
      level = 2;
      ctx.check(wait_domains_at(ctx, table, all_levels(level), 20000), "domain %d did not fall to level 2", domain);
      ctx.check(ctx.wait_until(all_regulating, 200), "the lanes did not all regulate after the fall");
    }
    const int target = level + 1;
    const std::string name = std::string(kind_name(trial.kind)) +
                             (trial.kind == Kind::Droop ? " at offset " + std::to_string(trial.offset) : "") +
                             ", level " + std::to_string(level) + " to " + std::to_string(target);
    const char* what = name.c_str();
    if (trial.kind == Kind::Resync) {
      Inject error;
      error.error = true;
      error.apply = true;
      ctx.plants.vr[domain].inject(error);
      ctx.plants.vr[domain].response_delay = 1;
      ctx.plants.cg[domain].lock_delay = 2;
      ctx.plants.cg[domain].response_delay = 1;
      ctx.write_ok(WK_PCU_LDO_SWITCH, kResyncSwitch);
    }
    const int switch_time = trial.kind == Kind::Resync ? kResyncSwitch : kSwitch;

    // Raise and wait for the voltage command to transfer
    const int64_t before = trace->transfer;
    set_domain_requests(ctx, domain, target);
    if (!ctx.wait_until([&]() { return trace->transfer != before; }, 9000)) ctx.fail("%s: no voltage command", what);
    const int64_t transfer = trace->transfer;
    const int64_t predicted = delay < 0 ? -1 : transfer + delay;
    dut_offset = static_cast<int64_t>(ctx.cycle()) - 1 - ctx.dut_cycle();
    auto place_write = [&](int64_t edge, uint16_t addr, uint32_t data) {
      write_at(ctx, edge - dut_offset, addr, data);
    };
    auto step_to = [&](int64_t cycle) {
      while (static_cast<int64_t>(ctx.cycle()) < cycle) ctx.step();
    };
    int64_t mark = -1;  // edge of the trial's own event: the fault edge, the disable or the clear

    switch (trial.kind) {
      case Kind::Droop: {
        // A crossing sampled at edge n bypasses the lanes at edge n + 4, and a quiet sample at m lowers the level
        // at edge m + 3, so the droop ends at edge answer + 2
        trace->droop_code = code_below(16 * table[level].vid - kThresh - 8);
        trace->droop_from = predicted + trial.offset - 4;
        trace->droop_to = predicted - 1;
        break;
      }
      case Kind::FaultClear: {
        // Fault edge two edges before the answer, clear two edges after it
        step_to(predicted - 4);
        inject_faults(ctx, {lanes.front()}, 1);
        mark = predicted - 2;
        place_write(predicted + 2, WK_PCU_LDO_FAULT + (lanes.front() >= 32 ? 4 : 0), 1u << (lanes.front() % 32));
        break;
      }
      case Kind::CoreToggle: {
        place_write(predicted - 2, WK_PCU_LDO_CORE(lanes.front()), ldo_core_word(false, kTrim));
        place_write(predicted, WK_PCU_LDO_CORE(lanes.front()), ldo_core_word(true, kTrim));
        mark = predicted - 2;
        break;
      }
      case Kind::GlobalToggle: {
        place_write(predicted - 2, WK_PCU_LDO_CTRL, ldo_ctrl_word(false, setup.droop_level));
        place_write(predicted, WK_PCU_LDO_CTRL, ldo_ctrl_word(true, setup.droop_level));
        mark = predicted - 2;
        break;
      }
      case Kind::Resync: {
        if (!ctx.wait_until([&]() { return trace->answer > transfer; }, 2000)) ctx.fail("%s: no error answer", what);
        mark = trace->answer + 3;
        place_write(mark, WK_PCU_DVFS_FAULT, dvfs_bit);
        break;
      }
      default:
        break;
    }

    // Let the ramp finish and the lanes return
    const bool settled = ctx.wait_until(
        [&]() { return domain_at(ctx, table, domain, target) && all_regulating(); }, 9000);
    ctx.check(settled, "%s: the domain did not settle at level %d with every lane regulating", what, target);
    trace->droop_from = trace->droop_to = -1;
    ctx.step(4);
    level = target;

    // Answer edge, and the first one the calibration gives
    int64_t answer = -1;
    for (int64_t k = transfer + 1; trace->at(k); ++k) {
      if (trace->at(k)->vr_answer) {
        answer = k;
        break;
      }
    }
    if (answer < 0) ctx.fail("%s: no answer after the transfer", what);
    if (trial.kind == Kind::Calibrate) {
      delay = answer - transfer;
      ctx.info("%s: answer %lld edges after the transfer", what, static_cast<long long>(delay));
      ctx.check(delay >= kSwitch + 12, "the ramp of %lld edges is too short to place the droops",
                static_cast<long long>(delay));
      continue;
    }
    ctx.check(trial.kind == Kind::Resync || answer == predicted, "%s: answer at edge %lld, placed for %lld", what,
              static_cast<long long>(answer), static_cast<long long>(predicted));

    // Per core: bypass edge, the edge it regulates again, and the one the lane rules give
    int64_t served = answer;
    std::vector<int> cores = trial.kind == Kind::GlobalToggle ? std::vector<int>() : lanes;
    if (trial.kind == Kind::GlobalToggle)
      for (int c = 0; c < kNumCores; ++c) cores.push_back(c);
    int64_t droop_allowed = -1;
    if (trial.kind == Kind::Droop) {
      // Throttle back to 0 in sample t0, so the level fell at edge t0 - 2 and the lanes see it from edge t0 - 1
      for (int64_t k = predicted + trial.offset + 1; trace->at(k); ++k) {
        if (trace->at(k)->throttle[lanes.front()] == 0) {
          droop_allowed = k - 1;
          break;
        }
      }
      ctx.check(droop_allowed == answer + 3, "%s: droop allows regulation from edge %lld, placed for %lld", what,
                static_cast<long long>(droop_allowed), static_cast<long long>(answer + 3));
    }
    std::string line;
    for (int core : cores) {
      const int64_t bypass = trace->bypass_edge(core, transfer);
      const int64_t back = bypass < 0 ? -1 : trace->return_edge(core, bypass);
      int64_t expected = -1;
      bool exact = true;
      const bool touched = core == lanes.front() || trial.kind == Kind::GlobalToggle;
      switch (trial.kind) {
        case Kind::Droop:
          ctx.check(bypass == answer + std::min(trial.offset, 1), "%s: core %d bypass at edge %lld, placed for %lld",
                    what, core, static_cast<long long>(bypass), static_cast<long long>(answer + trial.offset));
          expected = std::max(bypass + kSwitch, droop_allowed);
          break;
        case Kind::FaultClear:
          // The clear lets the lane regulate from the edge after it
          expected = touched ? std::max(mark + kSwitch, predicted + 3) : answer + 1 + kSwitch;
          if (touched)
            ctx.check(bypass == mark, "%s: core %d bypass at edge %lld, fault edge %lld", what, core,
                      static_cast<long long>(bypass), static_cast<long long>(mark));
          break;
        case Kind::CoreToggle:
        case Kind::GlobalToggle:
          // The enable written at edge w is used from edge w + 1, so the disable bypasses at w + 1
          expected = touched ? std::max(mark + 1 + kSwitch, answer + 1) : answer + 1 + kSwitch;
          if (touched)
            ctx.check(bypass == mark + 1, "%s: core %d bypass at edge %lld, expected %lld", what, core,
                      static_cast<long long>(bypass), static_cast<long long>(mark + 1));
          break;
        default:
          // The sequencer is ready again only once the resync's voltage command completes
          expected = bypass + switch_time;
          exact = false;
          break;
      }
      if (domain_of_core(core) == domain) served = std::max(served, bypass + switch_time);
      const bool ok = back >= 0 && (exact ? back == expected : back >= expected);
      ctx.check(ok, "%s: core %d left regulation at edge %lld and regulated again at %lld, expected %s%lld", what,
                core, static_cast<long long>(bypass), static_cast<long long>(back), exact ? "" : "no earlier than ",
                static_cast<long long>(expected));
      if (core == cores.front())
        line = "bypass " + std::to_string(bypass - answer) + ", back " + std::to_string(back - answer);
    }

    // The frequency raise waits for every lane of the domain to serve its bypass
    const int64_t clock = trace->clock_command(answer + 1, table[target].ratio);
    const int64_t earliest = served + 2;
    ctx.check(clock >= earliest, "%s: frequency command to %d valid in sample %lld, before the lanes' held VID allows "
              "it (sample %lld)", what, table[target].ratio, static_cast<long long>(clock),
              static_cast<long long>(earliest));
    ctx.check(trial.kind == Kind::Resync || (clock >= 0 && clock <= earliest + 6),
              "%s: frequency command in sample %lld, expected by %lld", what, static_cast<long long>(clock),
              static_cast<long long>(earliest + 6));
    ctx.info("%s: answer at edge %lld; first lane %s; frequency command %lld edges after the answer", what,
             static_cast<long long>(answer), line.c_str(), static_cast<long long>(clock - answer));

    if (trial.kind == Kind::Resync) {
      // The resync must be shorter than the switch time, or it tests nothing
      int64_t known = -1;
      for (int64_t k = mark + 1; trace->at(k); ++k)
        if (trace->at(k)->vr_answer && !trace->at(k)->vr_error) {
          known = k;
          break;
        }
      ctx.info("%s: fault cleared at edge %lld, resync voltage answer %lld edges later", what,
               static_cast<long long>(mark), static_cast<long long>(known - mark));
      ctx.check(known > 0 && known < mark + switch_time - 2, "%s: the resync took %lld edges, not shorter than %d",
                what, static_cast<long long>(known - mark), switch_time);
      ctx.write_ok(WK_PCU_LDO_SWITCH, kSwitch);
      ctx.plants.vr[domain].response_delay = kResponseDelay;
    }
  }

  // A global disable holds the lanes' held VID at the rail VID until the bypass is served, then frees it
  {
    const int nominal = table[level].vid;
    ctx.write_ok(WK_PCU_LDO_CTRL, ldo_ctrl_word(false, setup.droop_level));
    const int early = read_held_vid(ctx, domain);
    ctx.step(kSwitch + 4);
    const int late = read_held_vid(ctx, domain);
    ctx.info("global disable: held VID %d just after it and %d after LDO_SWITCH cycles", early, late);
    ctx.check(early == nominal, "held VID %d just after a global disable, expected %d until the bypass is served",
              early, nominal);
    ctx.check(late == 255, "held VID %d after the bypass was served with LDO control disabled", late);
    ctx.write_ok(WK_PCU_LDO_CTRL, ldo_ctrl_word(true, setup.droop_level));
    ctx.check(ctx.wait_until(all_regulating, 200), "the lanes did not regulate after the enable");
  }

  // The per-core rule judged every core at every edge
  const uint64_t judged = ctx.checks.ldo_checked + ctx.checks.ldo_exempt - judged_from;
  const uint64_t edges = ctx.cycle() - cycle_from;
  ctx.info("per-core rule judged %llu core cycles over %llu edges", static_cast<unsigned long long>(judged),
           static_cast<unsigned long long>(edges));
  ctx.check(judged == edges * kNumCores, "the per-core rule skipped %lld core cycles",
            static_cast<long long>(edges * kNumCores) - static_cast<long long>(judged));
  report_core_rule(ctx);
}
