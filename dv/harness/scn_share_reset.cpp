// Sharing at reset and enable edges
#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

constexpr uint32_t kFloorReset = ShareRef::kFloorReset;
constexpr uint32_t kPlatformMask = (1u << 25) - 1;
constexpr uint32_t kBudgetHigh = 200000;

std::vector<int> every_socket(Platform& p) {
  std::vector<int> all;
  for (int s = 0; s < p.count(); ++s) all.push_back(s);
  return all;
}

// First cycle at or after `from` whose timestamp is `phase` modulo the period
int64_t next_phase(int64_t from, int64_t phase) {
  const int64_t period = static_cast<int64_t>(kSharePeriod);
  int64_t at = from - from % period + phase;
  if (at < from) at += period;
  return at;
}

// Complete a write at every listed socket at the edge that ends DUT cycle `when` of socket 0
void write_at_edge(Platform& p, const std::vector<int>& sockets, int64_t when, uint16_t addr, uint32_t data) {
  while (p.socket(0).dut_cycle() < when - 2) p.step();
  if (p.socket(0).dut_cycle() != when - 2)
    p.main().fail("cannot place a write of 0x%04x at DUT cycle %lld", addr, static_cast<long long>(when));
  std::vector<ApbResult> results(sockets.size());
  std::vector<bool> done(sockets.size(), false);
  for (size_t k = 0; k < sockets.size(); ++k) {
    Context& c = p.socket(sockets[k]);
    if (c.apb.busy() || c.dut_cycle() != when - 2)
      p.main().fail("socket %d cannot take a write at DUT cycle %lld", sockets[k], static_cast<long long>(when));
    ApbOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    op.done = [&results, &done, k](const ApbResult& r) {
      results[k] = r;
      done[k] = true;
    };
    c.apb.push(op);
  }
  for (int guard = 0; std::find(done.begin(), done.end(), false) != done.end(); ++guard) {
    if (guard > 20) p.main().fail("the write of 0x%04x meant for DUT cycle %lld did not complete", addr,
                                  static_cast<long long>(when));
    p.step();
  }
  for (size_t k = 0; k < sockets.size(); ++k) {
    if (results[k].error || results[k].dut_cycle != when)
      p.main().fail("socket %d: write of 0x%04x meant for the edge of DUT cycle %lld completed in %lld%s", sockets[k],
                    addr, static_cast<long long>(when), static_cast<long long>(results[k].dut_cycle),
                    results[k].error ? " with PSLVERR" : "");
  }
}

// Reads of one register at socket 0, back to back from the first that samples DUT cycle `from`, until `stop`
// holds for a value or `reads` are done; each with the DUT cycle it sampled
struct TimedRead {
  uint32_t value = 0;
  int64_t cycle = 0;
};

std::vector<TimedRead> read_run(Platform& p, uint16_t addr, int64_t from, int reads,
                                const std::function<bool(uint32_t)>& stop) {
  while (p.socket(0).dut_cycle() < from - 2) p.step();
  if (p.socket(0).dut_cycle() != from - 2 || p.socket(0).apb.busy())
    p.main().fail("cannot place a read of 0x%04x at DUT cycle %lld", addr, static_cast<long long>(from));
  std::vector<TimedRead> out;
  bool done = false;
  bool stopped = false;
  std::function<void()> next;
  next = [&]() {
    ApbOp op;
    op.addr = addr;
    op.done = [&](const ApbResult& r) {
      // A read samples the cycle before the one in which it completes
      out.push_back({r.rdata, r.dut_cycle - 1});
      done = true;
      if (r.error) p.main().fail("read of 0x%04x returned PSLVERR", addr);
      if (stop(r.rdata)) stopped = true;
    };
    p.socket(0).apb.push(op);
  };
  for (int k = 0; k < reads && !stopped; ++k) {
    done = false;
    next();
    while (!done) p.step();
  }
  return out;
}

// Step every socket until socket 0 has sampled DUT cycle `when`
void step_to_cycle(Platform& p, int64_t when) {
  while (p.socket(0).dut_cycle() < when) p.step();
}

// Read at one socket against an expected value; returns 1 when it differs
int expect(Platform& p, int s, uint16_t addr, uint32_t mask, uint32_t want, const char* name, const char* when) {
  const uint32_t got = p.read(s, addr) & mask;
  if (got == want) return 0;
  p.main().check(false, "%s: socket %d %s reads %u, the specification gives %u", when, s, name, got, want);
  return 1;
}

