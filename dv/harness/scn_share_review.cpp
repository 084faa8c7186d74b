// Directed sharing tests: review cases and the protocol model's counterexamples
#include <algorithm>
#include <cstdio>

#include "scenario_util.h"
#include "share_util.h"

using namespace wk;

// S-2: a member reset while a retry is in flight and a report of the old grant is on its way up
WK_SCENARIO(share_s2_retry_reset, "a retry crossing a member reset and a stale report never lowers C below H",
            8000000) {
  run_share_bench(ctx, 2, share_retry_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 2);
    set_bench_level(b, s, 7);
    b.wait_epochs(1, 0);

    // Lose the answer, then let the member's reports take most of a period up while the retry goes down slowly
    b.p().fabric.cut(s, true, false);
    const uint64_t retries = b.coord->ref.retries;
    b.p().wait_until([&]() { return b.coord->ref.retries > retries; }, (b.timing.retry + b.timing.epoch + 2) * kSharePeriod);
    ctx.check(b.coord->ref.retries > retries, "no retry within the retry time");
    b.p().fabric.up(s).latency_min = b.p().fabric.up(s).latency_max = 3000;
    b.p().fabric.down(s).latency_min = b.p().fabric.down(s).latency_max = 1500;
    b.p().fabric.cut(s, false, false);
    ctx.info("retry seq %u issued; socket %d reset while it is in flight", b.coord->ref.entry(s).newest, s);
    b.reset_socket(s, 4);
    ctx.check(b.p().read(s, share_reg::kCtrl) == 1, "socket %d left reset with sharing disabled", s);
    b.p().fabric.set_latency(b.setup.latency_min, b.setup.latency_max);
    expect_return(ctx, b, s, 6, true);
  });
}

// S-3: the coordinator restarts with a short timeout while a member holds a long-timeout grant behind a cut
WK_SCENARIO(share_s3_start_quiet, "a restarted coordinator waits out a long-timeout grant held behind a cut",
            16000000) {
  ShareTiming t = share_short_timing();
  t.timeout = 40;
  run_share_bench(ctx, 2, t, [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 1);
    const uint32_t held = b.p().read(s, share_reg::kShare) & kShareMax;
    ctx.info("socket %d holds %u under a grant with T = 40", s, held);
    ctx.check(held > 1000, "socket %d holds no more than F, so the case is not set up", s);
    b.p().fabric.cut(s, true, true);

    // Restart the coordinator with T = 4
    b.disable_socket(0);
    b.p().write_ok(0, share_reg::kTimeout, 4);
    b.enable_socket(0);
    const uint64_t restart = b.p().cycle();
    uint64_t fell = 0;
    b.p().wait_until(
        [&]() {
          if (!fell && b.p().socket(s).model.share().state() == ShareRef::kLost) fell = b.p().cycle();
          return !b.coord->ref.start_quiet();
        },
        70 * kSharePeriod);
    ctx.info("member fell %.1f periods after the restart, start quiet time ended after %.1f",
             fell ? static_cast<double>(fell - restart) / kSharePeriod : -1.0,
             static_cast<double>(b.p().cycle() - restart) / kSharePeriod);
    ctx.check(fell != 0, "socket %d did not fall before the start quiet time ended", s);
    b.p().fabric.cut(s, false, false);
    ctx.check(b.p().wait_until([&]() { return all_contact(b); }, (4 * b.timing.epoch + 4) * kSharePeriod),
              "not every socket back in contact");
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference");
  });
}

// S-4: the member's timeout placed just after a pass sampled S; the quiet time covers that pass
WK_SCENARIO(share_s4_fall_after_pass, "a member timing out just after a pass sampled S is reclaimed only after it",
            10000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    const uint64_t want = static_cast<uint64_t>(ctx.opt.get_int("phase", 2));
    b.p().fabric.down(s).latency_min = b.p().fabric.down(s).latency_max = 100;

    // Measure where in the period the member takes its grant, then move it to just after the pass start
    uint64_t at = 0;
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod, &at), "no grant to socket %d", s);
    const uint64_t shift = (want + kSharePeriod - at % kSharePeriod) % kSharePeriod;
    const int latency = static_cast<int>(100 + shift);
    b.p().fabric.down(s).latency_min = b.p().fabric.down(s).latency_max = std::min(latency, Fabric::kLatencyBound);
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod, &at), "no grant to socket %d", s);
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod, &at), "no grant to socket %d", s);
    ctx.info("grant taken at phase %llu of the period with a down latency of %d",
             static_cast<unsigned long long>(at % kSharePeriod), latency);
    b.p().fabric.cut(s, true, true);
    uint64_t fell = 0;
    b.p().wait_until(
        [&]() {
          if (!fell && b.p().socket(s).model.share().state() == ShareRef::kLost)
            fell = static_cast<uint64_t>(b.p().socket(s).dut_cycle());
          return b.coord->ref.entry(s).state == ShareCoordRef::kOut;
        },
        (b.timing.timeout + b.timing.loss + 8) * kSharePeriod);
    ctx.check(fell != 0, "socket %d did not fall", s);
    ctx.info("member fell at phase %llu; reclaimed %.2f periods later", static_cast<unsigned long long>(fell % kSharePeriod),
             static_cast<double>(static_cast<uint64_t>(b.p().socket(s).dut_cycle()) - fell) / kSharePeriod);
    b.p().fabric.set_latency(b.setup.latency_min, b.setup.latency_max);
    b.p().fabric.cut(s, false, false);
    ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 4) * kSharePeriod), "socket %d did not return", s);
  });
}

