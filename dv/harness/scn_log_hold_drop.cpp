// Events at full holding registers, and resonance-set entries at a full log
#include <map>

#include "log_util.h"

namespace {

using namespace wk;

constexpr uint32_t kTripTemp = 500;
constexpr int kBurstCycles = 40;
constexpr int kBursts = 6;

// A new set of hot domains every cycle, none in every fourth so that the trip and the binding input
// change too, a stray response every cycle and, with `sense` set, a missing sample at every site every
// other cycle, so that each site enters fault every other edge
struct Storm {
  bool on = false;
  bool sense = true;
  uint8_t mask = 0;
  uint64_t samples = 0;
  std::map<int64_t, uint8_t> hot;  // by the DUT cycle the temperatures are driven in

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this, &ctx](PortSample& s) {
      const int64_t driven = ctx.dut_cycle() + 1;
      if (on) {
        uint8_t next = 0;
        if (samples % 4 != 3)
          while (next == 0 || next == mask) next = static_cast<uint8_t>(ctx.rng());
        mask = next;
        if (sense)
          for (int i = 0; i < kNumSites; ++i) s.sense_valid[i] = (samples & 1) == 0;
        s.vr_rsp_valid[0] = true;
        s.vr_rsp_error[0] = false;
      }
      for (int d = 0; d < kNumDomains; ++d)
        s.domain_temp[d] = static_cast<uint16_t>((mask >> d) & 1 ? kTripTemp + 100 : kTripTemp - 100);
      if (s.rst_n) hot[driven] = mask;
      ++samples;
    });
  }
};

struct Bench : ToneBench {
  Storm storm;
};

// Fill the log to its depth from the storm, then let the holding registers empty into it
void fill_log(Context& ctx, Bench& b) {
  b.storm.sense = false;
  b.storm.on = true;
  if (!ctx.wait_until([&]() { return ctx.model.log().size() == LogRef::kDepth; }, 4096)) ctx.fail("the log never filled");
  b.storm.on = false;
  ctx.step(3 * kNumSites + 40);
  ctx.expect_read(WK_PCU_LOG_COUNT, LogRef::kDepth, 0xFF, "LOG_COUNT with the log full");
}

// One episode with the log full: its entries are dropped and counted in LOG_DROP only
void episode_at_full_log(Context& ctx, Bench& b, const char* what) {
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_MASK);
  ctx.write_ok(WK_PCU_LOG_DROP, 0);
  ctx.write_ok(WK_PCU_LOG_NO_SNAPSHOT, 0);
  ctx.expect_read(WK_PCU_IRQ_STATUS, 0, WK_PCU_IRQ_MASK, "IRQ_STATUS after its clear");
  const uint32_t snap_status = ctx.read(WK_PCU_SNAP_STATUS);
  const uint32_t release = ctx.read(WK_PCU_SNAP_RELEASE);
  const uint32_t events = b.flags.sets + b.flags.clears;
  uint64_t copying = 0;
  ctx.after_edge.push_back([&](const PortSample&) {
    if (ctx.model.log().copy_writes_now()) ++copying;
  });
  const bool done = episode(ctx, b);
  ctx.after_edge.pop_back();
  if (!done) return;

  const uint32_t raised = b.flags.sets + b.flags.clears - events;
  const uint32_t drops = ctx.read(WK_PCU_LOG_DROP) & 0xFFFF;
  const uint32_t irq = ctx.read(WK_PCU_IRQ_STATUS);
  ctx.info("%s: %u set and clear events, LOG_DROP %u, IRQ_STATUS 0x%03x", what, raised, drops, irq);
  ctx.check(drops >= raised, "%s: LOG_DROP %u after %u events at the full log", what, drops, raised);
  ctx.expect_read(WK_PCU_LOG_NO_SNAPSHOT, 0, 0xFFFF, "LOG_NO_SNAPSHOT after set entries at a full log");
  ctx.expect_read(WK_PCU_LOG_COUNT, LogRef::kDepth, 0xFF, "LOG_COUNT after set entries at a full log");
  ctx.expect_read(WK_PCU_SNAP_STATUS, snap_status, 0xFFFFFFFFu, "SNAP_STATUS after set entries at a full log");
  ctx.expect_read(WK_PCU_SNAP_RELEASE, release, 0xFF, "SNAP_RELEASE after set entries at a full log");
  ctx.check(copying == 0, "%s: the reference ran %llu copy words", what, static_cast<unsigned long long>(copying));
  ctx.check((irq & (WK_PCU_IRQ_LOG | WK_PCU_IRQ_NO_SNAPSHOT)) == 0,
            "%s: IRQ_STATUS 0x%03x shows LOG or NO_SNAPSHOT after set entries at a full log", what, irq);
  ctx.check((irq & (WK_PCU_IRQ_RESONANCE | WK_PCU_IRQ_LOG_DROP)) == (WK_PCU_IRQ_RESONANCE | WK_PCU_IRQ_LOG_DROP),
            "%s: IRQ_STATUS 0x%03x lacks RESONANCE or LOG_DROP", what, irq);
}

}  // namespace

