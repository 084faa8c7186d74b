// Sharing audit cases
#include <algorithm>
#include <cstdio>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

constexpr uint16_t socket_report_hold(int s) { return static_cast<uint16_t>(0xD10C + 32 * s); }

// Member fields of SHARE_MEMBER: applied bit and the number of the last applied grant
struct MemberView {
  bool ack = false;
  uint8_t seq = 0;
  uint8_t state = 0;
};

MemberView member_view(ShareBench& b, int s) {
  const uint32_t word = b.p().read(s, share_reg::kMember);
  MemberView v;
  v.state = static_cast<uint8_t>(word & 3);
  v.seq = static_cast<uint8_t>((word >> 4) & 0xF);
  v.ack = ((word >> 8) & 1) != 0;
  return v;
}

// Report fields of SOCK_STATE at socket 0
struct ReportView {
  uint8_t state = 0;
  uint8_t newest = 0;
  uint8_t seq = 0;
  bool ack = false;
  bool seen = false;
  bool pending = false;
};

ReportView report_view(ShareBench& b, int s) {
  const uint32_t word = b.state(s);
  ReportView v;
  v.state = static_cast<uint8_t>(word & 3);
  v.pending = ((word >> 2) & 1) != 0;
  v.newest = static_cast<uint8_t>((word >> 4) & 0xF);
  v.seq = static_cast<uint8_t>((word >> 20) & 0xF);
  v.ack = ((word >> 24) & 1) != 0;
  v.seen = ((word >> 25) & 1) != 0;
  return v;
}

}  // namespace

// S-2 as the review gives it: the member's answer to grant N crosses the retry N+1, the member restarts while
// the retry waits in socket 0's transmitter, and its first report (no grant applied) reaches the coordinator
// before the retry reaches the member. That report must keep C at the retry's value.
WK_SCENARIO(share_audit_s2_crossing, "a stale answer crossing a retry and a member restart never lower C below the "
                                     "retry in flight", 16000000) {
  ShareTiming t;
  t.epoch = 16;
  t.timeout = 30;
  t.retry = 4;
  t.loss = 24;
  run_share_bench(ctx, 2, t, [&](ShareBench& b) {
    const int s = 1;
    Platform& p = b.p();
    b.wait_epochs(1, 2);
    p.fabric.up(s).latency_min = p.fabric.up(s).latency_max = 3000;
    p.fabric.down(s).latency_min = p.fabric.down(s).latency_max = 1500;

    // Let grant N reach the member, then hold both transmitters
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod), "no grant reached socket %d", s);
    const uint64_t taken = p.cycle();
    const uint8_t granted = b.coord->ref.entry(s).newest;
    const uint32_t value = b.coord->ref.entry(s).newest_value;
    const uint64_t member_hold = b.timing.retry * kSharePeriod + 2000;
    p.fabric.hold_ready(s, member_hold);
    p.fabric.hold_ready(0, 14 * kSharePeriod);
    ctx.info("grant %u of %u taken by socket %d; its answer and socket 0's frames held", granted, value, s);

    // The retry is issued while the answer waits
    const uint64_t retries = b.coord->ref.retries;
    p.wait_until([&]() { return b.coord->ref.retries > retries; }, member_hold - 100);
    ctx.check(b.coord->ref.retries > retries, "no retry before the member's answer was released");
    const uint8_t retry_seq = b.coord->ref.entry(s).newest;
    const uint32_t retry_value = b.coord->ref.entry(s).newest_value;
    ctx.check(retry_seq != granted, "the retry took the number %u of the grant it repeats", retry_seq);
    ctx.info("retry %u of %u issued %.2f periods after the grant was taken", retry_seq, retry_value,
             static_cast<double>(p.cycle() - taken) / kSharePeriod);

    // Release the answer, and restart the member once its frame is on the link
    const uint64_t release = taken + member_hold + 40;
    if (p.cycle() < release) p.step(release - p.cycle());
    const MemberView before = member_view(b, s);
    ctx.check(before.ack && before.seq == granted, "member %d shows ack %d seq %u before its reset, expected grant %u",
              s, before.ack, before.seq, granted);
    b.reset_socket(s, 4);
    ctx.info("socket %d reset with the retry held in socket 0's transmitter", s);

    // The stale answer arrives: it names grant N, not the retry, so it answers nothing
    const uint64_t delivered = p.fabric.up(s).delivered;
    ctx.check(p.wait_until([&]() { return p.fabric.up(s).delivered > delivered; }, 2 * kSharePeriod),
              "the stale answer never reached socket 0");
    p.step(20);
    ReportView stale = report_view(b, s);
    ctx.check(stale.seen && stale.ack && stale.seq == granted,
              "the last report of socket %d shows ack %d seq %u, expected the stale answer to %u", s, stale.ack,
              stale.seq, granted);
    ctx.check(stale.newest == retry_seq, "SOCK_STATE newest %u, expected the retry %u", stale.newest, retry_seq);
    uint32_t c = p.read(0, share_reg::socket_c(s));
    ctx.check(c >= retry_value && stale.pending, "after the stale answer C %u (pending %d), below the retry's %u", c,
              stale.pending, retry_value);

    // The restarted member's first report (no grant applied) must keep the retry counted
    const uint64_t next = p.fabric.up(s).delivered;
    ctx.check(p.wait_until([&]() { return p.fabric.up(s).delivered > next; }, 10 * kSharePeriod),
              "no report from the restarted member");
    p.step(20);
    const ReportView fresh = report_view(b, s);
    c = p.read(0, share_reg::socket_c(s));
    const uint32_t pending = p.read(0, share_reg::socket_pending(s)) & kShareMax;
    ctx.info("report of the restarted member: ack %d; C %u, pending %u (valid %d), retry %u", fresh.ack, c, pending,
             fresh.pending, retry_value);
    ctx.check(!fresh.ack, "the restarted member's first report shows a grant applied");
    ctx.check(c >= retry_value, "C of socket %d is %u with the retry of %u still in flight", s, c, retry_value);
    ctx.check(fresh.pending && pending >= retry_value, "pending %u (valid %d) lost the retry of %u", pending,
              fresh.pending, retry_value);
    ctx.check(b.coord->ref.entry(s).state == ShareCoordRef::kContact, "socket %d left contact before the release", s);
    b.coord->compare_registers(false);

    // Socket 0 sends the retry; the member applies it and is answered back into its share
    const uint64_t released = taken + 14 * kSharePeriod + 10;
    if (p.cycle() < released) p.step(released - p.cycle());
    ctx.check(p.wait_until([&]() { return b.coord->ref.entry(s).unanswered == 0; }, (b.timing.epoch + 4) * kSharePeriod),
              "socket %d's grants not answered after the release", s);
    const MemberView after = member_view(b, s);
    ctx.check(after.ack && ((after.seq - retry_seq) & 0xF) < 8, "member %d shows ack %d seq %u, the retry %u not applied",
              s, after.ack, after.seq, retry_seq);
    p.fabric.set_latency(b.setup.latency_min, b.setup.latency_max);
    b.wait_epochs(2, 2);
    b.coord->compare_registers(true);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference");
  });
}

