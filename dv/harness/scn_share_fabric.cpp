// Self-test of the frame codec and the fabric model
#include <map>

#include "fabric.h"
#include "harness.h"

namespace {

// Byte-wise table CRC, written apart from the bitwise one the harness uses
uint16_t table_crc(const std::vector<uint8_t>& bytes) {
  static uint16_t table[256];
  static bool built = false;
  if (!built) {
    for (int n = 0; n < 256; ++n) {
      uint16_t value = static_cast<uint16_t>(n << 8);
      for (int k = 0; k < 8; ++k) value = static_cast<uint16_t>((value & 0x8000) ? (value << 1) ^ 0x1021 : value << 1);
      table[n] = value;
    }
    built = true;
  }
  uint16_t crc = 0xFFFF;
  for (uint8_t byte : bytes) crc = static_cast<uint16_t>((crc << 8) ^ table[((crc >> 8) ^ byte) & 0xFF]);
  return crc;
}

}  // namespace

WK_SCENARIO(share_fabric_selftest,
            "frame CRC against a table CRC, field packing, and the fabric's order, loss, errors, cuts and ready",
            1000) {
  using namespace wk;
  std::uniform_int_distribution<uint32_t> any(0, 0xFFFFFFFFu);

  // Check value of the CRC family, then random beats against the table CRC
  const std::string digits = "123456789";
  const uint16_t check = table_crc(std::vector<uint8_t>(digits.begin(), digits.end()));
  ctx.check(check == 0x29B1, "table CRC of \"123456789\" is 0x%04x, expected 0x29b1", check);
  for (int trial = 0; trial < 2000; ++trial) {
    uint16_t beats[6];
    std::vector<uint8_t> bytes;
    for (uint16_t& beat : beats) {
      beat = static_cast<uint16_t>(any(ctx.rng));
      bytes.push_back(static_cast<uint8_t>(beat >> 8));
      bytes.push_back(static_cast<uint8_t>(beat));
    }
    const uint16_t bitwise = link_crc(beats, 6);
    const uint16_t bytewise = table_crc(bytes);
    if (bitwise != bytewise) {
      ctx.check(false, "bitwise CRC 0x%04x, table CRC 0x%04x", bitwise, bytewise);
      break;
    }
  }
  ctx.info("CRC: 2,000 random frames agree with the table CRC");

  // Fields survive encode and decode, the CRC over seven beats is 0, and every one- to three-bit error fails
  int undetected = 0;
  for (int trial = 0; trial < 2000; ++trial) {
    LinkFrame f;
    f.type = (trial & 1) ? kFrameGrant : kFrameReport;
    f.src = static_cast<uint8_t>(any(ctx.rng) & 0xF);
    f.dst = static_cast<uint8_t>(any(ctx.rng) & 0xF);
    f.seq = static_cast<uint8_t>(any(ctx.rng) & 0xF);
    f.hold = any(ctx.rng) & kShareMax;
    f.demand = any(ctx.rng) & kShareMax;
    f.floor_value = any(ctx.rng) & kShareMax;
    f.weight = static_cast<uint8_t>(any(ctx.rng));
    f.ack = (any(ctx.rng) & 1) != 0;
    f.value = any(ctx.rng) & kShareMax;
    f.timeout = static_cast<uint8_t>(any(ctx.rng) & 0x3F);
    const FrameBeats beats = f.encode();
    LinkFrame back;
    const bool good = LinkFrame::decode(beats, &back);
    bool same = good && back.type == f.type && back.src == f.src && back.dst == f.dst && back.seq == f.seq &&
                back.floor_value == f.floor_value && !back.spare_bits;
    if (f.type == kFrameGrant) {
      same = same && back.value == f.value && back.timeout == f.timeout;
    } else {
      same = same && back.hold == f.hold && back.demand == f.demand && back.weight == f.weight && back.ack == f.ack;
    }
    if (!same) {
      ctx.check(false, "frame %s came back as %s (CRC good %d)", f.text().c_str(), back.text().c_str(), good);
      break;
    }
    FrameBeats bad = beats;
    const int flips = 1 + trial % 3;
    for (int k = 0; k < flips; ++k) {
      const int bit = static_cast<int>(any(ctx.rng) % (16 * kFrameBeats));
      bad[static_cast<size_t>(bit / 16)] ^= static_cast<uint16_t>(1u << (bit % 16));
    }
    LinkFrame ignored;
    if (bad != beats && LinkFrame::decode(bad, &ignored)) ++undetected;
  }
  ctx.check(undetected == 0, "%d frames with one to three flipped bits passed the CRC", undetected);
  ctx.info("frames: 2,000 encoded and decoded, every bit error caught");

  // Fabric: members 1 to 3 send numbered reports to socket 0 and socket 0 sends grants back
  const int sockets = 4;
  Fabric fabric(sockets, ctx.opt.seed);
  fabric.set_latency(10, 400);
  fabric.set_loss(0.1);
  fabric.set_bit_error(2e-4);
  fabric.set_ready_chance(0.2);
  fabric.set_gaps(1, 0.1);
  fabric.hold_ready(2, 5000);
  fabric.keep_log = true;

  struct Stream {
    std::vector<uint16_t> beats;
    size_t next = 0;
    int sent = 0;
  };
  std::vector<Stream> streams(sockets);
  std::vector<std::vector<uint16_t>> open(sockets);
  std::map<std::pair<int, int>, int> last_number;
  int received = 0, crc_fails = 0, out_of_order = 0, short_frames = 0, ready_low = 0, max_latency = 0;
  std::map<std::pair<int, int>, std::deque<uint64_t>> sent_at;
  const uint64_t cycles = 400000;
  const std::vector<bool> running(sockets, true);
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    std::vector<LinkOut> out(sockets);
    for (int s = 0; s < sockets; ++s) {
      Stream& st = streams[s];
      if (st.next >= st.beats.size() && cycle % 97 == static_cast<uint64_t>(s) && cycle + 20000 < cycles) {
        LinkFrame f;
        f.type = s == 0 ? kFrameGrant : kFrameReport;
        f.src = static_cast<uint8_t>(s);
        f.dst = static_cast<uint8_t>(s == 0 ? 1 + st.sent % 3 : 0);
        f.value = f.hold = static_cast<uint32_t>(st.sent);
        const FrameBeats b = f.encode();
        st.beats.assign(b.begin(), b.end());
        st.next = 0;
        ++st.sent;
      }
      if (st.next < st.beats.size()) {
        out[s].tx_valid = true;
        out[s].tx_sof = st.next == 0;
        out[s].tx_data = st.beats[st.next];
      }
      if (!fabric.in(s).tx_ready) ++ready_low;
    }
    std::vector<bool> accepted(sockets);
    for (int s = 0; s < sockets; ++s) accepted[s] = out[s].tx_valid && fabric.in(s).tx_ready;

    // Receive side of the same cycle
    for (int s = 0; s < sockets; ++s) {
      const LinkIn& in = fabric.in(s);
      if (!in.rx_valid) continue;
      if (in.rx_sof) {
        if (!open[s].empty()) ++short_frames;
        open[s].clear();
      }
      open[s].push_back(in.rx_data);
      if (open[s].size() == kFrameBeats) {
        FrameBeats b{};
        std::copy(open[s].begin(), open[s].end(), b.begin());
        open[s].clear();
        LinkFrame f;
        if (!LinkFrame::decode(b, &f)) {
          ++crc_fails;
          continue;
        }
        ++received;
        ctx.check(f.dst == s, "frame for socket %d delivered to socket %d", f.dst, s);
        const auto key = std::make_pair(static_cast<int>(f.src), s);
        const int number = static_cast<int>(f.type == kFrameGrant ? f.value : f.hold);
        if (last_number.count(key) && number <= last_number[key]) ++out_of_order;
        last_number[key] = number;
        auto& times = sent_at[std::make_pair(static_cast<int>(f.src), number)];
        if (!times.empty()) {
          max_latency = std::max(max_latency, static_cast<int>(cycle - times.front()));
          times.pop_front();
        }
      }
    }

    fabric.edge(out, running);
    for (int s = 0; s < sockets; ++s) {
      if (!accepted[s]) continue;
      Stream& st = streams[s];
      ++st.next;
      if (st.next == st.beats.size()) {
        const int number = st.sent - 1;
        sent_at[std::make_pair(s, number)].push_back(cycle);
      }
    }
  }

  int taken = 0, lost = 0, corrupted = 0;
  for (const Fabric::Record& r : fabric.taken_log) {
    ++taken;
    lost += r.lost ? 1 : 0;
    corrupted += r.corrupted ? 1 : 0;
  }
  ctx.info("fabric: %d frames taken, %d lost, %d corrupted, %d received good, %d failed the CRC, %d short", taken, lost,
           corrupted, received, crc_fails, short_frames);
  ctx.info("fabric: longest latency %d cycles, ready low in %d socket-cycles", max_latency, ready_low);
  ctx.check(out_of_order == 0, "%d frames arrived out of order or twice", out_of_order);
  ctx.check(received + crc_fails + lost == taken, "frames taken %d, received %d, bad %d, lost %d do not add up", taken,
            received, crc_fails, lost);
  ctx.check(crc_fails == corrupted, "%d corrupted frames but %d failed the CRC", corrupted, crc_fails);
  ctx.check(short_frames == 0, "%d short frames without a reset", short_frames);
  ctx.check(lost > taken / 20 && lost < taken / 5, "loss of %d in %d frames is far from 10%%", lost, taken);
  ctx.check(max_latency <= Fabric::kLatencyBound + 7 * sockets, "a frame took %d cycles", max_latency);
  ctx.check(fabric.faults.empty(), "fabric saw a sender fault: %s",
            fabric.faults.empty() ? "" : fabric.faults.front().c_str());

  // A cut loses every frame of its direction only, and a restore brings them back
  Fabric second(2, ctx.opt.seed + 1);
  second.set_latency(5, 5);
  second.cut(1, true, false);
  const LinkFrame up_frame = [] {
    LinkFrame f;
    f.type = kFrameReport;
    f.src = 1;
    f.dst = 0;
    return f;
  }();
  const LinkFrame down_frame = [] {
    LinkFrame f;
    f.type = kFrameGrant;
    f.src = 0;
    f.dst = 1;
    return f;
  }();
  auto send_both = [&]() {
    const FrameBeats up_beats = up_frame.encode();
    const FrameBeats down_beats = down_frame.encode();
    int arrived[2] = {0, 0};
    const std::vector<bool> on(2, true);
    for (int k = 0; k < 40; ++k) {
      std::vector<LinkOut> out(2);
      if (k < kFrameBeats) {
        out[0] = {true, k == 0, down_beats[static_cast<size_t>(k)]};
        out[1] = {true, k == 0, up_beats[static_cast<size_t>(k)]};
      }
      for (int s = 0; s < 2; ++s)
        if (second.in(s).rx_valid && second.in(s).rx_sof) ++arrived[s];
      second.edge(out, on);
    }
    return std::make_pair(arrived[0], arrived[1]);
  };
  auto result = send_both();
  ctx.check(result.first == 0 && result.second == 1, "with the up path cut, socket 0 got %d and socket 1 got %d",
            result.first, result.second);
  second.cut(1, false, true);
  result = send_both();
  ctx.check(result.first == 1 && result.second == 0, "with the down path cut, socket 0 got %d and socket 1 got %d",
            result.first, result.second);
  second.cut(1, false, false);
  result = send_both();
  ctx.check(result.first == 1 && result.second == 1, "after the restore, socket 0 got %d and socket 1 got %d",
            result.first, result.second);
  ctx.info("fabric: cuts and restores act on their own direction");
}