// Coordinator and members in the start state with the settings' reset values, inside the start quiet time
int expect_start_state(Platform& p, const char* when, bool targets) {
  const int count = p.count();
  const uint32_t total = static_cast<uint32_t>(count) * kFloorReset;
  int differ = 0;
  differ += expect(p, 0, share_reg::kSum, kPlatformMask, total, "SHARE_SUM", when);
  differ += expect(p, 0, share_reg::kHeldPlatform, kPlatformMask, total, "SHARE_HELD_P", when);
  differ += expect(p, 0, share_reg::kPlatform, kPlatformMask, total, "SHARE_PLATFORM", when);
  differ += expect(p, 0, share_reg::kCoord, 1, 1, "SHARE_COORD start quiet time", when);
  for (int s = 0; s < kNumSockets; ++s) {
    const uint32_t floor = s < count ? kFloorReset : 0;
    char name[40];
    std::snprintf(name, sizeof name, "SOCK_C(%d)", s);
    differ += expect(p, 0, share_reg::socket_c(s), kShareMax, floor, name, when);
    std::snprintf(name, sizeof name, "SOCK_PENDING(%d)", s);
    differ += expect(p, 0, share_reg::socket_pending(s), kShareMax, 0, name, when);
    // State, pending, held, newest number and unanswered count; no grant goes out in the start quiet time
    std::snprintf(name, sizeof name, "SOCK_STATE(%d)[11:0]", s);
    differ += expect(p, 0, share_reg::socket_state(s), 0xFFF, 0, name, when);
    if (targets) {
      std::snprintf(name, sizeof name, "SOCK_TARGET(%d)", s);
      differ += expect(p, 0, share_reg::socket_target(s), kShareMax, 0, name, when);
    }
  }
  for (int s = 0; s < count; ++s) {
    differ += expect(p, s, share_reg::kCtrl, 1, 1, "SHARE_CTRL.ENABLE", when);
    differ += expect(p, s, share_reg::kFloor, kShareMax, kFloorReset, "SHARE_FLOOR", when);
    differ += expect(p, s, share_reg::kShare, kShareMax, kFloorReset, "SHARE_S", when);
  }
  return differ;
}

// VF table, ceiling and levels again after a reset, leaving the sharing settings at their reset values
void bring_up_after_reset(Platform& p, int level) {
  share_bring_up(p, level, kBudgetHigh);
}

// Start state at the first reads after a reset, and again at each of the next epochs once the levels are back
void expect_start_epochs(Context& log, Platform& p, ShareCoordCheck& coord, const char* first, int epochs) {
  int differ = expect_start_state(p, first, true);
  differ += coord.compare_registers(true);
  log.info("first reads after the reset: %d registers differ", differ);

  // Check each epoch more than 1,000 cycles after its strobe edge, once the targets are registered
  bring_up_after_reset(p, kNumLevels - 1);
  p.step(2000);
  for (int e = 1; e <= epochs; ++e) {
    p.step(8 * kSharePeriod);
    char when[60];
    std::snprintf(when, sizeof when, "epoch %d after the reset", e);
    differ = expect_start_state(p, when, false);
    differ += coord.compare_registers(true);
    log.info("%s: %d registers differ", when, differ);
  }
}

// Verdicts of a context that stood in for socket 0, folded into the scenario's own
void fold(Context& into, Context& from) {
  for (const std::string& text : from.failures()) into.check(false, "%s", text.c_str());
  for (const std::string& text : from.checks.messages) into.check(false, "socket 0 invariant: %s", text.c_str());
  const auto& messages = from.model.messages();
  if (from.model.errors() != 0)
    into.check(false, "socket 0 reference model: %d errors, first: %s", from.model.errors(),
               messages.empty() ? "(none recorded)" : messages.front().c_str());
  for (size_t i = 1; i < messages.size() && i < 5; ++i) std::printf("  socket 0 model: %s\n", messages[i].c_str());
}

