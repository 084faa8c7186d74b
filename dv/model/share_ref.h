// Sharing member reference
#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "link_frame.h"
#include "ports.h"

namespace wk {

// Weighted max-min fill of the coordinator's epoch: targets for the sockets in contact
struct ShareFillInput {
  uint64_t platform = 0;
  uint32_t floor_value = 0;
  // Per socket below the count: in contact, committed value, demand and weight of its last report
  std::vector<bool> contact;
  std::vector<uint32_t> committed;
  std::vector<uint32_t> demand;
  std::vector<uint8_t> weight;
};
std::vector<uint32_t> share_fill(const ShareFillInput& in);

// A grant as the member takes it
struct ShareGrant {
  uint32_t value = 0;
  uint32_t floor_value = 0;
  uint8_t timeout = 0;
  uint8_t seq = 0;
};

// Coordinator events that a coordinator reference (or a probe) hands to the event source
struct ShareCoordEvents {
  uint32_t left = 0;
  uint32_t reclaimed = 0;
  uint32_t mismatch = 0;
};

// Member, link counters and the member's registers, one edge at a time
class ShareRef {
 public:
  static constexpr uint16_t kIrqContact = 1u << 13;
  static constexpr uint16_t kIrqFloor = 1u << 14;
  static constexpr uint8_t kEventType = 12;
  static constexpr uint32_t kFloorReset = 1000;
  static constexpr uint64_t kPeriod = 4000;
  static constexpr uint64_t kStartQuiet = (63 + 3) * kPeriod;
  enum MemberState : uint8_t { kNone = 0, kContact = 1, kLost = 2 };
  enum EventKind : uint8_t { kMemberLost = 1, kMemberRegained = 2, kSocketLeft = 3, kSocketReclaimed = 4, kFloorMismatch = 5 };

  // What the block around the member does in the cycle the edge ends
  struct Inputs {
    uint64_t cycle = 0;          // timestamp of the cycle the edge ends
    bool strobe = false;         // the edge ends a period strobe cycle
    bool pass_start = false;     // the pass samples its budget in this cycle
    uint32_t local_budget = 0;   // release 1.2 budget of this cycle
    uint32_t hold_budgets = 0;   // largest budget among the pass in force and the one in progress
    uint32_t demand_sum = 0;     // demand sum of the pass in force
    // The pass in progress may have ended unseen, when its grants equal the last ones; then these are
    // the budgets and demand sum of the cycle as they would be after its end
    bool end_unseen = false;
    uint32_t hold_budgets_ended = 0;
    uint32_t demand_sum_ended = 0;
    bool pass_done = false;      // the pass registers its grants at this edge
    bool pass_done_unsure = false;
    bool event_ready = true;     // the log's holding register of the source takes an event at this edge
    bool write = false;          // a register write of the region completes at this edge
    uint16_t write_offset = 0;
    uint32_t write_data = 0;
  };

  void reset(const PortSample& s);
  void edge(const PortSample& s, const Inputs& in);

  // Grant of the coordinator to its own member at socket 0, issued at the edge just taken
  void loop_grant(const ShareGrant& grant) { loop_due_ = grant; }
  void coord_events(const ShareCoordEvents& events);
  // A coordinator reference or probe feeds socket 0's member
  bool loop_fed = false;

  // State after the last edge
  bool enabled() const { return enable_; }
  bool straps_error() const { return straps_error_; }
  bool share_known() const { return !(socket_id_ == 0 && enable_ && applied_ && !loop_fed); }
  uint32_t share() const { return enable_ ? share_ : floor_; }
  bool in_budget() const { return enable_; }
  uint32_t hold() const { return hold_; }
  uint32_t demand() const { return demand_; }
  uint8_t state() const { return state_; }
  uint32_t floor_value() const { return floor_; }
  uint64_t platform() const { return platform_; }
  uint8_t weight() const { return weight_; }
  int socket_id() const { return socket_id_; }
  int socket_count() const { return socket_count_; }
  uint64_t start_cycle() const { return start_cycle_; }
  uint32_t epoch_periods() const { return epoch_; }

