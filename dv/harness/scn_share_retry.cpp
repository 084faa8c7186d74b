// Retry of a grant to socket 0
#include <algorithm>
#include <cstdio>
#include <memory>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

// SHARE_RETRY at its least legal value, the rest at their reset values
ShareTiming loopback_timing() {
  ShareTiming t;
  t.retry = 1;
  return t;
}

// Timestamp of the cycle that socket 0's last edge ended, the coordinator reference's time
uint64_t coord_time(ShareBench& b) { return static_cast<uint64_t>(b.p().socket(0).dut_cycle()); }

// Edges at which socket 0's core grants changed, that is where its passes ended
struct GrantWatch {
  std::vector<uint16_t> last;
  std::vector<uint64_t> changes;
};

uint32_t state_seq(uint32_t state) { return (state >> 4) & 0xF; }
uint32_t state_unanswered(uint32_t state) { return (state >> 8) & 0xF; }

}  // namespace

// A held increase to socket 0 issued just after its pass started is answered only at the end of the next
// pass, after SHARE_RETRY = 1 period; the coordinator retries it over the loopback under the next number
WK_SCENARIO(share_retry_loopback, "a grant to socket 0 unanswered for the retry time is retried under the next number",
            8000000) {
  const uint32_t floor_value = 1000;
  auto watch = std::make_shared<GrantWatch>();

  // Shorten the link and raise every demand but socket 0's
  const auto prepare = [&](ShareBench& b) {
    if (!ctx.opt.has("latency_max")) b.setup.latency_max = 40;
    b.setup.level.assign(static_cast<size_t>(b.p().count()), 7);
    b.setup.level[0] = 0;

    // Record socket 0's grant changes
    Context* own = &b.p().socket(0);
    own->after_edge.push_back([watch, own](const PortSample& s) {
      if (!s.rst_n) return;
      if (!watch->last.empty() && s.core_grant != watch->last)
        watch->changes.push_back(static_cast<uint64_t>(own->dut_cycle() - 1));
      watch->last = s.core_grant;
    });
  };
  run_share_bench(ctx, 2, loopback_timing(), prepare, [&](ShareBench& b) {
    const int count = b.p().count();
    ShareCoordRef& ref = b.coord->ref;
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference before the swap");
    const uint64_t platform = b.setup.platform;

    // Swap the demands, so that socket 0 rises while the others still hold their C
    b.setup.level.assign(static_cast<size_t>(count), 0);
    b.setup.level[0] = 7;
    for (int s = 0; s < count; ++s) set_socket_level(b.p(), s, b.setup.level[static_cast<size_t>(s)]);
    bool held = false;
    for (int e = 0; e < 3 && !held; ++e) {
      b.wait_epochs(1, 0);
      held = b.p().wait_until([&]() { return ref.entry(0).held; }, 1200);
    }
    if (!held) ctx.fail("no epoch left socket 0 held below its target");
    const uint64_t epoch_edge = ref.epoch_edge();
    b.p().step(20);
    const uint32_t target = ref.entry(0).target;
    ctx.info("epoch at %llu: socket 0 held at C %u below its target %u", static_cast<unsigned long long>(epoch_edge),
             ref.entry(0).committed, target);

    // Lower P to the sum that the answers will leave, so that no room opens until P is raised again
    uint64_t lowered = ref.entry(0).committed;
    for (int s = 1; s < count; ++s) lowered += std::max(floor_value, ref.entry(s).target);
    if (lowered >= platform || lowered < static_cast<uint64_t>(count) * floor_value)
      ctx.fail("the lowered P %llu is not below P %llu and at least the floors",
               static_cast<unsigned long long>(lowered), static_cast<unsigned long long>(platform));
    b.p().write_platform(lowered);
    ctx.info("P lowered to %llu before the answers", static_cast<unsigned long long>(lowered));
    const bool answered = b.p().wait_until(
        [&]() {
          for (int s = 0; s < count; ++s)
            if (ref.entry(s).unanswered != 0) return false;
          return true;
        },
        3 * kSharePeriod);
    if (!answered) ctx.fail("the grants of the epoch were not answered");

    // Check the held bit, the answers and the table at the lowered P
    const uint32_t before = b.state(0);
    ctx.check((before >> 3) & 1, "SOCK_STATE of socket 0 0x%08x lacks the held bit", before);
    ctx.check(state_unanswered(before) == 0, "SOCK_STATE of socket 0 0x%08x shows unanswered grants", before);
    const uint32_t sum = b.p().read(0, share_reg::kSum);
    const uint32_t held_platform = b.p().read(0, share_reg::kHeldPlatform);
    ctx.check(sum == lowered && held_platform == lowered, "SHARE_SUM %u and SHARE_HELD_P %u, expected %llu each", sum,
              held_platform, static_cast<unsigned long long>(lowered));
    ctx.check(b.coord->compare_registers(true) == 0, "coordinator registers differ before the raise");

    // Raise P in the first cycle of a pass two periods after the epoch
    const uint64_t strobe = epoch_edge + 2 * kSharePeriod;
    if (b.timing.epoch <= 2 || coord_time(b) >= strobe) ctx.fail("the answers came too late for the raise");
    b.p().step(strobe - coord_time(b));
    const uint64_t held_issues = ref.held_issues;
    const uint8_t old_seq = ref.entry(0).newest;
    b.p().write_platform(platform);
    if (!b.p().wait_until([&]() { return ref.held_issues > held_issues; }, 40))
      ctx.fail("no held increase to socket 0 after P was raised");
    const uint64_t issue = coord_time(b);
    const uint8_t issue_seq = ref.entry(0).newest;
    const uint32_t value = ref.entry(0).newest_value;
    ctx.check(issue_seq == ((old_seq + 1) & 0xF), "the held increase took seq %u after %u", issue_seq, old_seq);
    ctx.check(value == target && ref.entry(0).committed == target && !ref.entry(0).held,
              "the held increase carries %u with C %u, expected the target %u in full", value, ref.entry(0).committed,
              target);
    ctx.info("held increase to socket 0 at %llu, %llu cycles into the pass: value %u, seq %u",
             static_cast<unsigned long long>(issue), static_cast<unsigned long long>(issue - strobe), value, issue_seq);

    // Check the retry: same value, next number, one retry time after the loopback counted the grant sent
    const uint64_t retries = ref.retries;
    const uint64_t retry_time = static_cast<uint64_t>(b.timing.retry) * kSharePeriod;
    const bool retried = b.p().wait_until([&]() { return ref.retries > retries; }, retry_time + 200);
    if (!retried) ctx.fail("socket 0 was not retried within %llu cycles of its grant",
                           static_cast<unsigned long long>(retry_time + 200));
    const uint64_t retry = coord_time(b);
    const uint8_t retry_seq = ref.entry(0).newest;
    ctx.check(retry_seq == ((issue_seq + 1) & 0xF), "the retry went out under seq %u, expected %u", retry_seq,
              (issue_seq + 1) & 0xF);
    ctx.check(ref.entry(0).newest_value == value, "the retry carries %u, expected %u", ref.entry(0).newest_value,
              value);
    ctx.check(retry >= issue + 1 + retry_time && retry <= issue + 1 + retry_time + 24,
              "the retry came %llu cycles after the grant, expected %llu to %llu",
              static_cast<unsigned long long>(retry - issue), static_cast<unsigned long long>(1 + retry_time),
              static_cast<unsigned long long>(1 + retry_time + 24));
    const uint32_t during = b.state(0);
    const uint32_t pending = b.p().read(0, share_reg::socket_pending(0));
    ctx.info("retry to socket 0 at %llu, %llu cycles after the grant: seq %u; SOCK_STATE 0x%08x",
             static_cast<unsigned long long>(retry), static_cast<unsigned long long>(retry - issue), retry_seq, during);
    ctx.check(state_seq(during) == retry_seq && state_unanswered(during) == 2 && ((during >> 2) & 1) &&
                  pending == value,
              "after the retry SOCK_STATE 0x%08x and SOCK_PENDING %u, expected seq %u, two unanswered, pending %u",
              during, pending, retry_seq, value);

    // Check that the answer at the end of the pass names the retry and clears the count
    if (!b.p().wait_until([&]() { return ref.entry(0).unanswered == 0; }, kSharePeriod + 2000))
      ctx.fail("the retry to socket 0 was not answered");
    const auto pass_end = std::find_if(watch->changes.begin(), watch->changes.end(),
                                       [&](uint64_t t) { return t > issue + 1; });
    if (pass_end != watch->changes.end()) {
      ctx.info("socket 0's grants changed at %llu, %llu cycles into the pass that answers",
               static_cast<unsigned long long>(*pass_end),
               static_cast<unsigned long long>(*pass_end - (strobe + kSharePeriod)));
      ctx.check(*pass_end > retry, "the pass that answers ended at %llu, before the retry",
                static_cast<unsigned long long>(*pass_end));
    } else {
      ctx.check(false, "socket 0's grants did not change after the held increase");
    }
    const uint32_t after = b.state(0);
    const uint32_t member = b.p().read(0, share_reg::kMember);
    const uint32_t share = b.p().read(0, share_reg::kShare) & kShareMax;
    const uint32_t committed = b.p().read(0, share_reg::socket_c(0));
    ctx.info("answered: SOCK_STATE 0x%08x, SHARE_MEMBER 0x%08x, S %u, C %u", after, member, share, committed);
    ctx.check(state_seq(after) == retry_seq && state_unanswered(after) == 0 && ((after >> 2) & 1) == 0 &&
                  ((after >> 3) & 1) == 0,
              "after the answer SOCK_STATE 0x%08x, expected seq %u, none unanswered, no pending, not held", after,
              retry_seq);
    ctx.check(((member >> 4) & 0xF) == retry_seq && ((member >> 8) & 1), "SHARE_MEMBER 0x%08x does not name seq %u",
              member, retry_seq);
    ctx.check(share == target && committed == target, "socket 0 S %u and C %u, expected the target %u", share,
              committed, target);
    ctx.check(b.coord->compare_registers(true) == 0, "coordinator registers differ after the answer");

    // Check for a second retry, then the fill at P
    b.p().step(2 * kSharePeriod);
    ctx.check(ref.retries == retries + 1 && ref.entry(0).newest == retry_seq,
              "%llu retries and seq %u after the answer, expected one retry and seq %u",
              static_cast<unsigned long long>(ref.retries - retries), ref.entry(0).newest, retry_seq);
    b.wait_epochs(2, 2);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the retry");
    ctx.check(b.coord->compare_registers(true) == 0, "coordinator registers differ at the end");
    ctx.check(ref.entry(0).state == ShareCoordRef::kContact, "socket 0 left contact");
  });
}