// S-11: the member's answer to grant 1 is held across its fall and a coordinator restart, and arrives as the
// first report after the reclaim. It names the new probe number 1, but the socket must stay out.
WK_SCENARIO(share_audit_first_report, "the first report after a reclaim, from before the member's fall, does not "
                                      "return its socket", 16000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = 1;
    Platform& p = b.p();

    // Wait for the grant numbered 1 to reach the member
    bool found = false;
    for (int k = 0; k < 40 && !found; ++k) {
      if (!wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod)) break;
      found = b.coord->ref.entry(s).newest == 1;
    }
    ctx.check(found, "socket %d never took a grant numbered 1", s);
    if (!found) return;

    // Hold its answer in the transmitter and cut the grants, so that it falls
    const uint64_t hold = 96 * kSharePeriod;
    p.fabric.hold_ready(s, hold);
    p.fabric.cut(s, false, true);
    const uint64_t held_from = p.cycle();
    const MemberView applied = member_view(b, s);
    ctx.check(applied.ack && applied.seq == 1, "member %d shows ack %d seq %u, expected grant 1", s, applied.ack,
              applied.seq);
    ctx.check(p.wait_until([&]() { return p.socket(s).model.share().state() == ShareRef::kLost; },
                           (b.timing.timeout + 2) * kSharePeriod),
              "socket %d did not fall", s);
    const MemberView fallen = member_view(b, s);
    ctx.check(!fallen.ack && fallen.state == 2, "member %d after its fall shows ack %d state %u", s, fallen.ack,
              fallen.state);

    // Restart the coordinator; its numbers begin again, so its probes carry 1
    b.disable_socket(0);
    b.enable_socket(0);
    p.wait_until([&]() { return !b.coord->ref.start_quiet(); }, 70 * kSharePeriod);
    const uint64_t probes = b.coord->ref.probes;
    ctx.check(p.wait_until([&]() { return b.coord->ref.probes > probes + 1; }, 3 * b.timing.epoch * kSharePeriod),
              "no probes after the start quiet time");
    const ReportView out = report_view(b, s);
    ctx.check(out.state == ShareCoordRef::kOut && out.newest == 1 && !out.seen,
              "socket %d before the held report: state %u newest %u seen %d, expected OUT, 1, no report", s, out.state,
              out.newest, out.seen);
    ctx.check(p.cycle() < held_from + hold, "the held report was released before the probes, so the case is not set up");

    // The held report arrives first: it names probe 1 yet must leave the socket out. Frames reach socket 0 at
    // least 300 cycles apart meanwhile, so that the reads below see this report and not the one behind it
    p.fabric.set_gaps(300, 0.0);
    ctx.check(p.wait_until([&]() { return b.coord->ref.entry(s).seen; }, hold + kSharePeriod),
              "the held report never reached socket 0");
    p.step(2);
    const ReportView first = report_view(b, s);
    ctx.info("first report after the reclaim: ack %d seq %u, newest %u, state %u", first.ack, first.seq, first.newest,
             first.state);
    ctx.check(first.ack && first.seq == 1, "the first report shows ack %d seq %u, not the held answer to grant 1",
              first.ack, first.seq);
    ctx.check(first.state == ShareCoordRef::kOut, "the first report after the reclaim returned socket %d (state %u)",
              s, first.state);
    b.coord->compare_registers(false);
    p.fabric.set_gaps(0, 0.0);

    // Heal: the member applies a probe and its answer returns the socket
    p.fabric.cut(s, false, false);
    expect_return(ctx, b, s, 6, true);
  });
}

