// Sharing: leaving contact at eight unanswered grants
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

constexpr uint32_t kFloor = 1000;
constexpr uint8_t kUnansweredLimit = 8;

// The loss time is set far beyond eight grants, so that only the count can end the contact. A retry of two
// periods is still longer than the round trip at the fabric's latency of at most 400 cycles.
ShareTiming eight_timing() {
  ShareTiming t = share_short_timing();
  t.retry = 2;
  t.loss = 40;
  return t;
}

// Loses one member's answers at socket 0's receive port and lets its other reports through. An answer names the
// newest grant, which is the last grant frame that socket 0 started toward the member, so the filter reads that
// number off socket 0's transmit port and needs no reference.
class AnswerFilter {
 public:
  AnswerFilter(Platform& p, int socket) : socket_(socket) {
    p.socket(0).before_edge.push_back([this](PortSample& sample) { beat(sample); });
  }

  bool active = false;
  uint64_t answers_lost = 0;
  uint64_t others_lost = 0;
  uint64_t passed = 0;

 private:
  void beat(PortSample& sample) {
    if (!sample.rst_n) return;

    // Note the number of each grant frame that starts toward the member
    const uint16_t sent = sample.link_tx_data;
    if (sample.link_tx_valid && sample.link_tx_sof && ((sent >> 12) & 0xF) == kFrameGrant &&
        ((sent >> 4) & 0xF) == socket_) {
      granted_ = static_cast<uint8_t>(sent & 0xF);
      granted_known_ = true;
    }
    if (!sample.link_rx_valid) return;

    // Decide at the header whether the frame names that grant
    if (sample.link_rx_sof) {
      const uint16_t header = sample.link_rx_data;
      const bool from_member = ((header >> 12) & 0xF) == kFrameReport && ((header >> 8) & 0xF) == socket_;
      named_ = granted_;
      dropping_ = active && from_member && granted_known_ && (header & 0xF) == granted_;
      beats_.assign(1, header);
      open_ = true;
    } else if (open_) {
      beats_.push_back(sample.link_rx_data);
    }
    const bool drop = dropping_;
    if (drop) {
      sample.link_rx_valid = false;
      sample.link_rx_sof = false;
    }
    if (!open_ || beats_.size() < kFrameBeats) return;

    // Classify the frame once it is whole
    FrameBeats beats{};
    std::copy(beats_.begin(), beats_.end(), beats.begin());
    open_ = false;
    dropping_ = false;
    LinkFrame f;
    if (!LinkFrame::decode(beats, &f) || f.type != kFrameReport || f.src != socket_) return;
    if (drop) {
      ++(f.ack && f.seq == named_ ? answers_lost : others_lost);
    } else if (active) {
      ++passed;
    }
  }

  int socket_;
  std::vector<uint16_t> beats_;
  bool open_ = false;
  bool dropping_ = false;
  bool granted_known_ = false;
  uint8_t granted_ = 0;
  uint8_t named_ = 0;
};

// The reference's entry at the last edge in contact, and the edge at which the socket left
struct LeaveRecord {
  bool watching = false;
  bool left = false;
  int64_t offset = 0;
  bool offset_known = false;
  uint64_t left_at = 0;
  uint8_t count = 0;
  uint8_t newest = 0;
  bool newest_known = false;
  uint64_t newest_sent = 0;
  bool oldest_known = false;
  uint64_t oldest_sent = 0;
  uint64_t epoch_edge = 0;
  uint8_t member_state = 0;
  uint64_t member_grants = 0;
  uint64_t last_epochs = 0;
};

}  // namespace

