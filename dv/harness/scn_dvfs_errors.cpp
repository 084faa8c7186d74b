// DVFS faults, fault clear and late answers
#include "scenario_util.h"

WK_SCENARIO(dvfs_errors,
            "clock-generator error and timeouts on a raise, regulator error, fault clear, a late "
            "answer after the clear",
            200000) {
  using namespace wk;
  Bringup b;
  b.level = 1;
  b.accept_timeout = 300;
  b.response_timeout = 200;
  bring_up(ctx, b);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_DVFS_FAULT);
  if (!wait_domains_at(ctx, b.table, all_levels(1), 4000)) ctx.fail("domains did not reach level 1");

  // One fault per domain of the raise to level 5
  const int cg_error = 0, cg_late = 2, vr_error = 4, cg_stall = 6;
  Inject error_applied;
  error_applied.error = true;
  error_applied.apply = true;
  ctx.plants.cg[cg_error].inject(error_applied);
  Inject late;
  late.late = 260;
  ctx.plants.cg[cg_late].inject(late);
  Inject refused;
  refused.error = true;
  refused.apply = false;
  ctx.plants.vr[vr_error].inject(refused);
  ctx.plants.cg[cg_stall].ready_mode = Responder::ReadyMode::Delay;
  ctx.plants.cg[cg_stall].ready_delay = 400;

  // Record responses of the late domain and every transfer
  CommandLog log;
  log.attach(ctx);
  std::vector<uint64_t> late_answers;
  ctx.after_edge.push_back([&](const PortSample& s) {
    if (s.cg_rsp_valid[cg_late]) late_answers.push_back(s.cycle);
  });

  const uint64_t stall_answers = ctx.plants.cg[cg_stall].answered;
  ctx.info("raising every domain to level 5 with faults planted");
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 5;

  // Clear the late domain's fault as soon as it shows
  const uint32_t bit_late = 1u << cg_late;
  if (!poll(ctx, WK_PCU_DVFS_FAULT, bit_late, bit_late, 8000)) {
    ctx.fail("domain %d did not time out on its response", cg_late);
  }
  const uint32_t cause_late = state_field(domain_state(ctx, cg_late), WK_PCU_DOMAIN_STATE_CAUSE_MASK,
                                          WK_PCU_DOMAIN_STATE_CAUSE_SHIFT);
  ctx.check(cause_late == WK_PCU_CAUSE_CG_RESPONSE, "domain %d cause %u, expected %u", cg_late,
            cause_late, WK_PCU_CAUSE_CG_RESPONSE);
  const uint64_t cleared_late = ctx.cycle();
  ctx.write_ok(WK_PCU_DVFS_FAULT, bit_late);

  // Until the clock generator has answered both commands, no voltage command may start
  uint64_t early_voltage = 0;
  ctx.after_edge.push_back([&](const PortSample& s) {
    if (s.vr_cmd_valid[cg_late] && ctx.plants.cg[cg_late].pending() > 0) ++early_voltage;
  });

  // The other three faults
  uint32_t want = (1u << cg_error) | (1u << vr_error) | (1u << cg_stall);
  for (int d : {cg_error, vr_error, cg_stall}) {
    if (cores_in_domain(d) == 0) want &= ~(1u << d);
  }
  if (!poll(ctx, WK_PCU_DVFS_FAULT, want, want, 8000)) ctx.fail("expected faults did not all show");
  const uint32_t expected_cause[kNumDomains] = {WK_PCU_CAUSE_CG_ERROR, 0, 0, 0, WK_PCU_CAUSE_VR_ERROR,
                                                0, WK_PCU_CAUSE_CG_ACCEPT, 0};
  for (int d : {cg_error, vr_error, cg_stall}) {
    const uint32_t state = domain_state(ctx, d);
    ctx.check((state & WK_PCU_DOMAIN_STATE_FAULT) &&
                  state_field(state, WK_PCU_DOMAIN_STATE_CAUSE_MASK, WK_PCU_DOMAIN_STATE_CAUSE_SHIFT) ==
                      static_cast<int>(expected_cause[d]),
              "domain %d state 0x%08x, expected fault with cause %u", d, state, expected_cause[d]);
  }
  ctx.expect_read(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DVFS_FAULT, WK_PCU_IRQ_DVFS_FAULT, "IRQ_STATUS");
  ctx.check(ctx.last().irq, "o_irq low with DVFS_FAULT pending and enabled");

  // The stalled command transfers late and is answered as a stray
  if (!ctx.wait_until([&]() { return ctx.plants.cg[cg_stall].answered > stall_answers; }, 2000)) {
    ctx.fail("the stalled command of domain %d was never answered", cg_stall);
  }
  ctx.plants.cg[cg_stall].ready_mode = Responder::ReadyMode::Always;

  // Hold the faults a while: no command may leave a faulted domain
  const uint64_t hold_from = ctx.cycle();
  ctx.step(500);
  for (int d : {cg_error, vr_error, cg_stall}) {
    ctx.check(log.of(d, hold_from).empty(), "domain %d issued a command while in fault", d);
  }

  // Clear the rest
  ctx.info("clearing the faults");
  const uint64_t cleared_rest = ctx.cycle();
  ctx.write_ok(WK_PCU_DVFS_FAULT, want);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_DVFS_FAULT);
  if (!wait_domains_at(ctx, b.table, all_levels(5), 10000)) ctx.fail("domains did not reach level 5");
  ctx.expect_read(WK_PCU_DVFS_FAULT, 0, 0xff, "DVFS_FAULT");

  // Every cleared domain resynchronizes starting with frequency to level 0
  for (int d : {cg_error, cg_late, vr_error, cg_stall}) {
    const auto cmds = log.of(d, d == cg_late ? cleared_late : cleared_rest);
    ctx.check(!cmds.empty() && !cmds[0].voltage && cmds[0].code == b.table[0].ratio,
              "domain %d: first command after the fault clear is not frequency %d", d,
              b.table[0].ratio);
  }

  // The late answer landed after the clear and was counted
  ctx.check(late_answers.size() >= 2, "domain %d gave %zu answers, expected the late one and more",
            cg_late, late_answers.size());
  if (!late_answers.empty()) {
    ctx.check(late_answers[0] > cleared_late,
              "the late answer came before the fault clear; the stimulus missed its window");
  }
  ctx.expect_read(WK_PCU_DVFS_STRAY, 2, 0xffff, "DVFS_STRAY (late answer and stalled command)");
  ctx.check(early_voltage == 0,
            "domain %d raised a voltage command while its resynchronizing frequency command was unanswered "
            "(%llu cycles); the late answer completed it",
            cg_late, static_cast<unsigned long long>(early_voltage));
}