// Settings written away from their reset values, sharing run, then one reset edge at every socket
void reset_after_settings(Context& ctx) {
  const auto settings = [](ShareBench& b) {
    const int count = b.p().count();
    b.floors.assign(static_cast<size_t>(count), 2 * kFloorReset);
    b.setup.platform = 2500ull * static_cast<uint64_t>(count);
  };
  run_share_bench(ctx, kNumSockets, share_short_timing(), settings, [&](ShareBench& b) {
    Platform& p = b.p();
    const int count = p.count();
    b.wait_epochs(2, 1);
    ctx.info("before the reset: SHARE_SUM %u, SHARE_HELD_P %u, SOCK_C(0) %u, S at socket 0 %u",
             p.read(0, share_reg::kSum), p.read(0, share_reg::kHeldPlatform), p.read(0, share_reg::socket_c(0)),
             p.read(0, share_reg::kShare));
    b.coord->compare_registers(true);

    // Drain the link, so that no grant from before the reset reaches a member after it
    for (int s = 1; s < count; ++s) p.fabric.cut(s, true, true);
    p.wait_until(
        [&]() {
          for (int s = 0; s < count; ++s)
            if (p.fabric.in_flight(s) != 0) return false;
          return true;
        },
        2 * kSharePeriod);

    // Pull reset low for exactly one edge at every socket
    ctx.info("i_rst_n low for one edge at every socket");
    for (int s = 0; s < count; ++s) p.hold_reset(s, true);
    p.step(1);
    for (int s = 0; s < count; ++s) p.hold_reset(s, false);
    for (int s = 1; s < count; ++s) p.fabric.cut(s, false, false);

    // Every S is F from cycle 0, so the grants stay within the reset value of P from there
    p.check.platform = static_cast<uint64_t>(count) * kFloorReset;
    p.check.lowering = false;

    expect_start_epochs(ctx, p, *b.coord, "first reads after the reset", 3);
  });
}

// Fresh blocks in the random initial state, whose first reset is one edge long
void reset_from_random_state(Context& ctx) {
  Options options = ctx.opt;
  options.seed = ctx.opt.seed * 16 + 15;
  options.progress = 0;
  auto fresh = std::make_unique<Context>(options, ctx.cycle_limit());
  {
    SocketStraps straps;
    straps.count = static_cast<int>(ctx.opt.get_int("sockets", kNumSockets));
    Platform p(*fresh, straps);
    ShareCoordCheck coord(p);
    try {
      fresh->info("%d fresh sockets from the random initial state, i_rst_n low for one edge", p.count());
      p.reset(1);
      expect_start_epochs(*fresh, p, coord, "first reads after the only reset edge", 2);
    } catch (const Abort&) {
      coord.finish();
      p.finish();
      fold(ctx, *fresh);
      ctx.dut.make_current();
      throw;
    }
    coord.finish();
    p.finish();
  }
  fold(ctx, *fresh);
  fresh.reset();
  ctx.dut.make_current();
}

}  // namespace

// A reset held for one edge restarts the member and the coordinator with the settings' reset values
WK_SCENARIO(share_reset_one_edge, "one reset edge leaves the table, held P and S at the settings' reset values",
            4000000) {
  const std::string part = ctx.opt.get("part", "settings");
  if (part == "settings") {
    reset_after_settings(ctx);
  } else if (part == "random") {
    reset_from_random_state(ctx);
  } else {
    ctx.fail("unknown part %s (settings or random)", part.c_str());
  }
}

