// APB4 master driver
#include "apb.h"

#include <cstdio>

namespace wk {

namespace {

bool snapshot_read(const ApbOp& op) { return !op.write && op.addr >= 0xA400 && op.addr < 0xA800; }

}  // namespace

void Apb::start() {
  phase_ = Phase::Setup;
  waits_ = 0;
  reset_waits_ = 0;
  in_reset_ = false;
  released_ = false;
}

void Apb::drive(PortSample& s) {
  if (phase_ == Phase::Idle && !queue_.empty() && (s.rst_n || queue_.front().hold_over_reset)) {
    if (idle_ >= queue_.front().idle_before) start();
  }
  s.psel = phase_ != Phase::Idle;
  s.penable = phase_ == Phase::Access;
  if (phase_ != Phase::Idle) {
    const ApbOp& op = queue_.front();
    s.pwrite = op.write;
    s.paddr = op.addr;
    s.pwdata = op.write ? op.data : 0;
    s.pstrb = op.write ? op.strb : 0;
  } else {
    s.pwrite = false;
    s.paddr = 0;
    s.pwdata = 0;
    s.pstrb = 0;
  }
}

std::string Apb::tick(const PortSample& s, int64_t dut_cycle) {
  char text[200];
  std::string message;

  // Drop a transfer cut by reset, as the master is reset with the block
  if (!s.rst_n) {
    idle_ = 0;
    if (phase_ == Phase::Idle) return message;
    if (!queue_.front().hold_over_reset) {
      ApbResult result;
      const ApbOp op = queue_.front();
      queue_.pop_front();
      result.write = op.write;
      result.addr = op.addr;
      result.aborted = true;
      result.cycle = s.cycle;
      phase_ = Phase::Idle;
      if (observer) observer(result);
      if (op.done) op.done(result);
      return message;
    }
    in_reset_ = true;
  } else if (phase_ != Phase::Idle && in_reset_) {
    in_reset_ = false;
    released_ = true;
  }

  switch (phase_) {
    case Phase::Idle:
      ++idle_;
      break;
    case Phase::Setup:
      phase_ = Phase::Access;
      break;
    case Phase::Access: {
      const ApbOp op = queue_.front();
      if (!s.pready) {
        if (!s.rst_n) {
          ++reset_waits_;
          waits_ = 0;
          break;
        }
        ++waits_;
        if (waits_ > (snapshot_read(op) ? 2 * 256 : max_wait_states)) {
          std::snprintf(text, sizeof text, "APB %s 0x%04x: no ready after %d wait states",
                        op.write ? "write" : "read", op.addr, waits_);
          message = text;
          queue_.pop_front();
          phase_ = Phase::Idle;
          idle_ = 0;
        }
        break;
      }
      ApbResult result;
      result.write = op.write;
      result.addr = op.addr;
      result.wdata = op.data;
      result.strb = op.strb;
      result.rdata = s.prdata;
      result.error = s.pslverr;
      result.wait_states = waits_;
      result.reset_wait_states = reset_waits_;
      result.released = released_;
      result.in_reset = !s.rst_n;
      result.cycle = s.cycle;
      result.dut_cycle = dut_cycle;

      // An access phase held over the release has two wait states after it, read or write;
      // a snapshot word read also waits on copy writes, and the model checks how long
      const bool held = released_;
      const int expected_waits = held ? 2 : op.write ? 0 : 1;
      if (snapshot_read(op) ? waits_ < expected_waits : waits_ != expected_waits) {
        std::snprintf(text, sizeof text, "APB %s 0x%04x: %d wait states, expected %d%s",
                      op.write ? "write" : "read", op.addr, waits_, expected_waits,
                      held ? " after the release" : "");
        message = text;
      }
      queue_.pop_front();
      ++completed_;
      idle_ = 0;
      phase_ = Phase::Idle;
      if (!queue_.empty() && queue_.front().idle_before == 0 &&
          (s.rst_n || queue_.front().hold_over_reset))
        start();
      if (observer) observer(result);
      if (op.done) op.done(result);
      break;
    }
  }
  return message;
}

}  // namespace wk
