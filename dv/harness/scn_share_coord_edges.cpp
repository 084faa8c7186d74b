// Coordinator loss, retry and quiet-time edges
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "scn_share_coord_edges.h"

namespace {

using namespace wk;

constexpr int kSocket = 1;
constexpr uint32_t kFloor = 1000;
constexpr uint32_t kStateMask = WK_PCU_SOCK_STATE_CONTACT_MASK;
constexpr uint32_t kCountMask =
    WK_PCU_SOCK_STATE_CONTACT_MASK | WK_PCU_SOCK_STATE_SEQ_MASK | WK_PCU_SOCK_STATE_UNANSWERED_MASK;

// Retry of two periods, still longer than the round trip at the fabric's 400 cycles; the loss time comes before
// the fourth unanswered grant
ShareTiming loss_timing() {
  ShareTiming t;
  t.epoch = 4;
  t.timeout = 6;
  t.retry = 2;
  t.loss = 5;
  return t;
}

// Seven retries of two periods fit in one epoch, and the member's timeout outlasts the epoch
ShareTiming eighth_timing() {
  ShareTiming t;
  t.epoch = 16;
  t.timeout = 18;
  t.retry = 2;
  t.loss = 40;
  return t;
}

uint32_t sock_word(uint8_t contact, uint8_t seq, uint8_t unanswered) {
  return contact | (static_cast<uint32_t>(seq & 0xF) << WK_PCU_SOCK_STATE_SEQ_SHIFT) |
         (static_cast<uint32_t>(unanswered) << WK_PCU_SOCK_STATE_UNANSWERED_SHIFT);
}

uint8_t next_seq(uint8_t seq) { return static_cast<uint8_t>((seq + 1) & 0xF); }

// Wait for a socket in contact with every grant to it answered
bool wait_answered(ShareBench& b, int s, uint64_t max_cycles) {
  return b.p().wait_until(
      [&]() {
        const ShareCoordRef::Entry& e = b.coord->ref.entry(s);
        return e.state == ShareCoordRef::kContact && e.unanswered == 0;
      },
      max_cycles);
}

// Check that the next grant frame to s after `after` starts at `first`, with the given number and value
void expect_frame_at(Context& ctx, EdgeWatch& w, int s, int64_t after, int64_t first, uint8_t seq, uint32_t value,
                     const char* what) {
  const std::vector<const EdgeGrant*> list = w.grants_to(s, after + 1);
  if (list.empty()) {
    ctx.check(false, "%s: no grant frame to socket %d after cycle %lld, expected one from cycle %lld", what, s,
              static_cast<long long>(after), static_cast<long long>(first));
    return;
  }
  const EdgeGrant& g = *list.front();
  ctx.info("  %s: frame to socket %d from cycle %lld, seq %u, value %u; expected cycle %lld", what, s,
           static_cast<long long>(g.first), g.frame.seq, g.frame.value, static_cast<long long>(first));
  ctx.check(g.first == first, "%s: the grant frame to socket %d started in cycle %lld, expected %lld", what, s,
            static_cast<long long>(g.first), static_cast<long long>(first));
  ctx.check(g.crc_ok && g.frame.seq == seq && g.frame.value == value,
            "%s: frame with seq %u and value %u, expected seq %u and value %u", what, g.frame.seq, g.frame.value, seq,
            value);
}

// Check that no grant frame to s starts within [from, to]
void expect_no_frame(Context& ctx, EdgeWatch& w, int s, int64_t from, int64_t to, const char* what) {
  for (const EdgeGrant* g : w.grants_to(s, from)) {
    if (g->first > to) break;
    ctx.check(false, "%s: a grant frame to socket %d started in cycle %lld, inside %lld to %lld", what, s,
              static_cast<long long>(g->first), static_cast<long long>(from), static_cast<long long>(to));
  }
}

// Quiet time after a leave at edge `left`: read the reclaim edge from the last grant frame sent to the socket,
// then the reclaim event; returns the reclaim edge
int64_t check_quiet(Context& ctx, ShareBench& b, EdgeWatch& w, int s, int64_t left, int offset) {
  // A frame that was being sent at the leave counts, so wait for its last beat
  w.step_to(left + 20);
  const EdgeGrant* found = w.last_started(s, left);
  if (!found || found->sent < 0) ctx.fail("socket %d: no grant frame sent before the leave", s);
  const EdgeGrant last = *found;
  const int64_t quiet_end = last.sent + static_cast<int64_t>(b.timing.timeout + 3) * static_cast<int64_t>(kSharePeriod);
  ctx.info("socket %d: last grant sent at edge %lld, so the quiet time (T = %u) ends at edge %lld", s,
           static_cast<long long>(last.sent), b.timing.timeout, static_cast<long long>(quiet_end));

  // Reclaim edge in SOCK_STATE and in the log
  EdgeRead* read = w.schedule(0, share_reg::socket_state(s), quiet_end + offset, "SOCK_STATE at the reclaim edge");
  w.finish_read(read);
  expect_edge_read(ctx, *read, offset, kStateMask, ShareCoordRef::kQuiet, ShareCoordRef::kOut);
  w.step_to(quiet_end + 40);
  expect_no_frame(ctx, w, s, left + 1, quiet_end + kIssueToFrame, "quiet time");
  expect_event_time(ctx, w.drain_log(), ShareRef::kSocketReclaimed, s, quiet_end + 1, "SOCKET_RECLAIMED");
  const uint32_t committed = b.p().read(0, share_reg::socket_c(s));
  ctx.check(committed == kFloor, "socket %d reclaimed at C %u, expected F %u", s, committed, kFloor);
  return quiet_end;
}

// Heal the member's cut and wait for its return
void heal(Context& ctx, ShareBench& b, int s) {
  b.p().fabric.cut(s, false, false);
  ctx.check(b.wait_contact(s, (3 * b.timing.epoch + 4) * kSharePeriod), "socket %d did not return to contact", s);
}

// Loss at the loss time of the oldest unanswered grant, with the retry of that grant on the way
void loss_case(Context& ctx, ShareBench& b, EdgeWatch& w, int offset, bool grants_cut) {
  Platform& p = b.p();
  const int s = kSocket;
  const int64_t period = static_cast<int64_t>(kSharePeriod);
  if (!wait_answered(b, s, (2 * b.timing.epoch + 2) * kSharePeriod)) ctx.fail("socket %d never fully answered", s);
  p.fabric.cut(s, !grants_cut, grants_cut);
  w.drain_log();
  ctx.info("%s of socket %d cut at cycle %lld; reads at %d cycles from each edge", grants_cut ? "grants" : "reports",
           s, static_cast<long long>(w.now()), offset);

  // Take the first grant sent after the cut as the oldest unanswered one
  const EdgeGrant* found = w.wait_grant(s, (b.timing.epoch + 2) * kSharePeriod);
  if (!found) ctx.fail("no grant to socket %d after the cut", s);
  const EdgeGrant oldest = *found;
  const int64_t retry_edge = oldest.sent + static_cast<int64_t>(b.timing.retry) * period;
  const int64_t loss_edge = oldest.sent + static_cast<int64_t>(b.timing.loss) * period;
  ctx.info("oldest unanswered grant seq %u sent at edge %lld: retry due at edge %lld, loss at edge %lld",
           oldest.frame.seq, static_cast<long long>(oldest.sent), static_cast<long long>(retry_edge),
           static_cast<long long>(loss_edge));

  // Retry edge: SOCK_STATE counts the retry from its edge, and its frame follows
  EdgeRead* read = w.schedule(0, share_reg::socket_state(s), retry_edge + offset, "SOCK_STATE at the retry edge");
  w.finish_read(read);
  expect_edge_read(ctx, *read, offset, kCountMask, sock_word(ShareCoordRef::kContact, oldest.frame.seq, 1),
                   sock_word(ShareCoordRef::kContact, next_seq(oldest.frame.seq), 2));
  w.step_to(retry_edge + 12);
  expect_frame_at(ctx, w, s, oldest.first, retry_edge + kIssueToFrame, next_seq(oldest.frame.seq), oldest.frame.value, "retry");

  // Loss edge: SOCK_STATE and the event
  read = w.schedule(0, share_reg::socket_state(s), loss_edge + offset, "SOCK_STATE at the loss edge");
  w.finish_read(read);
  expect_edge_read(ctx, *read, offset, kStateMask, ShareCoordRef::kContact, ShareCoordRef::kQuiet);
  w.step_to(loss_edge + 40);
  expect_no_frame(ctx, w, s, loss_edge - 8, loss_edge + kIssueToFrame, "around the loss edge");
  expect_event_time(ctx, w.drain_log(), ShareRef::kSocketLeft, s, loss_edge + 1, "SOCKET_LEFT");
  const uint32_t irq = p.read(0, WK_PCU_IRQ_STATUS);
  ctx.check((irq & WK_PCU_IRQ_SHARE_CONTACT) != 0, "IRQ_STATUS 0x%08x lacks the contact bit after the leave", irq);
  p.write_ok(0, WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SHARE_CONTACT);

  check_quiet(ctx, b, w, s, loss_edge, offset);
  heal(ctx, b, s);
}

// An answer taken at the loss edge is handled first and keeps the socket in contact
void report_at_loss_case(Context& ctx, ShareBench& b, EdgeWatch& w) {
  Platform& p = b.p();
  const int s = kSocket;
  const int64_t period = static_cast<int64_t>(kSharePeriod);
  if (!wait_answered(b, s, (2 * b.timing.epoch + 2) * kSharePeriod)) ctx.fail("socket %d never fully answered", s);
  p.fabric.cut(s, true, false);
  w.drain_log();
  const EdgeGrant* found = w.wait_grant(s, (b.timing.epoch + 2) * kSharePeriod);
  if (!found) ctx.fail("no grant to socket %d after the cut", s);
  const EdgeGrant oldest = *found;
  const int64_t loss_edge = oldest.sent + static_cast<int64_t>(b.timing.loss) * period;

  // Answer the newest grant with a report whose seventh beat arrives in the cycle that the loss edge ends
  w.step_to(loss_edge - 8);
  const EdgeGrant* newest = w.last_started(s, w.now());
  if (!newest) ctx.fail("no grant frame to socket %d", s);
  const ShareRef& member = p.socket(s).model.share();
  LinkFrame report;
  report.type = kFrameReport;
  report.src = static_cast<uint8_t>(s);
  report.dst = 0;
  report.seq = newest->frame.seq;
  report.ack = true;
  report.hold = std::max(member.hold(), newest->frame.value);
  report.demand = member.demand();
  report.floor_value = kFloor;
  report.weight = member.weight();
  const FrameBeats beats = report.encode();
  b.inject(0, std::vector<uint16_t>(beats.begin(), beats.end()));
  ctx.info("answer naming seq %u injected to arrive by cycle %lld, the loss edge %lld", report.seq,
           static_cast<long long>(loss_edge - 1), static_cast<long long>(loss_edge));

  // Read the table after the edge: the answer was taken first, so the socket stays
  EdgeRead* read = w.schedule(0, share_reg::socket_state(s), loss_edge + 1, "SOCK_STATE after the answer");
  w.finish_read(read);
  const SockState state{read->result.rdata};
  ctx.info("  SOCK_STATE 0x%08x after the loss edge", state.word);
  ctx.check(!w.reports.empty() && w.reports.back().last == loss_edge - 1 && w.reports.back().crc_ok,
            "the answer's seventh beat did not arrive in cycle %lld", static_cast<long long>(loss_edge - 1));
  ctx.check(state.contact() == ShareCoordRef::kContact && state.unanswered() == 0 && state.report_ack() &&
                state.report_seq() == report.seq,
            "SOCK_STATE 0x%08x after an answer taken at the loss edge, expected CONTACT, none unanswered and the "
            "answer's seq %u",
            state.word, report.seq);
  w.step_to(loss_edge + 40);
  expect_no_frame(ctx, w, s, loss_edge - 7, loss_edge + kIssueToFrame, "around the loss edge");
  int left = 0;
  for (const LogEntry& e : w.drain_log())
    if (e.type == ShareRef::kEventType && (e.data & 7) == ShareRef::kSocketLeft && e.index == s) ++left;
  ctx.check(left == 0, "socket %d logged %d SOCKET_LEFT events after an answer at its loss edge", s, left);
  p.fabric.cut(s, false, false);
}

// The eighth unanswered grant: six retries of the oldest at their exact edges, then a leave at the seventh
void eighth_case(Context& ctx, ShareBench& b, EdgeWatch& w, int offset) {
  Platform& p = b.p();
  const int s = kSocket;
  const int64_t retry = static_cast<int64_t>(b.timing.retry) * static_cast<int64_t>(kSharePeriod);
  if (!wait_answered(b, s, (2 * b.timing.epoch + 2) * kSharePeriod)) ctx.fail("socket %d never fully answered", s);

  // Cut the member's reports as the next epoch's grant starts, so that its answer is lost
  const int64_t from = w.now() + 1;
  if (!p.wait_until([&]() { return !w.grants_to(s, from).empty(); }, (b.timing.epoch + 2) * kSharePeriod))
    ctx.fail("no grant to socket %d", s);
  p.fabric.cut(s, true, false);
  w.drain_log();
  p.wait_until([&]() { return w.grants_to(s, from).front()->sent >= 0; }, 100);
  EdgeGrant previous = *w.grants_to(s, from).front();
  ctx.info("first unanswered grant seq %u sent at edge %lld; retries every %lld cycles", previous.frame.seq,
           static_cast<long long>(previous.sent), static_cast<long long>(retry));

  // Retries two to seven, each from the sent edge of the one before
  for (int k = 2; k <= 7; ++k) {
    const int64_t edge = previous.sent + retry;
    w.step_to(edge + 12);
    char what[40];
    std::snprintf(what, sizeof what, "grant %d (retry)", k);
    expect_frame_at(ctx, w, s, previous.first, edge + kIssueToFrame, next_seq(previous.frame.seq), previous.frame.value, what);
    const std::vector<const EdgeGrant*> list = w.grants_to(s, previous.first + 1);
    if (list.empty()) ctx.fail("the retries stopped at grant %d", k);
    previous = *list.front();
  }

  // The eighth is due at the seventh's retry edge: counted, never sent, and the socket leaves there
  const int64_t eighth = previous.sent + retry;
  ctx.info("seventh grant seq %u sent at edge %lld; the eighth is due at edge %lld", previous.frame.seq,
           static_cast<long long>(previous.sent), static_cast<long long>(eighth));
  EdgeRead* read = w.schedule(0, share_reg::socket_state(s), eighth + offset, "SOCK_STATE at the eighth grant");
  w.finish_read(read);
  expect_edge_read(ctx, *read, offset, kCountMask, sock_word(ShareCoordRef::kContact, previous.frame.seq, 7),
                   sock_word(ShareCoordRef::kQuiet, next_seq(previous.frame.seq), 8));
  w.step_to(eighth + 40);
  expect_no_frame(ctx, w, s, previous.first + 1, eighth + 40, "eighth grant");
  expect_event_time(ctx, w.drain_log(), ShareRef::kSocketLeft, s, eighth + 1, "SOCKET_LEFT");

  check_quiet(ctx, b, w, s, eighth, offset);
  heal(ctx, b, s);
}

}  // namespace

