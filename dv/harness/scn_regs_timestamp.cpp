// Timestamp registers
#include "scenario_util.h"

WK_SCENARIO(regs_timestamp, "TIMESTAMP_LO returns the cycle of its first access cycle; HI holds the copy",
            60000) {
  using namespace wk;

  // A read's value is the timestamp of its first access cycle
  auto read_lo = [&](const char* what) {
    const ApbResult r = ctx.access(false, WK_PCU_TIMESTAMP_LO);
    const uint32_t want = static_cast<uint32_t>(r.dut_cycle - 1);
    ctx.check(!r.error && r.rdata == want, "%s: TIMESTAMP_LO %u, expected %u", what, r.rdata, want);
  };
  ctx.info("reads at random gaps");
  std::uniform_int_distribution<int> gap(0, 700);
  for (int i = 0; i < 40; ++i) {
    read_lo("random gap");
    ctx.expect_read(WK_PCU_TIMESTAMP_HI, 0, 0xffffffff, "TIMESTAMP_HI");
    ctx.step(static_cast<uint64_t>(gap(ctx.rng)));
  }

  // Back-to-back reads
  std::vector<ApbResult> results;
  for (int i = 0; i < 6; ++i) {
    ApbOp op;
    op.addr = WK_PCU_TIMESTAMP_LO;
    op.done = [&](const ApbResult& r) { results.push_back(r); };
    ctx.apb.push(op);
  }
  ctx.wait_until([&]() { return results.size() == 6; }, 100);
  for (const ApbResult& r : results) {
    ctx.check(r.rdata == static_cast<uint32_t>(r.dut_cycle - 1), "back-to-back: TIMESTAMP_LO %u at cycle %lld",
              r.rdata, static_cast<long long>(r.dut_cycle));
  }

  // The count restarts at reset, with a read in cycle 0
  ctx.info("reset, then a read set up in cycle 0");
  ctx.step(1234);
  ApbResult first;
  ApbOp op;
  op.addr = WK_PCU_TIMESTAMP_LO;
  op.done = [&](const ApbResult& r) { first = r; };
  ctx.apb.push(op);
  ctx.reset(3);
  ctx.step(4);
  ctx.check(first.dut_cycle == 2 && first.rdata == 1 && !first.error,
            "first read after reset: TIMESTAMP_LO %u completing in cycle %lld, expected 1 in cycle 2",
            first.rdata, static_cast<long long>(first.dut_cycle));
  ctx.expect_read(WK_PCU_TIMESTAMP_HI, 0, 0xffffffff, "TIMESTAMP_HI after reset");
  read_lo("after reset");
}
