// Sharing: reports held in a member's transmitter
#include <cstdio>
#include <functional>
#include <vector>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

constexpr uint32_t kFloor = 1000;

// SHARE_MEMBER as the member reference gives it
uint32_t member_status(const ShareRef& member) {
  uint32_t care = 0, alternative = 0;
  bool has_alternative = false;
  return member.read(0x030, &care, &alternative, &has_alternative);
}

// A report frame's header and the member reference's values of the cycle in which the frame started
struct FrameStart {
  uint16_t header = 0;
  uint8_t state = 0;
  bool applied = false;
  uint8_t seq = 0;
  uint32_t hold = 0;
  uint32_t demand = 0;

  uint8_t type() const { return static_cast<uint8_t>(header >> 12); }
  uint8_t header_seq() const { return static_cast<uint8_t>(header & 0xF); }
};

// Keeps ready low at one member's transmitter, lets frames through one at a time, and notes every frame start
class TransmitHold {
 public:
  TransmitHold(Platform& p, int socket) : p_(p), socket_(socket) {
    p.after_edge.push_back([this]() { edge(); });
  }

  // Hold from the next frame on; a frame being sent is completed first
  void hold() {
    if (open_) {
      after_frame_ = true;
    } else {
      engage();
    }
  }
  // Let one more frame be sent, then hold again
  void pass_one() {
    engaged_ = false;
    passing_ = 1;
  }
  void release() {
    engaged_ = false;
    passing_ = 0;
    after_frame_ = false;
  }

  bool engaged() const { return engaged_; }
  const std::vector<FrameStart>& starts() const { return starts_; }

 private:
  void engage() {
    engaged_ = true;
    p_.fabric.hold_ready(socket_, 2);
  }

  void edge() {
    const PortSample& l = p_.socket(socket_).last();
    const ShareRef& member = p_.socket(socket_).model.share();

    // Note a frame start with the values of the cycle that its start edge ended, two edges back
    if (l.link_tx_valid && l.link_tx_sof && !open_) {
      open_ = true;
      FrameStart f = older_;
      f.header = l.link_tx_data;
      starts_.push_back(f);
    }

    // Count accepted beats
    if (l.link_tx_valid && l.link_tx_ready && open_ && ++beats_ == kFrameBeats) {
      beats_ = 0;
      open_ = false;
      if (passing_ > 0 && --passing_ == 0) engage();
      if (after_frame_) {
        after_frame_ = false;
        engage();
      }
    }

    // Keep the member's values of the last two edges
    older_ = newer_;
    const uint32_t status = member_status(member);
    newer_.state = member.state();
    newer_.applied = (status >> 8) & 1;
    newer_.seq = static_cast<uint8_t>((status >> 4) & 0xF);
    newer_.hold = member.hold();
    newer_.demand = member.demand();

    if (engaged_) p_.fabric.hold_ready(socket_, 2);
  }

  Platform& p_;
  int socket_;
  bool engaged_ = false;
  bool after_frame_ = false;
  int passing_ = 0;
  bool open_ = false;
  int beats_ = 0;
  FrameStart newer_;
  FrameStart older_;
  std::vector<FrameStart> starts_;
};

// Wait for the next frame of a socket to reach socket 0's port and be taken there
bool wait_report_taken(Platform& p, int s, uint64_t max_cycles) {
  const uint64_t delivered = p.fabric.up(s).delivered;
  if (!p.wait_until([&]() { return p.fabric.up(s).delivered > delivered; }, max_cycles)) return false;
  p.step(kFrameBeats + 4);
  return true;
}

// The coordinator's view of a socket's last report, read at socket 0
struct ReportRegisters : SockState {
  uint32_t hold = 0;
  uint32_t demand = 0;
  uint32_t floor_value = 0;
};

