// CAP_STATUS budget and binding input of one cycle
#include <map>

#include "core_power.h"
#include "link_frame.h"
#include "scenario_util.h"

namespace {

using namespace wk;

constexpr uint32_t kTripCeiling = 20000;
constexpr uint32_t kEmergency = 5000;
constexpr uint32_t kShareCeiling = 3000;
constexpr uint32_t kFloor = ShareRef::kFloorReset;
constexpr uint32_t kGrantLow = 1500;
constexpr uint32_t kGrantHigh = 4000;
constexpr uint8_t kLongTimeout = 16;
constexpr uint8_t kShortTimeout = 1;
constexpr int kReach = 3;
constexpr size_t kKeptCycles = 512;

// What the reference model holds in one DUT cycle
struct ModelCycle {
  CapBudget budget;
  bool trip = false;
  uint32_t share = 0;
  uint8_t member = 0;
};

uint32_t status_word(const CapBudget& b) {
  return (b.budget & WK_PCU_CAP_STATUS_BUDGET_MASK) |
         ((static_cast<uint32_t>(b.binding) << WK_PCU_CAP_STATUS_BINDING_SHIFT) & WK_PCU_CAP_STATUS_BINDING_MASK);
}

class StatusBench {
 public:
  explicit StatusBench(Context& ctx) : ctx_(ctx) {
    socket_ = static_cast<uint8_t>(ctx.opt.get_int("socket_id", 0));

    // Drive the trip pin and the receive beats planned for each DUT cycle
    ctx.before_edge.push_back([this](PortSample& s) {
      const int64_t driven = ctx_.dut_cycle() + 1;
      s.therm_trip = driven >= pin_from_ && driven < pin_to_;
      const auto beat = beats_.find(driven);
      s.link_rx_valid = beat != beats_.end();
      s.link_rx_sof = s.link_rx_valid && beat->second.first;
      s.link_rx_data = s.link_rx_valid ? beat->second.second : 0;
    });

    // Keep the model's values of the cycle after each edge
    ctx.after_edge.push_back([this](const PortSample&) {
      const int64_t next = ctx_.dut_cycle() + 1;
      if (static_cast<int64_t>(ctx_.model.timestamp()) != next && !ctx_.model.in_reset())
        ctx_.fail("model timestamp %llu after the edge that ends DUT cycle %lld",
                  static_cast<unsigned long long>(ctx_.model.timestamp()), static_cast<long long>(next - 1));
      ModelCycle m;
      m.budget = ctx_.model.cap_budget();
      m.trip = ctx_.model.telem().trip();
      m.share = ctx_.model.share().share();
      m.member = ctx_.model.share().state();
      seen_[next] = m;
      if (seen_.size() > kKeptCycles) seen_.erase(seen_.begin());
      beats_.erase(beats_.begin(), beats_.lower_bound(next));
    });
  }

  uint8_t socket() const { return socket_; }
  int reads() const { return reads_; }
  int differ() const { return differ_; }

  const ModelCycle& at(int64_t cycle) {
    const auto found = seen_.find(cycle);
    if (found == seen_.end()) ctx_.fail("no model values kept for DUT cycle %lld", static_cast<long long>(cycle));
    return found->second;
  }

  void set_pin(int64_t from, int64_t to) {
    pin_from_ = from;
    pin_to_ = to;
  }

