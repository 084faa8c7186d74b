// Shared steps of the sharing scenarios
#pragma once

#include <cstdint>

#include "share_corner_util.h"

namespace wk {

// Short epoch, timeout, retry and loss times, in control periods
inline ShareTiming share_short_timing() {
  ShareTiming t;
  t.epoch = 4;
  t.timeout = 6;
  t.retry = 4;
  t.loss = 6;
  return t;
}

// Retry well inside the epoch, so that a retry comes before the next epoch's grant; the timeout outlasts the epoch
inline ShareTiming share_retry_timing() {
  ShareTiming t = share_short_timing();
  t.epoch = 8;
  t.timeout = 12;
  t.loss = 7;
  return t;
}

// Run a body that starts the bench itself, which is finished on every way out so that its verdicts reach the context
template <typename Body>
void with_share_bench(Context& ctx, int default_sockets, const ShareTiming& timing, Body body) {
  ShareBench bench(ctx, default_sockets, timing);
  try {
    body(bench);
  } catch (const Abort&) {
    bench.finish();
    throw;
  }
  bench.finish();
}

// Run a body on a started bench
template <typename Prepare, typename Body>
void run_share_bench(Context& ctx, int default_sockets, const ShareTiming& timing, Prepare prepare, Body body) {
  with_share_bench(ctx, default_sockets, timing, [&](ShareBench& bench) {
    prepare(bench);
    if (!bench.start()) ctx.fail("not every socket reached contact");
    body(bench);
  });
}

template <typename Body>
void run_share_bench(Context& ctx, int default_sockets, const ShareTiming& timing, Body body) {
  run_share_bench(ctx, default_sockets, timing, [](ShareBench&) {}, body);
}

// Fields of a socket's SOCK_STATE as socket 0 reads it
struct SockState {
  uint32_t word = 0;

  uint8_t contact() const { return static_cast<uint8_t>(word & WK_PCU_SOCK_STATE_CONTACT_MASK); }
  bool pending() const { return (word & WK_PCU_SOCK_STATE_PENDING) != 0; }
  uint8_t newest() const { return field(WK_PCU_SOCK_STATE_SEQ_MASK, WK_PCU_SOCK_STATE_SEQ_SHIFT); }
  uint8_t unanswered() const { return field(WK_PCU_SOCK_STATE_UNANSWERED_MASK, WK_PCU_SOCK_STATE_UNANSWERED_SHIFT); }
  uint8_t report_seq() const { return field(WK_PCU_SOCK_STATE_REPORT_SEQ_MASK, WK_PCU_SOCK_STATE_REPORT_SEQ_SHIFT); }
  bool report_ack() const { return (word & WK_PCU_SOCK_STATE_REPORT_ACK) != 0; }
  bool seen() const { return (word & WK_PCU_SOCK_STATE_REPORT_SEEN) != 0; }
  bool mismatch() const { return (word & WK_PCU_SOCK_STATE_MISMATCH) != 0; }

 private:
  uint8_t field(uint32_t mask, uint32_t shift) const { return static_cast<uint8_t>((word & mask) >> shift); }
};

inline SockState read_sock_state(ShareBench& b, int s) { return SockState{b.state(s)}; }

// Keep the reference's demand and the socket's own in step
inline void set_bench_level(ShareBench& b, int s, int level) {
  b.setup.level[static_cast<size_t>(s)] = level;
  set_socket_level(b.p(), s, level);
}

inline bool all_contact(ShareBench& b) {
  for (int s = 0; s < b.p().count(); ++s)
    if (b.coord->ref.entry(s).state != ShareCoordRef::kContact) return false;
  return true;
}

// Wait for socket s to reach a state of the coordinator reference
inline bool wait_coord_state(ShareBench& b, int s, uint8_t state, uint64_t max_cycles) {
  return b.p().wait_until([&]() { return b.coord->ref.entry(s).state == state; }, max_cycles);
}

// Wait for the member of socket s to reach a state of its own model
inline bool wait_member_state(ShareBench& b, int s, uint8_t state, uint64_t max_cycles) {
  return b.p().wait_until([&]() { return b.p().socket(s).model.share().state() == state; }, max_cycles);
}

// Wait for the member of socket s to take its next grant, as its own model sees it; `at` gets its DUT cycle
inline bool wait_member_grant(ShareBench& b, int s, uint64_t max_cycles, uint64_t* at = nullptr) {
  const uint64_t taken = b.p().socket(s).model.share().grants_taken();
  const bool ok =
      b.p().wait_until([&]() { return b.p().socket(s).model.share().grants_taken() != taken; }, max_cycles);
  if (at) *at = static_cast<uint64_t>(b.p().socket(s).dut_cycle());
  return ok;
}

// Socket s back in contact within three epochs and `slack` periods, then two epochs on, every S against the fill
inline void expect_return(Context& ctx, ShareBench& b, int s, uint64_t slack, bool registers) {
  ctx.check(b.wait_contact(s, (3 * b.timing.epoch + slack) * kSharePeriod), "socket %d did not return", s);
  b.wait_epochs(2, 2);
  if (registers) b.coord->compare_registers(true);
  ctx.check(b.compare_shares(true) == 0, "shares not at the reference");
}

}  // namespace wk
