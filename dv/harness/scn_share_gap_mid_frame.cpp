// Sharing resets and disables in mid-frame
#include <cstdio>
#include <string>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

// Read the link counters of one socket
struct LinkCounts {
  uint32_t tx = 0;
  uint32_t rx = 0;
  uint32_t crc = 0;
  uint32_t shorts = 0;
  uint32_t type = 0;
  uint32_t dest = 0;
  uint32_t src = 0;
};

LinkCounts read_counts(Platform& p, int s) {
  LinkCounts c;
  c.tx = p.read(s, share_reg::kTxFrames) & 0xFFFF;
  c.rx = p.read(s, share_reg::kRxFrames) & 0xFFFF;
  c.crc = p.read(s, share_reg::kDropCrc) & 0xFFFF;
  c.shorts = p.read(s, share_reg::kDropShort) & 0xFFFF;
  c.type = p.read(s, share_reg::kDropType) & 0xFFFF;
  c.dest = p.read(s, share_reg::kDropDest) & 0xFFFF;
  c.src = p.read(s, share_reg::kDropSrc) & 0xFFFF;
  return c;
}

void print_counts(Context& ctx, const char* when, int s, const LinkCounts& c) {
  ctx.info("%s, socket %d: tx %u rx %u, drops crc %u short %u type %u dest %u src %u", when, s, c.tx, c.rx, c.crc,
           c.shorts, c.type, c.dest, c.src);
}

// Step until `beats` beats of one frame of socket s have been accepted, counted from its first
bool wait_tx_beats(Platform& p, int s, int beats, uint64_t max_cycles) {
  int taken = 0;
  return p.wait_until(
      [&]() {
        const PortSample& l = p.socket(s).last();
        if (!l.rst_n || !l.link_tx_valid || !l.link_tx_ready) return false;
        if (l.link_tx_sof) {
          taken = 1;
        } else if (taken > 0) {
          ++taken;
        }
        return taken == beats;
      },
      max_cycles);
}

// Step until nothing is queued toward socket `to` and socket `from` sends nothing, then past the last judgement
bool settle_link(Platform& p, int to, int from, uint64_t max_cycles) {
  const bool ok = p.wait_until(
      [&]() { return p.fabric.in_flight(to) == 0 && !p.socket(from).last().link_tx_valid; }, max_cycles);
  p.step(3);
  return ok;
}

// Count the frames of fewer than seven beats that the fabric took from socket s
int cut_frames(const Platform& p, int s) {
  int count = 0;
  for (const Fabric::Record& r : p.fabric.taken_log)
    if (r.from == s && r.beats < kFrameBeats) ++count;
  return count;
}

// Step until one more whole frame has reached the receiver of the path, then past its judgement
bool wait_delivered(Platform& p, const FabricPath& path, uint64_t delivered, uint64_t max_cycles) {
  const bool ok = p.wait_until([&]() { return path.delivered > delivered; }, max_cycles);
  p.step(20);
  return ok;
}

void consent(ShareBench& b, int s, uint32_t ceiling) {
  b.p().write_ok(s, WK_PCU_BUDGET_CEIL, ceiling);
  b.p().write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
}

// Reset the member after three beats of its frame; socket 0 counts one short frame when the next frame opens
void member_reset(Context& ctx, ShareBench& b) {
  Platform& p = b.p();
  const int m = 1;
  ctx.check(settle_link(p, 0, m, kSharePeriod), "the link toward socket 0 did not go quiet");
  const uint64_t delivered = p.fabric.up(m).delivered;
  const LinkCounts before = read_counts(p, 0);
  print_counts(ctx, "before", 0, before);

  ctx.check(wait_tx_beats(p, m, 3, (b.timing.epoch + 2) * kSharePeriod), "socket %d sent no frame", m);
  ctx.info("socket %d reset after three beats of a frame were accepted", m);
  b.reset_socket(m, 6);
  ctx.check(cut_frames(p, m) == 1, "the fabric took %d cut frames from socket %d, expected 1", cut_frames(p, m), m);

  // Wait for the next whole frame, which closes the cut one
  ctx.check(wait_delivered(p, p.fabric.up(m), delivered, (b.timing.epoch + 2) * kSharePeriod),
            "no whole frame of socket %d reached socket 0 after its reset", m);
  const LinkCounts after = read_counts(p, 0);
  print_counts(ctx, "after", 0, after);
  const uint32_t whole = static_cast<uint32_t>(p.fabric.up(m).delivered - delivered);
  ctx.check(after.shorts - before.shorts == 1, "socket 0 counted %u short frames, expected 1",
            after.shorts - before.shorts);
  ctx.check(after.crc == before.crc, "socket 0 counted %u CRC drops, expected none", after.crc - before.crc);
  ctx.check(after.rx - before.rx == whole, "socket 0 took %u frames, the fabric delivered %u whole ones",
            after.rx - before.rx, whole);

  ctx.check(b.wait_contact(m, (3 * b.timing.epoch + 4) * kSharePeriod), "socket %d did not return", m);
  b.wait_epochs(2, 2);
  b.coord->compare_registers(true);
  ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the member reset");
}

