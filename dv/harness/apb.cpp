// APB4 master driver
#include "apb.h"

#include <cstdio>

namespace wk {

void Apb::drive(PortSample& s) {
  if (phase_ == Phase::Idle && !queue_.empty() && s.rst_n) {
    if (idle_ >= queue_.front().idle_before) phase_ = Phase::Setup;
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
    if (phase_ != Phase::Idle) {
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
    }
    idle_ = 0;
    return message;
  }

  switch (phase_) {
    case Phase::Idle:
      ++idle_;
      break;
    case Phase::Setup:
      phase_ = Phase::Access;
      waits_ = 0;
      break;
    case Phase::Access: {
      const ApbOp op = queue_.front();
      if (!s.pready) {
        ++waits_;
        const bool snapshot = !op.write && op.addr >= 0xA400 && op.addr < 0xA800;
        if (waits_ > (snapshot ? 2 * 256 : max_wait_states)) {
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
      result.cycle = s.cycle;
      result.dut_cycle = dut_cycle;
      // A snapshot word read also waits on copy writes; the model checks how long
      const bool snapshot = !op.write && op.addr >= 0xA400 && op.addr < 0xA800;
      const int expected_waits = op.write ? 0 : 1;
      if (snapshot ? waits_ < expected_waits : waits_ != expected_waits) {
        std::snprintf(text, sizeof text, "APB %s 0x%04x: %d wait states, expected %d",
                      op.write ? "write" : "read", op.addr, waits_, expected_waits);
        message = text;
      }
      queue_.pop_front();
      ++completed_;
      idle_ = 0;
      phase_ = Phase::Idle;
      if (!queue_.empty() && queue_.front().idle_before == 0) phase_ = Phase::Setup;
      if (observer) observer(result);
      if (op.done) op.done(result);
      break;
    }
  }
  return message;
}

}  // namespace wk
