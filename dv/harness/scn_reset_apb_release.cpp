// APB transfers held over reset
#include <string>
#include <vector>

#include "scenario_util.h"

namespace {

using wk::ApbOp;
using wk::ApbResult;
using wk::Context;
using wk::PortSample;

constexpr uint16_t kUnmapped = 0xE000;
constexpr uint32_t kIrqEnableMask = 0x7FF;

struct Response {
  uint64_t cycle = 0;
  int64_t dut_cycle = -1;
  bool rst_n = false;
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
};

// Bus response of every cycle, with the quiet outputs of every cycle after a reset edge
class Recorder {
 public:
  explicit Recorder(Context& ctx) : ctx_(ctx) {
    ctx.after_edge.push_back([this](const PortSample& s) {
      Response r;
      r.cycle = s.cycle;
      r.dut_cycle = ctx_.dut_cycle();
      r.rst_n = s.rst_n;
      r.pready = s.pready;
      r.pslverr = s.pslverr;
      r.prdata = s.prdata;
      if (previous_low_ && (r.pready || r.pslverr || r.prdata != 0)) {
        ctx_.check(false, "cycle %lld after a reset edge: PREADY %d PSLVERR %d PRDATA 0x%08x, expected all low",
                   static_cast<long long>(r.dut_cycle), r.pready, r.pslverr, r.prdata);
      }
      previous_low_ = !s.rst_n;
      responses.push_back(r);
    });
  }

  std::vector<Response> responses;