// Reset socket 0 after three beats of a grant; the member counts one short frame when the next frame opens. Socket 0
// sends nothing for its start quiet time, so a frame for another socket is put on the member's port instead, which
// keeps the run short.
void coordinator_reset(Context& ctx, ShareBench& b) {
  Platform& p = b.p();
  const int m = 1;
  ctx.check(settle_link(p, m, 0, kSharePeriod), "the link toward socket %d did not go quiet", m);
  const LinkCounts before = read_counts(p, m);
  print_counts(ctx, "before", m, before);

  ctx.check(wait_tx_beats(p, 0, 3, (b.timing.epoch + 2) * kSharePeriod), "socket 0 sent no frame");
  ctx.info("socket 0 reset after three beats of a grant were accepted");
  b.reset_socket(0, 6);
  ctx.check(cut_frames(p, 0) == 1, "the fabric took %d cut frames from socket 0, expected 1", cut_frames(p, 0));

  // Open the next frame once the cut one is in
  ctx.check(p.wait_until([&]() { return p.fabric.in_flight(m) == 0; }, Fabric::kLatencyBound + 100),
            "the cut grant never reached socket %d", m);
  const LinkCounts cut = read_counts(p, m);
  print_counts(ctx, "cut grant in", m, cut);
  ctx.check(cut.shorts == before.shorts && cut.rx == before.rx && cut.crc == before.crc,
            "socket %d counted the cut grant before the next frame opened", m);
  b.inject(m, share_frame(kFrameGrant, 0, 2, 0, 1000));
  p.wait_until([&]() { return !b.injecting(); }, 40);
  p.step(10);
  const LinkCounts after = read_counts(p, m);
  print_counts(ctx, "after", m, after);
  ctx.check(after.shorts - before.shorts == 1, "socket %d counted %u short frames, expected 1", m,
            after.shorts - before.shorts);
  ctx.check(after.dest - before.dest == 1, "socket %d counted %u destination drops for the frame for socket 2, "
            "expected 1", m, after.dest - before.dest);
  ctx.check(after.rx == before.rx && after.crc == before.crc, "socket %d took or dropped more (rx +%u, crc +%u)", m,
            after.rx - before.rx, after.crc - before.crc);

  // Wait for the member to fall while socket 0 waits out its start quiet time
  ctx.check(wait_member_state(b, m, ShareRef::kLost, (b.timing.timeout + 2) * kSharePeriod),
            "socket %d did not fall after the reset of socket 0", m);
  p.step(kSharePeriod + 1000);
  const uint32_t hold = p.read(m, share_reg::kHold) & kShareMax;
  ctx.check(hold == 1000, "socket %d H %u a period and a pass after its fall, expected F", m, hold);
  b.coord->compare_registers(true);
}

