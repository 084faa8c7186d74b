// Lock events under a busy arbiter
#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "scn_phase_regs_bench.h"

namespace {

using namespace wk;

constexpr uint32_t kStuckLimit = 48;
constexpr uint32_t kGoodLimit = 8;

struct PhaseTally {
  std::vector<LogEntry> phase;
  int others = 0;
  int interleaved = 0;  // other entries between the first and the last phase entry
};

void take(PhaseTally& tally, const LogEntry& e, int& others_since) {
  if (e.type == WK_PCU_EVENT_PHASE_LOCK) {
    if (!tally.phase.empty()) tally.interleaved += others_since;
    others_since = 0;
    tally.phase.push_back(e);
  } else {
    ++tally.others;
    ++others_since;
  }
}

PhaseTally drain(Context& ctx) {
  PhaseTally tally;
  int others_since = 0;
  for (int n = 0; n < 300; ++n) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    take(tally, e, others_since);
  }
  return tally;
}

std::string describe(const std::vector<LogEntry>& entries) {
  std::string text;
  for (const LogEntry& e : entries) {
    text += " " + std::to_string(e.index) + (e.data & WK_PCU_LOG_ENTRY_PHASE_GAINED ? "+" : "-") + "/" +
            std::to_string(e.data & WK_PCU_LOG_ENTRY_PHASE_BIN_MASK);
  }
  return text;
}

// One entry per site in `sites`, in site order when `ordered`, with its bench bin and the gained bit
void expect_phase_entries(Context& ctx, const PhaseTally& tally, uint32_t sites, bool gained, bool ordered,
                          const char* what) {
  ctx.info("%s: %zu phase entries, %d other entries, %d of them between phase entries; site+gained/bin:%s", what,
           tally.phase.size(), tally.others, tally.interleaved, describe(tally.phase).c_str());
  std::vector<int> expected;
  for (int s = 0; s < kNumSites; ++s)
    if ((sites >> s) & 1u) expected.push_back(s);
  ctx.check(tally.phase.size() == expected.size(), "%s: %zu phase entries, expected %zu", what, tally.phase.size(),
            expected.size());
  std::vector<int> seen;
  for (size_t i = 0; i < tally.phase.size(); ++i) {
    const LogEntry& e = tally.phase[i];
    seen.push_back(e.index);
    const int bin = static_cast<int>(e.data & WK_PCU_LOG_ENTRY_PHASE_BIN_MASK);
    const bool gain = (e.data & WK_PCU_LOG_ENTRY_PHASE_GAINED) != 0;
    ctx.check(e.index < kNumSites && bin == bench_bin(e.index) && gain == gained && (e.data >> 9) == 0,
              "%s: entry %zu is site %u data 0x%04x, expected bin %d and gained %d", what, i, e.index, e.data,
              e.index < kNumSites ? bench_bin(e.index) : -1, int(gained));
    if (i > 0) {
      ctx.check(e.time > tally.phase[i - 1].time, "%s: phase entry %zu TIME %u not after %u", what, i, e.time,
                tally.phase[i - 1].time);
    }
  }
  if (!ordered) {
    std::sort(seen.begin(), seen.end());
    ctx.check(seen == expected, "%s: logged sites differ from the sites expected", what);
  } else {
    ctx.check(seen == expected, "%s: sites not logged once each in site order", what);
  }
}

// Lost events as the model raises and issues them: the edge each site's event became pending, and the
// order in which the lowest pending site left for the log
struct LostOrder {
  bool active = false;
  uint32_t pending = 0;
  std::vector<int64_t> pending_edge = std::vector<int64_t>(kNumSites, -1);
  std::vector<int> issued;

  void edge(Context& ctx) {
    if (!active) return;
    const PhaseRef& phase = ctx.model.phase();
    const uint32_t now = phase.pending_lost();
    for (int s = 0; s < kNumSites; ++s)
      if (((now & ~pending) >> s) & 1u && pending_edge[s] < 0) pending_edge[s] = ctx.dut_cycle();
    pending = now;
    const auto& event = phase.event();
    if (event && (event->data & WK_PCU_LOG_ENTRY_PHASE_GAINED) == 0) issued.push_back(event->site);
  }
};

