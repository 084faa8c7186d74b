// Reset of locked trackers
#include <cstdint>
#include <memory>
#include <vector>

#include "scn_phase_regs_bench.h"

namespace {

using namespace wk;

struct Seen {
  std::vector<ApbResult> results;
};

// Every phase setting at its reset value and every tracker idle
void expect_phase_reset(Context& ctx, const char* what) {
  PhaseLoop loop;
  ctx.expect_read(WK_PCU_PHASE_CTRL, 0, 0xFFFFFFFFu, what);
  ctx.expect_read(WK_PCU_PHASE_SITE_EN, 0, 0xFFFFFFFFu, what);
  ctx.expect_read(WK_PCU_STRETCH_LEAD, 0, 0xFFFFFFFFu, what);
  ctx.expect_read(WK_PCU_PHASE_LOOP, phase_loop_word(loop), 0xFFFFFFFFu, what);
  ctx.expect_read(WK_PCU_PHASE_RANGE, loop.range, 0xFFFFFFFFu, what);
  ctx.expect_read(WK_PCU_PHASE_AMP, loop.amp, 0xFFFFFFFFu, what);
  ctx.expect_read(WK_PCU_PHASE_SETTLE, loop.settle, 0xFFFFFFFFu, what);
  ctx.expect_read(WK_PCU_PHASE_LOCK, phase_lock_word(loop), 0xFFFFFFFFu, what);
  for (int s = 0; s < kNumSites; ++s) {
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_STATE(s)), 0, 0xFFFFFFFFu, what);
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_FREQ(s)), 0, 0xFFFFFFFFu, what);
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_PHASE_AMP_I(s)), 0, 0xFFFFFFFFu, what);
  }
}

uint64_t stretched(const PortSample& s) {
  uint64_t n = 0;
  for (int d = 0; d < kNumDomains; ++d) n += s.clk_stretch[d] ? 1 : 0;
  return n;
}

}  // namespace