// S-6: an increase cut short by the headroom is issued again as soon as an answer frees budget
WK_SCENARIO(share_held_increase, "a held increase is issued on the answer that frees budget, before the next epoch",
            8000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int up = b.p().count() - 1;
    set_bench_level(b, 0, 7);
    set_bench_level(b, up, 0);
    b.wait_epochs(2, 2);
    b.compare_shares(true);

    // Swap the demands: socket 0 must come down before the other can go up
    set_bench_level(b, 0, 0);
    set_bench_level(b, up, 7);
    const uint64_t held = b.coord->ref.held_issues;
    b.wait_epochs(2, 0);
    const uint64_t epoch = b.coord->ref.epochs();
    b.p().wait_until([&]() { return b.coord->ref.held_issues > held; }, b.timing.epoch * kSharePeriod);
    ctx.check(b.coord->ref.held_issues > held, "no held increase was issued");
    ctx.check(b.coord->ref.epochs() == epoch, "the held increase waited for the next epoch");
    b.p().step(2 * kSharePeriod);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference within the epoch of the change");
  });
}

// S-7: unequal floors: the mismatch event and interrupt, reclaim at the reported floor, platform within P
WK_SCENARIO(share_floors, "unequal floors raise the mismatch event and interrupt and keep the platform within P",
            10000000) {
  // Give the last socket a floor of its own
  const auto unequal_floor = [](ShareBench& b) {
    b.floors.assign(static_cast<size_t>(b.p().count()), 0);
    b.floors.back() = 1200;
  };
  run_share_bench(ctx, 2, share_short_timing(), unequal_floor, [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    const uint32_t irq = b.p().read(0, WK_PCU_IRQ_STATUS);
    ctx.check((irq & WK_PCU_IRQ_SHARE_FLOOR) != 0, "IRQ_STATUS 0x%08x lacks the floor bit", irq);
    const uint32_t coord = b.p().read(0, share_reg::kCoord);
    ctx.check((coord & 2) != 0, "SHARE_COORD 0x%08x lacks the mismatch bit", coord);
    const uint32_t state = b.state(s);
    ctx.check((state >> 26) & 1, "SOCK_STATE of socket %d lacks the mismatch of its last report", s);
    b.p().write_ok(0, WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SHARE_FLOOR);
    b.wait_epochs(2, 2);
    const uint32_t again = b.p().read(0, WK_PCU_IRQ_STATUS);
    ctx.check((again & WK_PCU_IRQ_SHARE_FLOOR) == 0, "the floor interrupt was raised again for the same F");

    // Lose the socket: the reclaim counts it at its own floor
    b.p().fabric.cut(s, true, true);
    ctx.check(wait_coord_state(b, s, ShareCoordRef::kOut, (b.timing.loss + b.timing.timeout + 12) * kSharePeriod),
              "socket %d not reclaimed", s);
    b.p().step(10);
    const uint32_t c = b.p().read(0, share_reg::socket_c(s));
    ctx.check(c == 1200, "socket %d reclaimed at C %u, expected its reported floor 1200", s, c);
    b.p().fabric.cut(s, false, false);
    ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 4) * kSharePeriod), "socket %d did not return", s);
    b.wait_epochs(1, 2);
    b.coord->compare_registers(true);
  });
}

