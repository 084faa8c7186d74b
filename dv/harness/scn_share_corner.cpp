// Directed sharing tests: link faults, resets and settings
#include <algorithm>
#include <cstdio>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

// Next grant issue to socket s as the reference saw it, within max_cycles
bool wait_issue(ShareBench& b, int s, uint64_t max_cycles) {
  const uint8_t seq = b.coord->ref.entry(s).newest;
  const uint64_t issued = b.coord->ref.issues_checked;
  return b.p().wait_until(
      [&]() { return b.coord->ref.issues_checked != issued && b.coord->ref.entry(s).newest != seq; }, max_cycles);
}

}  // namespace

// Each epoch's targets, C, sum and held P at socket 0 against the coordinator reference
WK_SCENARIO(share_coord_epochs, "the coordinator's targets, table, sum and held P match its reference every epoch",
            8000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int epochs = static_cast<int>(ctx.opt.get_int("epochs", 4));
    std::uniform_int_distribution<int> level(0, kNumLevels - 1);
    for (int e = 0; e < epochs; ++e) {
      b.wait_epochs(1, 2);
      const int differ = b.coord->compare_registers(true);
      const int shares = b.compare_shares(false);
      ctx.info("epoch %llu: %d coordinator registers and %d shares differ from the references",
               static_cast<unsigned long long>(b.coord->ref.epochs()), differ, shares);
      if (e >= 1 && e + 1 < epochs) {
        const int s = e % b.p().count();
        set_bench_level(b, s, level(ctx.rng));
      }
    }
    b.wait_epochs(2, 2);
    b.compare_shares(true);
    ctx.check(b.coord->ref.epochs_checked >= static_cast<uint64_t>(epochs), "fewer epochs than asked were checked");
  });
}

// A grant lost toward a member: the retry under the next number brings the member to its target
WK_SCENARIO(share_lost_grant, "a lost grant is retried under the next sequence number and applied", 8000000) {
  run_share_bench(ctx, 2, share_retry_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 2);
    // Move the target, then lose the grant that carries it
    set_bench_level(b, s, (b.setup.level[static_cast<size_t>(s)] + 4) % kNumLevels);
    b.wait_epochs(1, 1);
    b.p().fabric.cut(s, false, true);
    const uint64_t retries = b.coord->ref.retries;
    ctx.check(wait_issue(b, s, (b.timing.epoch + 1) * kSharePeriod), "no grant to socket %d after the change", s);
    b.p().step(kSharePeriod / 2);
    b.p().fabric.cut(s, false, false);
    ctx.info("grant to socket %d lost, seq %u", s, b.coord->ref.entry(s).newest);
    b.p().wait_until([&]() { return b.coord->ref.retries > retries; }, (b.timing.retry + 2) * kSharePeriod);
    ctx.check(b.coord->ref.retries > retries, "no retry within the retry time");
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the retry");
    ctx.check(b.coord->ref.entry(s).state == ShareCoordRef::kContact, "socket %d left contact", s);
  });
}

// An answer lost on the way up: the grant is retried and the retry's answer clears the count
WK_SCENARIO(share_lost_answer, "a lost answer leads to a retry whose answer clears the unanswered count", 8000000) {
  run_share_bench(ctx, 2, share_retry_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 2);
    set_bench_level(b, s, (b.setup.level[static_cast<size_t>(s)] + 3) % kNumLevels);
    b.wait_epochs(1, 0);
    const uint64_t retries = b.coord->ref.retries;
    ctx.check(wait_issue(b, s, (b.timing.epoch + 1) * kSharePeriod), "no grant to socket %d", s);
    b.p().fabric.cut(s, true, false);
    b.p().step(2 * kSharePeriod);
    ctx.check(b.coord->ref.entry(s).unanswered > 0, "the grant to socket %d was answered through a cut", s);
    b.p().fabric.cut(s, false, false);
    b.p().wait_until([&]() { return b.coord->ref.retries > retries; }, (b.timing.retry + 2) * kSharePeriod);
    ctx.check(b.coord->ref.retries > retries, "no retry within the retry time");
    b.p().wait_until([&]() { return b.coord->ref.entry(s).unanswered == 0; }, 3 * kSharePeriod);
    ctx.check(b.coord->ref.entry(s).unanswered == 0, "the retry was not answered");
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the retry");
  });
}