  // Read CAP_STATUS with its first access cycle at `first`, against the model's budget of that cycle
  void read_at(int64_t first, const char* what, int offset) {
    while (ctx_.dut_cycle() < first - 2) ctx_.step();
    if (ctx_.dut_cycle() != first - 2 || ctx_.apb.busy())
      ctx_.fail("%s: cannot place a read at DUT cycle %lld", what, static_cast<long long>(first));
    const ApbResult r = ctx_.access(false, WK_PCU_CAP_STATUS);
    const int64_t sampled = r.dut_cycle - 1;
    ctx_.check(sampled == first, "%s: read sampled DUT cycle %lld, meant %lld", what, static_cast<long long>(sampled),
               static_cast<long long>(first));
    const CapBudget want = at(sampled).budget;
    const uint32_t budget = r.rdata & WK_PCU_CAP_STATUS_BUDGET_MASK;
    const uint32_t binding = (r.rdata & WK_PCU_CAP_STATUS_BINDING_MASK) >> WK_PCU_CAP_STATUS_BINDING_SHIFT;
    const bool same = !r.error && budget == want.budget && binding == want.binding;
    ++reads_;
    if (!same) ++differ_;
    ctx_.info("%s, edge %+d: CAP_STATUS 0x%08x in DUT cycle %lld, model 0x%08x (budget %u, binding %u)%s", what,
              offset, r.rdata, static_cast<long long>(sampled), status_word(want), want.budget, want.binding,
              same ? "" : " DIFFERS");
    ctx_.check(same,
               "%s, read sampling DUT cycle %lld (edge %+d): CAP_STATUS 0x%08x (budget %u, binding %u), model "
               "0x%08x (budget %u, binding %u)",
               what, static_cast<long long>(sampled), offset, r.rdata, budget, binding, status_word(want), want.budget,
               want.binding);
  }

  // Send a grant with no gaps, from beat 0 in DUT cycle `start`; returns the first cycle with its S
  int64_t send_grant(int64_t start, uint32_t value, uint8_t timeout) {
    LinkFrame frame;
    frame.type = kFrameGrant;
    frame.src = 0;
    frame.dst = socket_;
    frame.seq = seq_;
    frame.value = value;
    frame.floor_value = kFloor;
    frame.timeout = timeout;
    seq_ = static_cast<uint8_t>(seq_ % 15 + 1);
    const FrameBeats beats = frame.encode();
    for (int b = 0; b < kFrameBeats; ++b) beats_[start + b] = {b == 0, beats[static_cast<size_t>(b)]};

    // Seventh beat in cycle n, taken at the edge that ends n + 1
    return start + kFrameBeats - 1 + 2;
  }

  // The model changes a value at the edge that ends cycle `edge_cycle - 1`, and not in the cycles around it
  template <typename Get>
  void expect_change(int64_t edge_cycle, Get get, const char* what) {
    while (ctx_.dut_cycle() < edge_cycle + 1) ctx_.step();
    const auto before = get(at(edge_cycle - 1));
    const auto after = get(at(edge_cycle));
    ctx_.check(before != after && get(at(edge_cycle - 2)) == before && get(at(edge_cycle + 1)) == after,
               "%s: the model does not change at the edge before DUT cycle %lld, so the reads are misplaced", what,
               static_cast<long long>(edge_cycle));
  }

