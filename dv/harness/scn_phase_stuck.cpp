// Stuck sensor under a tracking site
#include "scn_phase_tones.h"

WK_SCENARIO(phase_stuck_track, "site 0's sensor sticks while it tracks: lock and request drop at the edge after "
            "the fault, o_clk_stretch of its domain is low from three edges later, and the loss is logged once",
            300000) {
  using namespace wk;
  const double hz = ctx.opt.get_double("f", 37.5e6);
  PhaseTones tones;
  tones.add(hz, ctx.opt.get_double("amplitude", 40.0));
  tones.noise_codes = ctx.opt.get_double("noise", 2.0);
  start_phase_tones(ctx, tones);
  ctx.write_ok(WK_PCU_FAULT_STUCK_LIMIT, 32);
  ctx.write_ok(WK_PCU_FAULT_GOOD_LIMIT, 32);
  program_phase_bins(ctx, [&](int, int b) { return b == 0 ? hz : 0.0; }, 4096);
  program_detect(ctx, phase_detect());

  // One site per domain, so that only site 0 drives domain 0
  const uint32_t sites = (1u << std::min(kNumSites, kNumDomains)) - 1u;
  if (!ctx.wait_until([&]() { return ctx.model.resdet().site_flag(0); }, 16 * kPhaseBlockCycles))
    ctx.fail("site 0 did not flag the tone");
  const PhaseSetup phase = phase_setup(ctx, sites);
  enable_phase(ctx, phase);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PHASE_LOST);
  if (!expect_lock(ctx, sites, ctx.dut_cycle(), kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "enable"))
    ctx.fail("trackers did not lock");
  PhaseEvents events;
  events.drain(ctx);
  events.clear();
  clear_phase_lost_irq(ctx);

  // Fault edge, stretch of domain 0 around it and the first o_irq, edge by edge
  int64_t fault = -1, irq = -1, last_high = -1;
  uint64_t windows = 0;
  bool high = false;
  ctx.after_edge.push_back([&](const PortSample& s) {
    const int64_t cycle = ctx.dut_cycle();
    if (s.clk_stretch[0]) {
      last_high = cycle;
      if (!high && fault < 0) ++windows;
    }
    high = s.clk_stretch[0];
    if (s.irq && irq < 0) irq = cycle;
    if (fault < 0 && ctx.model.site_fault(0)) fault = cycle;
  });
  ctx.step(1000);

  // Hold site 0's code
  ctx.info("site 0 stuck at code %u", ctx.last().sense_code[0]);
  tones.force_code[0] = ctx.last().sense_code[0];
  if (!ctx.wait_until([&]() { return fault >= 0; }, 1000)) ctx.fail("site 0 did not enter fault");
  ctx.step(4096);
  ctx.info("fault edge at DUT cycle %lld, %llu stretch windows before it, last stretch cycle %lld, first o_irq %lld",
           static_cast<long long>(fault), static_cast<unsigned long long>(windows), static_cast<long long>(last_high),
           static_cast<long long>(irq));
  ctx.check(windows >= min_windows(hz, 1000), "only %llu stretch windows of domain 0 before the fault",
            static_cast<unsigned long long>(windows));

  // Lock and request drop at fault + 1; the request reaches o_clk_stretch three edges later
  ctx.check(last_high <= fault + 3, "o_clk_stretch of domain 0 high in DUT cycle %lld, %lld cycles after the fault edge",
            static_cast<long long>(last_high), static_cast<long long>(last_high - fault));
  ctx.check(irq == fault + 2, "o_irq first high in DUT cycle %lld, expected %lld (PHASE_LOST set at the edge after "
            "the fault edge)", static_cast<long long>(irq), static_cast<long long>(fault + 2));
  const PhaseStatus status = read_phase(ctx, 0);
  ctx.check(!status.running && !status.locked && !status.settled && status.bin == 0,
            "site 0 in fault reads running %d locked %d settled %d bin %d", status.running, status.locked,
            status.settled, status.bin);
  events.drain(ctx);
  ctx.check(events.count(0, false) == 1, "site 0 logged %d lock lost events, expected 1", events.count(0, false));
  const PhaseEvents::Event* lost = events.last(0, false);
  if (lost) {
    ctx.check(lost->bin == 0, "lost event of site 0 names bin %d", lost->bin);
    ctx.check(lost->time == static_cast<uint32_t>(fault + 2), "lost event TIME %u, expected %lld", lost->time,
              static_cast<long long>(fault + 2));
  }
  for (int s = 1; s < kNumSites; ++s)
    ctx.check(events.count(s, false) + events.count(s, true) == 0, "site %d logged lock events", s);
  for (int s = 1; s < kNumSites; ++s) {
    if (!((sites >> s) & 1u)) continue;
    ctx.check(decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(s))).locked, "site %d lost lock beside site 0", s);
  }

  // Recovery: lock again after the settle count
  tones.force_code[0] = -1;
  const int64_t released = ctx.dut_cycle();
  expect_lock(ctx, 1u, released, kLockFigure + WK_PCU_PHASE_SETTLE_RESET + 64, "recovery");
}
