// Coordinator held increase and held P edges
#include <algorithm>
#include <cstdio>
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

// One held increase: `down` is lowered and answers late, `up` is raised as far as P allows and held. P is lowered
// between the two sums, so that the answer of `down` moves SHARE_HELD_P to P and frees part of the rise
void held_case(Context& ctx, ShareBench& b, EdgeWatch& w, int down, int up, int offset) {
  Platform& p = b.p();
  const ShareCoordRef& ref = b.coord->ref;
  const uint64_t platform = b.setup.platform;
  ctx.info("socket %d lowered, socket %d raised; SHARE_HELD_P read %d cycles from the answer's edge", down, up,
           offset);

  // Slow the lowered socket's reports, so that the raised socket's answer comes first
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
  const uint64_t sum_before = ref.sum();
  const uint64_t lowered = sum_before - (lowered_entry.committed - lowered_entry.target) / 2;
  ctx.info("epoch at %llu: socket %d held at C %u below %u; socket %d from C %u to %u; sum %llu, P lowered to %llu",
           static_cast<unsigned long long>(ref.epoch_edge()), up, ref.entry(up).committed, ref.entry(up).target, down,
           lowered_entry.committed, lowered_entry.target, static_cast<unsigned long long>(sum_before),
           static_cast<unsigned long long>(lowered));
  p.write_platform(lowered);
  const uint32_t held_after_write = p.read(0, share_reg::kHeldPlatform);
  ctx.check(held_after_write == platform, "SHARE_HELD_P %u after P was lowered below the sum, expected %llu kept",
            held_after_write, static_cast<unsigned long long>(platform));

  // Find the answer of the lowered socket as its sixth beat arrives, and read SHARE_HELD_P at the edge that takes it
  auto answer = std::make_shared<AnswerEdge>();
  w.on_rx_beat = [&w, answer, down, offset](const std::vector<uint16_t>& beats, int64_t cycle) {
    if (answer->taken >= 0 || beats.size() != 6) return;
    const uint16_t header = beats[0];
    const bool report = ((header >> 12) & 0xF) == kFrameReport && ((header >> 8) & 0xF) == down;
    const bool ack = ((beats[5] >> 10) & 1) != 0;
    const EdgeGrant* newest = w.last_started(down, cycle);
    if (!report || !ack || !newest || (header & 0xF) != newest->frame.seq) return;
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
  p.write_platform(platform);
  const int64_t write_edge = w.now();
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
  const uint32_t held_platform = p.read(0, share_reg::kHeldPlatform);
  ctx.check(held_platform == platform, "SHARE_HELD_P %u after the raise, expected %llu", held_platform,
            static_cast<unsigned long long>(platform));
  p.fabric.up(down).latency_min = p.fabric.up(up).latency_min = b.setup.latency_min;
  p.fabric.up(down).latency_max = p.fabric.up(up).latency_max = b.setup.latency_max;
}

}  // namespace

WK_SCENARIO(share_coord_edges_held, "a held increase at the first edge at which P exceeds the sum of C, after an "
                                    "answer and after a write of P, and SHARE_HELD_P at the answer's edge",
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
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference at the end");
    ctx.check(b.coord->compare_registers(true) == 0, "coordinator registers differ from the reference at the end");
  });
}
