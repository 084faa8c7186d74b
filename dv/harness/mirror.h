// Software-visible state the harness keeps for its own checks
#pragma once

#include <array>
#include <cstdint>

#include "apb.h"
#include "plants.h"

namespace wk {

class Mirror {
 public:
  // DUT timestamp of the cycle being sampled, -1 in reset
  int64_t dut_cycle = -1;
  bool strobe = false;

  uint32_t budget_shadow = 0;
  uint32_t budget_active = 0;
  bool loop_pending = false;
  VfTable vf_shadow{};
  VfTable vf_active{};
  bool vf_pending = false;
  bool vf_applied = false;  // set at an edge where the active table was applied
  bool dvfs_enable = false;
  uint64_t strobes = 0;

  void reset();
  // Call once per edge before write completions of that edge
  void edge(const PortSample& s);
  void write(const ApbResult& result);
};

}  // namespace wk
