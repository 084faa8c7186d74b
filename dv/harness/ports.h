// Top-level port sample
#pragma once

#include <cstdint>
#include <vector>

#ifndef WK_NUM_CORES
#define WK_NUM_CORES 32
#endif
#ifndef WK_NUM_SITES
#define WK_NUM_SITES 8
#endif
#ifndef WK_NUM_BINS
#define WK_NUM_BINS 8
#endif
#ifndef WK_NUM_SOCKETS
#define WK_NUM_SOCKETS 8
#endif

namespace wk {

constexpr int kNumCores = WK_NUM_CORES;
constexpr int kNumSites = WK_NUM_SITES;
constexpr int kNumBins = WK_NUM_BINS;
constexpr int kNumDomains = 8;
constexpr int kNumLevels = 8;
constexpr int kNumSockets = WK_NUM_SOCKETS;

// Domain of a core, as the specification's parameter table gives it
constexpr int domain_of_core(int core) { return core * kNumDomains / kNumCores; }

// Every port of wk_pcu as seen at one rising edge: inputs as driven before
// the edge, outputs as they were before the edge.
struct PortSample {
  uint64_t cycle = 0;
  bool rst_n = false;

  // Sensors
  std::vector<uint16_t> sense_code = std::vector<uint16_t>(kNumSites);
  std::vector<bool> sense_valid = std::vector<bool>(kNumSites);

  // Cores
  std::vector<uint8_t> core_events = std::vector<uint8_t>(kNumCores);
  std::vector<uint8_t> core_req_level = std::vector<uint8_t>(kNumCores);
  std::vector<bool> core_boost_req = std::vector<bool>(kNumCores);
  std::vector<bool> core_boost_ack = std::vector<bool>(kNumCores);
  std::vector<uint8_t> core_throttle = std::vector<uint8_t>(kNumCores);
  std::vector<uint16_t> core_grant = std::vector<uint16_t>(kNumCores);

  // Thermal
  std::vector<uint16_t> domain_temp = std::vector<uint16_t>(kNumDomains);
  bool therm_trip = false;

  // Clock stretch
  std::vector<bool> clk_stretch = std::vector<bool>(kNumDomains);

  // LDOs
  std::vector<bool> ldo_regulate = std::vector<bool>(kNumCores);
  std::vector<uint8_t> ldo_vid = std::vector<uint8_t>(kNumCores);
  std::vector<bool> ldo_fault = std::vector<bool>(kNumCores);

  // Regulator ports
  std::vector<bool> vr_cmd_valid = std::vector<bool>(kNumDomains);
  std::vector<uint8_t> vr_cmd_vid = std::vector<uint8_t>(kNumDomains);
  std::vector<bool> vr_cmd_ready = std::vector<bool>(kNumDomains);
  std::vector<bool> vr_rsp_valid = std::vector<bool>(kNumDomains);
  std::vector<uint8_t> vr_rsp_vid = std::vector<uint8_t>(kNumDomains);
  std::vector<bool> vr_rsp_error = std::vector<bool>(kNumDomains);

  // Clock-generator ports
  std::vector<bool> cg_cmd_valid = std::vector<bool>(kNumDomains);
  std::vector<uint8_t> cg_cmd_ratio = std::vector<uint8_t>(kNumDomains);
  std::vector<bool> cg_cmd_ready = std::vector<bool>(kNumDomains);
  std::vector<bool> cg_rsp_valid = std::vector<bool>(kNumDomains);
  std::vector<uint8_t> cg_rsp_ratio = std::vector<uint8_t>(kNumDomains);
  std::vector<bool> cg_rsp_error = std::vector<bool>(kNumDomains);

  // APB
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;

  // Interrupt
  bool irq = false;

  // Sharing straps, 0 for a block that does not share
  uint8_t socket_id = 0;
  uint8_t socket_count = 0;
  bool share_strap = false;

  // Sideband link
  bool link_tx_valid = false;
  bool link_tx_sof = false;
  uint16_t link_tx_data = 0;
  bool link_tx_ready = true;
  bool link_rx_valid = false;
  bool link_rx_sof = false;
  uint16_t link_rx_data = 0;
};

}  // namespace wk