  // Event entering the log's holding register at the edge just taken, and interrupt bits set there
  struct Event {
    uint8_t index = 0;
    uint8_t kind = 0;
  };
  const std::optional<Event>& event() const { return event_; }
  uint16_t irq_events() const { return irq_events_; }

  // Registers of the region
  bool mapped(uint16_t offset) const;
  bool write_error(uint16_t offset, uint32_t data) const;
  // Value in the cycle of the read; `care` masks what the member reference cannot know
  uint32_t read(uint16_t offset, uint32_t* care, uint32_t* alternative, bool* has_alternative) const;

  std::vector<std::string> take_messages();
  uint64_t reports_checked() const { return reports_checked_; }
  uint64_t grants_taken() const { return grants_taken_; }

 private:
  struct Counters {
    uint32_t tx = 0, rx = 0, crc = 0, shorts = 0, type = 0, dest = 0, src = 0;
  };

  void hold_start();
  void start(uint64_t cycle);
  void take_grant(const ShareGrant& grant, uint64_t cycle);
  void receive(const PortSample& s);
  void transmit(const PortSample& s);
  void note(const std::string& text);

  // Straps and settings
  bool reset_seen_ = false;
  int socket_id_ = 0;
  int socket_count_ = 0;
  bool strap_ = false;
  bool straps_error_ = true;
  bool enable_ = false;
  uint64_t platform_ = 0;
  uint32_t floor_ = kFloorReset;
  uint8_t weight_ = 1;
  uint32_t epoch_ = 8;
  uint32_t timeout_ = 16;
  uint32_t retry_ = 4;
  uint32_t loss_ = 12;

  // Member
  uint32_t share_ = kFloorReset;
  bool applied_ = false;
  uint8_t applied_seq_ = 0;
  uint32_t applied_floor_ = 0;
  uint8_t state_ = kNone;
  uint64_t timer_ = 0;
  bool owed_ = false;           // an answer is owed to a grant whose pass has not started
  bool owed_bound_ = false;     // the pass that answers it has started
  bool report_waits_ = false;
  bool report_unsure_ = false;
  uint32_t strobes_ = 0;
  uint64_t start_cycle_ = 0;
  uint32_t hold_ = 0, demand_ = 0;
  uint32_t hold_before_ = 0, demand_before_ = 0;
  uint32_t hold_two_ = 0, demand_two_ = 0;
  // Hold and demand as they are if a pass ended unseen, for the last three cycles
  std::array<uint32_t, 3> hold_ended_{};
  std::array<uint32_t, 3> demand_ended_{};
  // Member values of the cycle before a sent frame's first beat showed
  bool tx_open_ = false;
  std::array<uint32_t, 8> tx_holds_{};
  std::array<uint32_t, 8> tx_demands_{};
  bool tx_applied_ = false;
  uint8_t tx_seq_ = 0;
  uint8_t tx_weight_ = 0;
  uint32_t tx_floor_ = 0;

  // Link
  std::vector<uint16_t> rx_beats_;
  bool rx_open_ = false;
  bool rx_stray_counted_ = false;
  int shorts_due_ = 0;
  std::optional<FrameBeats> judged_;
  std::optional<ShareGrant> loop_due_;
  std::vector<uint16_t> tx_beats_;
  uint64_t tx_start_cycle_ = 0;
  Counters counters_;

  // Events
  bool pending_lost_ = false;
  bool pending_regained_ = false;
  ShareCoordEvents pending_coord_;
  ShareCoordEvents fresh_coord_;
  std::optional<Event> event_;
  uint16_t irq_events_ = 0;

  std::vector<std::string> messages_;
  uint64_t reports_checked_ = 0;
  uint64_t grants_taken_ = 0;
  uint64_t cycle_ = 0;
};

}  // namespace wk
