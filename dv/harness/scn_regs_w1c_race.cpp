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

  // DVFS_FAULT cleared at the edge the domain faults: the fault stays
  ctx.info("DVFS_FAULT cleared in the cycle of a new fault");
  ctx.write_ok(WK_PCU_SITE_CTRL(0), 0);
  Bringup b;
  b.level = 2;
  bring_up(ctx, b);
  if (!wait_domains_at(ctx, b.table, all_levels(2), 4000)) ctx.fail("domains did not reach level 2");
  const int d = 0;
  Inject silent;
  silent.no_answer = true;
  ctx.plants.cg[d].inject(silent);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 3;
  if (!ctx.wait_until([&]() { return ctx.plants.cg[d].accepted > 0 && ctx.plants.cg[d].pending() > 0 &&
                                     !ctx.last().cg_cmd_valid[d]; }, 8000)) {
    ctx.fail("the raise of domain %d did not reach its clock generator", d);
  }
  ctx.step(20);

  // The error answer lands in the access cycle of the clearing write
  bool placed = false;
  ctx.before_edge.push_back([&](PortSample& s) {
    if (!placed && s.psel && s.penable && s.pwrite && s.paddr == WK_PCU_DVFS_FAULT) {
      s.cg_rsp_valid[d] = true;
      s.cg_rsp_error[d] = true;
      s.cg_rsp_ratio[d] = static_cast<uint8_t>(ctx.plants.cg[d].value);
      placed = true;
    }
  });
  CommandLog log;
  log.attach(ctx);
  ctx.write_ok(WK_PCU_DVFS_FAULT, 1u << d);
  ctx.check(placed, "the error answer was not placed in the write's access cycle");
  ctx.expect_read(WK_PCU_DVFS_FAULT, 1u << d, 1u << d, "DVFS_FAULT after a clear at the fault edge");
  const uint32_t state = domain_state(ctx, d);
  ctx.check((state & WK_PCU_DOMAIN_STATE_FAULT) &&
                state_field(state, WK_PCU_DOMAIN_STATE_CAUSE_MASK, WK_PCU_DOMAIN_STATE_CAUSE_SHIFT) ==
                    static_cast<int>(WK_PCU_CAUSE_CG_ERROR),
            "domain %d state 0x%08x, expected a clock-generator error fault", d, state);
  ctx.step(300);
  ctx.check(log.of(d).empty(), "domain %d started to resynchronize after a clear that lost", d);

  // A later clear works
  ctx.write_ok(WK_PCU_DVFS_FAULT, 1u << d);
  if (!ctx.wait_until([&]() { return log.of(d).size() >= 3; }, 4000)) {
    ctx.fail("domain %d did not resynchronize after the second clear", d);
  }
  if (!wait_domains_at(ctx, b.table, all_levels(3), 6000)) ctx.fail("domains did not reach level 3");
  const auto cmds = log.of(d);
  ctx.check(!cmds.empty() && !cmds[0].voltage && cmds[0].code == b.table[0].ratio,
            "domain %d did not resynchronize from frequency level 0 (first command %s %d)", d,
            cmds.empty() ? "none" : cmds[0].voltage ? "voltage" : "frequency", cmds.empty() ? 0 : cmds[0].code);
}