// Clear ENABLE at the member while its frame is held after three beats; the frame completes and no other starts
void member_disable_sending(Context& ctx, ShareBench& b) {
  Platform& p = b.p();
  const int m = 1;
  consent(b, m, 1000);
  p.step(2 * kSharePeriod);

  ctx.check(settle_link(p, 0, m, kSharePeriod), "the link toward socket 0 did not go quiet");
  const uint64_t delivered = p.fabric.up(m).delivered;
  const LinkCounts before = read_counts(p, 0);
  ctx.check(wait_tx_beats(p, m, 2, (b.timing.epoch + 2) * kSharePeriod), "socket %d sent no frame", m);
  p.fabric.hold_ready(m, 40);
  p.write_ok(m, share_reg::kCtrl, 0);
  ctx.check(p.socket(m).last().link_tx_valid, "socket %d dropped its frame when ENABLE was cleared", m);
  ctx.info("socket %d disabled with its frame held after three beats", m);

  // Check that the frame is taken whole
  ctx.check(wait_delivered(p, p.fabric.up(m), delivered, 60 + Fabric::kLatencyBound),
            "the frame of socket %d being sent at the disable never reached socket 0", m);
  const LinkCounts after = read_counts(p, 0);
  print_counts(ctx, "after the held frame", 0, after);
  ctx.check(after.rx - before.rx == 1, "socket 0 took %u frames from the disabled member, expected 1",
            after.rx - before.rx);
  ctx.check(after.shorts == before.shorts && after.crc == before.crc,
            "socket 0 dropped the completed frame (short +%u, crc +%u)", after.shorts - before.shorts,
            after.crc - before.crc);
  ctx.check(cut_frames(p, m) == 0, "the fabric took %d cut frames from socket %d", cut_frames(p, m), m);

  // Check that no frame starts while disabled
  const uint64_t taken = p.fabric.up(m).taken;
  p.step(2 * b.timing.epoch * kSharePeriod);
  ctx.check(p.fabric.up(m).taken == taken, "socket %d sent %llu frames while disabled", m,
            static_cast<unsigned long long>(p.fabric.up(m).taken - taken));
  const uint32_t member = p.read(m, share_reg::kMember);
  ctx.check(member == 0, "SHARE_MEMBER of the disabled socket %d reads 0x%08x, expected 0", m, member);

  p.write_ok(m, share_reg::kCtrl, 1);
  consent(b, m, b.setup.ceiling);
  ctx.check(b.wait_contact(m, (3 * b.timing.epoch + 6) * kSharePeriod), "socket %d did not return after enable", m);
  b.wait_epochs(2, 2);
  ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the enable");
}

// Clear ENABLE at socket 0 while its grant is held after three beats; the grant completes and no other starts
void coordinator_disable(Context& ctx, ShareBench& b) {
  Platform& p = b.p();
  const int m = 1;
  consent(b, 0, 1000);
  p.step(2 * kSharePeriod);

  ctx.check(settle_link(p, m, 0, kSharePeriod), "the link toward socket %d did not go quiet", m);
  const uint64_t delivered = p.fabric.down(m).delivered;
  const LinkCounts before = read_counts(p, m);
  ctx.check(wait_tx_beats(p, 0, 2, (b.timing.epoch + 2) * kSharePeriod), "socket 0 sent no frame");
  p.fabric.hold_ready(0, 40);
  p.write_ok(0, share_reg::kCtrl, 0);
  ctx.check(p.socket(0).last().link_tx_valid, "socket 0 dropped its grant when ENABLE was cleared");
  ctx.info("socket 0 disabled with its grant held after three beats");

  // Check that the grant is taken whole
  ctx.check(wait_delivered(p, p.fabric.down(m), delivered, 60 + Fabric::kLatencyBound),
            "the grant being sent at the disable never reached socket %d", m);
  const LinkCounts after = read_counts(p, m);
  print_counts(ctx, "after the held grant", m, after);
  ctx.check(after.rx - before.rx == 1, "socket %d took %u frames from the disabled socket 0, expected 1", m,
            after.rx - before.rx);
  ctx.check(after.shorts == before.shorts && after.crc == before.crc,
            "socket %d dropped the completed grant (short +%u, crc +%u)", m, after.shorts - before.shorts,
            after.crc - before.crc);
  ctx.check(cut_frames(p, 0) == 0, "the fabric took %d cut frames from socket 0", cut_frames(p, 0));

  // Wait for the member to fall, with nothing sent meanwhile
  const uint64_t taken = p.fabric.down(m).taken;
  ctx.check(wait_member_state(b, m, ShareRef::kLost, (b.timing.timeout + 2) * kSharePeriod),
            "socket %d did not fall with socket 0 disabled", m);
  p.step(kSharePeriod);
  ctx.check(p.fabric.down(m).taken == taken, "socket 0 sent %llu frames while disabled",
            static_cast<unsigned long long>(p.fabric.down(m).taken - taken));
  const uint32_t member = p.read(0, share_reg::kMember);
  ctx.check(member == 0, "SHARE_MEMBER of the disabled socket 0 reads 0x%08x, expected 0", member);
  b.coord->compare_registers(true);
}

