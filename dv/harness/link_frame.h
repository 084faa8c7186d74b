// Sharing link frames
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace wk {

constexpr int kFrameBeats = 7;
constexpr uint32_t kShareMax = (1u << 22) - 1;
constexpr uint8_t kFrameReport = 1;
constexpr uint8_t kFrameGrant = 2;

using FrameBeats = std::array<uint16_t, kFrameBeats>;

// CRC-16 over beats, most significant bit of the first beat first, polynomial 0x1021
uint16_t link_crc(const uint16_t* beats, int count, uint16_t crc = 0xFFFF);

// Header and payload fields of one frame, either type
struct LinkFrame {
  uint8_t type = 0;
  uint8_t src = 0;
  uint8_t dst = 0;
  uint8_t seq = 0;

  // Report
  uint32_t hold = 0;
  uint32_t demand = 0;
  uint32_t floor_value = 0;
  uint8_t weight = 0;
  bool ack = false;

  // Grant; floor_value is the coordinator's floor
  uint32_t value = 0;
  uint8_t timeout = 0;

  // Payload bits the specification gives as 0
  bool spare_bits = false;

  FrameBeats encode() const;
  // Fields of seven beats; false when the CRC over them is not 0
  static bool decode(const FrameBeats& beats, LinkFrame* out);
  std::string text() const;
};

}  // namespace wk
