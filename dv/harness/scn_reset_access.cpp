// APB access in cycle 0 and reset during a transfer
#include "scenario_util.h"

namespace {

// Queue a transfer that starts with the first cycle out of reset
wk::ApbResult queued_over_reset(wk::Context& ctx, bool write, uint16_t addr, uint32_t data, int reset_cycles) {
  wk::ApbResult out;
  bool done = false;
  wk::ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.done = [&](const wk::ApbResult& r) {
    out = r;
    done = true;
  };
  ctx.apb.push(op);
  ctx.reset(reset_cycles);
  ctx.wait_until([&]() { return done; }, 20);
  if (!done) ctx.fail("transfer set up in cycle 0 did not complete");
  return out;
}

// Drive a transfer on the bus while reset is low; PREADY must stay low
void bus_during_reset(wk::Context& ctx, int cycles) {
  uint64_t ready_seen = 0;
  const size_t hook = ctx.before_edge.size();
  ctx.before_edge.push_back([](wk::PortSample& s) {
    if (!s.rst_n) {
      s.psel = true;
      s.penable = true;
      s.pwrite = true;
      s.paddr = WK_PCU_IRQ_ENABLE;
      s.pwdata = 0xf;
      s.pstrb = 0xf;
    }
  });
  ctx.after_edge.push_back([&](const wk::PortSample& s) {
    if (!s.rst_n && s.pready) ++ready_seen;
  });
  ctx.hold_reset(true);
  ctx.step(static_cast<uint64_t>(cycles));
  ctx.hold_reset(false);
  ctx.before_edge.erase(ctx.before_edge.begin() + static_cast<long>(hook));
  ctx.after_edge.pop_back();
  // The first reset cycle may still show what the last edge before it registered
  ctx.check(ready_seen <= 1, "PREADY high in %llu reset cycles", static_cast<unsigned long long>(ready_seen));
}

}  // namespace

WK_SCENARIO(reset_first_access, "an APB read and a write in cycle 0 after reset complete normally", 20000) {
  using namespace wk;

  // Read in cycle 0
  ctx.info("read set up in cycle 0");
  const ApbResult r = queued_over_reset(ctx, false, WK_PCU_ID, 0, 5);
  ctx.check(!r.error && r.rdata == WK_PCU_ID_VALUE && r.dut_cycle == 2,
            "cycle-0 read of ID: data 0x%08x, PSLVERR %d, completed in cycle %lld", r.rdata,
            static_cast<int>(r.error), static_cast<long long>(r.dut_cycle));

  // Write in cycle 0
  ctx.info("write set up in cycle 0");
  const ApbResult w = queued_over_reset(ctx, true, WK_PCU_IRQ_ENABLE, 0x5, 5);
  ctx.check(!w.error && w.dut_cycle == 1, "cycle-0 write: PSLVERR %d, completed in cycle %lld",
            static_cast<int>(w.error), static_cast<long long>(w.dut_cycle));
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0x5, 0xffffffff, "IRQ_ENABLE after the cycle-0 write");

  // A register written before reset returns to its reset value
  ctx.write_ok(WK_PCU_BUDGET_CEIL, 777);
  ctx.write_ok(WK_PCU_CORE_WEIGHT(0), 9);
  const ApbResult again = queued_over_reset(ctx, false, WK_PCU_BUDGET_CEIL, 0, 2);
  ctx.check(again.rdata == 0, "BUDGET_CEIL %u after reset", again.rdata);
  ctx.expect_read(WK_PCU_CORE_WEIGHT(0), 1, 0xffffffff, "CORE_WEIGHT(0) after reset");
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xffffffff, "IRQ_ENABLE after reset");

  // A bus left active through reset gets no ready
  bus_during_reset(ctx, 6);
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xffffffff, "IRQ_ENABLE after a write held over reset");
}

WK_SCENARIO(reset_mid_apb, "reset during an APB transfer, then access", 20000) {
  using namespace wk;
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 0x3);

  // Reset in the wait state of a read
  ctx.info("reset in a read's wait state");
  ApbOp read;
  read.addr = WK_PCU_ID;
  bool aborted = false;
  read.done = [&](const ApbResult& r) { aborted = r.aborted; };
  ctx.apb.push(read);
  ctx.wait_until([&]() { return ctx.apb.in_access(); }, 10);
  ctx.step(1);
  ctx.check(ctx.apb.in_access(), "the read did not wait");
  const ApbResult r = queued_over_reset(ctx, false, WK_PCU_ID, 0, 4);
  ctx.check(aborted, "the read cut by reset was not dropped");
  ctx.check(!r.error && r.rdata == WK_PCU_ID_VALUE, "read after reset: 0x%08x", r.rdata);
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xffffffff, "IRQ_ENABLE after reset");

  // Reset in the setup phase of a write: the write must not land
  ctx.info("reset in a write's setup phase");
  ApbOp write;
  write.write = true;
  write.addr = WK_PCU_IRQ_ENABLE;
  write.data = 0xf;
  ctx.apb.push(write);
  ctx.wait_until([&]() { return ctx.apb.in_access(); }, 10);
  const ApbResult w = queued_over_reset(ctx, true, WK_PCU_BUDGET_CEIL, 4321, 3);
  ctx.check(!w.error, "write in cycle 0 after reset returned PSLVERR");
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xffffffff, "IRQ_ENABLE after a write cut by reset");
  ctx.expect_read(WK_PCU_BUDGET_CEIL, 4321, 0xffffffff, "BUDGET_CEIL written in cycle 0");

  // Reset with the bus held active, then back-to-back accesses
  bus_during_reset(ctx, 5);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, 0x9);
  ctx.expect_read(WK_PCU_IRQ_ENABLE, 0x9, 0xffffffff, "IRQ_ENABLE after reset with the bus active");
  ctx.expect_read(WK_PCU_ID, WK_PCU_ID_VALUE, 0xffffffff, "ID");
}