// Clear ENABLE at the member while a grant is open at its receiver; the grant is discarded uncounted, and its tail
// after the next start edge is one short frame
void member_disable_receiving(Context& ctx, ShareBench& b) {
  Platform& p = b.p();
  const int m = 1;
  p.fabric.cut(m, false, true);
  ctx.check(p.wait_until([&]() { return p.fabric.in_flight(m) == 0; }, 2 * kSharePeriod),
            "grants still in flight to socket %d", m);
  p.step(20);
  consent(b, m, 1000);
  p.step(2 * kSharePeriod);

  const LinkCounts before = read_counts(p, m);
  print_counts(ctx, "before", m, before);
  const uint32_t applied = p.read(m, share_reg::kMember);
  const uint8_t seq = static_cast<uint8_t>((((applied >> 4) & 0xF) + 5) & 0xF);
  const std::vector<uint16_t> beats = share_frame(kFrameGrant, 0, m, seq, 1000);

  // Open the frame with two beats, then clear ENABLE and set it again
  b.inject(m, std::vector<uint16_t>(beats.begin(), beats.begin() + 2));
  p.step(3);
  p.write_ok(m, share_reg::kCtrl, 0);
  const LinkCounts disabled = read_counts(p, m);
  print_counts(ctx, "disabled", m, disabled);
  ctx.check(disabled.rx == before.rx && disabled.shorts == before.shorts && disabled.crc == before.crc,
            "the open frame was counted when socket %d was disabled", m);
  p.step(100);
  p.write_ok(m, share_reg::kCtrl, 1);
  ctx.info("socket %d disabled with a grant open after two beats, then enabled", m);

  // Send the tail after the start edge
  b.inject(m, std::vector<uint16_t>(beats.begin() + 2, beats.end()), false);
  p.wait_until([&]() { return !b.injecting(); }, 40);
  p.step(10);
  const LinkCounts after = read_counts(p, m);
  print_counts(ctx, "after the tail", m, after);
  ctx.check(after.shorts == 1, "socket %d counted %u short frames after the start edge, expected 1", m, after.shorts);
  ctx.check(after.rx == 0 && after.crc == 0 && after.type == 0 && after.dest == 0 && after.src == 0,
            "socket %d counted more than the one short frame after the start edge", m);
  const uint32_t member = p.read(m, share_reg::kMember);
  ctx.check(((member >> 8) & 1) == 0, "socket %d applied a grant from the discarded frame (SHARE_MEMBER 0x%08x)", m,
            member);

  consent(b, m, b.setup.ceiling);
  p.fabric.cut(m, false, false);
  ctx.check(b.wait_contact(m, (3 * b.timing.epoch + 6) * kSharePeriod), "socket %d did not return after enable", m);
  b.wait_epochs(2, 2);
  ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the enable");
}

}  // namespace

WK_SCENARIO(share_gap_mid_frame, "a reset or a disable of a socket in the middle of a frame it sends or receives",
            12000000) {
  const std::string part = ctx.opt.get("part", "member_reset");
  const auto keep_log = [](ShareBench& bench) { bench.p().fabric.keep_log = true; };
  run_share_bench(ctx, 2, share_short_timing(), keep_log, [&](ShareBench& bench) {
    bench.wait_epochs(part == "coordinator_reset" ? 2 : 1, 1);
    if (part == "member_reset") {
      member_reset(ctx, bench);
    } else if (part == "coordinator_reset") {
      coordinator_reset(ctx, bench);
    } else if (part == "member_disable") {
      member_disable_sending(ctx, bench);
      member_disable_receiving(ctx, bench);
    } else if (part == "coordinator_disable") {
      coordinator_disable(ctx, bench);
    } else {
      ctx.fail("unknown part %s (member_reset, coordinator_reset, member_disable or coordinator_disable)",
               part.c_str());
    }
  });
}
