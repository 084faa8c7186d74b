// Verilated top wrapper
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vwk_pcu.h"
#include "ports.h"
#include "vbits.h"
#include "verilated.h"

namespace wk {

// Straps and link ports, where the model has them; the overloads taking long are picked only when
// the model lacks the ports, so that one harness builds against either
template <typename Top>
auto drive_share(Top& t, const PortSample& s, int) -> decltype(t.i_socket_id = 0, void()) {
  t.i_socket_id = s.socket_id;
  t.i_socket_count = s.socket_count;
  t.i_share_strap = s.share_strap;
  t.i_link_tx_ready = s.link_tx_ready;
  t.i_link_rx_valid = s.link_rx_valid;
  t.i_link_rx_sof = s.link_rx_sof;
  t.i_link_rx_data = s.link_rx_data;
}
template <typename Top>
void drive_share(Top&, const PortSample&, long) {}

template <typename Top>
auto sample_share(const Top& t, PortSample& s, int) -> decltype(s.link_tx_data = t.o_link_tx_data, void()) {
  s.link_tx_valid = t.o_link_tx_valid;
  s.link_tx_sof = t.o_link_tx_sof;
  s.link_tx_data = t.o_link_tx_data;
}
template <typename Top>
void sample_share(const Top&, PortSample&, long) {}

template <typename Top>
constexpr auto top_has_share(int) -> decltype(std::declval<Top&>().i_socket_id, bool()) {
  return true;
}
template <typename Top>
constexpr bool top_has_share(long) {
  return false;
}

// The straps and link ports exist in this build
constexpr bool kHasSharePorts = top_has_share<Vwk_pcu>(0);

// Drives a PortSample's inputs into the model and reads its outputs back
class Dut {
 public:
  Dut(uint64_t seed, const std::vector<std::string>& plusargs) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));

    // Verilator plusargs given on the command line override the defaults above
    std::vector<const char*> argv{"wk_sim"};
    for (const std::string& arg : plusargs) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    top_ = std::make_unique<Vwk_pcu>(context_.get(), "wk_pcu");
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    top_->eval();
  }

  ~Dut() {
    make_current();
    top_->final();
  }

  Vwk_pcu& top() { return *top_; }

  void apply(const PortSample& s) {
    Vwk_pcu& t = *top_;
    t.i_rst_n = s.rst_n;
    for (int i = 0; i < kNumSites; ++i) {
      wk_tb::put_bits(t.i_sense_code, 10 * i, 10, s.sense_code[i]);
      wk_tb::put_bits(t.i_sense_valid, i, 1, s.sense_valid[i]);
    }
    for (int i = 0; i < kNumCores; ++i) {
      wk_tb::put_bits(t.i_core_events, 8 * i, 8, s.core_events[i]);
      wk_tb::put_bits(t.i_core_req_level, 3 * i, 3, s.core_req_level[i]);
      wk_tb::put_bits(t.i_core_boost_req, i, 1, s.core_boost_req[i]);
      wk_tb::put_bits(t.i_ldo_fault, i, 1, s.ldo_fault[i]);
    }
    for (int d = 0; d < kNumDomains; ++d) {
      wk_tb::put_bits(t.i_domain_temp, 10 * d, 10, s.domain_temp[d]);
      wk_tb::put_bits(t.i_vr_cmd_ready, d, 1, s.vr_cmd_ready[d]);
      wk_tb::put_bits(t.i_vr_rsp_valid, d, 1, s.vr_rsp_valid[d]);
      wk_tb::put_bits(t.i_vr_rsp_vid, 8 * d, 8, s.vr_rsp_vid[d]);
      wk_tb::put_bits(t.i_vr_rsp_error, d, 1, s.vr_rsp_error[d]);
      wk_tb::put_bits(t.i_cg_cmd_ready, d, 1, s.cg_cmd_ready[d]);
      wk_tb::put_bits(t.i_cg_rsp_valid, d, 1, s.cg_rsp_valid[d]);
      wk_tb::put_bits(t.i_cg_rsp_ratio, 6 * d, 6, s.cg_rsp_ratio[d]);
      wk_tb::put_bits(t.i_cg_rsp_error, d, 1, s.cg_rsp_error[d]);
    }
    t.i_therm_trip = s.therm_trip;
    t.i_psel = s.psel;
    t.i_penable = s.penable;
    t.i_pwrite = s.pwrite;
    t.i_paddr = s.paddr;
    t.i_pwdata = s.pwdata;
    t.i_pstrb = s.pstrb;
    t.i_pprot = 0;
    drive_share(t, s, 0);
  }

  void read(PortSample& s) const {
    const Vwk_pcu& t = *top_;
    for (int i = 0; i < kNumCores; ++i) {
      s.core_boost_ack[i] = wk_tb::get_bits(t.o_core_boost_ack, i, 1);
      s.core_throttle[i] = static_cast<uint8_t>(wk_tb::get_bits(t.o_core_throttle, 2 * i, 2));
      s.core_grant[i] = static_cast<uint16_t>(wk_tb::get_bits(t.o_core_grant, 16 * i, 16));
      s.ldo_regulate[i] = wk_tb::get_bits(t.o_ldo_regulate, i, 1);
      s.ldo_vid[i] = static_cast<uint8_t>(wk_tb::get_bits(t.o_ldo_vid, 8 * i, 8));
    }
    for (int d = 0; d < kNumDomains; ++d) {
      s.clk_stretch[d] = wk_tb::get_bits(t.o_clk_stretch, d, 1);
      s.vr_cmd_valid[d] = wk_tb::get_bits(t.o_vr_cmd_valid, d, 1);
      s.vr_cmd_vid[d] = static_cast<uint8_t>(wk_tb::get_bits(t.o_vr_cmd_vid, 8 * d, 8));
      s.cg_cmd_valid[d] = wk_tb::get_bits(t.o_cg_cmd_valid, d, 1);
      s.cg_cmd_ratio[d] = static_cast<uint8_t>(wk_tb::get_bits(t.o_cg_cmd_ratio, 6 * d, 6));
    }
    s.prdata = t.o_prdata;
    s.pready = t.o_pready;
    s.pslverr = t.o_pslverr;
    s.irq = t.o_irq;
    sample_share(t, s, 0);
  }

  // Make this model's context the one that VPI lookups and assertions of this thread use
  void make_current() { Verilated::threadContextp(context_.get()); }

  // Evaluate with the clock low, then raise it
  void settle() {
    top_->i_clk = 0;
    top_->eval();
  }

  // Lower the clock without evaluating. No logic acts on the falling edge, and settle() evaluates
  // before the next rise, so an evaluation here would only repeat the input logic.
  void rise() {
    context_->timeInc(1);
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->i_clk = 0;
  }

  bool finished() const { return context_->gotFinish(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vwk_pcu> top_;
};

}  // namespace wk