// Lost entries one per site, in the order the model issued them, which pending edge and site order decide
void expect_model_order(Context& ctx, const PhaseTally& tally, const LostOrder& order, const char* what) {
  std::vector<int> by_edge;
  std::string edges;
  for (int s = 0; s < kNumSites; ++s) {
    if (order.pending_edge[s] < 0) continue;
    by_edge.push_back(s);
    edges += " " + std::to_string(s) + "@" + std::to_string(order.pending_edge[s]);
  }
  std::stable_sort(by_edge.begin(), by_edge.end(),
                   [&](int a, int b) { return order.pending_edge[a] < order.pending_edge[b]; });
  std::string issued;
  for (int s : order.issued) issued += " " + std::to_string(s);
  ctx.info("%s: lost events pending at site@edge:%s; model issue order:%s", what, edges.c_str(), issued.c_str());
  if (by_edge != order.issued)
    ctx.info("%s: the holding register was full across two pending edges, so a lower site overtook", what);

  std::vector<int> sorted = order.issued;
  std::sort(sorted.begin(), sorted.end());
  std::vector<int> every;
  for (int s = 0; s < kNumSites; ++s) every.push_back(s);
  ctx.check(sorted == every, "%s: the model did not issue one lost event per site", what);

  std::vector<int> seen;
  for (const LogEntry& e : tally.phase) seen.push_back(e.index);
  ctx.check(seen == order.issued, "%s: sites not logged once each in the model's pending order", what);
}

uint32_t log_drop(Context& ctx) { return ctx.read(WK_PCU_LOG_DROP) & 0xFFFF; }

bool irq_lost(Context& ctx) { return (ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_PHASE_LOST) != 0; }

// Strays every `gap` edges for `cycles` edges from `delay` on, one DVFS_STRAY event each. A plant sends
// its strays in the order they were queued, so each stage uses a port of its own.
void strays(Responder& port, uint32_t cycles, uint32_t gap = 1, uint32_t delay = 0) {
  for (uint32_t k = 1; k <= cycles; k += gap) port.stray(0, false, delay + k);
}

// Poll PHASE_STATE and drain the log until every site in `sites` is locked
bool lock_draining(Context& ctx, uint32_t sites, uint64_t max_cycles, PhaseTally& tally) {
  int others_since = 0;
  const uint64_t end = ctx.cycle() + max_cycles;
  uint32_t locked = 0;
  while (ctx.cycle() < end) {
    for (int s = 0; s < kNumSites; ++s) {
      if (!((sites >> s) & 1u) || ((locked >> s) & 1u)) continue;
      if (ctx.read(WK_PCU_PHASE_STATE(s)) & WK_PCU_PHASE_STATE_LOCKED) locked |= 1u << s;
    }
    for (int n = 0; n < 4; ++n) {
      const LogEntry e = pop_log(ctx);
      if (e.type == 0) break;
      take(tally, e, others_since);
    }
    if (locked == sites) break;
  }
  ctx.step(64);
  const PhaseTally rest = drain(ctx);
  for (const LogEntry& e : rest.phase) take(tally, e, others_since);
  tally.others += rest.others;
  return locked == sites;
}

}  // namespace