ReportRegisters read_report(Platform& p, int s) {
  ReportRegisters r;
  r.hold = p.read(0, WK_PCU_SOCK_REPORT_H(s)) & kShareMax;
  r.demand = p.read(0, WK_PCU_SOCK_REPORT_D(s)) & kShareMax;
  r.floor_value = p.read(0, WK_PCU_SOCK_REPORT_F(s)) & kShareMax;
  r.word = p.read(0, WK_PCU_SOCK_STATE(s));
  return r;
}

// Compare the registers with the coordinator reference's last report of the socket
void compare_report(Context& ctx, const ShareCoordRef& ref, const ReportRegisters& r, int s) {
  const ShareCoordRef::Entry& e = ref.entry(s);
  ctx.check(r.hold == e.report.hold && r.demand == e.report.demand && r.floor_value == e.report.floor_value,
            "socket %d: SOCK_REPORT H %u D %u F %u, the coordinator reference's last report H %u D %u F %u", s, r.hold,
            r.demand, r.floor_value, e.report.hold, e.report.demand, e.report.floor_value);
  ctx.check(r.report_seq() == e.report.seq && r.report_ack() == e.report.ack && r.seen() == e.seen,
            "socket %d: SOCK_STATE report seq %u ack %d seen %d, the coordinator reference seq %u ack %d seen %d", s,
            r.report_seq(), r.report_ack() ? 1 : 0, r.seen() ? 1 : 0, e.report.seq, e.report.ack ? 1 : 0,
            e.seen ? 1 : 0);
  ctx.check(r.contact() == e.state && r.newest() == e.newest,
            "socket %d: SOCK_STATE state %u newest %u, the coordinator reference state %u newest %u", s, r.contact(),
            r.newest(), e.state, e.newest);
}

}  // namespace