 private:
  Context& ctx_;
  bool previous_low_ = false;
};

struct Transfer {
  std::string name;
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  bool error = false;   // PSLVERR expected at completion
  uint32_t rdata = 0;   // PRDATA expected at completion
};

struct Pending {
  ApbResult result;
  bool done = false;
};

void push(Context& ctx, const Transfer& t, Pending& pending, bool hold_over_reset) {
  ApbOp op;
  op.write = t.write;
  op.addr = t.addr;
  op.data = t.data;
  op.strb = t.strb;
  op.hold_over_reset = hold_over_reset;
  op.done = [&pending](const ApbResult& r) {
    pending.result = r;
    pending.done = true;
  };
  ctx.apb.push(op);
}

void finish(Context& ctx, const Transfer& t, Pending& pending) {
  ctx.wait_until([&]() { return pending.done; }, 12);
  if (!pending.done) ctx.fail("%s: no completion", t.name.c_str());
  if (pending.result.aborted) ctx.fail("%s: dropped by the master", t.name.c_str());
}

// Every cycle from `from` to the completion is quiet but the completion, which carries the response,
// and the cycle after it is quiet again
void check_cycles(Context& ctx, const Recorder& recorder, size_t from, const Transfer& t,
                  const ApbResult& result) {
  ctx.step(1);
  const uint32_t data = t.write || t.error ? 0 : t.rdata;
  bool completed = false;
  for (size_t i = from; i < recorder.responses.size(); ++i) {
    const Response& r = recorder.responses[i];
    const bool at_completion = r.cycle == result.cycle;
    completed = completed || at_completion;
    const bool pready = at_completion;
    const bool pslverr = at_completion && t.error;
    const uint32_t prdata = at_completion ? data : 0;
    ctx.check(r.pready == pready && r.pslverr == pslverr && r.prdata == prdata,
              "%s, %s cycle %lld: PREADY %d PSLVERR %d PRDATA 0x%08x, expected %d %d 0x%08x", t.name.c_str(),
              r.rst_n ? "DUT" : "reset", static_cast<long long>(r.dut_cycle), r.pready, r.pslverr, r.prdata,
              pready, pslverr, prdata);
  }
  ctx.check(completed, "%s: completion cycle not recorded", t.name.c_str());
}

// Setup phase in a reset cycle, access phase through the rest of reset and over the release
ApbResult setup_in_reset(Context& ctx, Recorder& recorder, const Transfer& t, int before, int after) {
  ctx.info("%s: setup in reset cycle %d, %d more reset cycles", t.name.c_str(), before + 1, after);
  const size_t from = recorder.responses.size();
  Pending pending;
  ctx.hold_reset(true);
  ctx.step(static_cast<uint64_t>(before));
  push(ctx, t, pending, true);
  ctx.step(static_cast<uint64_t>(1 + after));
  ctx.hold_reset(false);
  finish(ctx, t, pending);
  const ApbResult& r = pending.result;
  ctx.check(r.dut_cycle == 2 && !r.in_reset && r.wait_states == 2,
            "%s: completed in DUT cycle %lld with %d wait states after the release, expected cycle 2 with 2",
            t.name.c_str(), static_cast<long long>(r.dut_cycle), r.wait_states);
  check_cycles(ctx, recorder, from, t, r);
  return r;
}

// Setup phase in reset, then reset again in DUT cycle `at` of the held access phase
ApbResult held_then_reset(Context& ctx, Recorder& recorder, const Transfer& t, int at, int reset_cycles) {
  ctx.info("%s: held over the release, reset again for %d cycles from cycle %d", t.name.c_str(), reset_cycles,
           at);
  const size_t from = recorder.responses.size();
  Pending pending;
  ctx.hold_reset(true);
  push(ctx, t, pending, true);
  ctx.step(2);
  ctx.hold_reset(false);
  ctx.step(static_cast<uint64_t>(at));
  const uint64_t first_reset = ctx.cycle();
  ctx.hold_reset(true);
  ctx.step(static_cast<uint64_t>(reset_cycles));
  ctx.hold_reset(false);
  finish(ctx, t, pending);
  const ApbResult& r = pending.result;

  // Due in cycle 2, it completes in the first reset cycle; cut earlier, it waits for the next release
  if (at == 2) {
    ctx.check(r.in_reset && r.cycle == first_reset && r.wait_states == 2,
              "%s: did not complete in the first reset cycle after 2 wait states (%d)", t.name.c_str(),
              r.wait_states);
  } else {
    ctx.check(r.dut_cycle == 2 && !r.in_reset && r.wait_states == 2,
              "%s: completed in DUT cycle %lld with %d wait states after the release, expected cycle 2 with 2",
              t.name.c_str(), static_cast<long long>(r.dut_cycle), r.wait_states);
  }
  check_cycles(ctx, recorder, from, t, r);
  return r;
}

// Read set up in the last cycle before reset, so that reset cuts its wait state
ApbResult wait_cut(Context& ctx, Recorder& recorder, const Transfer& t, int reset_cycles) {
  ctx.info("%s: wait state cut by %d reset cycles", t.name.c_str(), reset_cycles);
  const size_t from = recorder.responses.size();
  Pending pending;
  push(ctx, t, pending, true);
  ctx.step(1);
  if (!ctx.apb.in_access()) ctx.fail("%s: no setup phase", t.name.c_str());
  ctx.hold_reset(true);
  ctx.step(static_cast<uint64_t>(reset_cycles));
  ctx.hold_reset(false);
  finish(ctx, t, pending);
  const ApbResult& r = pending.result;
  ctx.check(r.dut_cycle == 2 && !r.in_reset && r.wait_states == 2 && r.reset_wait_states == reset_cycles,
            "%s: completed in DUT cycle %lld with %d wait states after the release and %d in reset, "
            "expected cycle 2 with 2 and %d",
            t.name.c_str(), static_cast<long long>(r.dut_cycle), r.wait_states, r.reset_wait_states,
            reset_cycles);
  check_cycles(ctx, recorder, from, t, r);
  return r;
}

// Transfer due to complete in the first reset cycle
ApbResult complete_at_assertion(Context& ctx, Recorder& recorder, const Transfer& t, int reset_cycles) {
  ctx.info("%s: due in the first of %d reset cycles", t.name.c_str(), reset_cycles);
  const size_t from = recorder.responses.size();
  Pending pending;
  push(ctx, t, pending, true);
  ctx.step(t.write ? 1 : 2);
  if (!ctx.apb.in_access()) ctx.fail("%s: not in its access phase", t.name.c_str());
  const uint64_t first_reset = ctx.cycle();
  ctx.hold_reset(true);
  ctx.step(1);
  ctx.check(pending.done && !pending.result.aborted && pending.result.in_reset &&
                pending.result.cycle == first_reset,
            "%s: did not complete in the first reset cycle", t.name.c_str());
  ctx.step(static_cast<uint64_t>(reset_cycles - 1));
  ctx.hold_reset(false);
  if (!pending.done) ctx.fail("%s: no completion", t.name.c_str());
  check_cycles(ctx, recorder, from, t, pending.result);
  return pending.result;
}

// Transfer queued in reset, so that its setup phase is in cycle 0
ApbResult setup_in_cycle0(Context& ctx, Recorder& recorder, const Transfer& t, int reset_cycles) {
  ctx.info("%s: setup in cycle 0 after %d reset cycles", t.name.c_str(), reset_cycles);
  const size_t from = recorder.responses.size();
  Pending pending;
  ctx.hold_reset(true);
  ctx.step(static_cast<uint64_t>(reset_cycles));
  push(ctx, t, pending, false);
  ctx.hold_reset(false);
  finish(ctx, t, pending);
  const ApbResult& r = pending.result;
  const int64_t due = t.write ? 1 : 2;
  ctx.check(r.dut_cycle == due && r.wait_states == (t.write ? 0 : 1),
            "%s: completed in DUT cycle %lld with %d wait states, expected cycle %lld", t.name.c_str(),
            static_cast<long long>(r.dut_cycle), r.wait_states, static_cast<long long>(due));
  check_cycles(ctx, recorder, from, t, r);
  return r;
}

}  // namespace

