// Hardware set and W1C clear of one bit in one cycle
#include "scenario_util.h"

namespace {

constexpr int kMissLimit = 5;

// Plant a run of missing samples on site 0 and return the first DUT cycle
int64_t plant_miss(wk::Context& ctx, int64_t length) {
  const int64_t from = ctx.dut_cycle() + 12;
  ctx.plants.sites[0].miss_from = from;
  ctx.plants.sites[0].miss_to = from + length;
  return from;
}

}  // namespace

WK_SCENARIO(regs_w1c_race, "a hardware set and a W1C clear of one bit in one cycle", 40000) {
  using namespace wk;
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, kMissLimit);
  ctx.write_ok(WK_PCU_FAULT_GOOD_LIMIT, 3);
  ctx.write_ok(WK_PCU_SITE_CTRL(0), WK_PCU_SITE_CTRL_ENABLE);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_SENSE_FAULT);
  ctx.step(50);

  // Track the edge at which the status bit sets, from o_irq
  int64_t irq_rise = -1;
  bool irq_prev = false;
  ctx.after_edge.push_back([&](const PortSample& s) {
    if (s.irq && !irq_prev && irq_rise < 0) irq_rise = ctx.dut_cycle();
    irq_prev = s.irq;
  });

  // Probe: find the set edge relative to the first missing sample
  const int64_t probe_from = plant_miss(ctx, 40);
  if (!ctx.wait_until([&]() { return irq_rise >= 0; }, 200)) ctx.fail("no SENSE_FAULT interrupt");
  const int64_t offset = irq_rise - 1 - probe_from;
  ctx.info("SENSE_FAULT sets at the edge ending cycle first-miss + %lld", static_cast<long long>(offset));
  ctx.step(40);

  // Status held while the condition holds: a clear does not stick
  ctx.info("FAULT_MISS_STATUS cleared while the missing condition holds");
  plant_miss(ctx, 200);
  ctx.step(40);
  ctx.write_ok(WK_PCU_FAULT_MISS_STATUS, 1);
  ctx.expect_read(WK_PCU_FAULT_MISS_STATUS, 1, 1, "FAULT_MISS_STATUS during the condition");
  ctx.step(200);
  ctx.write_ok(WK_PCU_FAULT_MISS_STATUS, 1);
  ctx.expect_read(WK_PCU_FAULT_MISS_STATUS, 0, 1, "FAULT_MISS_STATUS after the condition");

  // Clear one edge before, at, and one edge after the set
  for (int shift : {-1, 0, 1}) {
    ctx.step(20);
    ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SENSE_FAULT);
    ctx.write_ok(WK_PCU_FAULT_MISS_STATUS, 1);
    ctx.step(2);
    ctx.check(!ctx.last().irq, "o_irq high after clearing");
    irq_rise = -1;
    const int64_t from = plant_miss(ctx, 40);
    const int64_t set_edge = from + offset;
    write_at(ctx, set_edge + shift, WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SENSE_FAULT);
    ctx.step(2);
    const bool observed_same = irq_rise - 1 == set_edge;
    const uint32_t status = ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SENSE_FAULT;
    const uint32_t want = shift <= 0 ? WK_PCU_IRQ_SENSE_FAULT : 0;
    ctx.check(observed_same, "clear shifted %d: the set moved between trials", shift);
    ctx.check(status == want, "clear %d edge(s) from the set: IRQ_STATUS.SENSE_FAULT reads %u, expected %u",
              shift, status, want);
    ctx.check(ctx.last().irq == (want != 0), "clear %d edge(s) from the set: o_irq %d", shift,
              static_cast<int>(ctx.last().irq));
    ctx.step(60);
  }
}