// Counterexample fault-out-answer-hold: the report taken after the release is the held answer, and it leaves C
WK_SCENARIO(share_review2_out_answer, "the held answer taken after its socket's reclaim is the one held, and it "
                                      "leaves C at the reclaimed value",
            12000000) {
  with_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    Platform& p = b.p();
    const int s = p.count() - 1;
    const ShareCoordRef& ref = b.coord->ref;
    const ShareCoordRef::Entry& entry = ref.entry(s);
    ShareRef& member = p.socket(s).model.share();
    TransmitHold hold(p, s);
    if (!b.start()) ctx.fail("not every socket reached contact");
    b.wait_epochs(1, 2);

    // Raise the member's demand and wait for a grant above F
    set_bench_level(b, s, 7);
    uint64_t taken = member.grants_taken();
    const bool raised = p.wait_until(
        [&]() {
          if (member.grants_taken() == taken) return false;
          taken = member.grants_taken();
          return member.share() > kFloor && entry.newest == ((member_status(member) >> 4) & 0xF);
        },
        4 * b.timing.epoch * kSharePeriod);
    if (!raised) ctx.fail("member %d took no grant above F that was the newest", s);
    const uint32_t granted = member.share();
    const uint8_t number = entry.newest;

    // Cut the grants and hold the transmitter, so that the answer waits in it
    p.fabric.cut(s, false, true);
    const size_t before = hold.starts().size();
    hold.hold();
    if (!p.wait_until([&]() { return hold.starts().size() > before && hold.engaged(); }, 2 * kSharePeriod))
      ctx.fail("member %d started no report within two periods of its grant", s);
    const FrameStart answer = hold.starts().back();
    ctx.info("member %d applied seq %u (S %u); its report of seq %u, H %u, D %u waits in its transmitter", s, number,
             granted, answer.header_seq(), answer.hold, answer.demand);
    ctx.check(answer.type() == kFrameReport && answer.header_seq() == number && answer.applied &&
                  answer.seq == number && answer.state == ShareRef::kContact,
              "the held frame is not the answer to seq %u (type %u, seq %u, applied %d, state %u)", number,
              answer.type(), answer.header_seq(), answer.applied ? 1 : 0, answer.state);
    ctx.check(answer.hold >= granted, "the held answer carries H %u below the grant %u", answer.hold, granted);

    // Wait for the fall, the loss and the reclaim
    if (!wait_coord_state(b, s, ShareCoordRef::kOut, (b.timing.timeout + b.timing.loss + 12) * kSharePeriod))
      ctx.fail("socket %d not reclaimed while its answer was held", s);
    ctx.check(member.state() == ShareRef::kLost, "member %d not fallen at the reclaim", s);
    const uint32_t reclaimed = entry.committed;
    ctx.check(reclaimed == kFloor, "socket %d reclaimed at C %u, expected F", s, reclaimed);
    ctx.info("socket %d reclaimed at C %u with its answer still held; probe number %u", s, reclaimed, entry.newest);
    const uint8_t probe_number = static_cast<uint8_t>((number + 1) & 0xF);
    ctx.info("the held answer %s the newest grant when the socket left",
             entry.newest == probe_number ? "named" : "did not name");
    if (ctx.opt.get_int("newest", 0) != 0)
      ctx.check(entry.newest == probe_number, "probe number %u, so the held answer of seq %u was not the newest grant "
                "when socket %d left", entry.newest, number, s);

    // Lower P and wait until the table is held to it
    const uint64_t lowered = static_cast<uint64_t>(p.count()) * kFloor + 200;
    p.write_platform(lowered);
    if (!p.wait_until([&]() { return ref.held_platform() == lowered; }, 3 * b.timing.epoch * kSharePeriod))
      ctx.fail("SHARE_HELD_P did not reach the lowered P %llu", static_cast<unsigned long long>(lowered));
    p.step(2 * kSharePeriod);
    p.settle_platform();
    const uint64_t probes = ref.probes;
    p.wait_until([&]() { return ref.probes > probes; }, (b.timing.epoch + 1) * kSharePeriod);
    ctx.check(ref.probes > probes, "no probe to socket %d before the release", s);
    ctx.check(entry.first_after_reclaim, "a report of socket %d was taken before the release", s);
    ctx.info("P lowered to %llu and held there; sum of C %llu; releasing the held answer",
             static_cast<unsigned long long>(lowered), static_cast<unsigned long long>(ref.sum()));

    // Release the held answer alone and read what the coordinator took
    const size_t starts = hold.starts().size();
    hold.pass_one();
    if (!wait_report_taken(p, s, 2 * kSharePeriod)) ctx.fail("the held answer did not reach socket 0");
    ctx.check(!entry.first_after_reclaim, "the coordinator reference took no report of socket %d", s);
    const ReportRegisters taken_answer = read_report(p, s);
    ctx.info("taken: SOCK_REPORT_H %u, D %u, F %u, seq %u, ack %d, state %u; SOCK_C %u", taken_answer.hold,
             taken_answer.demand, taken_answer.floor_value, taken_answer.report_seq(),
             taken_answer.report_ack() ? 1 : 0, taken_answer.contact(), p.read(0, share_reg::socket_c(s)));
    ctx.check(taken_answer.seen() && taken_answer.hold == answer.hold && taken_answer.demand == answer.demand &&
                  taken_answer.floor_value == kFloor && taken_answer.report_seq() == number &&
                  taken_answer.report_ack(),
              "the report taken after the release is not the held answer (H %u D %u seq %u ack %d, held H %u D %u "
              "seq %u)",
              taken_answer.hold, taken_answer.demand, taken_answer.report_seq(), taken_answer.report_ack() ? 1 : 0,
              answer.hold, answer.demand, number);
    compare_report(ctx, ref, taken_answer, s);
    ctx.check(taken_answer.contact() == ShareCoordRef::kOut, "socket %d left OUT at the held answer", s);
    const uint32_t c = p.read(0, share_reg::socket_c(s));
    ctx.check(c == reclaimed, "socket %d: C %u after the held answer, expected the reclaimed %u", s, c, reclaimed);
    const uint32_t sum = p.read(0, share_reg::kSum);
    ctx.check(sum <= lowered, "SHARE_SUM %u above the lowered P %llu", sum, static_cast<unsigned long long>(lowered));
    b.coord->compare_registers(false);

    // Release the report that waited behind it, sent after the fall
    hold.release();
    if (hold.starts().size() > starts) {
      const FrameStart next = hold.starts()[starts];
      ctx.check(!next.applied && next.state == ShareRef::kLost,
                "the report after the held answer started with applied %d state %u, expected the fall",
                next.applied ? 1 : 0, next.state);
      if (!wait_report_taken(p, s, 2 * kSharePeriod)) ctx.fail("the next report of socket %d did not arrive", s);
      const ReportRegisters after = read_report(p, s);
      ctx.check(!after.report_ack() && after.contact() == ShareCoordRef::kOut && after.hold == next.hold,
                "report after the fall: ack %d, state %u, H %u (expected ack 0, OUT, H %u)", after.report_ack() ? 1 : 0,
                after.contact(), after.hold, next.hold);
      compare_report(ctx, ref, after, s);
      ctx.info("the report sent after the fall: ack %d, H %u, state %u", after.report_ack() ? 1 : 0, after.hold,
               after.contact());
    } else {
      ctx.info("no report waited behind the held answer");
    }

    // Heal the grants and wait for the return
    p.fabric.cut(s, false, false);
    expect_return(ctx, b, s, 6, true);
  });
}