// A retry in flight when its member is reset: the member applies it afresh and its first report keeps C
WK_SCENARIO(share_retry_reset, "a retry in flight across a member reset is applied and never undercounted", 8000000) {
  run_share_bench(ctx, 2, share_retry_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 2);
    set_bench_level(b, s, 7);
    b.wait_epochs(1, 0);
    ctx.check(wait_issue(b, s, (b.timing.epoch + 1) * kSharePeriod), "no grant to socket %d", s);
    b.p().fabric.cut(s, true, false);
    const uint64_t retries = b.coord->ref.retries;
    b.p().wait_until([&]() { return b.coord->ref.retries > retries; }, (b.timing.retry + 2) * kSharePeriod);
    ctx.check(b.coord->ref.retries > retries, "no retry within the retry time");
    b.p().fabric.cut(s, false, false);
    ctx.info("retry seq %u in flight; socket %d reset", b.coord->ref.entry(s).newest, s);
    b.reset_socket(s, 6);
    b.wait_epochs(3, 2);
    ctx.check(b.coord->ref.entry(s).state == ShareCoordRef::kContact, "socket %d not in contact after its reset", s);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the reset");
  });
}

// Cuts up, down and both in turn, each healed: loss, quiet time, reclaim, the excess lent, the return
WK_SCENARIO(share_cuts, "cuts in each direction alone and both, each healed, with loss, reclaim and return", 12000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    const char* names[] = {"up", "down", "both"};
    for (int k = 0; k < 3; ++k) {
      const bool up = k != 1, down = k != 0;
      b.p().fabric.cut(s, up, down);
      const uint64_t from = b.p().cycle();
      const bool out = wait_coord_state(b, s, ShareCoordRef::kOut,
                                        (b.timing.loss + b.timing.timeout + 8 + 2 * b.timing.epoch) * kSharePeriod);
      ctx.check(out, "cut %s: socket %d not reclaimed", names[k], s);
      ctx.info("cut %s: socket %d reclaimed after %.1f periods", names[k], s,
               static_cast<double>(b.p().cycle() - from) / kSharePeriod);
      // The others hold the fill without the cut socket
      b.wait_epochs(2, 2);
      std::vector<uint32_t> targets = b.coord->ref.targets();
      for (int o = 0; o < b.p().count(); ++o) {
        if (o == s) continue;
        const uint32_t share = b.p().read(o, share_reg::kShare) & kShareMax;
        ctx.check(share == targets[static_cast<size_t>(o)], "cut %s: socket %d S %u, the reference target %u",
                  names[k], o, share, targets[static_cast<size_t>(o)]);
      }
      b.p().fabric.cut(s, false, false);
      ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 4) * kSharePeriod), "cut %s: socket %d did not return",
                names[k], s);
      b.wait_epochs(2, 2);
      ctx.check(b.compare_shares(true) == 0, "cut %s: shares not at the reference after the heal", names[k]);
    }
  });
}

// Member reset and disable in mid-traffic, under random loss
WK_SCENARIO(share_member_reset, "a member reset and a member disable in mid-traffic keep the platform within P",
            10000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.wait_epochs(1, 1);
    b.p().step(static_cast<uint64_t>(ctx.rng() % kSharePeriod));
    ctx.info("socket %d reset in mid-traffic", s);
    b.reset_socket(s, 5);
    ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 4) * kSharePeriod), "socket %d did not return after reset", s);
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the member reset");
    ctx.info("socket %d disabled and enabled again", s);
    b.disable_socket(s);
    b.p().step((b.timing.loss + b.timing.timeout + 6) * kSharePeriod);
    ctx.check(b.coord->ref.entry(s).state != ShareCoordRef::kContact, "socket %d kept contact while disabled", s);
    b.enable_socket(s);
    ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 6) * kSharePeriod), "socket %d did not return after enable", s);
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the member enable");
  });
}