 private:
  Context& ctx_;
  uint8_t socket_ = 0;
  uint8_t seq_ = 1;
  int64_t pin_from_ = -1;
  int64_t pin_to_ = -1;
  std::map<int64_t, std::pair<bool, uint16_t>> beats_;
  std::map<int64_t, ModelCycle> seen_;
  int reads_ = 0;
  int differ_ = 0;
};

// Set and clear the trip, with one read at each offset from each edge
void trip_reads(Context& ctx, StatusBench& bench) {
  ctx.write_ok(WK_PCU_BUDGET_CEIL, kTripCeiling);
  ctx.write_ok(WK_PCU_CAP_EMERGENCY, kEmergency);
  commit_loop(ctx);
  ctx.wait_strobe();
  ctx.step(4);
  ctx.info("trip: BUDGET_CEIL %u and CAP_EMERGENCY %u applied", kTripCeiling, kEmergency);

  const auto trip_of = [](const ModelCycle& m) { return m.trip; };
  for (int offset = -kReach; offset <= kReach; ++offset) {
    // The trip shows in the third cycle after the pin changes
    const int64_t rise = ctx.dut_cycle() + 8;
    bench.set_pin(rise, rise + 1000000);
    bench.read_at(rise + 3 + offset, "trip set", offset);
    bench.expect_change(rise + 3, trip_of, "trip set");
    ctx.step(6);

    const int64_t fall = ctx.dut_cycle() + 8;
    bench.set_pin(rise, fall);
    bench.read_at(fall + 3 + offset, "trip clear", offset);
    bench.expect_change(fall + 3, trip_of, "trip clear");
    ctx.step(6);
  }
}

// Move S above the local budget and back with grants, then below it by a contact timeout
void share_reads(Context& ctx, StatusBench& bench) {
  ctx.write_ok(WK_PCU_SHARE_CTRL, WK_PCU_SHARE_CTRL_ENABLE);
  ctx.write_ok(WK_PCU_BUDGET_CEIL, kShareCeiling);
  commit_loop(ctx);
  ctx.wait_strobe();
  ctx.step(4);
  ctx.info("share: socket %u enabled, BUDGET_CEIL %u applied, S %u", bench.socket(), kShareCeiling,
           bench.at(ctx.dut_cycle() + 1).share);

  const auto share_of = [](const ModelCycle& m) { return m.share; };
  for (int offset = -kReach; offset <= kReach; ++offset) {
    int64_t taken = bench.send_grant(ctx.dut_cycle() + 8, kGrantHigh, kLongTimeout);
    bench.read_at(taken + offset, "grant above", offset);
    bench.expect_change(taken, share_of, "grant above");
    ctx.step(6);

    taken = bench.send_grant(ctx.dut_cycle() + 8, kGrantLow, kLongTimeout);
    bench.read_at(taken + offset, "grant below", offset);
    bench.expect_change(taken, share_of, "grant below");
    ctx.step(6);
  }

  // Find how far the model's timeout lies from the grant
  const auto member_of = [](const ModelCycle& m) { return m.member; };
  int64_t taken = bench.send_grant(ctx.dut_cycle() + 8, kGrantHigh, kShortTimeout);
  const bool lost = ctx.wait_until([&]() { return ctx.model.share().state() == ShareRef::kLost; },
                                   3 * kShortTimeout * ShareRef::kPeriod);
  if (!lost) ctx.fail("the member did not lose contact after a grant with T %u", kShortTimeout);
  int64_t fall = ctx.dut_cycle() + 1;
  while (bench.at(fall - 1).member == ShareRef::kLost) --fall;
  const int64_t delay = fall - taken;
  ctx.info("timeout: the model's S falls to %u %lld cycles after the grant's first cycle", bench.at(fall).share,
           static_cast<long long>(delay));
  ctx.step(6);

  for (int offset = -kReach; offset <= kReach; ++offset) {
    taken = bench.send_grant(ctx.dut_cycle() + 8, kGrantHigh, kShortTimeout);
    bench.expect_change(taken, share_of, "grant before a timeout");
    bench.read_at(taken + delay + offset, "timeout", offset);
    bench.expect_change(taken + delay, share_of, "timeout");
    bench.expect_change(taken + delay, member_of, "timeout state");
    ctx.step(6);
  }
}

}  // namespace

WK_SCENARIO(cap_status_pair, "CAP_STATUS reads around the edges of the trip and of a share crossing the budget",
            200000) {
  using namespace wk;
  const int64_t id = ctx.opt.get_int("socket_id", 0);
  const int64_t count = ctx.opt.get_int("socket_count", 0);
  if (ctx.opt.get_int("share_strap", 0) == 0 || id < 1 || id >= count || count > kNumSockets)
    ctx.fail("needs a member socket: --opt share_strap=1 --opt socket_count=N --opt socket_id=1 to N - 1");
  StatusBench bench(ctx);

  // Trip with sharing disabled, so that S takes no part
  ctx.write_ok(WK_PCU_SHARE_CTRL, 0);
  trip_reads(ctx, bench);
  share_reads(ctx, bench);

  ctx.info("%d CAP_STATUS reads, %d differ from the model", bench.reads(), bench.differ());
}
