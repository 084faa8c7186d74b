// Stuck and missing sensor scenarios
#include <algorithm>
#include <memory>

#include "scenario_util.h"

namespace {

using namespace wk;

constexpr int kOffset = -640;
constexpr uint32_t kGain = 0x2800;
constexpr int kBootVid = 150;
constexpr int kQuiet = 360;   // calibrated 2500, above every release point used here
constexpr int kHeavy = 250;   // calibrated 2225, below both trip points

// Sensor lanes: a live code alternates by one so it never reads as stuck
struct Lanes {
  enum Mode { kLive, kHold, kMissing };
  std::vector<Mode> mode = std::vector<Mode>(kNumSites, kLive);
  std::vector<uint16_t> code = std::vector<uint16_t>(kNumSites, kQuiet);
  std::vector<int64_t> mode_since = std::vector<int64_t>(kNumSites, 0);
  std::vector<Mode> applied = std::vector<Mode>(kNumSites, kLive);
  bool toggle = false;

  void set(int site, Mode m, int new_code = kQuiet) {
    mode[site] = m;
    code[site] = static_cast<uint16_t>(new_code);
  }

  void before(PortSample& s) {
    toggle = !toggle;
    for (int site = 0; site < kNumSites; ++site) {
      if (mode[site] != applied[site]) {
        applied[site] = mode[site];
        mode_since[site] = static_cast<int64_t>(s.cycle);
      }
      s.sense_code[site] = static_cast<uint16_t>(code[site] + (mode[site] == kLive && toggle ? 1 : 0));
      s.sense_valid[site] = mode[site] != kMissing;
    }
  }
};

std::shared_ptr<Lanes> attach_lanes(Context& ctx) {
  auto lanes = std::make_shared<Lanes>();
  ctx.before_edge.push_back([lanes](PortSample& s) { lanes->before(s); });
  return lanes;
}

void program_site(Context& ctx, int site, int home, uint8_t mask) {
  ctx.write_ok(WK_PCU_SITE_CAL(site), (uint32_t(kOffset) & WK_PCU_SITE_CAL_OFFSET_MASK) |
                                          (kGain << WK_PCU_SITE_CAL_GAIN_SHIFT));
  ctx.write_ok(WK_PCU_SITE_THRESH(site), 80u | (160u << WK_PCU_SITE_THRESH2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_HYST(site), 32u | (32u << WK_PCU_SITE_HYST2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_MASK(site), mask);
  ctx.write_ok(WK_PCU_SITE_CTRL(site), WK_PCU_SITE_CTRL_ENABLE | (uint32_t(home) << WK_PCU_SITE_CTRL_HOME_SHIFT));
}

void set_limits(Context& ctx, int miss, int stuck, int good) {
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, miss);
  ctx.write_ok(WK_PCU_FAULT_STUCK_LIMIT, stuck);
  ctx.write_ok(WK_PCU_FAULT_GOOD_LIMIT, good);
}

// Cycles from a lane's mode change until pred holds
int64_t measure(Context& ctx, const Lanes& lanes, int site, const std::function<bool()>& pred, uint64_t limit) {
  if (!ctx.wait_until(pred, limit)) return -1;
  return static_cast<int64_t>(ctx.last().cycle) - lanes.mode_since[site];
}

bool live(Context& ctx, int site) { return (ctx.read(WK_PCU_FAULT_LIVE) >> site) & 1; }

}  // namespace

WK_SCENARIO(sense_faults, "stuck and missing sensors enter and leave fault, with their status and interrupt", 1000000) {
  auto lanes = attach_lanes(ctx);
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, kBootVid);
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, 0);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 0);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_SENSE_FAULT);
  program_site(ctx, 0, 0, 0x01);
  ctx.step(40);
  ctx.check(ctx.read(WK_PCU_FAULT_LIVE) == 0, "a live site is in fault with every limit at 0");

  // Stuck at a droop code: it trips, then the fault forces level 0
  ctx.info("stuck sensor, limit 16, good limit 4");
  set_limits(ctx, 0, 16, 4);
  ctx.step(20);
  lanes->set(0, Lanes::kHold, kHeavy);
  const int64_t throttled = measure(ctx, *lanes, 0, [&]() { return ctx.last().core_throttle[0] == 2; }, 40);
  const int64_t irq = measure(ctx, *lanes, 0, [&]() { return bool(ctx.last().irq); }, 100);
  const int64_t released = measure(ctx, *lanes, 0, [&]() { return ctx.last().core_throttle[0] == 0; }, 100);
  ctx.info("stuck droop code: throttle 2 after %lld cycles, interrupt after %lld, throttle 0 after %lld",
           static_cast<long long>(throttled), static_cast<long long>(irq), static_cast<long long>(released));
  ctx.check(throttled >= 1 && throttled <= 5, "stuck droop code did not throttle within 5 cycles");
  ctx.check(irq > 16, "stuck fault interrupt after %lld cycles, before 16 equal samples", static_cast<long long>(irq));
  // Forcing level 0 runs down the pipeline, then the level falls one step per edge
  ctx.check(released > irq && released <= irq + 5, "throttle fell %lld cycles after the fault interrupt",
            static_cast<long long>(released - irq));
  ctx.check(live(ctx, 0), "FAULT_LIVE does not show the stuck site");
  ctx.check((ctx.read(WK_PCU_FAULT_STUCK_STATUS) & 1) != 0, "FAULT_STUCK_STATUS clear while stuck");
  ctx.check((ctx.read(WK_PCU_SITE_STATUS(0)) & (WK_PCU_SITE_STATUS_FAULT | WK_PCU_SITE_STATUS_LEVEL_MASK)) ==
                WK_PCU_SITE_STATUS_FAULT,
            "SITE_STATUS does not read fault with level 0");
  ctx.check((ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SENSE_FAULT) != 0, "IRQ_STATUS.SENSE_FAULT clear");

  // The status is set again every cycle the condition holds
  ctx.write_ok(WK_PCU_FAULT_STUCK_STATUS, 0xFFFF);
  ctx.check((ctx.read(WK_PCU_FAULT_STUCK_STATUS) & 1) != 0, "FAULT_STUCK_STATUS stayed clear while still stuck");

  // Good samples clear the fault after the good limit
  lanes->set(0, Lanes::kLive);
  const int64_t cleared = measure(ctx, *lanes, 0, [&]() { return !ctx.model.site_fault(0); }, 100);
  ctx.step(4);
  ctx.info("live again: fault clears at good sample %lld (model)", static_cast<long long>(cleared + 1));
  ctx.check(!live(ctx, 0), "site still in fault after good samples");
  ctx.write_ok(WK_PCU_FAULT_STUCK_STATUS, 0xFFFF);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SENSE_FAULT);
  ctx.check(ctx.read(WK_PCU_FAULT_STUCK_STATUS) == 0, "FAULT_STUCK_STATUS did not clear");

  // Recovery interrupted by an invalid cycle starts counting again
  lanes->set(0, Lanes::kHold, kQuiet);
  ctx.step(30);
  ctx.check(live(ctx, 0), "second stuck spell did not fault");
  lanes->set(0, Lanes::kLive);
  ctx.step(2);
  lanes->set(0, Lanes::kMissing);
  ctx.step(1);
  lanes->set(0, Lanes::kLive);
  ctx.step(3);
  ctx.check(ctx.model.site_fault(0), "fault cleared before four consecutive good samples");
  ctx.step(10);
  ctx.check(!live(ctx, 0), "fault did not clear after four consecutive good samples");

  // Missing samples
  ctx.info("missing sensor, limit 8, good limit 4");
  set_limits(ctx, 8, 0, 4);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SENSE_FAULT);
  ctx.step(10);
  lanes->set(0, Lanes::kMissing, kHeavy);
  const int64_t missing = measure(ctx, *lanes, 0, [&]() { return ctx.model.site_fault(0); }, 40);
  ctx.step(6);
  ctx.info("missing: fault at invalid sample %lld (model), FAULT_MISS_STATUS 0x%x", static_cast<long long>(missing + 1),
           ctx.read(WK_PCU_FAULT_MISS_STATUS));
  ctx.check(ctx.last().core_throttle[0] == 0, "an invalid droop code throttled");
  ctx.check(live(ctx, 0), "FAULT_LIVE does not show the missing site");
  lanes->set(0, Lanes::kLive, kQuiet);
  ctx.step(12);
  ctx.check(!live(ctx, 0), "missing fault did not clear after good samples");
  ctx.write_ok(WK_PCU_FAULT_MISS_STATUS, 0xFFFF);
  ctx.check(ctx.read(WK_PCU_FAULT_MISS_STATUS) == 0, "FAULT_MISS_STATUS did not clear");

  // Good limit 0 counts as 1
  ctx.info("good limit 0");
  set_limits(ctx, 8, 0, 0);
  lanes->set(0, Lanes::kMissing);
  ctx.step(20);
  lanes->set(0, Lanes::kLive);
  const int64_t one = measure(ctx, *lanes, 0, [&]() { return !ctx.model.site_fault(0); }, 40);
  ctx.info("good limit 0: fault clears at good sample %lld (model)", static_cast<long long>(one + 1));
  ctx.check(one == 0, "good limit 0 did not clear the fault at the first good sample");

  // A healthy site still throttles a domain shared with a site in fault
  if (kNumSites >= 2) {
    ctx.info("healthy site beside a site in fault");
    program_site(ctx, 1, 0, 0x01);
    lanes->set(0, Lanes::kMissing);
    ctx.step(20);
    lanes->set(1, Lanes::kLive, kHeavy);
    ctx.step(8);
    ctx.check(ctx.last().core_throttle[0] == 2, "healthy site did not throttle beside a faulted one");
    lanes->set(1, Lanes::kLive, kQuiet);
    lanes->set(0, Lanes::kLive);
    ctx.step(20);
  } else {
    ctx.info("healthy site beside a site in fault: not run, this build has one site");
  }

  // Disabling a site clears its fault
  lanes->set(0, Lanes::kMissing);
  ctx.step(20);
  ctx.check(live(ctx, 0), "site not in fault before disable");
  ctx.write_ok(WK_PCU_SITE_CTRL(0), 0);
  ctx.step(4);
  ctx.check(!live(ctx, 0), "disabled site still in fault");
  lanes->set(0, Lanes::kLive);
  program_site(ctx, 0, 0, 0x01);
  ctx.step(10);

  // Counts saturate at 65,535
  ctx.info("missing limit 65535");
  set_limits(ctx, 65535, 0, 1);
  lanes->set(0, Lanes::kMissing);
  const int64_t saturated = measure(ctx, *lanes, 0, [&]() { return ctx.model.site_fault(0); }, 70000);
  ctx.step(70000 - static_cast<uint64_t>(std::max<int64_t>(saturated, 0)));
  ctx.info("missing limit 65535: fault at invalid sample %lld (model), still in fault %d",
           static_cast<long long>(saturated + 1), int(ctx.model.site_fault(0)));
  ctx.check(saturated + 1 == 65535, "fault at invalid sample %lld with the limit at 65535",
            static_cast<long long>(saturated + 1));
  ctx.check(live(ctx, 0), "site left fault while the miss count is saturated");
  lanes->set(0, Lanes::kLive);
  ctx.step(10);

  // Random spells at every site against the model
  ctx.info("random spells at every site");
  for (int site = 0; site < kNumSites; ++site)
    program_site(ctx, site, site % kNumDomains, static_cast<uint8_t>(1u << (site % kNumDomains)));
  const uint64_t spells = static_cast<uint64_t>(ctx.opt.get_int("spells", 400));
  uint64_t entered = 0;
  std::vector<bool> was(kNumSites, false);
  for (uint64_t n = 0; n < spells; ++n) {
    if (n % 40 == 0)
      set_limits(ctx, static_cast<int>(ctx.rng() % 3 == 0 ? 0 : 1 + ctx.rng() % 30),
                 static_cast<int>(ctx.rng() % 3 == 0 ? 0 : 1 + ctx.rng() % 30), static_cast<int>(ctx.rng() % 8));
    for (int site = 0; site < kNumSites; ++site) {
      const int pick = static_cast<int>(ctx.rng() % 6);
      lanes->set(site, pick < 3 ? Lanes::kLive : (pick < 5 ? Lanes::kHold : Lanes::kMissing),
                 ctx.rng() % 2 ? kQuiet : kHeavy);
    }
    if (ctx.rng() % 8 == 0) ctx.write_ok(WK_PCU_FAULT_STUCK_STATUS, static_cast<uint32_t>(ctx.rng()));
    if (ctx.rng() % 8 == 0) ctx.write_ok(WK_PCU_FAULT_MISS_STATUS, static_cast<uint32_t>(ctx.rng()));
    for (uint64_t k = 0, len = 1 + ctx.rng() % 50; k < len; ++k) {
      ctx.step();
      for (int site = 0; site < kNumSites; ++site) {
        if (ctx.model.site_fault(site) && !was[site]) ++entered;
        was[site] = ctx.model.site_fault(site);
      }
    }
    if (ctx.rng() % 4 == 0) ctx.read(WK_PCU_FAULT_LIVE);
  }
  ctx.info("random spells: %llu fault entries, model errors %d", static_cast<unsigned long long>(entered),
           ctx.model.errors());
  ctx.check(entered > 10, "only %llu fault entries in the random spells", static_cast<unsigned long long>(entered));
}
