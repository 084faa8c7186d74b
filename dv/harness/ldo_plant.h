// Per-core LDO plant
#pragma once

#include <cstdint>
#include <vector>

#include "../../sw/wk_pcu_regs.h"
#include "apb.h"
#include "ports.h"

namespace wk {

constexpr int kLdoTrimMax = 63;

// LDO register addresses under short names
constexpr uint16_t kLdoCtrl = WK_PCU_LDO_CTRL;
constexpr uint16_t kLdoHeadroom = WK_PCU_LDO_HEADROOM;
constexpr uint16_t kLdoSwitch = WK_PCU_LDO_SWITCH;
constexpr uint16_t kLdoVidMin = WK_PCU_LDO_VID_MIN;
constexpr uint16_t kLdoFault = WK_PCU_LDO_FAULT;
constexpr uint16_t kLdoFaultHi = WK_PCU_LDO_FAULT_HI;
inline uint16_t ldo_held_vid_addr(int domain) { return static_cast<uint16_t>(WK_PCU_LDO_HELD_VID(domain)); }
inline uint16_t ldo_core_addr(int core) { return static_cast<uint16_t>(WK_PCU_LDO_CORE(core)); }
inline uint16_t ldo_core_state_addr(int core) { return static_cast<uint16_t>(WK_PCU_LDO_CORE_STATE(core)); }

// LDO settings as software last wrote them, taken from completed APB writes
struct LdoRegs {
  bool enable = false;
  int droop_level = 0;
  int headroom = 0;
  int switch_time = 0;
  int vid_min = 0;
  std::vector<bool> core_enable = std::vector<bool>(kNumCores);
  std::vector<int> trim = std::vector<int>(kNumCores);

  void reset() { *this = LdoRegs(); }
  void write(const ApbResult& result);
};

// One LDO per core between its domain's rail and the core. Voltages are in VID codes.
class LdoPlant {
 public:
  enum class Bypass { Step, Ramp };

  // Settings
  double slew = 0.5;          // regulated output, codes per cycle
  int switch_cycles = 0;      // bypass reaches the rail within this many cycles
  double dropout = 2.0;       // rail needed above the setpoint
  Bypass bypass = Bypass::Step;  // Step holds the old output until the switch time ends
  bool fault_on_dropout = false;
  double fault_sag = 0.0;     // codes lost in each cycle with the fault pin high while regulating

  LdoPlant();

  // Rail coupling. Codes by which each domain's rail lies below its regulator's VID in the cycle
  // about to be sampled, as a PDN model delivers the rail; 0 while no model is coupled, and then
  // the plant behaves as it did before the coupling. couple_ldo_rail() in ldo_util.h sets them in
  // each cycle through sense_rail().
  std::vector<double> rail_drop = std::vector<double>(kNumDomains);
  bool rail_coupled = false;

  // Core voltage at the end of the last cycle, and its lowest value during it
  std::vector<double> out = std::vector<double>(kNumCores);
  std::vector<double> core_low = std::vector<double>(kNumCores);
  // The lowest value as the per-core rule judges it. The plant is run a second time on rails at
  // the regulator's VID, as the domain rule takes the rail, from the same regulated outputs: what
  // the LDO makes while it regulates counts as it is, and what the rail pulls down in bypass counts
  // without the rail's droop below the VID, which is the droop response's concern. Equal to
  // core_low while no rail drop is coupled.
  std::vector<double> low = std::vector<double>(kNumCores);
  // Consecutive bypass cycles, saturating
  std::vector<int> bypass_cycles = std::vector<int>(kNumCores);
  uint64_t dropout_cycles = 0;

  // Fault pins
  void pulse(int core, int cycles);
  void pulse(const std::vector<int>& cores, int cycles);
  void hold(int core, bool high);
  void release_all();
  bool pin(int core) const { return held_[core] || pulse_left_[core] > 0 || dropout_fault_[core]; }

  // Start every core at the rail of its domain
  void settle(const std::vector<int>& rails);

  void drive(PortSample& s) const;
  // Rail coupling, once the PDN has stepped for the cycle about to be sampled: take each domain's
  // rail drop (codes below the regulator's VID `rails`) and drive the dropout detector of that
  // same cycle. With fault_on_dropout, a regulating core whose rail is short of its setpoint plus
  // the dropout raises its pin in the cycle it loses regulation.
  void sense_rail(PortSample& s, const std::vector<int>& rails, const std::vector<double>& drop);
  // Advance one cycle: rails in force during it and after the edge that ends it, less rail_drop
  void tick(const PortSample& s, const std::vector<int>& rail_before, const std::vector<int>& rail_after);

 private:
  std::vector<bool> held_ = std::vector<bool>(kNumCores);
  std::vector<int> pulse_left_ = std::vector<int>(kNumCores);
  std::vector<bool> dropout_fault_ = std::vector<bool>(kNumCores);
  std::vector<double> bypass_from_ = std::vector<double>(kNumCores);
  // End of the last cycle as the per-core rule takes it (see low)
  std::vector<double> ref_out_ = std::vector<double>(kNumCores);
};

}  // namespace wk
