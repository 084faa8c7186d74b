// Reference of per-core LDO control
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "ports.h"

namespace wk {

// The LDO lanes of "Per-core LDO control", one edge at a time
class LdoRef {
 public:
  static constexpr uint8_t kHeldNone = 255;
  static constexpr uint8_t kBypassMax = 255;
  static constexpr uint16_t kIrqFault = 1u << 11;
  static constexpr uint8_t kEventType = 10;

  // Values before one edge, as the lanes see them
  struct Inputs {
    std::array<uint8_t, kNumDomains> nominal{};   // N of each domain
    std::array<bool, kNumDomains> ready{};        // sequencer running with its VID known
    std::array<int, kNumDomains> level{};         // droop level of each domain
    std::vector<bool> pin = std::vector<bool>(kNumCores);  // i_ldo_fault as this edge samples it
    std::vector<bool> clear = std::vector<bool>(kNumCores);  // LDO_FAULT bit written with 1 at this edge
    bool event_ready = true;  // holding register of the LDO source empty or taken at this edge
  };

  // One lane after the last edge
  struct Lane {
    bool regulate = false;          // R, o_ldo_regulate
    uint8_t setpoint = 0;           // V, o_ldo_vid
    uint8_t bypass = kBypassMax;    // B
    uint8_t held = kHeldNone;       // H
    bool fault = false;             // X, LDO_FAULT bit
    bool stall = false;             // Z, throttle forced to 3
    std::array<bool, 2> sync{};     // two-flop synchronizer, [1] is Y
    std::array<bool, 2> rise{};     // pin rises still in the synchronizer
    bool pin = false;               // pin as the last edge sampled it
    int trim_used = 0;              // T from which V was made
    int trim_last = 0;              // trim in force in the last regulating cycle
    uint32_t bypass_cycles = 0;     // cycles since the lane left regulation, not saturating
    bool ever_regulated = false;
  };

  LdoRef();
  void reset();
  void edge(const Inputs& in);

  // Lane state after the last edge, as seen in the cycle that follows it
  const Lane& lane(int core) const { return lanes_[core]; }
  bool regulating(int core) const { return lanes_[core].regulate; }
  int setpoint(int core) const { return lanes_[core].setpoint; }
  bool stalled(int core) const { return lanes_[core].stall; }
  bool fault(int core) const { return lanes_[core].fault; }
  int held(int core) const { return lanes_[core].held; }
  // W against the present LDO_SWITCH, as LDO_CORE_STATE.SWITCHED reads it
  bool switch_served(int core) const { return lanes_[core].bypass >= switch_time_; }
  // Held VID of a domain, 255 for an empty one
  int held_vid(int domain) const;
  // Trim in force of "Per-core voltage invariant": the regulating trim, the last regulating trim in
  // the first LDO_SWITCH cycles of a bypass, else 0
  int trim_in_force(int core) const;
  // From the edge that samples the fault pin rising until the stall it causes has ended
  bool exempt(int core) const;

  // Events of the last edge: fault edges, and the core loaded into the holding register (-1 none)
  const std::vector<bool>& fault_edges() const { return fault_edges_; }
  bool any_fault_edge() const { return any_fault_edge_; }
  int event_core() const { return event_core_; }
  bool pending(int core) const { return pending_[core]; }
  uint64_t fault_edge_count() const { return fault_edge_count_; }
  uint64_t events_loaded() const { return events_loaded_; }

  // Settings
  bool enabled() const { return enable_; }
  int droop_level() const { return droop_level_; }
  int headroom() const { return headroom_; }
  int switch_time() const { return switch_time_; }
  int vid_min() const { return vid_min_; }
  bool core_enabled(int core) const { return core_enable_[core]; }
  int trim(int core) const { return trim_[core]; }

  // Registers of the LDO region
  bool mapped(uint16_t offset) const;
  bool write_legal(uint16_t offset) const;
  // A write of LDO_FAULT or LDO_FAULT_HI acts through Inputs::clear at its edge, not here
  void write(uint16_t offset, uint32_t data);
  uint32_t read(uint16_t offset) const;
  // Cores whose LDO_FAULT bit a write of `data` at `offset` clears
  static void clear_bits(uint16_t offset, uint32_t data, std::vector<bool>* clear);

 private:
  bool enable_ = false;
  int droop_level_ = 0;
  int headroom_ = 0;
  int switch_time_ = 0;
  int vid_min_ = 0;
  std::vector<bool> core_enable_;
  std::vector<int> trim_;

  std::vector<Lane> lanes_;
  std::vector<bool> pending_;
  std::vector<bool> fault_edges_;
  bool any_fault_edge_ = false;
  int event_core_ = -1;
  uint64_t fault_edge_count_ = 0;
  uint64_t events_loaded_ = 0;
};

}  // namespace wk
