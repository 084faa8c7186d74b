// Sensor fault that clears under frozen flags
#include "scn_phase_tones.h"

WK_SCENARIO(phase_fault_clear, "site 0 stuck at code 0 while locked, its flags frozen through the fault; after "
            "the fault clears it runs no earlier than the settle count and locks within the figure", 300000) {
  using namespace wk;
  const double hz = ctx.opt.get_double("f", 25e6);
  const double offset = ctx.opt.get_double("offset", 0.5) * phase_bin_spacing();
  PhaseTones tones;
  tones.add(hz, ctx.opt.get_double("amplitude", 40.0));
  tones.noise_codes = ctx.opt.get_double("noise", 2.0);
  start_phase_tones(ctx, tones);
  ctx.write_ok(WK_PCU_FAULT_STUCK_LIMIT, 64);
  ctx.write_ok(WK_PCU_FAULT_GOOD_LIMIT, 64);
  program_phase_bins(ctx, [&](int, int b) { return b == 0 ? hz + offset : 0.0; }, 4096);
  program_detect(ctx, phase_detect());
  const uint32_t sites = all_sites();
  if (!ctx.wait_until([&]() { return ctx.model.resdet().site_flag(0); }, 16 * kPhaseBlockCycles))
    ctx.fail("site 0 did not flag the tone");
  const PhaseSetup phase = phase_setup(ctx, sites);
  enable_phase(ctx, phase);
  if (!expect_lock(ctx, sites, ctx.dut_cycle(), kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "enable"))
    ctx.fail("trackers did not lock");
  PhaseEvents events;
  events.drain(ctx);
  events.clear();
  clear_phase_lost_irq(ctx);

  // Edges at which site 0 enters and leaves fault, from the model
  int64_t entered = -1, cleared = -1;
  bool was = false;
  ctx.after_edge.push_back([&](const PortSample&) {
    const bool now = ctx.model.site_fault(0);
    if (now && !was) entered = ctx.dut_cycle();
    if (!now && was) cleared = ctx.dut_cycle();
    was = now;
  });

  // Stuck at zero for eight blocks, with the flags read throughout
  ctx.info("site 0 stuck at code 0");
  tones.force_code[0] = 0;
  if (!ctx.wait_until([&]() { return entered >= 0; }, 1000)) ctx.fail("site 0 did not enter fault");
  uint32_t frozen = 0xFFFFFFFFu;
  const uint64_t end = ctx.cycle() + 8 * kPhaseBlockCycles;
  while (ctx.cycle() < end) frozen &= ctx.read(WK_PCU_RES_BIN_FLAGS(0));
  ctx.check((frozen & 1u) != 0, "bin 0 of site 0 read unflagged during the fault, so the flags were not frozen");
  const PhaseStatus during = read_phase(ctx, 0);
  ctx.check(!during.running && !during.locked && !during.settled,
            "site 0 in fault reads running %d locked %d settled %d", during.running, during.locked, during.settled);

  // Good samples again
  ctx.info("site 0 live again");
  tones.force_code[0] = -1;
  if (!ctx.wait_until([&]() { return cleared >= 0; }, 1000)) ctx.fail("site 0 did not leave fault");
  ctx.info("fault from DUT cycle %lld to %lld", static_cast<long long>(entered), static_cast<long long>(cleared));
  uint64_t early = 0;
  const int64_t settle_end = cleared + static_cast<int64_t>(WK_PCU_PHASE_SETTLE_RESET) - 4;
  while (ctx.dut_cycle() < settle_end) {
    const PhaseStatus status = decode_phase_state(ctx.read(WK_PCU_PHASE_STATE(0)));
    if (status.running && ctx.dut_cycle() < settle_end && ++early <= 3)
      ctx.check(false, "site 0 running %lld cycles after its fault cleared, before the settle count",
                static_cast<long long>(ctx.dut_cycle() - cleared));
  }
  expect_lock(ctx, 1u, cleared, kLockFigure + WK_PCU_PHASE_SETTLE_RESET, "fault clear");

  // One lost and one gained event of site 0, none of the other sites
  events.drain(ctx);
  ctx.check(events.count(0, false) == 1 && events.count(0, true) == 1,
            "site 0 logged %d lost and %d gained events, expected one each", events.count(0, false),
            events.count(0, true));
  for (int s = 1; s < kNumSites; ++s)
    ctx.check(events.count(s, false) + events.count(s, true) == 0, "site %d logged lock events", s);
  ctx.check(phase_lost_irq(ctx), "IRQ_STATUS.PHASE_LOST clear after site 0 lost lock in its fault");
}