WK_SCENARIO(phase_events,
            "every site gains lock, then loses it at one edge by a global disable and again by sensor faults that "
            "start in one cycle, while strays and the sensor faults keep the arbiter busy: one PHASE_LOCK entry per "
            "site and event with its bin and gained bit, lost entries in site order or in the model's pending "
            "order, PHASE_LOST set",
            6000000) {
  const uint32_t sites = all_sites();
  PhaseBench bench;
  bench.start(ctx, sites, true, kStuckLimit, kGoodLimit);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_MASK);
  ctx.step(4 * kShortBlockCycles);
  drain(ctx);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_MASK);
  PhaseSetup setup;
  setup.sites = sites;

  // Lock gained with a stray every other edge through the settle count and the lock
  {
    const char* what = "lock gained";
    const uint32_t drops = log_drop(ctx);
    strays(ctx.plants.cg[0], 8000, 16);
    enable_phase(ctx, setup);
    PhaseTally tally;
    const bool locked = lock_draining(ctx, sites, kBenchLockCycles, tally);
    ctx.check(locked, "%s: not every site locked", what);
    ctx.step(400);
    const PhaseTally rest = drain(ctx);
    tally.phase.insert(tally.phase.end(), rest.phase.begin(), rest.phase.end());
    expect_phase_entries(ctx, tally, sites, true, false, what);
    ctx.check(log_drop(ctx) == drops, "%s: LOG_DROP rose by %u", what, log_drop(ctx) - drops);
    ctx.check(!irq_lost(ctx), "%s: PHASE_LOST set while the sites locked", what);
  }

  // Every site loses lock at the edge after the disable, under a stray at every edge
  {
    const char* what = "global disable";
    const uint32_t drops = log_drop(ctx);
    strays(ctx.plants.vr[0], 3 * kNumSites + 24);
    ctx.step(8);
    ctx.write_ok(WK_PCU_PHASE_CTRL, 0);
    ctx.step(6 * kNumSites + 40);
    ctx.check(irq_lost(ctx), "%s: PHASE_LOST not set", what);
    const PhaseTally tally = drain(ctx);
    expect_phase_entries(ctx, tally, sites, false, true, what);
    // One site gives one phase entry, so nothing can come between phase entries
    if (kNumSites > 1)
      ctx.check(tally.interleaved > 0, "%s: no other entry came between phase entries, so the arbiter was not busy",
                what);
    ctx.info("%s: LOG_DROP rose by %u", what, log_drop(ctx) - drops);
    ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_PHASE_LOST);
    for (int s = 0; s < kNumSites; ++s)
      ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_STATE(s)), 0, WK_PCU_PHASE_STATE_LOCKED, what);
  }

  // Lock again, then every site sticks in the same cycle; a site whose codes already repeated enters fault earlier
  {
    const char* what = "lock regained";
    PhaseTally tally;
    enable_phase(ctx, setup);
    ctx.check(lock_draining(ctx, sites, kBenchLockCycles, tally), "%s: not every site locked", what);
    ctx.step(400);
    const PhaseTally rest = drain(ctx);
    tally.phase.insert(tally.phase.end(), rest.phase.begin(), rest.phase.end());
    expect_phase_entries(ctx, tally, sites, true, false, what);
  }
  LostOrder lost;
  ctx.after_edge.push_back([&](const PortSample&) { lost.edge(ctx); });
  {
    const char* what = "sensor faults";
    const uint32_t drops = log_drop(ctx);
    ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_MASK);
    strays(ctx.plants.vr[1], 3 * kNumSites + 24, 1, kStuckLimit - 8);
    const int64_t from = ctx.dut_cycle() + 4;
    for (int s = 0; s < kNumSites; ++s) {
      bench.sensors.stuck_from[s] = from;
      bench.sensors.stuck_to[s] = from + kStuckLimit + 16;
    }
    lost.active = true;
    ctx.step(kStuckLimit + 6 * kNumSites + 60);
    ctx.check(irq_lost(ctx), "%s: PHASE_LOST not set", what);
    ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SENSE_FAULT, "%s: SENSE_FAULT not set", what);
    const PhaseTally tally = drain(ctx);
    lost.active = false;
    expect_phase_entries(ctx, tally, sites, false, false, what);
    expect_model_order(ctx, tally, lost, what);
    if (kNumSites > 1) ctx.check(tally.interleaved > 0, "%s: no other entry came between phase entries", what);
    ctx.info("%s: LOG_DROP rose by %u", what, log_drop(ctx) - drops);
  }

  // The faults clear and the flagged sites lock again after the settle count
  {
    const char* what = "lock after the faults";
    PhaseTally tally;
    ctx.check(lock_draining(ctx, sites, kBenchLockCycles, tally), "%s: not every site locked", what);
    ctx.step(400);
    const PhaseTally rest = drain(ctx);
    tally.phase.insert(tally.phase.end(), rest.phase.begin(), rest.phase.end());
    expect_phase_entries(ctx, tally, sites, true, false, what);
  }
  ctx.info("model errors %d", ctx.model.errors());
}
