// LOG_DROP at its ceiling
#include "loop_util.h"

namespace {

using namespace wk;

constexpr uint32_t kCeiling = 65535;

// A missing sample at every site on odd cycles, so each site enters fault every other edge, and a stray
// response on every cycle while `stray` is set
struct DropPins {
  bool on = false;
  bool stray = false;
  uint64_t samples = 0;

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this](PortSample& s) {
      for (int i = 0; i < kNumSites; ++i) {
        s.sense_code[i] = static_cast<uint16_t>(500 + (samples + i) % 7);
        s.sense_valid[i] = !(on && (samples & 1));
      }
      if (on && stray) {
        s.vr_rsp_valid[0] = true;
        s.vr_rsp_error[0] = false;
      }
      ++samples;
    });
  }
};

uint32_t drops(Context& ctx) { return ctx.read(WK_PCU_LOG_DROP) & 0xFFFF; }

}  // namespace

WK_SCENARIO(log_drop_ceiling, "events driven into a full log until LOG_DROP reaches 65,535 and holds there, "
            "then a write in a counting cycle and a clear, against the log reference", 400000) {
  using namespace wk;
  DropPins pins;
  pins.attach(ctx);
  program_fault_sites(ctx, 0, 1);
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, 1);
  ctx.step(20);
  if (!ctx.model.has_log()) ctx.fail("the model found no event log in this build");
  ctx.expect_read(WK_PCU_LOG_DROP, 0, 0xFFFF, "LOG_DROP before the events");

  // Fill the log, then keep the sources busy
  pins.on = true;
  pins.stray = true;
  if (!ctx.wait_until([&]() { return ctx.model.log().size() == 128; }, 4096)) ctx.fail("the log never filled");
  ctx.info("log full at %lld", static_cast<long long>(ctx.dut_cycle()));
  ctx.expect_read(WK_PCU_LOG_COUNT, 128, 0xFF, "LOG_COUNT with the log full");

  // Climb to the ceiling, reading the counter on the way
  uint32_t last = 0;
  uint64_t reads = 0;
  for (;;) {
    ctx.step(997);
    const uint32_t now = drops(ctx);
    ++reads;
    ctx.check(now >= last, "LOG_DROP fell from %u to %u below its ceiling", last, now);
    last = now;
    if (now == kCeiling) break;
    if (ctx.failed()) return;
  }
  ctx.info("LOG_DROP at %u by %lld after %llu reads, %llu drops in the reference", last,
           static_cast<long long>(ctx.dut_cycle()), static_cast<unsigned long long>(reads),
           static_cast<unsigned long long>(ctx.model.log().dropped()));
  ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_LOG_DROP, "LOG_DROP interrupt status clear");

  // Past the ceiling it holds, read back to back and spaced out
  const uint64_t at_ceiling = ctx.model.log().dropped();
  for (int n = 0; n < 64; ++n) ctx.expect_read(WK_PCU_LOG_DROP, kCeiling, 0xFFFF, "LOG_DROP past its ceiling");
  for (int n = 0; n < 8; ++n) {
    ctx.step(2000);
    ctx.expect_read(WK_PCU_LOG_DROP, kCeiling, 0xFFFF, "LOG_DROP past its ceiling");
  }
  ctx.info("%llu more drops with LOG_DROP held at %u", static_cast<unsigned long long>(ctx.model.log().dropped() - at_ceiling),
           kCeiling);
  ctx.check(ctx.model.log().dropped() - at_ceiling > 16000, "too few drops past the ceiling");

  // A write while drops go on reads the count of its own edge, then the counter climbs again
  ctx.write_ok(WK_PCU_LOG_DROP, 0);
  const uint32_t after_write = drops(ctx);
  ctx.info("LOG_DROP %u after a write in a counting cycle", after_write);
  ctx.check(after_write < 1000, "LOG_DROP %u after the write", after_write);

  // Quiet sources: a clear reads 0 and stays there
  pins.on = false;
  ctx.step(64);
  ctx.write_ok(WK_PCU_LOG_DROP, 0);
  ctx.step(16);
  ctx.expect_read(WK_PCU_LOG_DROP, 0, 0xFFFF, "LOG_DROP after a quiet clear");
  ctx.expect_read(WK_PCU_LOG_COUNT, 128, 0xFF, "LOG_COUNT");
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_LOG_DROP);
  ctx.step(16);
  ctx.check(!(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_LOG_DROP), "LOG_DROP interrupt status set with no drop");
}