WK_SCENARIO(reset_apb_release, "APB transfers at reset assertion, set up in reset and held over the release",
            20000) {
  using namespace wk;
  Recorder recorder(ctx);
  std::uniform_int_distribution<int> pick(0, 3);
  const int rounds = static_cast<int>(ctx.opt.get_int("rounds", 3));

  for (int round = 0; round < rounds; ++round) {
    ctx.info("round %d", round);

    // Registers away from their reset values before every reset
    const uint32_t esc_time = 1 + static_cast<uint32_t>(ctx.rng() % 0xFFFE);
    const uint32_t enable = 1 + static_cast<uint32_t>(ctx.rng() % (kIrqEnableMask - 1));
    const uint32_t new_enable = enable ^ kIrqEnableMask;
    auto prime = [&]() {
      ctx.write_ok(WK_PCU_DROOP_ESC_TIME, esc_time);
      ctx.write_ok(WK_PCU_IRQ_ENABLE, enable);
    };

    // Reads set up in reset and held over the release
    const std::vector<Transfer> reads = {
        {"held read of ID", false, WK_PCU_ID, 0, 0xF, false, WK_PCU_ID_VALUE},
        {"held read of DROOP_ESC_TIME", false, WK_PCU_DROOP_ESC_TIME, 0, 0xF, false, 0},
        {"held read of TIMESTAMP_LO", false, WK_PCU_TIMESTAMP_LO, 0, 0xF, false, 1},
        {"held unmapped read", false, kUnmapped, 0, 0xF, true, 0},
    };
    for (const Transfer& t : reads) {
      prime();
      setup_in_reset(ctx, recorder, t, pick(ctx.rng) % 3, pick(ctx.rng));
      ctx.expect_read(WK_PCU_DROOP_ESC_TIME, 0, 0xFFFFFFFFu, "after the reset");
    }

    // Writes set up in reset and held over the release
    prime();
    setup_in_reset(ctx, recorder, {"held write of IRQ_ENABLE", true, WK_PCU_IRQ_ENABLE, new_enable, 0xF, false, 0},
                   pick(ctx.rng) % 3, pick(ctx.rng));
    ctx.expect_read(WK_PCU_IRQ_ENABLE, new_enable, 0xFFFFFFFFu, "after the held write");
    prime();
    setup_in_reset(ctx, recorder,
                   {"held write of IRQ_ENABLE with PSTRB 0x3", true, WK_PCU_IRQ_ENABLE, new_enable, 0x3, true, 0},
                   pick(ctx.rng) % 3, pick(ctx.rng));
    ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xFFFFFFFFu, "after the refused held write");

    // A second reset in the held access phase
    prime();
    held_then_reset(ctx, recorder,
                    {"held write of IRQ_ENABLE, reset in cycle 1", true, WK_PCU_IRQ_ENABLE, new_enable, 0xF, false, 0},
                    1, 1 + pick(ctx.rng));
    ctx.expect_read(WK_PCU_IRQ_ENABLE, new_enable, 0xFFFFFFFFu, "after the held write");
    prime();
    held_then_reset(ctx, recorder,
                    {"held write of IRQ_ENABLE, reset in cycle 2", true, WK_PCU_IRQ_ENABLE, new_enable, 0xF, false, 0},
                    2, 1 + pick(ctx.rng));
    ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xFFFFFFFFu, "after a held write completed in a reset cycle");
    held_then_reset(ctx, recorder,
                    {"held read of TIMESTAMP_LO, reset in cycle 2", false, WK_PCU_TIMESTAMP_LO, 0, 0xF, false, 1},
                    2, 1 + pick(ctx.rng));
    held_then_reset(ctx, recorder,
                    {"held read of TIMESTAMP_LO, reset in cycle 1", false, WK_PCU_TIMESTAMP_LO, 0, 0xF, false, 1},
                    1, 1 + pick(ctx.rng));

    // Reads whose wait state reset cuts
    prime();
    wait_cut(ctx, recorder, {"cut read of ID", false, WK_PCU_ID, 0, 0xF, false, WK_PCU_ID_VALUE}, 1 + pick(ctx.rng));
    prime();
    wait_cut(ctx, recorder, {"cut read of DROOP_ESC_TIME", false, WK_PCU_DROOP_ESC_TIME, 0, 0xF, false, 0},
             1 + pick(ctx.rng));
    ctx.expect_read(WK_PCU_DROOP_ESC_TIME, 0, 0xFFFFFFFFu, "after the reset");

    // Transfers due in the first reset cycle
    prime();
    complete_at_assertion(ctx, recorder,
                          {"write of IRQ_ENABLE at assertion", true, WK_PCU_IRQ_ENABLE, new_enable, 0xF, false, 0},
                          1 + pick(ctx.rng));
    ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xFFFFFFFFu, "after a write completed in the first reset cycle");
    prime();
    complete_at_assertion(
        ctx, recorder,
        {"write of IRQ_ENABLE with PSTRB 0x1 at assertion", true, WK_PCU_IRQ_ENABLE, new_enable, 0x1, true, 0},
        1 + pick(ctx.rng));
    ctx.expect_read(WK_PCU_IRQ_ENABLE, 0, 0xFFFFFFFFu, "after a refused write in the first reset cycle");
    prime();
    complete_at_assertion(
        ctx, recorder,
        {"read of DROOP_ESC_TIME at assertion", false, WK_PCU_DROOP_ESC_TIME, 0, 0xF, false, esc_time},
        1 + pick(ctx.rng));
    ctx.expect_read(WK_PCU_DROOP_ESC_TIME, 0, 0xFFFFFFFFu, "after the reset");

    // Setup phase in cycle 0
    setup_in_cycle0(ctx, recorder, {"cycle-0 read of TIMESTAMP_LO", false, WK_PCU_TIMESTAMP_LO, 0, 0xF, false, 1},
                    1 + pick(ctx.rng));
    setup_in_cycle0(ctx, recorder, {"cycle-0 read of ID", false, WK_PCU_ID, 0, 0xF, false, WK_PCU_ID_VALUE},
                    1 + pick(ctx.rng));
    setup_in_cycle0(ctx, recorder,
                    {"cycle-0 write of IRQ_ENABLE", true, WK_PCU_IRQ_ENABLE, new_enable, 0xF, false, 0},
                    1 + pick(ctx.rng));
    ctx.expect_read(WK_PCU_IRQ_ENABLE, new_enable, 0xFFFFFFFFu, "after the cycle-0 write");
  }
}