// Coordinator reset and disable in mid-traffic: the start quiet time holds every member until it falls
WK_SCENARIO(share_coord_reset, "a coordinator reset and disable in mid-traffic keep the platform within P", 16000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const std::string part = ctx.opt.get("part", "both");
    b.wait_epochs(1, 1);
    if (part != "disable") {
      b.p().step(static_cast<uint64_t>(ctx.rng() % kSharePeriod));
      ctx.info("socket 0 reset in mid-traffic");
      b.reset_socket(0, 5);
      ctx.check(b.p().wait_until([&]() { return all_contact(b); }, (66 + 4 * b.timing.epoch) * kSharePeriod),
                "not every socket back in contact after the coordinator's reset");
      b.p().settle_platform();
      b.wait_epochs(2, 2);
      ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the coordinator reset");
    }
    if (part == "reset") return;
    ctx.info("socket 0 disabled and enabled again");
    b.disable_socket(0);
    b.p().step(4 * kSharePeriod);
    b.enable_socket(0);
    ctx.check(b.p().wait_until([&]() { return all_contact(b); }, (66 + 4 * b.timing.epoch) * kSharePeriod),
              "not every socket back in contact after the coordinator's enable");
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the coordinator enable");
  });
}

// P lowered below the sum of C, then raised: held P, sum and shares against the references
WK_SCENARIO(share_platform_steps, "P lowered below the sum of C and raised again", 8000000) {
  run_share_bench(ctx, 3, share_short_timing(), [&](ShareBench& b) {
    b.wait_epochs(1, 2);
    const uint64_t high = b.setup.platform;
    const uint64_t low = static_cast<uint64_t>(b.p().count()) * 1000 + 500;
    const uint64_t before = b.coord->ref.sum();
    ctx.check(before > low, "the sum of C %llu is not above the lowered P", static_cast<unsigned long long>(before));
    b.p().write_platform(low);
    b.p().step(10);
    const uint32_t held = b.p().read(0, share_reg::kHeldPlatform);
    ctx.check(held == high, "SHARE_HELD_P %u right after the lowering, expected the earlier P %llu", held,
              static_cast<unsigned long long>(high));
    b.wait_epochs(2, 2);
    b.coord->compare_registers(true);
    ctx.check(b.coord->ref.held_platform() == low, "held P did not follow the lowering once the decreases were answered");
    b.p().settle_platform();
    b.setup.platform = low;
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the lowering");
    b.p().write_platform(high);
    b.setup.platform = high;
    b.wait_epochs(2, 2);
    b.coord->compare_registers(true);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the raise");
  });
}

// Socket counts 1, 2 and NUM_SOCKETS, with every epoch's registers against the reference
WK_SCENARIO(share_counts, "one socket, two and NUM_SOCKETS share P with the coordinator reference", 8000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    for (int e = 0; e < 3; ++e) {
      b.wait_epochs(1, 2);
      b.coord->compare_registers(true);
    }
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference");
  });
}

// Sequence numbers wrap over many epochs of keep-alives and changes
WK_SCENARIO(share_seq_wrap, "sequence numbers wrap over more than sixteen grants to a socket", 12000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    uint64_t grants = 0;
    uint8_t last = b.coord->ref.entry(s).newest;
    int wraps = 0;
    const int epochs = static_cast<int>(ctx.opt.get_int("epochs", 20));
    for (int e = 0; e < epochs; ++e) {
      if (e % 5 == 2) {
        set_bench_level(b, s, (b.setup.level[static_cast<size_t>(s)] + 5) % kNumLevels);
      }
      b.wait_epochs(1, 1);
      const uint8_t now = b.coord->ref.entry(s).newest;
      grants += static_cast<uint8_t>((now - last) & 0xF);
      if (now < last) ++wraps;
      last = now;
    }
    ctx.info("%llu grants to socket %d, %d wraps of its number", static_cast<unsigned long long>(grants), s, wraps);
    ctx.check(wraps >= 1, "the sequence number did not wrap");
    const uint32_t state = b.state(s);
    ctx.check(((state >> 4) & 0xF) == b.coord->ref.entry(s).newest, "SOCK_STATE seq %u, the reference %u",
              (state >> 4) & 0xF, b.coord->ref.entry(s).newest);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the wraps");
  });
}