// The pass that starts in the first cycle after the edge that sets ENABLE takes S as its budget
WK_SCENARIO(share_enable_first_pass, "a pass in the first cycle after ENABLE is set takes the lower of its budget and S",
            400000) {
  SocketStraps straps;
  straps.count = static_cast<int>(ctx.opt.get_int("sockets", 2));
  Platform p(ctx, straps);
  try {
    p.reset();
    share_bring_up(p, kNumLevels - 1, kFloorReset);
    p.step(2 * kSharePeriod);

    // Disabled with the ceiling at F, the platform's consent; then the ceiling raised at the enabling edge
    ctx.info("sharing disabled at every socket with BUDGET_CEIL at F");
    for (int s = 0; s < p.count(); ++s) p.write_ok(s, share_reg::kCtrl, 0);
    const int64_t strobe = next_phase(p.socket(0).dut_cycle() + 400, kSharePeriod - 1);
    for (int s = 0; s < p.count(); ++s) {
      p.write_ok(s, WK_PCU_BUDGET_CEIL, kBudgetHigh);
      p.write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
    }
    ctx.info("ENABLE set at the strobe edge of DUT cycle %lld, ceiling %u applied there", static_cast<long long>(strobe),
             kBudgetHigh);
    write_at_edge(p, every_socket(p), strobe, share_reg::kCtrl, 1);

    // The pass that starts in the next cycle ends within 1,000 cycles
    step_to_cycle(p, strobe + 1100);
    for (int s = 0; s < p.count(); ++s) {
      const uint32_t budget = p.read(s, WK_PCU_BUDGET) & WK_PCU_BUDGET_MASK;
      const uint32_t sum = p.read(s, WK_PCU_GRANT_SUM) & WK_PCU_BUDGET_MASK;
      const uint32_t status = p.read(s, WK_PCU_CAP_STATUS);
      uint64_t port_sum = 0;
      for (int c = 0; c < kNumCores; ++c) port_sum += p.socket(s).last().core_grant[static_cast<size_t>(c)];
      ctx.info("socket %d: ALLOC_BUDGET %u, GRANT_SUM %u, grants at the port %llu, CAP_STATUS budget %u binding %u", s,
               budget, sum, static_cast<unsigned long long>(port_sum), status & WK_PCU_CAP_STATUS_BUDGET_MASK,
               (status & WK_PCU_CAP_STATUS_BINDING_MASK) >> WK_PCU_CAP_STATUS_BINDING_SHIFT);
      ctx.check(budget == kFloorReset, "socket %d: the pass after the enabling edge took budget %u, expected S = F = %u",
                s, budget, kFloorReset);
      ctx.check(sum <= kFloorReset, "socket %d: GRANT_SUM %u above S = %u", s, sum, kFloorReset);
      ctx.check(port_sum <= kFloorReset, "socket %d: grants at o_core_grant sum to %llu, above S = %u", s,
                static_cast<unsigned long long>(port_sum), kFloorReset);
      ctx.check((status & WK_PCU_CAP_STATUS_BUDGET_MASK) == kFloorReset &&
                    (status & WK_PCU_CAP_STATUS_BINDING_MASK) >> WK_PCU_CAP_STATUS_BINDING_SHIFT == 5,
                "socket %d: CAP_STATUS 0x%08x, expected budget %u with binding input 5", s, status, kFloorReset);
    }
    p.step(2 * kSharePeriod);
  } catch (const Abort&) {
    p.finish();
    ctx.hold_reset(true);
    throw;
  }
  p.finish();
  ctx.hold_reset(true);
}

// A strobe in the first enabled cycle counts for the member and the coordinator alike
WK_SCENARIO(share_enable_epoch_step, "a strobe in the first cycle after ENABLE is set counts for member and coordinator",
            800000) {
  SocketStraps straps;
  straps.count = static_cast<int>(ctx.opt.get_int("sockets", 2));
  Platform p(ctx, straps);
  ShareCoordCheck coord(p);
  try {
    const uint32_t epoch = 2;
    p.reset();
    share_bring_up(p, 2, kFloorReset);
    p.step(kSharePeriod);
    for (int s = 0; s < p.count(); ++s) p.write_ok(s, share_reg::kCtrl, 0);
    for (int s = 0; s < p.count(); ++s) p.write_ok(s, share_reg::kEpoch, epoch);

    // The start edge ends the cycle before a strobe cycle
    const int64_t start = next_phase(p.socket(0).dut_cycle() + 400, kSharePeriod - 2);
    ctx.info("ENABLE set at every socket at the edge of DUT cycle %lld, SHARE_EPOCH %u", static_cast<long long>(start),
             epoch);
    write_at_edge(p, every_socket(p), start, share_reg::kCtrl, 1);

    // The k-th strobe edge after the start ends cycle start + 1 + (k - 1) periods
    for (uint32_t j = 1; j <= 3; ++j) {
      const int64_t edge = start + 1 + static_cast<int64_t>((epoch * j - 1) * kSharePeriod);
      char when[80];
      step_to_cycle(p, edge - 60);
      std::snprintf(when, sizeof when, "before the strobe edge of epoch %u", j);
      expect(p, 0, share_reg::kCoord, 0xFFFF0000u, (j - 1) << 16, "SHARE_COORD.SHARE_EPOCHS", when);
      for (int s = 1; s < p.count(); ++s) expect(p, s, share_reg::kTxFrames, 0xFFFF, j - 1, "SHARE_TX_FRAMES", when);
      if (j == 1) expect(p, 0, share_reg::socket_state(0), 1u << 25, 0, "SOCK_STATE(0) report seen", when);

      // Targets are registered and the count taken within 1,000 cycles; reports cross the link within 400
      step_to_cycle(p, edge + 1100);
      std::snprintf(when, sizeof when, "1,100 cycles after the strobe edge of epoch %u", j);
      const uint32_t epochs = p.read(0, share_reg::kCoord) >> 16;
      ctx.check(epochs == j, "%s: SHARE_EPOCHS reads %u, the specification gives %u", when, epochs, j);
      ctx.check(coord.ref.epochs() == j, "%s: the coordinator reference counts %llu epochs, expected %u", when,
                static_cast<unsigned long long>(coord.ref.epochs()), j);
      for (int s = 1; s < p.count(); ++s) expect(p, s, share_reg::kTxFrames, 0xFFFF, j, "SHARE_TX_FRAMES", when);
      for (int s = 0; s < p.count(); ++s) {
        char name[40];
        std::snprintf(name, sizeof name, "SOCK_STATE(%d) report seen", s);
        expect(p, 0, share_reg::socket_state(s), 1u << 25, 1u << 25, name, when);
      }
      ctx.info("epoch %u: SHARE_EPOCHS %u, member reports at the strobe edge of cycle %lld", j, epochs,
               static_cast<long long>(edge));
    }
  } catch (const Abort&) {
    coord.finish();
    p.finish();
    ctx.hold_reset(true);
    throw;
  }
  coord.finish();
  p.finish();
  ctx.hold_reset(true);
}

