// Coordinator held increase and held P edges
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "scn_share_coord_edges.h"

namespace {

using namespace wk;

constexpr int kRaise = 2;
constexpr int kLower = 1;
constexpr int kSlowLatency = 2400;
constexpr int kFastLatency = 40;

struct AnswerEdge {
  int64_t taken = -1;
  uint8_t riser_unanswered = 0;
  uint32_t riser_committed = 0;
  uint32_t riser_target = 0;
  uint64_t sum = 0;
  EdgeRead* read = nullptr;
};

// A read needs a setup cycle after the write, so the earliest first access cycle is two cycles after the write's edge
constexpr int64_t kFirstRead = 2;
constexpr int64_t kReadSpacing = 3;
constexpr int64_t kRuleEdges = 16;
constexpr uint32_t kPlatformMask = 0x1FFFFFF;

// A write of P at a chosen edge, the held P that the rule of Changes of P gives after each edge around it, and the
// reads of SHARE_HELD_P, SHARE_SUM and SHARE_PLATFORM that follow it
struct PlatformWrite {
  uint64_t earlier = 0;
  uint64_t value = 0;
  int64_t edge = -1;
  bool busy = false;
  bool done = false;
  ApbResult result;
  uint64_t held = 0;
  std::map<int64_t, uint64_t> held_after;
  std::map<int64_t, uint64_t> sum_after;
  EdgeRead* held_read = nullptr;
  EdgeRead* sum_read = nullptr;
  EdgeRead* platform_read = nullptr;
};

// Apply the rule at every edge from the cycle in which the write is pushed: P is taken when the sum of C is at
// most P, both as they are after the edge. Register it before any hook can push the write, since a hook must not
// add hooks
std::shared_ptr<PlatformWrite> watch_platform_write(ShareBench& b, EdgeWatch& w) {
  auto write = std::make_shared<PlatformWrite>();
  const ShareCoordRef& ref = b.coord->ref;
  b.p().after_edge.push_back([&w, &ref, write]() {
    if (write->edge < 0) return;
    const int64_t now = w.now();
    if (now < write->edge - 1 || now > write->edge + kRuleEdges) return;
    const uint64_t platform = now < write->edge ? write->earlier : write->value;
    const uint64_t sum = ref.sum();
    if (sum <= platform) write->held = platform;
    write->held_after[now] = write->held;
    write->sum_after[now] = sum;
  });
  return write;
}

// Push a write of P at socket 0 in the cycle now ending, so that it takes effect at the edge two cycles on, and
// schedule the three reads as early as the bus allows after it
void push_platform_write(ShareBench& b, EdgeWatch& w, PlatformWrite& write, uint64_t value) {
  Platform& p = b.p();
  write.earlier = p.socket(0).model.share().platform();
  write.value = value;
  write.edge = w.now() + 2;
  write.held = b.coord->ref.held_platform();
  write.busy = p.socket(0).apb.busy();
  ApbOp op;
  op.write = true;
  op.addr = share_reg::kPlatform;
  op.data = static_cast<uint32_t>(value);
  PlatformWrite* target = &write;
  op.done = [&p, target](const ApbResult& result) {
    target->result = result;
    target->done = true;
    if (result.error || result.aborted) return;

    // Keep the platform check's P in step, as a blocking write of P does
    PlatformCheck& check = p.check;
    if (target->value < check.platform) {
      if (!check.lowering) check.earlier = check.platform;
      check.lowering = true;
    }
    check.platform = target->value;
    if (check.lowering && check.platform >= check.earlier) check.lowering = false;
  };
  p.socket(0).apb.push(op);
  const int64_t first = write.edge + kFirstRead;
  write.held_read = w.schedule(0, share_reg::kHeldPlatform, first, "SHARE_HELD_P after the write");
  write.sum_read = w.schedule(0, share_reg::kSum, first + kReadSpacing, "SHARE_SUM after the write");
  write.platform_read =
      w.schedule(0, share_reg::kPlatform, first + 2 * kReadSpacing, "SHARE_PLATFORM after the write");
}

// Check one read against the value after the edge that ends the cycle before its first access
void expect_rule_read(Context& ctx, const PlatformWrite& write, const EdgeRead& read, uint64_t expected,
                      const char* what) {
  const uint32_t seen = read.result.rdata & kPlatformMask;
  const long long distance = static_cast<long long>(read.first - write.edge);
  ctx.info("  %s: %s %u read in cycle %lld, %lld after the write's edge, expected %llu", what, read.label.c_str(),
           seen, static_cast<long long>(read.first), distance, static_cast<unsigned long long>(expected));
  ctx.check(seen == expected, "%s: %s read %u in cycle %lld, %lld after the write's edge %lld, expected %llu",
            what, read.label.c_str(), seen, static_cast<long long>(read.first), distance,
            static_cast<long long>(write.edge), static_cast<unsigned long long>(expected));
}

// Finish the reads after a write of P and check them by the rule. `meets` says whether the case needs the sum
// after the write's edge at most the new P
void finish_platform_write(Context& ctx, EdgeWatch& w, PlatformWrite& write, bool meets, const char* what) {
  if (write.busy) ctx.fail("%s: the bus was busy when the write of P was pushed", what);
  w.finish_read(write.held_read);
  w.finish_read(write.sum_read);
  w.finish_read(write.platform_read);
  if (!write.done || write.result.error || write.result.dut_cycle != write.edge)
    ctx.fail("%s: the write of P %llu completed in cycle %lld%s, expected at the edge of cycle %lld", what,
             static_cast<unsigned long long>(write.value), static_cast<long long>(write.result.dut_cycle),
             write.result.error ? " with PSLVERR" : "", static_cast<long long>(write.edge));
  const auto after = [&](const std::map<int64_t, uint64_t>& values, int64_t edge) {
    const auto found = values.find(edge);
    if (found == values.end()) ctx.fail("%s: no value of the rule after the edge of cycle %lld", what,
                                        static_cast<long long>(edge));
    return found->second;
  };
  const uint64_t sum = after(write.sum_after, write.edge);
  const uint64_t held = after(write.held_after, write.edge);
  ctx.info("%s: P from %llu to %llu at the edge of cycle %lld, sum after it %llu; the rule gives SHARE_HELD_P %llu "
           "from cycle %lld, which no read after the write reaches",
           what, static_cast<unsigned long long>(write.earlier), static_cast<unsigned long long>(write.value),
           static_cast<long long>(write.edge), static_cast<unsigned long long>(sum),
           static_cast<unsigned long long>(held), static_cast<long long>(write.edge + 1));
  if ((sum <= write.value) != meets)
    ctx.fail("%s: the case is not set up: the sum after the write's edge is %llu against P %llu", what,
             static_cast<unsigned long long>(sum), static_cast<unsigned long long>(write.value));
  expect_rule_read(ctx, write, *write.held_read, after(write.held_after, write.held_read->first - 1), what);
  expect_rule_read(ctx, write, *write.sum_read, after(write.sum_after, write.sum_read->first - 1), what);
  expect_rule_read(ctx, write, *write.platform_read, write.value, what);
}

// Write P two cycles from now and check the reads after it; returns the write
std::shared_ptr<PlatformWrite> write_platform_at(Context& ctx, ShareBench& b, EdgeWatch& w, uint64_t value,
                                                 bool meets, const char* what) {
  auto write = watch_platform_write(b, w);
  push_platform_write(b, w, *write, value);
  finish_platform_write(ctx, w, *write, meets, what);
  return write;
}

// True when the open frame at socket 0's receive port is an answer of socket s, with six beats in
bool answer_beats(const EdgeWatch& w, const std::vector<uint16_t>& beats, int64_t cycle, int s) {
  if (beats.size() != 6) return false;
  const uint16_t header = beats[0];
  const bool report = ((header >> 12) & 0xF) == kFrameReport && ((header >> 8) & 0xF) == s;
  const bool ack = ((beats[5] >> 10) & 1) != 0;
  const EdgeGrant* newest = w.last_started(s, cycle);
  return report && ack && newest && (header & 0xF) == newest->frame.seq;
}

// Slow the lowered socket's reports, so that the raised socket's answer comes first, and wait for an epoch that
// leaves `up` alone held below its target while the decrease of `down` waits
void hold_one(Context& ctx, ShareBench& b, int down, int up) {
  Platform& p = b.p();
  const ShareCoordRef& ref = b.coord->ref;
  p.fabric.up(down).latency_min = p.fabric.up(down).latency_max = kSlowLatency;
  p.fabric.up(up).latency_min = p.fabric.up(up).latency_max = kFastLatency;
  set_bench_level(b, down, 0);
  set_bench_level(b, up, 7);
  bool held = false;
  for (int e = 0; e < 3 && !held; ++e) {
    b.wait_epochs(1, 0);
    held = p.wait_until([&]() { return ref.entry(up).held && ref.entry(down).unanswered > 0; }, 1200);
    for (int s = 0; s < p.count() && held; ++s)
      if (s != up && ref.entry(s).held) held = false;
  }
  if (!held)
    ctx.fail("no epoch within three left socket %d alone held below its target while socket %d's decrease waits", up,
             down);
  const ShareCoordRef::Entry& lowered_entry = ref.entry(down);
  if (lowered_entry.target >= lowered_entry.committed)
    ctx.fail("socket %d's target %u is not below its C %u", down, lowered_entry.target, lowered_entry.committed);
}

void restore_latency(ShareBench& b, int down, int up) {
  Platform& p = b.p();
  p.fabric.up(down).latency_min = p.fabric.up(up).latency_min = b.setup.latency_min;
  p.fabric.up(down).latency_max = p.fabric.up(up).latency_max = b.setup.latency_max;
}

// One held increase: `down` is lowered and answers late, `up` is raised as far as P allows and held. P is lowered
// between the two sums, so that the answer of `down` moves SHARE_HELD_P to P and frees part of the rise
void held_case(Context& ctx, ShareBench& b, EdgeWatch& w, int down, int up, int offset) {
  Platform& p = b.p();
  const ShareCoordRef& ref = b.coord->ref;
  const uint64_t platform = b.setup.platform;
  ctx.info("socket %d lowered, socket %d raised; SHARE_HELD_P read %d cycles from the answer's edge", down, up,
           offset);

  hold_one(ctx, b, down, up);
  const ShareCoordRef::Entry& lowered_entry = ref.entry(down);
  const uint64_t sum_before = ref.sum();
  const uint64_t lowered = sum_before - (lowered_entry.committed - lowered_entry.target) / 2;
  ctx.info("epoch at %llu: socket %d held at C %u below %u; socket %d from C %u to %u; sum %llu, P lowered to %llu",
           static_cast<unsigned long long>(ref.epoch_edge()), up, ref.entry(up).committed, ref.entry(up).target, down,
           lowered_entry.committed, lowered_entry.target, static_cast<unsigned long long>(sum_before),
           static_cast<unsigned long long>(lowered));
  const auto lowering = write_platform_at(ctx, b, w, lowered, false, "P lowered below the sum");
  ctx.check(lowering->held_after[lowering->edge] == platform,
            "the rule keeps %llu after P was lowered below the sum, but %llu was held before",
            static_cast<unsigned long long>(lowering->held_after[lowering->edge]),
            static_cast<unsigned long long>(platform));

  // Find the answer of the lowered socket as its sixth beat arrives, and read SHARE_HELD_P at the edge that takes it
  auto answer = std::make_shared<AnswerEdge>();
  w.on_rx_beat = [&w, answer, down, offset](const std::vector<uint16_t>& beats, int64_t cycle) {
    if (answer->taken >= 0 || !answer_beats(w, beats, cycle, down)) return;
    answer->taken = cycle + 2;
    answer->read = w.schedule(0, share_reg::kHeldPlatform, answer->taken + offset, "SHARE_HELD_P at the answer");
  };
  p.after_edge.push_back([&w, &ref, answer, up]() {
    if (answer->taken < 0 || w.now() != answer->taken) return;
    const ShareCoordRef::Entry& e = ref.entry(up);
    answer->riser_unanswered = e.unanswered;
    answer->riser_committed = e.committed;
    answer->riser_target = e.target;
    answer->sum = ref.sum();
  });
  if (!p.wait_until([&]() { return answer->taken >= 0; }, 3 * kSharePeriod))
    ctx.fail("no answer of socket %d within three periods", down);
  w.finish_read(answer->read);
  w.on_rx_beat = nullptr;
  w.step_to(answer->taken + 12);
  const int64_t a = answer->taken;
  const bool whole = std::any_of(w.reports.begin(), w.reports.end(), [&](const EdgeReport& r) {
    return r.last == a - 1 && r.crc_ok && r.frame.src == down && r.frame.ack;
  });
  ctx.check(whole, "the answer of socket %d did not end in cycle %lld", down, static_cast<long long>(a - 1));
  ctx.info("answer of socket %d taken at edge %lld: sum %llu, socket %d at C %u of %u with %u unanswered", down,
           static_cast<long long>(a), static_cast<unsigned long long>(answer->sum), up, answer->riser_committed,
           answer->riser_target, answer->riser_unanswered);
  expect_edge_read(ctx, *answer->read, offset, 0x1FFFFFF, static_cast<uint32_t>(platform),
                   static_cast<uint32_t>(lowered));
  if (answer->sum > lowered || answer->riser_unanswered != 0 || answer->riser_committed >= answer->riser_target)
    ctx.fail("the case is not set up: after the answer the sum is %llu against P %llu, and socket %d has %u "
             "unanswered at C %u of %u",
             static_cast<unsigned long long>(answer->sum), static_cast<unsigned long long>(lowered), up,
             answer->riser_unanswered, answer->riser_committed, answer->riser_target);

  // Held issue at the end of the first cycle in which P exceeds the sum
  const uint32_t room = static_cast<uint32_t>(
      std::min<uint64_t>(answer->riser_target - answer->riser_committed, lowered - answer->sum));
  const uint32_t first_value = answer->riser_committed + room;
  const EdgeGrant* before = w.last_started(up, a);
  const uint8_t seq = static_cast<uint8_t>(((before ? before->frame.seq : 0) + 1) & 0xF);
  const std::vector<const EdgeGrant*> after = w.grants_to(up, a - 8);
  if (after.empty()) ctx.fail("no held increase to socket %d after the answer", up);
  ctx.info("  held increase: frame from cycle %lld, value %u, seq %u; expected cycle %lld, value %u, seq %u",
           static_cast<long long>(after.front()->first), after.front()->frame.value, after.front()->frame.seq,
           static_cast<long long>(a + 1 + kIssueToFrame), first_value, seq);
  ctx.check(after.front()->first == a + 1 + kIssueToFrame,
            "the held increase to socket %d started in cycle %lld, expected %lld", up,
            static_cast<long long>(after.front()->first), static_cast<long long>(a + 1 + kIssueToFrame));
  ctx.check(after.front()->frame.value == first_value && after.front()->frame.seq == seq,
            "the held increase carries %u with seq %u, expected %u with seq %u", after.front()->frame.value,
            after.front()->frame.seq, first_value, seq);

  // Wait for its answer, then raise P: the next raise uses it from the next edge
  if (!p.wait_until([&]() { return ref.entry(up).unanswered == 0; }, 3 * kSharePeriod))
    ctx.fail("the held increase to socket %d was not answered", up);
  const ShareCoordRef::Entry& raised = ref.entry(up);
  if (!raised.held) ctx.fail("socket %d is no longer held before P is raised", up);
  const uint32_t second_value = static_cast<uint32_t>(
      raised.committed + std::min<uint64_t>(raised.target - raised.committed, platform - ref.sum()));
  const uint8_t second_seq = static_cast<uint8_t>((raised.newest + 1) & 0xF);
  const auto raise = write_platform_at(ctx, b, w, platform, true, "P raised above the sum");
  const int64_t write_edge = raise->edge;
  w.step_to(write_edge + 12);
  const std::vector<const EdgeGrant*> next = w.grants_to(up, write_edge - 8);
  if (next.empty()) ctx.fail("no held increase to socket %d after P was raised", up);
  ctx.info("  P raised at edge %lld: frame from cycle %lld, value %u; expected cycle %lld, value %u",
           static_cast<long long>(write_edge), static_cast<long long>(next.front()->first), next.front()->frame.value,
           static_cast<long long>(write_edge + 1 + kIssueToFrame), second_value);
  ctx.check(next.front()->first == write_edge + 1 + kIssueToFrame,
            "the raise after the write of P started in cycle %lld, expected %lld",
            static_cast<long long>(next.front()->first), static_cast<long long>(write_edge + 1 + kIssueToFrame));
  ctx.check(next.front()->frame.value == second_value && next.front()->frame.seq == second_seq,
            "the raise after the write of P carries %u with seq %u, expected %u with seq %u", next.front()->frame.value,
            next.front()->frame.seq, second_value, second_seq);
  restore_latency(b, down, up);
}

// P lowered below the sum at the edge that takes an answer which brings the sum within the earlier P but not the
// new one. The rule compares the sum with P as both are after the edge, so SHARE_HELD_P keeps the P it held before.
// P is then raised twice and lowered twice with the sum within it, the last lowering to the sum exactly
void answer_write_case(Context& ctx, ShareBench& b, EdgeWatch& w, int down, int up) {
  Platform& p = b.p();
  const ShareCoordRef& ref = b.coord->ref;
  const uint64_t platform = b.setup.platform;
  const uint64_t minimum = static_cast<uint64_t>(p.count()) * p.socket(0).model.share().floor_value();
  ctx.info("socket %d lowered, socket %d raised; P written at the answer's edge", down, up);
  hold_one(ctx, b, down, up);

  // Lower P below the sum, above the sum that the answer will leave. The other decreases of the epoch answer
  // first, so P sits within the decrease of `down`
  const ShareCoordRef::Entry& lowered_entry = ref.entry(down);
  const uint64_t sum_before = ref.sum();
  uint64_t answered = 0;
  for (int s = 0; s < p.count(); ++s)
    answered += std::min(ref.entry(s).committed, ref.entry(s).target);
  const uint64_t decrease = lowered_entry.committed - lowered_entry.target;
  const uint64_t first = answered + decrease / 2;
  const uint64_t second = answered - (answered - minimum) / 2;
  ctx.info("epoch at %llu: socket %d from C %u to %u; sum %llu, %llu once every decrease is answered; P lowered to "
           "%llu, then to %llu at the answer's edge",
           static_cast<unsigned long long>(ref.epoch_edge()), down, lowered_entry.committed, lowered_entry.target,
           static_cast<unsigned long long>(sum_before), static_cast<unsigned long long>(answered),
           static_cast<unsigned long long>(first), static_cast<unsigned long long>(second));
  if (first >= sum_before || decrease < 2 || second >= answered || second < minimum)
    ctx.fail("the case is not set up: no P fits between the sums %llu and %llu and the least P %llu",
             static_cast<unsigned long long>(sum_before), static_cast<unsigned long long>(answered),
             static_cast<unsigned long long>(minimum));
  write_platform_at(ctx, b, w, first, false, "P lowered below the sum");

  // Push the second write as the answer's sixth beat arrives, so that it takes effect at the edge that takes it
  auto answer = std::make_shared<AnswerEdge>();
  auto at_answer = watch_platform_write(b, w);
  w.on_rx_beat = [&b, &w, answer, at_answer, down, second](const std::vector<uint16_t>& beats, int64_t cycle) {
    if (answer->taken >= 0 || !answer_beats(w, beats, cycle, down)) return;
    answer->taken = cycle + 2;
    push_platform_write(b, w, *at_answer, second);
  };
  if (!p.wait_until([&]() { return answer->taken >= 0; }, 3 * kSharePeriod))
    ctx.fail("no answer of socket %d within three periods", down);
  w.on_rx_beat = nullptr;
  finish_platform_write(ctx, w, *at_answer, false, "P lowered again at the answer's edge");
  const int64_t a = answer->taken;
  const bool whole = std::any_of(w.reports.begin(), w.reports.end(), [&](const EdgeReport& r) {
    return r.last == a - 1 && r.crc_ok && r.frame.src == down && r.frame.ack;
  });
  ctx.check(whole, "the answer of socket %d did not end in cycle %lld", down, static_cast<long long>(a - 1));
  const uint64_t sum_before_edge = at_answer->sum_after[a - 1];
  const uint64_t sum_after_edge = at_answer->sum_after[a];
  ctx.info("answer of socket %d taken at edge %lld with the write: sum %llu before it, %llu after it", down,
           static_cast<long long>(a), static_cast<unsigned long long>(sum_before_edge),
           static_cast<unsigned long long>(sum_after_edge));
  if (at_answer->edge != a || sum_before_edge <= first || sum_after_edge > first || sum_after_edge <= second ||
      at_answer->held_after[a] != platform)
    ctx.fail("the case is not set up: the write at edge %lld, the answer at %lld, the sum from %llu to %llu against "
             "P %llu then %llu, the rule's held P %llu",
             static_cast<long long>(at_answer->edge), static_cast<long long>(a),
             static_cast<unsigned long long>(sum_before_edge), static_cast<unsigned long long>(sum_after_edge),
             static_cast<unsigned long long>(first), static_cast<unsigned long long>(second),
             static_cast<unsigned long long>(at_answer->held_after[a]));

  // Raise P above the sum, which issues a held increase that fills it. While that grant is unanswered no held
  // issue can raise the sum, so P is raised to its setting and lowered twice with the sum still within it
  const uint64_t above = sum_after_edge + (platform - sum_after_edge) / 2;
  write_platform_at(ctx, b, w, above, true, "P raised above the sum");
  const ShareCoordRef::Entry& riser = ref.entry(up);
  const auto expect_no_held_issue = [&]() {
    if (riser.held && riser.unanswered == 0)
      ctx.fail("the case is not set up: socket %d may be issued a held increase, with C %u of %u", up,
               riser.committed, riser.target);
  };
  expect_no_held_issue();
  write_platform_at(ctx, b, w, platform, true, "P raised with the sum below it");
  const uint64_t filled = ref.sum();
  expect_no_held_issue();
  write_platform_at(ctx, b, w, filled + (platform - filled) / 2, true, "P lowered with the sum still within it");
  expect_no_held_issue();
  write_platform_at(ctx, b, w, ref.sum(), true, "P lowered to the sum");
  expect_no_held_issue();
  write_platform_at(ctx, b, w, platform, true, "P raised to its setting");
  restore_latency(b, down, up);
}

}  // namespace

WK_SCENARIO(share_coord_edges_held, "a held increase at the first edge at which P exceeds the sum of C, after an "
                                    "answer and after a write of P, SHARE_HELD_P at the answer's edge and after "
                                    "each write of P",
            2400000) {
  const int offset = edge_offset(ctx);
  const auto prepare = [&](ShareBench& b) {
    b.setup.level.assign(static_cast<size_t>(b.p().count()), 0);
    b.setup.level[kLower] = 7;
  };
  run_share_bench(ctx, 3, ShareTiming(), prepare, [&](ShareBench& b) {
    EdgeWatch w(b);
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference before the swap");
    held_case(ctx, b, w, kLower, kRaise, offset);
    held_case(ctx, b, w, kRaise, kLower, offset);
    if (ctx.opt.get_int("answer_write", 0) != 0) answer_write_case(ctx, b, w, kLower, kRaise);
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference at the end");
    ctx.check(b.coord->compare_registers(true) == 0, "coordinator registers differ from the reference at the end");
  });
}
