// Sharing link frames
#include "link_frame.h"

#include <cstdio>

namespace wk {

namespace {

// Payload bits [lsb +: width] of beats 1 to 5
uint64_t payload_bits(const FrameBeats& beats, int lsb, int width) {
  uint64_t out = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    if ((beats[1 + bit / 16] >> (bit % 16)) & 1) out |= 1ull << i;
  }
  return out;
}

void put_payload(FrameBeats& beats, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint16_t mask = static_cast<uint16_t>(1u << (bit % 16));
    if ((value >> i) & 1) beats[1 + bit / 16] |= mask;
  }
}

}  // namespace

uint16_t link_crc(const uint16_t* beats, int count, uint16_t crc) {
  for (int b = 0; b < count; ++b) {
    for (int bit = 15; bit >= 0; --bit) {
      const bool in = ((beats[b] >> bit) & 1) != 0;
      const bool top = ((crc >> 15) & 1) != 0;
      crc = static_cast<uint16_t>(crc << 1);
      if (in != top) crc ^= 0x1021;
    }
  }
  return crc;
}

FrameBeats LinkFrame::encode() const {
  FrameBeats beats{};
  beats[0] = static_cast<uint16_t>(((type & 0xF) << 12) | ((src & 0xF) << 8) | ((dst & 0xF) << 4) | (seq & 0xF));
  if (type == kFrameReport) {
    put_payload(beats, 0, 22, hold & kShareMax);
    put_payload(beats, 22, 22, demand & kShareMax);
    put_payload(beats, 44, 22, floor_value & kShareMax);
    put_payload(beats, 66, 8, weight);
    put_payload(beats, 74, 1, ack ? 1 : 0);
  } else {
    put_payload(beats, 0, 22, value & kShareMax);
    put_payload(beats, 22, 22, floor_value & kShareMax);
    put_payload(beats, 44, 6, timeout & 0x3F);
  }
  beats[6] = link_crc(beats.data(), 6);
  return beats;
}

bool LinkFrame::decode(const FrameBeats& beats, LinkFrame* out) {
  LinkFrame f;
  f.type = static_cast<uint8_t>(beats[0] >> 12);
  f.src = static_cast<uint8_t>((beats[0] >> 8) & 0xF);
  f.dst = static_cast<uint8_t>((beats[0] >> 4) & 0xF);
  f.seq = static_cast<uint8_t>(beats[0] & 0xF);
  if (f.type == kFrameGrant) {
    f.value = static_cast<uint32_t>(payload_bits(beats, 0, 22));
    f.floor_value = static_cast<uint32_t>(payload_bits(beats, 22, 22));
    f.timeout = static_cast<uint8_t>(payload_bits(beats, 44, 6));
    f.spare_bits = payload_bits(beats, 50, 30) != 0;
  } else {
    f.hold = static_cast<uint32_t>(payload_bits(beats, 0, 22));
    f.demand = static_cast<uint32_t>(payload_bits(beats, 22, 22));
    f.floor_value = static_cast<uint32_t>(payload_bits(beats, 44, 22));
    f.weight = static_cast<uint8_t>(payload_bits(beats, 66, 8));
    f.ack = payload_bits(beats, 74, 1) != 0;
    f.spare_bits = payload_bits(beats, 75, 5) != 0;
  }
  *out = f;
  return link_crc(beats.data(), kFrameBeats) == 0;
}

std::string LinkFrame::text() const {
  char line[160];
  if (type == kFrameGrant) {
    std::snprintf(line, sizeof line, "GRANT %d->%d seq %d value %u F %u T %d", src, dst, seq, value, floor_value,
                  timeout);
  } else if (type == kFrameReport) {
    std::snprintf(line, sizeof line, "REPORT %d->%d seq %d ack %d H %u D %u F %u W %d", src, dst, seq, ack ? 1 : 0,
                  hold, demand, floor_value, weight);
  } else {
    std::snprintf(line, sizeof line, "type %d %d->%d seq %d", type, src, dst, seq);
  }
  return line;
}

}  // namespace wk
