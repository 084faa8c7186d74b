// Coordinator start quiet time edges
#include <string>
#include <vector>

#include "scn_share_coord_edges.h"

namespace {

using namespace wk;

constexpr int64_t kStartQuiet = (63 + 3) * static_cast<int64_t>(kSharePeriod);
constexpr uint32_t kFloor = 1000;

// First epoch strobe edge after `edge` for a start edge at `start`, counting strobes after the start edge
int64_t epoch_strobe_after(int64_t start, int64_t edge, uint32_t epoch) {
  const int64_t period = static_cast<int64_t>(kSharePeriod);
  int64_t strobe = (start + 1) / period * period + (period - 1);
  if (strobe <= start) strobe += period;
  int64_t count = 1;
  while (strobe <= edge || count % epoch != 0) {
    strobe += period;
    ++count;
  }
  return strobe;
}

}  // namespace

// The start quiet time ends (63 + 3) periods after the start edge, and every socket is reclaimed one per cycle in
// socket order; the start edge is the last reset edge or the edge of an ENABLE write
WK_SCENARIO(share_coord_edges_start, "the reclaims that end the start quiet time, one a cycle in socket order, "
                                     "after a reset or an ENABLE write, and the first probes at the next epoch",
            1600000) {
  const int offset = edge_offset(ctx);
  const std::string start = ctx.opt.get("start", "reset");
  if (start != "reset" && start != "enable") ctx.fail("--opt start=%s: expected reset or enable", start.c_str());
  with_share_bench(ctx, 4, ShareTiming(), [&](ShareBench& b) {
    Platform& p = b.p();
    EdgeWatch w(b);
    const int count = p.count();
    p.fabric.set_latency(b.setup.latency_min, b.setup.latency_max);

    // Reset with the strap high, which ends in a start edge, then bring every socket up
    p.reset();
    share_bring_up(p, 0, b.setup.ceiling);
    for (int s = 0; s < count; ++s) set_socket_level(p, s, b.setup.level[static_cast<size_t>(s)]);
    int64_t start_edge = -1;
    if (start == "enable") {
      p.write_ok(0, share_reg::kCtrl, 0);
      p.step(100);
      const ApbResult result = p.access(0, true, share_reg::kCtrl, 1);
      ctx.check(!result.error, "the write that sets ENABLE returned PSLVERR");
      start_edge = result.dut_cycle;
    }
    const uint32_t epoch = p.read(0, share_reg::kEpoch) & 0xFF;
    const int64_t end = start_edge + kStartQuiet;
    ctx.info("%d sockets, start edge at %lld (%s): socket 0 is reclaimed at edge %lld, socket %d at %lld; reads at "
             "%d cycles from each edge",
             count, static_cast<long long>(start_edge), start.c_str(), static_cast<long long>(end), count - 1,
             static_cast<long long>(end + count - 1), offset);
    const uint32_t coord = p.read(0, share_reg::kCoord);
    ctx.check((coord & 1) != 0, "SHARE_COORD 0x%08x does not show the start quiet time", coord);
    w.drain_log();

    // Read socket 0's state at its reclaim edge and SHARE_COORD at the last socket's
    if (count < 4) ctx.fail("the reads need four sockets or more, %d given", count);
    w.step_to(end - 100);
    EdgeRead* first = w.schedule(0, share_reg::socket_state(0), end + offset, "SOCK_STATE of socket 0");
    EdgeRead* last = w.schedule(0, share_reg::kCoord, end + count - 1 + offset, "SHARE_COORD at the last reclaim");
    w.finish_read(first);
    w.finish_read(last);
    expect_edge_read(ctx, *first, offset, WK_PCU_SOCK_STATE_CONTACT_MASK, ShareCoordRef::kStart, ShareCoordRef::kOut);
    expect_edge_read(ctx, *last, offset, 1, 1, 0);

    // Each socket's reclaim event, loaded one edge after its own reclaim
    w.step_to(end + 60);
    const std::vector<LogEntry> entries = w.drain_log();
    for (int s = 0; s < count; ++s)
      expect_event_time(ctx, entries, ShareRef::kSocketReclaimed, s, end + s + 1, "SOCKET_RECLAIMED");
    for (const LogEntry& e : entries) {
      if (e.type == ShareRef::kEventType) continue;
      ctx.info("  other entry: type %u index %u data 0x%04x TIME %u", e.type, e.index, e.data, e.time);
      ctx.check(e.time + 8 < static_cast<uint32_t>(end) || e.time > static_cast<uint32_t>(end + count + 8),
                "an entry of type %u at TIME %u shares the log's arbiter with the reclaims", e.type, e.time);
    }
    for (int s = 0; s < count; ++s) {
      const SockState state{p.read(0, share_reg::socket_state(s))};
      const uint32_t committed = p.read(0, share_reg::socket_c(s));
      ctx.check(state.contact() == ShareCoordRef::kOut && state.newest() == 1 && committed == kFloor,
                "socket %d after the start quiet time: SOCK_STATE 0x%08x and C %u, expected OUT, probe number 1 and "
                "C %u",
                s, state.word, committed, kFloor);
    }

    // No grant before the next epoch, then the first probes, of F and number 1
    const int64_t strobe = epoch_strobe_after(start_edge, end + count - 1, epoch);
    ctx.info("first epoch strobe after the reclaims at edge %lld", static_cast<long long>(strobe));
    w.step_to(strobe + 1200);
    for (const EdgeGrant& g : w.grants) {
      ctx.check(g.first > strobe, "a grant frame to socket %d started in cycle %lld, before the epoch at %lld", g.dst,
                static_cast<long long>(g.first), static_cast<long long>(strobe));
    }
    for (int s = 1; s < count; ++s) {
      const std::vector<const EdgeGrant*> list = w.grants_to(s, 0);
      ctx.check(!list.empty() && list.front()->crc_ok && list.front()->frame.value == kFloor &&
                    list.front()->frame.seq == 1,
                "socket %d: no probe of F with number 1 within 1,200 cycles of the epoch", s);
    }
    ctx.check(p.wait_until([&]() { return all_contact(b); }, (b.timing.epoch + 4) * kSharePeriod),
              "not every socket returned to contact after the first probes");
    ctx.check(b.coord->compare_registers(false) == 0, "coordinator registers differ from the reference");
  });
}