// Reports taken in a quiet time: each report of the socket shows in its report fields, and the table matches the
// reference after each
WK_SCENARIO(share_audit_quiet_report, "every report of a quiet socket is taken into its report fields and C",
            8000000) {
  run_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    const int s = 1;
    Platform& p = b.p();
    p.fabric.keep_log = true;
    p.fabric.cut(s, false, true);
    ctx.check(wait_coord_state(b, s, ShareCoordRef::kQuiet, (b.timing.loss + 3 * b.timing.epoch) * kSharePeriod),
              "socket %d did not leave contact", s);
    int checked = 0;
    while (b.coord->ref.entry(s).state == ShareCoordRef::kQuiet) {
      const uint64_t delivered = p.fabric.up(s).delivered;
      const bool got = p.wait_until(
          [&]() {
            return p.fabric.up(s).delivered > delivered || b.coord->ref.entry(s).state != ShareCoordRef::kQuiet;
          },
          (b.timing.timeout + 5) * kSharePeriod);
      if (!got || p.fabric.up(s).delivered == delivered) break;
      p.step(12);
      if (b.coord->ref.entry(s).state != ShareCoordRef::kQuiet) break;

      // The newest report frame of the socket in the fabric's record
      LinkFrame frame;
      bool have = false;
      for (auto it = p.fabric.taken_log.rbegin(); it != p.fabric.taken_log.rend(); ++it) {
        if (it->from == s && it->to == 0 && !it->lost && it->beats == kFrameBeats) {
          frame = it->frame;
          have = true;
          break;
        }
      }
      ctx.check(have, "no report frame of socket %d in the fabric's record", s);
      const ReportView v = report_view(b, s);
      const uint32_t hold = p.read(0, socket_report_hold(s)) & kShareMax;
      ctx.check(v.state == ShareCoordRef::kQuiet, "socket %d state %u, expected QUIET", s, v.state);
      ctx.check(hold == frame.hold && v.seq == frame.seq && v.ack == frame.ack,
                "report in the quiet time: SOCK_REPORT_H %u seq %u ack %d, the frame carried H %u seq %u ack %d", hold,
                v.seq, v.ack, frame.hold, frame.seq, frame.ack);
      b.coord->compare_registers(false);
      ++checked;
      ctx.info("report %d in the quiet time: H %u seq %u ack %d taken", checked, frame.hold, frame.seq, frame.ack);
    }
    ctx.check(checked >= 1, "no report of socket %d was checked during its quiet time", s);
    p.fabric.cut(s, false, false);
    expect_return(ctx, b, s, 4, false);
  });
}