// Reports taken during a quiet time, with the grants cut: C follows the reports, no grant goes out
WK_SCENARIO(share_quiet_report, "reports during a quiet time are taken and nothing is sent to the socket", 8000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = b.p().count() - 1;
    b.p().fabric.cut(s, false, true);
    ctx.check(wait_coord_state(b, s, ShareCoordRef::kQuiet, (b.timing.loss + 3 * b.timing.epoch) * kSharePeriod),
              "socket %d did not leave contact", s);
    const uint64_t reports = b.coord->ref.reports_taken;
    const uint64_t frames = b.p().fabric.down(s).taken;
    b.p().wait_until([&]() { return b.coord->ref.entry(s).state != ShareCoordRef::kQuiet; },
                     (b.timing.timeout + 5) * kSharePeriod);
    ctx.check(b.coord->ref.reports_taken > reports, "no report taken during the quiet time");
    ctx.check(b.p().fabric.down(s).taken == frames, "a grant was sent to socket %d during its quiet time", s);
    ctx.info("quiet time: %llu reports taken, %llu grants sent",
             static_cast<unsigned long long>(b.coord->ref.reports_taken - reports),
             static_cast<unsigned long long>(b.p().fabric.down(s).taken - frames));
    b.p().fabric.cut(s, false, false);
    ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 4) * kSharePeriod), "socket %d did not return", s);
  });
}

// Frames of every drop reason at socket 0 and at a member, each counted once
WK_SCENARIO(share_drops, "dropped frames of every kind are counted at socket 0 and at a member", 8000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int m = 1;
    const int count = b.p().count();
    b.wait_epochs(1, 1);
    for (int s = 1; s < count; ++s) b.p().fabric.cut(s, true, true);
    b.p().wait_until([&]() { return b.p().fabric.in_flight(0) == 0 && b.p().fabric.in_flight(m) == 0; }, 8000);
    b.p().step(20);
    const char* names[] = {"crc", "short", "type", "dest", "src"};
    const uint16_t regs[] = {share_reg::kDropCrc, share_reg::kDropShort, share_reg::kDropType, share_reg::kDropDest,
                             share_reg::kDropSrc};
    std::vector<uint32_t> before0, before1;
    for (uint16_t r : regs) before0.push_back(b.p().read(0, r));
    for (uint16_t r : regs) before1.push_back(b.p().read(m, r));

    // At socket 0: a bad CRC, a stray beat after it, a short frame, an unknown type, a grant, another destination,
    // a source at the count and a report from source 0
    std::vector<uint16_t> bad = share_frame(kFrameReport, m, 0, 0, 1000);
    bad[2] ^= 0x0100;
    b.inject(0, bad);
    b.inject(0, {0x1234}, false);
    std::vector<uint16_t> cut_short = share_frame(kFrameReport, m, 0, 0, 1000);
    cut_short.resize(3);
    b.inject(0, cut_short);
    b.inject(0, share_frame(3, m, 0, 0, 1000));
    b.inject(0, share_frame(kFrameGrant, 0, 0, 0, 1000));
    b.inject(0, share_frame(kFrameReport, m, 2, 0, 1000));
    b.inject(0, share_frame(kFrameReport, count, 0, 0, 1000));
    b.inject(0, share_frame(kFrameReport, 0, 0, 0, 1000));
    // At the member: the same kinds toward it
    std::vector<uint16_t> bad_grant = share_frame(kFrameGrant, 0, m, 0, 1000);
    bad_grant[6] ^= 1;
    b.inject(m, bad_grant);
    std::vector<uint16_t> short_grant = share_frame(kFrameGrant, 0, m, 0, 1000);
    short_grant.resize(5);
    b.inject(m, short_grant);
    b.inject(m, share_frame(0, 0, m, 0, 1000));
    b.inject(m, share_frame(kFrameReport, 0, m, 0, 1000));
    b.inject(m, share_frame(kFrameGrant, 0, (m + 1) % 16, 0, 1000));
    b.inject(m, share_frame(kFrameGrant, 1, m, 0, 1000));
    b.p().wait_until([&]() { return !b.injecting(); }, 400);
    b.p().step(10);

    // Expected counts from the drop rules: the short frame also ends when the next frame opens
    const uint32_t expect0[] = {1, 2, 2, 1, 2};
    const uint32_t expect1[] = {1, 1, 2, 1, 1};
    for (int k = 0; k < 5; ++k) {
      const uint32_t got0 = b.p().read(0, regs[k]) - before0[static_cast<size_t>(k)];
      const uint32_t got1 = b.p().read(m, regs[k]) - before1[static_cast<size_t>(k)];
      ctx.info("drop %-5s: socket 0 +%u, socket %d +%u", names[k], got0, m, got1);
      ctx.check(got0 == expect0[k], "socket 0 counted %u %s drops, expected %u", got0, names[k], expect0[k]);
      ctx.check(got1 == expect1[k], "socket %d counted %u %s drops, expected %u", m, got1, names[k], expect1[k]);
    }
    for (int s = 1; s < count; ++s) b.p().fabric.cut(s, false, false);
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the drops");
  });
}

