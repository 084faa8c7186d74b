// APB4 master driver
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>

#include "ports.h"

namespace wk {

struct ApbResult {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  uint32_t rdata = 0;
  bool error = false;
  bool aborted = false;
  int wait_states = 0;        // since the last release
  int reset_wait_states = 0;  // access cycles in reset
  bool released = false;      // held over a release of reset
  bool in_reset = false;      // completed in a reset cycle
  uint64_t cycle = 0;         // harness cycle of the completing edge
  int64_t dut_cycle = -1;     // DUT timestamp of the completing cycle
};

struct ApbOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  int idle_before = 0;
  // Keep the transfer through reset, as a master that is not reset with the block
  // does: it may start in reset and waits for PREADY across the release
  bool hold_over_reset = false;
  std::function<void(const ApbResult&)> done;
};

class Apb {
 public:
  void push(const ApbOp& op) { queue_.push_back(op); }
  bool busy() const { return !queue_.empty() || phase_ != Phase::Idle; }
  bool in_access() const { return phase_ == Phase::Access; }
  bool in_setup() const { return phase_ == Phase::Setup; }
  uint64_t completed() const { return completed_; }

  // Called for every completed or aborted transfer, before its own callback
  std::function<void(const ApbResult&)> observer;

  // Wait states beyond these are a protocol failure
  int max_wait_states = 16;

  void drive(PortSample& s);
  // Returns a protocol message, empty when the edge was legal
  std::string tick(const PortSample& s, int64_t dut_cycle);

 private:
  enum class Phase { Idle, Setup, Access };
  void start();

  Phase phase_ = Phase::Idle;
  std::deque<ApbOp> queue_;
  int waits_ = 0;
  int reset_waits_ = 0;
  bool in_reset_ = false;
  bool released_ = false;
  int idle_ = 0;
  uint64_t completed_ = 0;
};

}  // namespace wk