// S-4 with no later grant: the member takes the last grant sent to it a period's latency late, both directions are
// cut at once, and the loss time comes before the next epoch. The reclaim must follow the pass that brings H to F,
// so C at socket 0 is read against H at the member every few cycles from the cut to the reclaim.
WK_SCENARIO(share_audit_s4_last_grant, "a member whose last grant was the last one sent is reclaimed only after H "
                                       "falls", 8000000) {
  ShareTiming t;
  t.epoch = 8;
  t.timeout = 6;
  t.retry = 4;
  t.loss = 3;
  run_share_bench(ctx, 2, t, [&](ShareBench& b) {
    const int s = 1;
    Platform& p = b.p();
    const int latency = static_cast<int>(ctx.opt.get_int("down_latency", 3900));
    const uint64_t phase = static_cast<uint64_t>(ctx.opt.get_int("phase", 8));
    b.wait_epochs(1, 1);
    p.fabric.down(s).latency_min = p.fabric.down(s).latency_max = std::min(latency, Fabric::kLatencyBound);

    // Reset the member so that its pass starts a few cycles before the next epoch's grant reaches it
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod), "no grant reached socket %d", s);
    const uint64_t first = p.cycle();
    const uint64_t epoch_cycles = b.timing.epoch * kSharePeriod;
    p.step(first + epoch_cycles - phase - 5 * kSharePeriod - 4 - p.cycle());
    b.reset_socket(s, 4);

    // Cut both directions as soon as the member takes that grant
    ctx.check(wait_member_grant(b, s, (b.timing.epoch + 2) * kSharePeriod), "no grant reached socket %d", s);
    p.fabric.cut(s, true, true);
    const uint64_t cut = p.cycle();
    const uint64_t frames = p.fabric.down(s).taken;
    const uint64_t taken_phase = static_cast<uint64_t>(p.socket(s).dut_cycle()) % kSharePeriod;
    ctx.info("socket %d took grant %u at phase %llu of its period, %d cycles after it was sent; both directions cut", s,
             b.coord->ref.entry(s).newest, static_cast<unsigned long long>(taken_phase), latency);
    ctx.check(taken_phase >= 1 && taken_phase <= 60, "the grant came %llu cycles after the first at phase %llu, so "
              "the case is not set up", static_cast<unsigned long long>(cut - first),
              static_cast<unsigned long long>(taken_phase));

    // Read C at socket 0 and H at the member until the design reclaims the socket
    uint64_t fell = 0, hold_floor = 0, reclaimed = 0;
    uint32_t worst_c = 0, worst_h = 0;
    uint64_t below = 0;
    while (p.cycle() < cut + 14 * kSharePeriod) {
      const uint32_t state = b.state(s) & 3;
      const uint32_t c = p.read(0, share_reg::socket_c(s)) & kShareMax;
      const uint32_t h = p.read(s, share_reg::kHold) & kShareMax;
      if (!fell && p.socket(s).model.share().state() == ShareRef::kLost) fell = p.cycle();
      if (fell && !hold_floor && h == 1000) hold_floor = p.cycle();
      if (c < h && below++ == 0) {
        worst_c = c;
        worst_h = h;
      }
      if (state == ShareCoordRef::kOut) {
        reclaimed = p.cycle();
        break;
      }
    }
    ctx.check(fell && hold_floor && reclaimed, "socket %d: fall at %llu, H at F at %llu, reclaim at %llu", s,
              static_cast<unsigned long long>(fell), static_cast<unsigned long long>(hold_floor),
              static_cast<unsigned long long>(reclaimed));
    ctx.check(p.fabric.down(s).taken == frames, "a grant was sent to socket %d after the one it took", s);
    ctx.check(below == 0, "SOCK_C %u below the member's H %u in %llu reads before the reclaim", worst_c, worst_h,
              static_cast<unsigned long long>(below));
    if (fell && hold_floor && reclaimed) {
      ctx.info("after the cut: member fell at %.2f periods, H at F at %.2f, reclaim at %.2f (%lld cycles after H)",
               static_cast<double>(fell - cut) / kSharePeriod, static_cast<double>(hold_floor - cut) / kSharePeriod,
               static_cast<double>(reclaimed - cut) / kSharePeriod,
               static_cast<long long>(reclaimed) - static_cast<long long>(hold_floor));
      ctx.check(reclaimed > hold_floor, "socket %d reclaimed before its H came to F", s);
    }

    // Heal and return
    p.fabric.set_latency(b.setup.latency_min, b.setup.latency_max);
    p.fabric.cut(s, false, false);
    expect_return(ctx, b, s, 4, false);
  });
}