// A held increase due at the edge that registers the next targets leaves the held bit clear
WK_SCENARIO(share_held_at_register, "a held increase due at the edge that registers new targets leaves the held bit clear",
            3000000) {
  // Set the demands and P so that the last socket's raise is held
  const auto demands = [&](ShareBench& b) {
    const int count = b.p().count();
    if (count < 3) ctx.fail("needs at least three sockets, so that the held socket's own issue comes late in the walk");

    // Every demand within reach except those of socket 0 and the held socket, which share the excess
    for (int s = 0; s < count; ++s) b.setup.level[static_cast<size_t>(s)] = 0;
    b.setup.level[0] = kNumLevels / 2;
    b.setup.level[static_cast<size_t>(count - 1)] = kNumLevels - 1;
    // P leaves 10,400 of excess to those two, short of their wants after the swap, so no other target moves
    b.setup.platform = static_cast<uint64_t>(count) * kFloorReset + 600ull * static_cast<uint64_t>(count - 2) + 10400;
  };
  run_share_bench(ctx, kNumSockets, share_short_timing(), demands, [&](ShareBench& b) {
    Platform& p = b.p();
    const ShareCoordRef& ref = b.coord->ref;
    const int count = p.count();
    const int held_socket = count - 1;
    const int64_t epoch_cycles = static_cast<int64_t>(b.timing.epoch * kSharePeriod);
    b.wait_epochs(1, 1);
    uint64_t platform = b.setup.platform;

    // Time from the epoch's strobe edge to the edge that registers its targets, from three runs of reads at
    // three phases, each after a step of P that moves the held socket's target
    int64_t low = 0, high = 1000;
    for (int m = 0; m < 3; ++m) {
      platform += 64;
      p.write_platform(platform);
      const int64_t strobe = static_cast<int64_t>(ref.epoch_edge()) + epoch_cycles;
      step_to_cycle(p, strobe - 40);
      const uint32_t before = p.read(0, share_reg::socket_target(held_socket));
      const std::vector<TimedRead> run = read_run(p, share_reg::socket_target(held_socket), strobe + 1 + m, 400,
                                                  [&](uint32_t v) { return v != before; });
      if (run.empty() || run.back().value == before) ctx.fail("SOCK_TARGET(%d) did not change after a step of P", held_socket);
      const int64_t seen = run.back().cycle - strobe;
      if (run.size() > 1) low = std::max(low, seen - 3);
      high = std::min(high, seen - 1);
      ctx.info("targets seen at %lld cycles after the strobe edge: registered %lld to %lld cycles after it",
               static_cast<long long>(seen), static_cast<long long>(seen - 3), static_cast<long long>(seen - 1));
    }
    if (low != high) ctx.fail("the registering edge is not one fixed time after the strobe (%lld to %lld)",
                              static_cast<long long>(low), static_cast<long long>(high));
    const int64_t latency = low;
    ctx.info("targets registered at the edge %lld cycles after the strobe edge", static_cast<long long>(latency));

    // Socket 0's demand falls, so its excess goes to the held socket alone, whose raise finds no room until
    // socket 0 answers its decrease
    set_bench_level(b, 0, 0);
    const ShareCoordRef::Entry& entry = ref.entry(held_socket);
    int64_t swap_strobe = -1;
    for (int e = 0; e < 4 && swap_strobe < 0; ++e) {
      const uint64_t seen = ref.epochs();
      p.wait_until([&]() { return ref.epochs() > seen; }, 2 * static_cast<uint64_t>(epoch_cycles));
      step_to_cycle(p, static_cast<int64_t>(ref.epoch_edge()) + latency + 300);
      if (entry.held) swap_strobe = static_cast<int64_t>(ref.epoch_edge());
    }
    if (swap_strobe < 0) ctx.fail("the raise of socket %d was never held back (C %u, target %u)", held_socket,
                                  entry.committed, entry.target);
    for (int s = 0; s < held_socket; ++s)
      if (ref.entry(s).held) ctx.fail("socket %d is held as well, so the held issue may go to it first", s);

    // P lowered to the sum of C once this epoch's grants are answered, so the held bit stays set without room
    uint64_t lowered = 0;
    for (int s = 0; s < count; ++s) lowered += ref.entry(s).newest_value;
    ctx.info("socket %d held at C %u below its target %u; P lowered to %llu", held_socket, entry.committed,
             entry.target, static_cast<unsigned long long>(lowered));
    p.write_platform(lowered);
    const uint32_t old_target = entry.target;

    // Room of 16 appears in the cycle that the registering edge of the next epoch ends
    const int64_t next_strobe = swap_strobe + epoch_cycles;
    const int64_t registering = next_strobe + latency;
    step_to_cycle(p, next_strobe - 100);
    bool ready = entry.held && entry.unanswered == 0 && ref.sum() == lowered;
    for (int s = 0; s < count; ++s) ready = ready && ref.entry(s).unanswered == 0;
    if (!ready) ctx.fail("the held case was not reached: held %d, unanswered %u, sum of C %llu against P %llu",
                         entry.held ? 1 : 0, entry.unanswered, static_cast<unsigned long long>(ref.sum()),
                         static_cast<unsigned long long>(lowered));
    const uint32_t room = 16;
    if (entry.committed + room >= old_target) ctx.fail("the held socket is too close to its target for the case");

    // Issues to the held socket as the reference sees them, edge by edge
    int64_t held_issue_at = -1, walk_issue_at = -1;
    uint8_t newest = entry.newest;
    uint64_t held_issues = ref.held_issues;
    p.after_edge.push_back([&]() {
      const int64_t now = p.socket(0).dut_cycle();
      if (ref.entry(held_socket).newest == newest) return;
      newest = ref.entry(held_socket).newest;
      if (ref.held_issues != held_issues && held_issue_at < 0 && walk_issue_at < 0) {
        held_issue_at = now;
      } else if (walk_issue_at < 0 && now >= registering) {
        walk_issue_at = now;
      }
      held_issues = ref.held_issues;
    });

    write_at_edge(p, {0}, registering - 1, share_reg::kPlatform, static_cast<uint32_t>(lowered + room));
    p.check.platform = lowered + room;
    const std::vector<TimedRead> target_read =
        read_run(p, share_reg::socket_target(held_socket), registering + 1, 1, [](uint32_t) { return true; });
    const std::vector<TimedRead> state_reads =
        read_run(p, share_reg::socket_state(held_socket), registering + 4, 3, [](uint32_t) { return false; });
    p.wait_until([&]() { return walk_issue_at >= 0; }, 2000);
    p.after_edge.pop_back();

    ctx.info("registering edge at %lld: held issue to socket %d at %lld, its walk issue at %lld, SOCK_TARGET %u (was %u)",
             static_cast<long long>(registering), held_socket, static_cast<long long>(held_issue_at),
             static_cast<long long>(walk_issue_at), target_read.front().value, old_target);
    if (held_issue_at != registering)
      ctx.info("no held issue at the registering edge: the design defers it, or the edge was not met");
    ctx.check(walk_issue_at > registering, "socket %d had no issue of the epoch's walk after the registering edge",
              held_socket);
    for (const TimedRead& r : state_reads) {
      if (walk_issue_at >= 0 && r.cycle > walk_issue_at) continue;
      ctx.info("SOCK_STATE(%d) in cycle %lld: 0x%08x", held_socket, static_cast<long long>(r.cycle), r.value);
      ctx.check((r.value & 8) == 0,
                "SOCK_STATE(%d) in cycle %lld, after the registering edge and before its walk issue, has the held bit "
                "set (0x%08x); the held bit clears at that edge",
                held_socket, static_cast<long long>(r.cycle), r.value);
    }

    // Back to the full P and every share settled
    p.write_platform(b.setup.platform);
    b.wait_epochs(2, 1);
    b.coord->compare_registers(true);
    p.settle_platform();
  });
}