WK_SCENARIO(phase_reset,
            "reset while every site is locked and requesting stretch, and while lost events wait behind a busy "
            "arbiter, with APB accesses set up in the first cycle after reset and one held over the release: every "
            "phase register reads its reset value, no stretch, no PHASE_LOST and no phase event after reset",
            4000000) {
  const uint32_t sites = all_sites();
  auto seen = std::make_shared<Seen>();
  auto queue = [&](bool write, uint16_t addr, uint32_t data) {
    ApbOp op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.done = [seen](const ApbResult& r) { seen->results.push_back(r); };
    ctx.apb.push(op);
  };

  // Stretched cycles of every domain and cycle
  auto high = std::make_shared<uint64_t>(0);
  ctx.after_edge.push_back([high](const PortSample& s) { *high += stretched(s); });

  PhaseBench bench;
  bool started = false;

  // Bring the sites up and lock them; reset undoes all of it but the sensors
  auto arm = [&]() {
    if (!started) {
      bench.start(ctx, sites);
      started = true;
    } else {
      program_quiet_sites(ctx);
      program_short_blocks(ctx);
    }
    ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_MASK);
    PhaseSetup setup;
    setup.sites = sites;
    setup.lead = 3;
    setup.width = 96;
    std::vector<int64_t> locked_at;
    if (!bench_lock(ctx, sites, setup, kBenchLockCycles, locked_at)) ctx.fail("the sites did not lock");
    const uint64_t before = *high;
    ctx.step(256);
    ctx.check(*high > before, "no stretch requested while locked");
  };

  struct Episode {
    int reset_cycles;
    bool cut_transfer;
    bool events_waiting;
  };
  const Episode episodes[] = {{3, false, false}, {1, false, true}, {2, true, false}, {5, false, true}};
  for (const Episode& e : episodes) {
    arm();
    seen->results.clear();

    // Disable with strays every cycle, so that lost events wait in the pending bits
    if (e.events_waiting) {
      for (uint32_t k = 1; k <= 64; ++k) ctx.plants.vr[0].stray(0, false, k);
      ctx.step(8);
      ctx.write_ok(WK_PCU_PHASE_CTRL, 0);
      ctx.step(2);
    }
    if (e.cut_transfer) {
      queue(false, WK_PCU_PHASE_STATE(0), 0);
      ctx.wait_until([&]() { return ctx.apb.in_access(); }, 10);
    }
    ctx.hold_reset(true);
    ctx.step(static_cast<uint64_t>(e.reset_cycles));
    if (e.reset_cycles >= 2) {
      ctx.check(stretched(ctx.last()) == 0, "o_clk_stretch high in reset");
      ctx.check(!ctx.last().irq, "o_irq high in reset");
    }
    const size_t first = seen->results.size();
    queue(false, WK_PCU_PHASE_STATE(0), 0);
    queue(true, WK_PCU_STRETCH_WIDTH, 0x21);
    queue(true, WK_PCU_PHASE_SETTLE, 0x100);
    queue(false, WK_PCU_STRETCH_WIDTH, 0);
    queue(false, WK_PCU_PHASE_SETTLE, 0);
    ctx.hold_reset(false);
    for (int k = 0; k < 64; ++k) ctx.plants.vr[0].stray(0, false, static_cast<uint32_t>(k + 1));
    ctx.wait_until([&]() { return !ctx.apb.busy(); }, 60);
    ctx.check(seen->results.size() == first + 5, "%zu of 5 transfers after reset completed",
              seen->results.size() - first);
    if (seen->results.size() == first + 5) {
      const ApbResult& state = seen->results[first];
      ctx.info("reset of %d cycles%s%s: first read completed in DUT cycle %lld with 0x%08x", e.reset_cycles,
               e.cut_transfer ? " cutting a read" : "", e.events_waiting ? " with lost events waiting" : "",
               static_cast<long long>(state.dut_cycle), state.rdata);
      ctx.check(state.dut_cycle == 2, "first read after reset completed in DUT cycle %lld, expected 2",
                static_cast<long long>(state.dut_cycle));
      ctx.check(!state.error && state.rdata == 0, "PHASE_STATE(0) in the first cycle gave 0x%08x error %d",
                state.rdata, int(state.error));
      ctx.check(!seen->results[first + 1].error, "STRETCH_WIDTH write after reset returned PSLVERR");
      ctx.check(!seen->results[first + 2].error, "PHASE_SETTLE write after reset returned PSLVERR");
      ctx.check(seen->results[first + 3].rdata == 0x21, "STRETCH_WIDTH read back 0x%08x",
                seen->results[first + 3].rdata);
      ctx.check(seen->results[first + 4].rdata == 0x100, "PHASE_SETTLE read back 0x%08x",
                seen->results[first + 4].rdata);
    }
    if (e.cut_transfer) ctx.check(first == 1 && seen->results[0].aborted, "the cut read was not reported as aborted");

    // Nothing of the trackers survives: no stretch, no PHASE_LOST, no phase entry
    const uint64_t before = *high;
    ctx.step(600);
    ctx.check(*high == before, "%llu stretched cycles after reset", static_cast<unsigned long long>(*high - before));
    ctx.expect_read(WK_PCU_IRQ_STATUS, 0, WK_PCU_IRQ_PHASE_LOST, "IRQ_STATUS.PHASE_LOST after reset");
    int phase_entries = 0, entries = 0;
    for (LogEntry entry = pop_log(ctx); entry.type != 0; entry = pop_log(ctx)) {
      ++entries;
      if (entry.type == WK_PCU_EVENT_PHASE_LOCK) ++phase_entries;
    }
    ctx.info("log after reset: %d entries, %d of them phase events", entries, phase_entries);
    ctx.check(phase_entries == 0, "%d phase events logged after reset", phase_entries);
    ctx.write_ok(WK_PCU_STRETCH_WIDTH, WK_PCU_STRETCH_WIDTH_RESET);
    ctx.write_ok(WK_PCU_PHASE_SETTLE, WK_PCU_PHASE_SETTLE_RESET);
    expect_phase_reset(ctx, "phase register after reset");
    ctx.expect_read(WK_PCU_STRETCH_WIDTH, WK_PCU_STRETCH_WIDTH_RESET, 0xFFFFFFFFu, "STRETCH_WIDTH after reset");
  }
  ctx.info("model errors %d", ctx.model.errors());
}
