// Event log: many sources at once, a full log with drops, reset with entries
#include "loop_util.h"

namespace {

using namespace wk;

constexpr uint32_t kStuckLimit = 8;
constexpr uint32_t kGoodLimit = 2;

// Hold every site still until all enter fault at one edge, then let them recover
void fault_round(Context& ctx, FaultSensors& sensors) {
  sensors.stuck = (1u << kNumSites) - 1;
  ctx.step(kStuckLimit + 4);
  sensors.stuck = 0;
  ctx.step(kGoodLimit + 6);
}

}  // namespace

WK_SCENARIO(log_sources, "sensor faults at every site in one cycle with a stray response, a full log with drops, "
            "and a reset with entries in the log", 400000) {
  using namespace wk;
  FaultSensors sensors;
  sensors.attach(ctx);
  program_fault_sites(ctx, kStuckLimit, kGoodLimit);
  ctx.step(20);
  ctx.expect_read(WK_PCU_LOG_COUNT, 0, 0xFF, "LOG_COUNT before any event");

  // Every site enters fault at one edge, and a stray response comes beside them
  ctx.info("simultaneous events: %d sites and a stray response", kNumSites);
  ctx.plants.vr[0].stray(0, false, kStuckLimit);
  fault_round(ctx, sensors);
  ctx.step(2 * kNumSites + 4);
  const uint32_t count = ctx.read(WK_PCU_LOG_COUNT) & 0xFF;
  ctx.check(count == static_cast<uint32_t>(kNumSites) + 1, "LOG_COUNT %u after %d faults and a stray", count, kNumSites);
  uint32_t sites_seen = 0, strays = 0;
  uint32_t time = 0;
  for (uint32_t n = 0; n < count; ++n) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 1) {
      ctx.check(e.data == 2, "SENSE_FAULT of site %u with data 0x%x, expected the stuck condition", e.index, e.data);
      ctx.check(sites_seen == 0 || e.time == time, "site %u entered at %u, the others at %u", e.index, e.time, time);
      time = e.time;
      sites_seen |= 1u << e.index;
    } else if (e.type == 7) {
      ++strays;
    } else {
      ctx.check(false, "unexpected entry type %u index %u", e.type, e.index);
    }
  }
  ctx.check(sites_seen == (1u << kNumSites) - 1, "sites logged 0x%x", sites_seen);
  ctx.check(strays == 1, "%u stray entries", strays);
  const LogEntry empty = pop_log(ctx);
  ctx.check(empty.type == 0 && empty.time == 0, "read of the empty log gave type %u time %u", empty.type, empty.time);

  // Fill the log past its depth without reading it
  const int rounds = 128 / kNumSites + 3;
  ctx.info("filling the log with %d fault rounds", rounds);
  for (int r = 0; r < rounds; ++r) fault_round(ctx, sensors);
  ctx.step(2 * kNumSites + 4);
  const uint32_t full = ctx.read(WK_PCU_LOG_COUNT) & 0xFF;
  const uint32_t drops = ctx.read(WK_PCU_LOG_DROP) & 0xFFFF;
  // Events that find their holding register still full are dropped too, so the model gives the exact count
  const uint32_t least_drops = static_cast<uint32_t>(rounds * kNumSites) - 128u;
  ctx.info("log holds %u entries, %u dropped", full, drops);
  ctx.check(full == 128, "LOG_COUNT %u with the log full", full);
  ctx.check(drops >= least_drops, "LOG_DROP %u, expected at least %u", drops, least_drops);
  ctx.check((ctx.read(WK_PCU_IRQ_STATUS) & (WK_PCU_IRQ_LOG | WK_PCU_IRQ_LOG_DROP)) ==
                (WK_PCU_IRQ_LOG | WK_PCU_IRQ_LOG_DROP),
            "IRQ_STATUS does not show LOG and LOG_DROP");

  // Drain half, clear the drop counter, then reset with entries left
  for (int n = 0; n < 64; ++n) pop_log(ctx);
  ctx.write_ok(WK_PCU_LOG_DROP, 0);
  ctx.expect_read(WK_PCU_LOG_DROP, 0, 0xFFFF, "LOG_DROP after its write");
  ctx.expect_read(WK_PCU_LOG_COUNT, 64, 0xFF, "LOG_COUNT after 64 reads");
  ctx.info("reset with 64 entries in the log, and a read in the first cycle after it");
  ApbOp op;
  op.addr = WK_PCU_LOG_COUNT;
  uint32_t after_reset = 0xFFFFFFFFu;
  bool done = false;
  op.done = [&](const ApbResult& r) {
    after_reset = r.error ? 0xFFFFFFFEu : r.rdata;
    done = true;
  };
  ctx.apb.push(op);
  ctx.reset(3);
  ctx.wait_until([&]() { return done; }, 20);
  ctx.check(done && after_reset == 0, "LOG_COUNT read in cycle 0 after reset gave 0x%08x", after_reset);
  ctx.expect_read(WK_PCU_LOG_DATA_LO, 0, 0xFFFFFFFFu, "LOG_DATA_LO after reset");
}