// Transmit back-pressure longer than an epoch, at socket 0 and then at a member
WK_SCENARIO(share_backpressure, "transmit back-pressure held longer than an epoch at socket 0 and at a member",
            10000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int m = b.p().count() - 1;
    for (int s : {0, m}) {
      const uint64_t hold = (b.timing.epoch + 2) * kSharePeriod;
      ctx.info("socket %d transmit ready held low for %llu cycles", s, static_cast<unsigned long long>(hold));
      b.p().fabric.hold_ready(s, hold);
      b.p().step(hold);
      b.p().step(4 * kSharePeriod);
      if (b.coord->ref.entry(m).state != ShareCoordRef::kContact)
        ctx.check(b.wait_contact(m, (b.timing.timeout + 3 * b.timing.epoch + 12) * kSharePeriod),
                  "socket %d did not return after the hold at socket %d", m, s);
      b.wait_epochs(2, 2);
      ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the hold at socket %d", s);
    }
  });
}

// An APB access and a link beat in the first cycle after each reset, at a member and at socket 0
WK_SCENARIO(share_reset_first_cycle, "an APB access and a link beat in the first cycle after each reset", 12000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int count = b.p().count();
    for (int s : {count - 1, 0}) {
      const int from = s == 0 ? 1 : 0;
      if (s == 0) {
        for (int o = 1; o < count; ++o) b.p().fabric.cut(o, true, false);
      } else {
        b.p().fabric.cut(s, false, true);
      }
      b.p().wait_until([&]() { return b.p().fabric.in_flight(s) == 0; }, 8000);
      b.p().hold_reset(s, true);
      b.p().step(5);
      b.p().hold_reset(s, false);

      // Both land in cycle 0: a frame for another socket and a read of SHARE_S
      b.inject(s, share_frame(s == 0 ? kFrameReport : kFrameGrant, from, (s + 2) % 16, 0, 1000));
      ApbOp op;
      op.addr = share_reg::kShare;
      op.strb = 0xF;
      op.hold_over_reset = true;
      uint32_t data = 0;
      bool done = false;
      op.done = [&](const ApbResult& r) {
        data = r.rdata;
        done = !r.error;
      };
      b.p().socket(s).apb.push(op);
      b.p().step(20);
      ctx.check(done && data == 1000, "socket %d: SHARE_S read in cycle 0 gave %u (done %d), expected F", s, data,
                done);
      const uint32_t dest = b.p().read(s, share_reg::kDropDest);
      ctx.check(dest == 1, "socket %d: the frame from cycle 0 counted %u destination drops, expected 1", s, dest);
      for (int o = 1; o < count; ++o) b.p().fabric.cut(o, false, false);
      share_bring_up_socket(b.p(), s, b.setup);
      set_socket_level(b.p(), s, b.setup.level[static_cast<size_t>(s)]);
      b.p().step(2 * kSharePeriod);
    }
  });
}