// A member whose answers are lost, or whose grants are lost, leaves contact at its eighth unanswered grant
WK_SCENARIO(share_review2_eight_unanswered, "a socket leaves contact at its eighth unanswered grant, long before "
                                            "its loss time, is reclaimed and returns",
            12000000) {
  const std::string lost = ctx.opt.get("lost", "answers");
  if (lost != "answers" && lost != "grants") ctx.fail("--opt lost=%s: expected answers or grants", lost.c_str());
  const bool answers = lost == "answers";
  with_share_bench(ctx, 2, eight_timing(), [&](ShareBench& b) {
    Platform& p = b.p();
    const int s = p.count() - 1;
    AnswerFilter filter(p, s);
    LeaveRecord leave;
    ShareRef& member = p.socket(s).model.share();

    // Note the reference's time base at an epoch edge, and the entry up to the leave
    p.after_edge.push_back([&]() {
      const ShareCoordRef& ref = b.coord->ref;
      const ShareCoordRef::Entry& e = ref.entry(s);
      if (ref.epochs() != leave.last_epochs) {
        leave.offset = static_cast<int64_t>(ref.epoch_edge()) - static_cast<int64_t>(share_time(p));
        leave.offset_known = true;
      }
      leave.last_epochs = ref.epochs();
      if (!leave.watching || leave.left) return;
      if (e.state == ShareCoordRef::kContact) {
        leave.count = e.unanswered;
        leave.newest = e.newest;
        leave.newest_known = e.newest_known;
        leave.newest_sent = e.newest_sent;
        leave.oldest_known = e.oldest_known;
        leave.oldest_sent = e.oldest_sent;
        leave.epoch_edge = ref.epoch_edge();
        return;
      }
      leave.left = true;
      leave.left_at = static_cast<uint64_t>(static_cast<int64_t>(share_time(p)) + leave.offset);
      leave.member_state = member.state();
      leave.member_grants = member.grants_taken();
    });

    if (!b.start()) ctx.fail("not every socket reached contact");
    b.wait_epochs(1, 2);

    // Start right after an answer, with no grant to the socket outstanding
    const ShareCoordRef::Entry& entry = b.coord->ref.entry(s);
    ctx.check(p.wait_until([&]() { return entry.state == ShareCoordRef::kContact && entry.unanswered == 0; },
                           b.timing.epoch * kSharePeriod),
              "socket %d never had every grant answered", s);
    const uint64_t cut_at = share_time(p);
    const uint64_t grants_before = member.grants_taken();
    const uint32_t irq_before = p.read(0, WK_PCU_IRQ_STATUS);
    ctx.check((irq_before & WK_PCU_IRQ_SHARE_CONTACT) == 0, "IRQ_STATUS 0x%08x has the contact bit before the cut",
              irq_before);
    if (answers) {
      filter.active = true;
    } else {
      p.fabric.cut(s, false, true);
    }
    leave.watching = true;
    ctx.info("socket %d: %s lost from period %llu; retry %u, loss time %u periods", s,
             answers ? "answers" : "grants", static_cast<unsigned long long>(cut_at / kSharePeriod), b.timing.retry,
             b.timing.loss);

    // Follow the unanswered count in SOCK_STATE until the socket leaves
    const uint64_t limit = p.cycle() + (b.timing.loss + 4) * kSharePeriod;
    uint32_t highest = 0;
    while (!leave.left && p.cycle() < limit) {
      p.step(kSharePeriod);
      const SockState state = read_sock_state(b, s);
      const uint32_t count = state.unanswered();
      if (state.contact() != ShareCoordRef::kContact) break;
      ctx.info("  period %llu: SOCK_STATE unanswered %u, newest seq %u",
               static_cast<unsigned long long>(share_time(p) / kSharePeriod), count, state.newest());
      ctx.check(count >= highest, "socket %d: unanswered count fell from %u to %u without an answer", s, highest,
                count);
      ctx.check(count < kUnansweredLimit, "socket %d in contact with %u unanswered grants", s, count);
      highest = count;
    }
    p.wait_until([&]() { return leave.left; }, 100);
    if (!leave.left) ctx.fail("socket %d did not leave contact within its loss time and four periods", s);

    // Check that the leave came with the grant after the seventh unanswered one, and long before the loss time
    ctx.check(leave.offset_known, "the reference's time base is unknown, because it saw no epoch");
    const uint64_t period = kSharePeriod;
    ctx.info("socket %d left contact at period %.2f with %u unanswered grants before it, the newest seq %u", s,
             static_cast<double>(leave.left_at) / period, leave.count, leave.newest);
    ctx.check(leave.count == kUnansweredLimit - 1, "socket %d left with %u unanswered grants before the edge, "
              "expected %u", s, leave.count, kUnansweredLimit - 1);
    const uint64_t retry_due = leave.newest_sent + static_cast<uint64_t>(b.timing.retry) * period;
    const bool at_retry = leave.newest_known && leave.left_at + 4 >= retry_due && leave.left_at <= retry_due + 4;
    const bool at_epoch = leave.left_at >= leave.epoch_edge && leave.left_at <= leave.epoch_edge + 1010;
    ctx.info("retry of seq %u due at period %.2f, last epoch edge at period %.2f", leave.newest,
             static_cast<double>(retry_due) / period, static_cast<double>(leave.epoch_edge) / period);
    ctx.check(leave.newest_known && (at_retry || at_epoch),
              "socket %d left at an edge that issues no grant to it (neither its retry time nor an epoch's issue)", s);
    if (leave.oldest_known) {
      const uint64_t due = leave.oldest_sent + static_cast<uint64_t>(b.timing.loss) * period;
      ctx.info("loss time of the oldest unanswered grant at period %.2f", static_cast<double>(due) / period);
      ctx.check(leave.left_at + 4 * period < due, "socket %d left within four periods of its loss time", s);
    } else {
      ctx.check(false, "the reference never saw the oldest unanswered grant sent, so the loss time is unknown");
    }
    const uint64_t member_grants = leave.member_grants - grants_before;
    if (answers) {
      ctx.check(leave.member_state == ShareRef::kContact, "member %d was in state %u when its socket left, not in "
                "contact", s, leave.member_state);
      ctx.check(member_grants >= 1 && member_grants < kUnansweredLimit,
                "member %d took %llu grants between the cut and the leave", s,
                static_cast<unsigned long long>(member_grants));
      ctx.info("member %d took %llu grants while its answers were lost; %llu answers lost, %llu other reports "
               "passed", s, static_cast<unsigned long long>(member_grants),
               static_cast<unsigned long long>(filter.answers_lost), static_cast<unsigned long long>(filter.passed));
      ctx.check(filter.answers_lost >= 1, "no answer of member %d was lost, so the case is not set up", s);
      ctx.check(filter.others_lost == 0, "the filter lost %llu reports that were not answers",
                static_cast<unsigned long long>(filter.others_lost));
    } else {
      ctx.check(member_grants == 0, "member %d took %llu grants with its grants cut", s,
                static_cast<unsigned long long>(member_grants));
      ctx.check(leave.member_state == ShareRef::kLost, "member %d in state %u at the leave, expected to have "
                "fallen at its timeout", s, leave.member_state);
    }

    // Read the quiet state, the count and the newest number
    p.step(50);
    const uint64_t down_taken = p.fabric.down(s).taken;
    const SockState quiet = read_sock_state(b, s);
    ctx.check(quiet.contact() == ShareCoordRef::kQuiet, "SOCK_STATE of socket %d reads state %u after the leave", s,
              quiet.contact());
    ctx.check(quiet.unanswered() == kUnansweredLimit, "SOCK_STATE of socket %d reads %u unanswered in the quiet "
              "time, expected %u", s, quiet.unanswered(), kUnansweredLimit);
    const uint32_t eighth = (leave.newest + 1u) & 0xF;
    ctx.check(quiet.newest() == eighth, "SOCK_STATE of socket %d names seq %u in the quiet time, expected the "
              "eighth grant's %u", s, quiet.newest(), eighth);
    const uint32_t irq = p.read(0, WK_PCU_IRQ_STATUS);
    ctx.check((irq & WK_PCU_IRQ_SHARE_CONTACT) != 0, "IRQ_STATUS 0x%08x lacks the contact bit after the leave", irq);

    // Wait for the reclaim, which must follow the member's fall
    uint8_t member_at_reclaim = 0;
    const bool reclaimed = p.wait_until(
        [&]() {
          member_at_reclaim = member.state();
          return entry.state == ShareCoordRef::kOut;
        },
        (b.timing.timeout + 6) * kSharePeriod);
    if (!reclaimed) ctx.fail("socket %d not reclaimed within its quiet time and three periods", s);
    ctx.info("socket %d reclaimed %.2f periods after it left", s,
             static_cast<double>(static_cast<int64_t>(share_time(p)) + leave.offset -
                                 static_cast<int64_t>(leave.left_at)) / kSharePeriod);
    ctx.check(member_at_reclaim == ShareRef::kLost, "member %d in state %u at the reclaim, not fallen", s,
              member_at_reclaim);
    ctx.check(p.fabric.down(s).taken == down_taken, "%llu grant frames toward socket %d in its quiet time",
              static_cast<unsigned long long>(p.fabric.down(s).taken - down_taken), s);
    p.step(10);
    const uint32_t c = p.read(0, share_reg::socket_c(s));
    ctx.check(c == kFloor, "socket %d reclaimed at C %u, expected F %u", s, c, kFloor);
    const SockState out = read_sock_state(b, s);
    const uint32_t probe = (eighth + 1u) & 0xF;
    ctx.check(out.contact() == ShareCoordRef::kOut && out.newest() == probe,
              "SOCK_STATE 0x%08x of socket %d after the reclaim, expected OUT with probe number %u", out.word, s,
              probe);
    b.coord->compare_registers(false);

    // Compare the next epoch's targets, which lend the excess
    b.wait_epochs(1, 2);
    ctx.check(b.coord->compare_registers(true) == 0, "table after the reclaim differs from the reference");

    // Heal the link and wait for the return
    filter.active = false;
    p.fabric.cut(s, false, false);
    const uint64_t heal = p.cycle();
    bool returned = false;
    while (!returned && p.cycle() < heal + (3 * b.timing.epoch + 6) * kSharePeriod) {
      p.step(kSharePeriod / 4);
      returned = read_sock_state(b, s).contact() == ShareCoordRef::kContact;
    }
    ctx.check(returned, "SOCK_STATE of socket %d shows no return within three epochs and six periods", s);
    ctx.check(entry.state == ShareCoordRef::kContact, "the coordinator reference has socket %d in state %u after "
              "its return", s, entry.state);
    ctx.info("socket %d back in contact %.2f periods after the heal", s,
             static_cast<double>(p.cycle() - heal) / kSharePeriod);
    b.wait_epochs(2, 2);
    b.coord->compare_registers(true);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference");
  });
}
