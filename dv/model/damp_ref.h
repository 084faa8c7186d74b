// Reference of damping: token buckets and staggered throttle pulses
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "ports.h"

namespace wk {

// Damping from the specification's "Damping" section, one edge at a time
class DampRef {
 public:
  struct Set {
    uint32_t rate = 1023;
    uint32_t peak_rate = 1023;
    uint32_t depth = 0xFFFFF;
    uint32_t peak_depth = 0xFFFFF;
  };

  DampRef();
  void reset();

  // One edge ending cycle `cycle`: `current` is each core's estimate held in
  // that cycle, `tight` the domains tight in that cycle
  void edge(uint64_t cycle, const std::vector<uint16_t>& current, uint8_t tight);

  // Pulse of a core in the cycle the last edge ended, as the throttle register takes it
  bool pulse(int core) const { return pulse_[core]; }

  // Bucket state after the last edge
  uint32_t main_credit(int core) const { return cores_[core].main; }
  uint32_t peak_credit(int core) const { return cores_[core].peak; }
  uint32_t main_depth_used(int core) const { return cores_[core].main_depth; }
  uint32_t peak_depth_used(int core) const { return cores_[core].peak_depth; }
  uint64_t requests() const { return requests_; }
  uint64_t pulses_started() const { return pulses_started_; }

  // Registers of the damping region; `tight` is the live tight state
  bool mapped(uint16_t offset) const;
  bool write_legal(uint16_t offset) const;
  void write(uint16_t offset, uint32_t data);
  uint32_t read(uint16_t offset, uint8_t tight) const;

  static uint16_t lfsr_step(uint16_t value);

 private:
  struct Stage {
    bool valid = false;
    uint16_t current = 0;
    bool enable = false;
    Set set;
  };

  struct Core {
    uint32_t main = 0;
    uint32_t peak = 0;
    uint32_t main_depth = 0;
    uint32_t peak_depth = 0;
    uint16_t lfsr = 0;
    bool armed = false;
    uint64_t first = 0;  // first cycle with the pulse high
    uint64_t last = 0;   // last cycle with the pulse high
    Stage stage;
  };

  uint8_t enable_ = 0;
  uint32_t length_ = 16;
  uint32_t length_spread_ = 0x0F;
  uint32_t delay_spread_ = 0x3F;
  std::array<std::array<Set, 2>, kNumDomains> sets_{};
  std::vector<Core> cores_;
  std::vector<bool> pulse_;
  uint64_t requests_ = 0;
  uint64_t pulses_started_ = 0;
};

}  // namespace wk