WK_SCENARIO(log_hold_drop, "events at full holding registers keep the held DATA and TIME, and resonance-set "
            "entries at a full log are counted in LOG_DROP only, with free slots and with every slot "
            "reserved", 1500000) {
  using namespace wk;
  Bench b;
  start_tone_bench(ctx, b);
  b.storm.attach(ctx);
  program_fault_sites(ctx, 0, 1);
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, 1);
  ctx.write_ok(WK_PCU_THERM_LIMIT, kTripTemp << WK_PCU_THERM_LIMIT_TRIP_SHIFT);
  ctx.write_ok(WK_PCU_THERM_CTRL, 0xFF);
  program_short_blocks(ctx);
  ctx.step(4 * kShortBlockCycles);
  if (!ctx.model.has_log()) ctx.fail("the model found no event log in this build");
  drain_log(ctx);
  ctx.write_ok(WK_PCU_LOG_DROP, 0);

  // Bursts from every site, the stray source and the thermal source, read back after each
  ctx.info("%d bursts of %d cycles at full holding registers", kBursts, kBurstCycles);
  uint32_t thermal_events = 0, thermal_entries = 0, limit_entries = 0, drops = 0;
  for (int burst = 0; burst < kBursts; ++burst) {
    const int64_t from = ctx.dut_cycle();
    b.storm.sense = true;
    b.storm.on = true;
    ctx.step(kBurstCycles);
    b.storm.on = false;
    ctx.step(3 * kNumSites + 40);
    const int64_t to = ctx.dut_cycle();
    for (int64_t c = from + 1; c <= to; ++c)
      if (b.storm.hot.count(c) && b.storm.hot.count(c - 1) && b.storm.hot[c] != b.storm.hot[c - 1]) ++thermal_events;

    // A thermal entry holds the hot domains driven in the cycle before its TIME, and a limit entry the
    // binding input that the trip of two cycles before gives, with every limiter disabled
    for (;;) {
      const LogEntry e = pop_log(ctx);
      if (e.type == 0) break;
      if (e.type != WK_PCU_EVENT_THERMAL && e.type != WK_PCU_EVENT_LIMIT) continue;
      const bool thermal = e.type == WK_PCU_EVENT_THERMAL;
      const auto it = b.storm.hot.find(static_cast<int64_t>(e.time) - (thermal ? 1 : 2));
      if (it == b.storm.hot.end()) {
        ctx.check(false, "%s entry at %u outside the burst", thermal ? "THERMAL" : "LIMIT", e.time);
        continue;
      }
      if (thermal) {
        ++thermal_entries;
        const uint32_t want = it->second | (it->second ? 0x100u : 0u);
        ctx.check(e.data == want, "THERMAL entry at %u holds 0x%03x, the hot domains before it give 0x%03x", e.time,
                  e.data, want);
      } else {
        ++limit_entries;
        const uint32_t want = it->second ? 4u : 0u;
        ctx.check(e.data == want, "LIMIT entry at %u holds %u, the trip two cycles before gives %u", e.time, e.data,
                  want);
      }
    }
    drops = ctx.read(WK_PCU_LOG_DROP) & 0xFFFF;
  }
  ctx.info("%u thermal events, %u logged, %u limit entries, LOG_DROP %u, %llu drops in the reference",
           thermal_events, thermal_entries, limit_entries, drops,
           static_cast<unsigned long long>(ctx.model.log().dropped()));
  ctx.check(limit_entries > 0, "no LIMIT entry in the bursts");
  ctx.check(thermal_entries < thermal_events, "%u of %u thermal events logged, none dropped", thermal_entries,
            thermal_events);
  ctx.check(drops >= thermal_events - thermal_entries, "LOG_DROP %u below the %u thermal events dropped", drops,
            thermal_events - thermal_entries);

  // Resonance-set entries at a full log while slots are free
  const int slots = read_snap_info(ctx).slots;
  fill_log(ctx, b);
  episode_at_full_log(ctx, b, "free slots");
  ctx.check(drain_log(ctx) == LogRef::kDepth, "the full log did not read back 128 entries");

  // Reserve every slot with the log read after each episode
  int episodes = 0;
  while ((ctx.read(WK_PCU_SNAP_STATUS) & WK_PCU_SNAP_STATUS_RESERVED_MASK) < static_cast<uint32_t>(slots)) {
    if (!episode(ctx, b)) return;
    drain_log(ctx);
    if (++episodes > slots) ctx.fail("%d episodes without reserving every slot", episodes);
  }
  ctx.info("every one of %d slots reserved after %d episodes", slots, episodes);

  // Resonance-set entries at a full log with no slot free
  fill_log(ctx, b);
  episode_at_full_log(ctx, b, "no slot free");
  drain_log(ctx);

  // The log still takes set entries without a snapshot once it has room
  if (!episode_without_snapshot(ctx, b)) return;
  drain_log(ctx);
}