// Counterexample fault-fall-keeps-ack: the member's last grant before its fall is number 1, the number that the
// restarted coordinator's probes carry. Its held report names it, the reports after its fall must not, and a report
// naming the probe number then arrives while a raise is in flight.
WK_SCENARIO(share_review2_restart_report, "a held report naming the restarted coordinator's probe number, the "
                                          "member's later reports and a raise in flight",
            16000000) {
  with_share_bench(ctx, 2, share_short_timing(), [&](ShareBench& b) {
    Platform& p = b.p();
    const int s = p.count() - 1;
    const ShareCoordRef& ref = b.coord->ref;
    const ShareCoordRef::Entry& entry = ref.entry(s);
    ShareRef& member = p.socket(s).model.share();
    TransmitHold hold(p, s);
    std::function<bool()> trigger;
    p.after_edge.push_back([&]() {
      if (trigger && trigger()) trigger = nullptr;
    });

    // Cut the grants and hold the transmitter at the edge at which the socket first returns to contact
    uint64_t armed_at = 0;
    uint8_t applied_seq = 0xFF;
    trigger = [&]() {
      if (entry.state != ShareCoordRef::kContact) return false;
      armed_at = share_time(p);
      const uint32_t status = member_status(member);
      applied_seq = ((status >> 8) & 1) ? static_cast<uint8_t>((status >> 4) & 0xF) : 0xFF;
      p.fabric.cut(s, false, true);
      hold.hold();
      return true;
    };
    if (!b.start()) ctx.fail("not every socket reached contact");
    ctx.check(armed_at != 0, "socket %d never returned to contact", s);
    ctx.info("socket %d returned at period %.2f with applied seq %u; grants cut, transmitter held", s,
             static_cast<double>(armed_at) / kSharePeriod, applied_seq);
    ctx.check(applied_seq == 1, "member %d applied seq %u before the cut, expected the start's probe number 1", s,
              applied_seq);

    // Wait for the held report
    const size_t first = hold.starts().size();
    if (!p.wait_until([&]() { return hold.starts().size() > first && hold.engaged(); },
                      (b.timing.epoch + 1) * kSharePeriod))
      ctx.fail("member %d started no report within an epoch of the cut", s);
    const FrameStart held = hold.starts()[first];
    ctx.info("held report: seq %u, applied %d, H %u, member state %u", held.header_seq(), held.applied ? 1 : 0,
             held.hold, held.state);
    ctx.check(held.type() == kFrameReport && held.header_seq() == 1 && held.applied && held.seq == 1 &&
                  held.state == ShareRef::kContact,
              "the held frame does not name grant 1 from before the fall (type %u, seq %u, applied %d, state %u)",
              held.type(), held.header_seq(), held.applied ? 1 : 0, held.state);

    // Restart the coordinator and wait for the member's fall
    b.disable_socket(0);
    b.enable_socket(0);
    const uint64_t restart = share_time(p);
    if (!wait_member_state(b, s, ShareRef::kLost, (b.timing.timeout + 2) * kSharePeriod))
      ctx.fail("member %d did not fall", s);
    const uint32_t fallen = p.read(s, share_reg::kMember);
    ctx.check((fallen & 3) == ShareRef::kLost && ((fallen >> 8) & 1) == 0,
              "SHARE_MEMBER 0x%08x at socket %d after the fall, expected LOST with the applied bit clear", fallen, s);

    // Wait out the start quiet time and a lost probe
    if (!p.wait_until([&]() { return !ref.start_quiet(); }, 70 * kSharePeriod))
      ctx.fail("the start quiet time did not end");
    ctx.info("start quiet time ended %.2f periods after the restart; socket %d state %u, probe number %u",
             static_cast<double>(share_time(p) - restart) / kSharePeriod, s, entry.state, entry.newest);
    const uint32_t out_state = p.read(0, share_reg::socket_state(s));
    ctx.check((out_state & 3) == ShareCoordRef::kOut && ((out_state >> 4) & 0xF) == held.header_seq(),
              "SOCK_STATE 0x%08x of socket %d: expected OUT with the probe number %u of the held report", out_state,
              s, held.header_seq());
    const uint64_t probes = ref.probes;
    p.wait_until([&]() { return ref.probes > probes; }, (b.timing.epoch + 1) * kSharePeriod);
    ctx.check(ref.probes > probes, "no probe to socket %d before the release", s);

    // Release the held report alone: the first after the reclaim, it names the probe and must leave the socket out
    const size_t second = hold.starts().size();
    hold.pass_one();
    if (!wait_report_taken(p, s, 2 * kSharePeriod)) ctx.fail("the held report did not reach socket 0");
    const ReportRegisters first_report = read_report(p, s);
    ctx.check(first_report.report_seq() == 1 && first_report.report_ack() && first_report.newest() == 1 &&
                  first_report.contact() == ShareCoordRef::kOut && first_report.hold == held.hold,
              "after the held report: seq %u ack %d newest %u state %u H %u (expected seq 1, ack 1, newest 1, OUT, "
              "H %u)",
              first_report.report_seq(), first_report.report_ack() ? 1 : 0, first_report.newest(),
              first_report.contact(), first_report.hold, held.hold);
    compare_report(ctx, ref, first_report, s);
    ctx.check(p.read(0, share_reg::socket_c(s)) == kFloor, "C of socket %d moved at the held report", s);

    // Release the report sent after the fall: its applied bit is clear, so it answers nothing
    if (!p.wait_until([&]() { return hold.starts().size() > second; }, 100))
      ctx.fail("no report waited behind the held one");
    const FrameStart later = hold.starts()[second];
    ctx.check(later.state == ShareRef::kLost && !later.applied,
              "the report after the held one started with member state %u applied %d, expected after the fall",
              later.state, later.applied ? 1 : 0);
    hold.pass_one();
    if (!wait_report_taken(p, s, 2 * kSharePeriod)) ctx.fail("the report after the fall did not reach socket 0");
    const ReportRegisters fallen_report = read_report(p, s);
    ctx.check(!fallen_report.report_ack() && fallen_report.contact() == ShareCoordRef::kOut,
              "after the report sent after the fall: ack %d state %u (expected ack 0, OUT)",
              fallen_report.report_ack() ? 1 : 0, fallen_report.contact());
    compare_report(ctx, ref, fallen_report, s);
    b.coord->compare_registers(false);
    ctx.info("the held report and the one after the fall left socket %d out", s);

    // Let the probes through slowly, and hold the transmitter again from the edge the member takes one
    hold.release();
    p.fabric.down(s).latency_min = p.fabric.down(s).latency_max = Fabric::kLatencyBound;
    size_t answer_index = 0;
    const uint64_t probe_taken = member.grants_taken();
    trigger = [&]() {
      if (member.grants_taken() == probe_taken) return false;
      answer_index = hold.starts().size();
      hold.hold();
      return true;
    };
    p.fabric.cut(s, false, false);
    if (!p.wait_until([&]() { return !trigger; }, (b.timing.epoch + 2) * kSharePeriod))
      ctx.fail("member %d took no probe after the heal", s);
    if (!p.wait_until([&]() { return hold.engaged() && hold.starts().size() > answer_index; }, 2 * kSharePeriod))
      ctx.fail("member %d started no answer to the probe", s);
    answer_index = hold.starts().size() - 1;
    const FrameStart answer = hold.starts()[answer_index];
    ctx.check(answer.applied && answer.seq == 1 && answer.header_seq() == 1,
              "the held answer to the probe names seq %u (applied %d)", answer.header_seq(), answer.applied ? 1 : 0);

    // Hold the answer past an epoch, so that another report waits behind it
    p.step((b.timing.epoch + 1) * kSharePeriod);
    ctx.check(entry.state == ShareCoordRef::kOut, "socket %d returned with its answer held", s);
    hold.pass_one();
    if (!b.wait_contact(s, 2 * kSharePeriod))
      ctx.fail("socket %d did not return at the answer to its probe", s);
    if (!p.wait_until([&]() { return hold.starts().size() > answer_index + 1; }, 100))
      ctx.fail("no report waited behind the answer to the probe");
    const FrameStart waiting = hold.starts()[answer_index + 1];
    ctx.check(waiting.header_seq() == 1 && waiting.applied && waiting.seq == 1,
              "the report behind the answer names seq %u (applied %d), expected the probe number 1",
              waiting.header_seq(), waiting.applied ? 1 : 0);

    // Wait for a raise above F and release the held report while the raise is in flight
    if (!p.wait_until([&]() { return entry.pending_valid && entry.pending > kFloor && entry.newest != 1; },
                      (b.timing.epoch + 2) * kSharePeriod))
      ctx.fail("no raise above F to socket %d after its return", s);
    const uint8_t raise = entry.newest;
    const uint32_t raised = entry.pending;
    hold.pass_one();
    if (!wait_report_taken(p, s, kSharePeriod)) ctx.fail("the held report did not reach socket 0");
    const ReportRegisters during = read_report(p, s);
    const uint32_t c = p.read(0, share_reg::socket_c(s));
    const uint32_t pending = p.read(0, share_reg::socket_pending(s));
    const uint32_t status = member_status(member);
    const bool in_flight = !((status >> 8) & 1) || ((status >> 4) & 0xF) != raise;
    ctx.info("raise seq %u to %u in flight; report of seq %u taken: state %u, unanswered %u, C %u, pending %u", raise,
             raised, during.report_seq(), during.contact(), during.unanswered(), c, pending);
    ctx.check(in_flight, "member %d applied the raise before the checks ended, so it was not in flight", s);
    ctx.check(during.report_seq() == 1 && during.report_ack() && during.newest() == raise &&
                  during.contact() == ShareCoordRef::kContact && during.unanswered() >= 1,
              "report with the raise in flight: seq %u ack %d newest %u state %u unanswered %u", during.report_seq(),
              during.report_ack() ? 1 : 0, during.newest(), during.contact(), during.unanswered());
    ctx.check(c >= raised && pending == raised, "socket %d: C %u, pending %u with the raise of %u in flight", s, c,
              pending, raised);
    compare_report(ctx, ref, during, s);
    b.coord->compare_registers(false);

    // Release the transmitter, restore the latency and check the shares
    hold.release();
    p.fabric.set_latency(b.setup.latency_min, b.setup.latency_max);
    b.wait_epochs(1, 2);
    ctx.check(entry.state == ShareCoordRef::kContact, "socket %d not in contact at the end", s);
    b.coord->compare_registers(true);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference");
  });
}
