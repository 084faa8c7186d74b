// Sharing probe spell of more than eight lost probes
#include <cstdio>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

constexpr int kLostProbes = 9;

// The contact timeout outlasts the lost probes, so the member keeps the probe it applied throughout
ShareTiming spell_timing() {
  ShareTiming t = share_short_timing();
  t.timeout = 50;
  return t;
}

}  // namespace

// Lose more than eight probes in a row while the member holds the first, which with 4-bit numbers is what the
// protocol model's fault-probe-new-number and fault-first-report-returns sequences need.
WK_SCENARIO(share_gap_probe_spell, "more than eight probes of one spell lost while the member holds the first; the "
                                   "held report does not return the socket and the next one does",
            8000000) {
  with_share_bench(ctx, 2, spell_timing(), [&](ShareBench& b) {
    Platform& p = b.p();
    const int m = 1;
    const ShareCoordRef::Entry& entry = b.coord->ref.entry(m);
    p.fabric.keep_log = true;

    // Cut socket 1 from the start, so that it is out of contact when the start quiet time ends
    p.fabric.cut(m, true, true);
    ctx.check(!b.start(kSharePeriod), "socket %d reached contact through a cut link", m);
    ctx.check(p.wait_until([&]() { return !b.coord->ref.start_quiet() && entry.state == ShareCoordRef::kOut; },
                           70 * kSharePeriod),
              "socket %d not out of contact after the start quiet time", m);
    const uint32_t number = entry.newest;
    const uint32_t floor_c = entry.committed;
    ctx.info("start quiet time over: socket %d out of contact, spell number %u, C %u", m, number, floor_c);

    // Let one probe through with the reports cut
    p.fabric.cut(m, true, false);
    ctx.check(wait_member_grant(b, m, (b.timing.epoch + 2) * kSharePeriod), "the first probe did not reach socket %d",
              m);
    const uint32_t member = p.read(m, share_reg::kMember);
    ctx.check((member & 3) == 1 && ((member >> 8) & 1) == 1 && ((member >> 4) & 0xF) == number,
              "socket %d after the probe: SHARE_MEMBER 0x%08x, expected contact with probe %u applied", m, member,
              number);

    // Hold the member's next frame, then lose the probes
    p.wait_until([&]() { return !p.socket(m).last().link_tx_valid; }, kSharePeriod);
    const uint64_t hold = (kLostProbes * b.timing.epoch + 2) * kSharePeriod;
    p.fabric.hold_ready(m, hold);
    const uint64_t held_from = p.cycle();
    p.fabric.cut(m, false, true);
    const uint64_t probes = b.coord->ref.probes;
    ctx.check(p.wait_until([&]() { return b.coord->ref.probes >= probes + kLostProbes; }, hold),
              "fewer than %d probes while the member's frame was held", kLostProbes);
    ctx.info("%llu probes lost; the member's frame held since %.1f periods",
             static_cast<unsigned long long>(b.coord->ref.probes - probes),
             static_cast<double>(p.cycle() - held_from) / kSharePeriod);
    SockState v = read_sock_state(b, m);
    ctx.check(v.contact() == ShareCoordRef::kOut && v.newest() == number && !v.seen(),
              "socket %d during the spell: state %u newest %u seen %d, expected out, %u, no report", m, v.contact(),
              v.newest(), v.seen(), number);
    ctx.check(p.socket(m).model.share().state() == ShareRef::kContact, "socket %d fell during the spell", m);

    // Space the frames into socket 0 by 300 cycles, so that each report is read before the next arrives
    p.fabric.set_gaps(300, 0.0);
    ctx.check(p.wait_until([&]() { return entry.seen; }, hold + kSharePeriod), "the held report never arrived");
    p.step(2);
    v = read_sock_state(b, m);
    ctx.info("first report after the reclaim: seq %u ack %d, state %u", v.report_seq(), v.report_ack(), v.contact());
    ctx.check(v.report_ack() && v.report_seq() == number, "the first report shows ack %d seq %u, not probe %u",
              v.report_ack(), v.report_seq(), number);
    ctx.check(v.contact() == ShareCoordRef::kOut, "the first report after the reclaim returned socket %d", m);
    const uint32_t c_first = p.read(0, share_reg::socket_c(m)) & kShareMax;
    ctx.check(c_first == floor_c, "socket %d: C %u after the first report, expected %u", m, c_first, floor_c);

    // Wait for the next report, which names the spell's number and returns the socket
    ctx.check(b.wait_contact(m, 2 * b.timing.epoch * kSharePeriod), "socket %d did not return on its next report",
              m);
    p.step(2);
    v = read_sock_state(b, m);
    ctx.check(v.contact() == ShareCoordRef::kContact && v.report_ack() && v.report_seq() == number,
              "socket %d: state %u, last report ack %d seq %u, expected contact on a report of probe %u", m,
              v.contact(), v.report_ack(), v.report_seq(), number);
    const uint32_t c_back = p.read(0, share_reg::socket_c(m)) & kShareMax;
    ctx.check(c_back == floor_c, "socket %d returned with C %u, expected %u as it was", m, c_back, floor_c);
    b.coord->compare_registers(false);

    // Heal and settle at the fill
    p.fabric.set_gaps(0, 0.0);
    p.fabric.cut(m, false, false);
    b.wait_epochs(2, 2);
    b.coord->compare_registers(true);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the return");
  });
}
