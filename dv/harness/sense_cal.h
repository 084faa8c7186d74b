// Sensor calibration of the droop scenarios
#pragma once

#include <cstdint>

namespace wk {

// Offset and gain that the droop scenarios write to SITE_CAL
constexpr int kCalOffset = -640;
constexpr uint32_t kCalGain = 0x2800;

// Calibrated value of a sensor code, rounded toward minus infinity
inline int64_t cal_of(int code, int offset = kCalOffset, uint32_t gain = kCalGain) {
  const int64_t full = int64_t(code) * gain + 2048 - int64_t(offset) * gain;
  return full >= 0 ? full / 4096 : -((-full + 4095) / 4096);
}

// Largest code that reads below a calibrated point, or 0
inline int code_below(int64_t point, int offset = kCalOffset, uint32_t gain = kCalGain) {
  for (int code = 1023; code >= 0; --code)
    if (cal_of(code, offset, gain) < point) return code;
  return 0;
}

// Smallest code that reads at or above a calibrated point, or 1023
inline int code_at_or_above(int64_t point, int offset = kCalOffset, uint32_t gain = kCalGain) {
  for (int code = 0; code < 1024; ++code)
    if (cal_of(code, offset, gain) >= point) return code;
  return 1023;
}

}  // namespace wk