WK_SCENARIO(share_coord_edges_loss, "the retry, loss and reclaim edges of a socket whose reports or grants are "
                                    "cut, read at their own cycle and the next, and an answer taken at the loss edge",
            3000000) {
  const int offset = edge_offset(ctx);
  const std::string cut = ctx.opt.get("cut", "reports");
  if (cut != "reports" && cut != "grants") ctx.fail("--opt cut=%s: expected reports or grants", cut.c_str());
  const bool grants_cut = cut == "grants";
  with_share_bench(ctx, 2, loss_timing(), [&](ShareBench& b) {
    EdgeWatch w(b);
    if (!b.start()) ctx.fail("not every socket reached contact");
    b.wait_epochs(1, 1);
    loss_case(ctx, b, w, offset, grants_cut);
    loss_case(ctx, b, w, 1 - offset, grants_cut);

    // The injected answer needs the member's own reports off the port
    if (!grants_cut) report_at_loss_case(ctx, b, w);
    b.wait_epochs(2, 2);
    ctx.check(b.coord->compare_registers(true) == 0, "coordinator registers differ from the reference at the end");
  });
}

WK_SCENARIO(share_coord_edges_eighth, "six retries at their exact edges and the leave at the eighth unanswered "
                                      "grant, counted and never sent, then the reclaim from the seventh's sent edge",
            5000000) {
  const int offset = edge_offset(ctx);
  with_share_bench(ctx, 2, eighth_timing(), [&](ShareBench& b) {
    EdgeWatch w(b);
    if (!b.start(160 * kSharePeriod)) ctx.fail("not every socket reached contact");
    eighth_case(ctx, b, w, offset);
    eighth_case(ctx, b, w, 1 - offset);
    b.wait_epochs(1, 2);
    ctx.check(b.coord->compare_registers(true) == 0, "coordinator registers differ from the reference at the end");
  });
}