// Counterexample fault-out-answer-hold: an answer held on the link while its socket is reclaimed, then P lowered
WK_SCENARIO(share_cx_out_answer, "a held answer that arrives after its socket was reclaimed leaves C as it is",
            10000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 2);
    set_bench_level(b, s, 7);
    b.wait_epochs(1, 0);

    // Hold the member's transmitter so that its answer waits in it, and cut the grants
    uint64_t at = 0;
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod, &at), "no grant to socket %d", s);
    b.p().fabric.cut(s, false, true);
    const uint64_t hold = (b.timing.timeout + b.timing.loss + 3 + 6) * kSharePeriod;
    b.p().fabric.hold_ready(s, hold);
    ctx.check(wait_coord_state(b, s, ShareCoordRef::kOut, hold), "socket %d not reclaimed while its answer was held",
              s);
    const uint32_t reclaimed = b.coord->ref.entry(s).committed;
    b.p().write_platform(static_cast<uint64_t>(b.p().count()) * 1000 + 200);
    b.p().wait_until([&]() { return false; }, hold);
    b.p().step(kSharePeriod);
    const uint32_t c = b.p().read(0, share_reg::socket_c(s));
    ctx.check(c == reclaimed, "socket %d: C %u after the held answer arrived, expected the reclaimed %u", s, c,
              reclaimed);
    b.coord->compare_registers(false);
    b.p().fabric.cut(s, false, false);
    ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 6) * kSharePeriod), "socket %d did not return", s);
  });
}

// Counterexamples fault-fall-keeps-ack and fault-first-report-returns: a report from before the member's fall held
// across a coordinator restart, with the first probes lost; it must not return the socket to contact
WK_SCENARIO(share_cx_restart_report, "a report held across the member's fall and a coordinator restart never returns "
                                     "its socket", 16000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 2);
    set_bench_level(b, s, 7);
    uint64_t at = 0;
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod, &at), "no grant to socket %d", s);

    // The answer waits in the member's transmitter; the grants are cut so that the member falls
    b.p().fabric.cut(s, false, true);
    const uint64_t hold = (66 + 2 * b.timing.epoch + 2) * kSharePeriod;
    b.p().fabric.hold_ready(s, hold);
    b.p().wait_until([&]() { return b.p().socket(s).model.share().state() == ShareRef::kLost; },
                     (b.timing.timeout + 2) * kSharePeriod);
    ctx.check(b.p().socket(s).model.share().state() == ShareRef::kLost, "socket %d did not fall", s);

    // Restart the coordinator; its first probes are lost too
    b.disable_socket(0);
    b.enable_socket(0);
    b.p().wait_until([&]() { return !b.coord->ref.start_quiet(); }, 70 * kSharePeriod);
    b.p().wait_until([&]() { return b.coord->ref.probes >= 2; }, (3 * b.timing.epoch) * kSharePeriod);
    ctx.info("%llu probes issued with seq %u while the grants were cut",
             static_cast<unsigned long long>(b.coord->ref.probes), b.coord->ref.entry(s).newest);

    // The held report arrives first after the reclaim: it must leave the socket out
    const uint64_t reports = b.coord->ref.reports_taken;
    b.p().wait_until([&]() { return b.coord->ref.reports_taken > reports; }, hold);
    b.p().step(5);
    ctx.check(b.coord->ref.entry(s).state == ShareCoordRef::kOut, "the first report after the reclaim returned socket %d",
              s);
    const uint32_t state = b.state(s);
    ctx.check((state & 3) == ShareCoordRef::kOut, "SOCK_STATE of socket %d reads state %u after the held report", s,
              state & 3);
    b.p().fabric.cut(s, false, false);
    expect_return(ctx, b, s, 6, false);
  });
}

// Counterexample fault-probe-new-number: an OUT socket probed over several epochs with some probes lost; every
// probe of the spell carries one number, and the socket returns only on a report that names it
WK_SCENARIO(share_cx_probe_number, "every probe of one spell out of contact carries one number", 10000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.p().fabric.cut(s, true, true);
    ctx.check(wait_coord_state(b, s, ShareCoordRef::kOut, (b.timing.loss + b.timing.timeout + 12) * kSharePeriod),
              "socket %d not reclaimed", s);
    const uint8_t number = b.coord->ref.entry(s).newest;
    const uint64_t probes = b.coord->ref.probes;

    // Probes lost, then one through with the reports cut, then more lost, then both directions healed
    b.wait_epochs(2, 0);
    b.p().fabric.cut(s, true, false);
    b.wait_epochs(1, 2);
    b.p().fabric.cut(s, false, true);
    b.wait_epochs(2, 0);
    ctx.check(b.coord->ref.entry(s).state == ShareCoordRef::kOut, "socket %d returned with its reports cut", s);
    ctx.check(b.coord->ref.probes >= probes + 4, "fewer than four probes in the spell");
    const uint32_t state = b.state(s);
    ctx.check(((state >> 4) & 0xF) == number, "SOCK_STATE seq %u during the spell, the spell's number %u",
              (state >> 4) & 0xF, number);
    b.p().fabric.cut(s, false, false);
    expect_return(ctx, b, s, 6, false);
  });
}
