// Repeated droop escalation with its status bits still set
#include <map>

#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kDroopCodes = 60;
constexpr uint32_t kEscTime = 20;
constexpr uint32_t kHoldTime = 100;
constexpr int kEscalations = 3;

// Throttle of the first core of every domain, as the last sample shows it
bool every_domain_at(Context& ctx, int level) {
  for (int d = 0; d < kNumDomains; ++d) {
    for (int c = 0; c < kNumCores; ++c) {
      if (domain_of_core(c) != d) continue;
      if (ctx.last().core_throttle[c] != level) return false;
      break;
    }
  }
  return true;
}

}  // namespace

WK_SCENARIO(log_escalate_repeat, "every domain escalates to level 3, falls back to 2 and escalates again with "
            "DROOP_ESC_STATUS still set; one DROOP_ESCALATE entry per escalation and the interrupt status set "
            "again after software clears it", 200000) {
  using namespace wk;
  Bringup bringup;
  bring_up(ctx, bringup);

  // Site 0 drives every domain, both comparators within reach of the droop
  const int home = ctx.plants.sites[0].home;
  ctx.write_ok(WK_PCU_SITE_CAL(0), (static_cast<uint32_t>(kLoopOffset) & WK_PCU_SITE_CAL_OFFSET_MASK) |
                                       (kLoopGain << WK_PCU_SITE_CAL_GAIN_SHIFT));
  ctx.write_ok(WK_PCU_SITE_THRESH(0), WK_PCU_FIELD_PUT(48, WK_PCU_SITE_THRESH1_MASK, WK_PCU_SITE_THRESH1_SHIFT) |
                                          WK_PCU_FIELD_PUT(80, WK_PCU_SITE_THRESH2_MASK, WK_PCU_SITE_THRESH2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_HYST(0), 0x00080008);
  ctx.write_ok(WK_PCU_SITE_MASK(0), 0xFF);
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, kEscTime);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, kHoldTime);
  ctx.write_ok(WK_PCU_SITE_CTRL(0), WK_PCU_SITE_CTRL_ENABLE |
                                        WK_PCU_FIELD_PUT(home, WK_PCU_SITE_CTRL_HOME_MASK, WK_PCU_SITE_CTRL_HOME_SHIFT));
  ctx.step(50);
  if (!ctx.model.has_log()) ctx.fail("the model found no event log in this build");
  ctx.expect_read(WK_PCU_DROOP_LEVEL, 0, 0xFFFF, "DROOP_LEVEL before the droop");

  // Note the first cycle each escalation shows on the throttle
  std::vector<int64_t> shown;
  ctx.plants.sites[0].extra_droop_codes = kDroopCodes;
  for (int n = 0; n < kEscalations; ++n) {
    if (n > 0) {
      // Fall back to level 2 only, then droop again before the hold time lets it fall further
      ctx.plants.sites[0].extra_droop_codes = 0;
      if (!ctx.wait_until([&]() { return every_domain_at(ctx, 2); }, 4 * kHoldTime))
        ctx.fail("escalation %d: the domains never fell back to level 2", n);
      ctx.plants.sites[0].extra_droop_codes = kDroopCodes;
    }
    if (!ctx.wait_until([&]() { return every_domain_at(ctx, 3); }, 4 * kEscTime + 4 * kHoldTime))
      ctx.fail("escalation %d: the domains never reached level 3", n);
    shown.push_back(ctx.dut_cycle());
    ctx.info("escalation %d of every domain shown at cycle %lld", n, static_cast<long long>(shown.back()));
    ctx.step(4);
    ctx.expect_read(WK_PCU_DROOP_LEVEL, 0xFFFF, 0xFFFF, "DROOP_LEVEL at level 3");
    ctx.expect_read(WK_PCU_DROOP_ESC_STATUS, 0xFF, 0xFF, "DROOP_ESC_STATUS after an escalation");
    ctx.expect_read(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DROOP_ESCALATE, WK_PCU_IRQ_DROOP_ESCALATE,
                    "IRQ_STATUS.DROOP_ESCALATE after an escalation");

    // Clear the interrupt status after the first escalation only, never DROOP_ESC_STATUS
    if (n == 0) {
      ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DROOP_ESCALATE);
      ctx.expect_read(WK_PCU_IRQ_STATUS, 0, WK_PCU_IRQ_DROOP_ESCALATE, "IRQ_STATUS.DROOP_ESCALATE after its clear");
    }
  }

  // Release the droop and read the log
  ctx.plants.sites[0].extra_droop_codes = 0;
  if (!ctx.wait_until([&]() { return every_domain_at(ctx, 0); }, 8 * kHoldTime)) ctx.fail("the domains never fell to 0");
  ctx.step(16);
  std::map<int, std::vector<uint32_t>> times;
  int others = 0;
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type != WK_PCU_EVENT_DROOP_ESCALATE) {
      ++others;
      continue;
    }
    ctx.check(e.index < kNumDomains && e.data == 0, "DROOP_ESCALATE entry with index %u data 0x%x", e.index, e.data);
    times[e.index].push_back(e.time);
  }
  ctx.info("%d entries of other types", others);

  // Every domain logs each escalation, all domains at one edge, spaced as the throttle showed them
  for (int d = 0; d < kNumDomains; ++d) {
    const std::vector<uint32_t>& t = times[d];
    ctx.check(static_cast<int>(t.size()) == kEscalations, "domain %d has %zu DROOP_ESCALATE entries, expected %d", d,
              t.size(), kEscalations);
    if (static_cast<int>(t.size()) != kEscalations) continue;
    for (int n = 0; n < kEscalations; ++n) {
      ctx.check(t[n] == times[0][n], "escalation %d of domain %d at %u, domain 0 at %u", n, d, t[n], times[0][n]);
      if (n == 0) continue;
      const int64_t gap = static_cast<int64_t>(t[n]) - static_cast<int64_t>(t[n - 1]);
      ctx.check(gap == shown[n] - shown[n - 1], "domain %d: entries %d and %d are %lld cycles apart, the throttle "
                "showed %lld", d, n - 1, n, static_cast<long long>(gap), static_cast<long long>(shown[n] - shown[n - 1]));
    }
  }
  ctx.expect_read(WK_PCU_LOG_DROP, 0, 0xFFFF, "LOG_DROP");
  ctx.expect_read(WK_PCU_DROOP_ESC_STATUS, 0xFF, 0xFF, "DROOP_ESC_STATUS at the end");
}
