// Sharing coordinator reference
#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "link_frame.h"
#include "ports.h"
#include "share_ref.h"

namespace wk {

// The coordinator's table and rules, stepped once per edge of socket 0. It takes the reports of the receive
// port and of socket 0's member, follows the order in which the design issues where the rules leave room,
// and checks every issue, every grant frame sent, every target, event and the table sum
class ShareCoordRef {
 public:
  enum State : uint8_t { kStart = 0, kContact = 1, kQuiet = 2, kOut = 3 };

  struct Entry {
    uint8_t state = kStart;
    uint32_t committed = 0;
    uint32_t pending = 0;
    bool pending_valid = false;
    bool seen = false;
    LinkFrame report;
    bool first_after_reclaim = false;
    uint8_t newest = 0;
    uint32_t newest_value = 0;
    bool issued = false;
    uint8_t unanswered = 0;
    bool held = false;
    uint32_t target = 0;
    bool mismatch = false;

    // Sent edges as the coordinator sees them
    bool newest_wait = false;
    bool newest_known = false;
    uint64_t newest_sent = 0;
    bool oldest_wait = false;
    bool oldest_known = false;
    uint64_t oldest_sent = 0;
    bool sent_any = false;
    uint64_t last_sent = 0;
    uint64_t quiet_end = 0;

    // Grant waiting in its slot, or taken by the framer and not yet sent
    std::optional<LinkFrame> slot;
    std::optional<LinkFrame> on_wire;
    // A grant to socket 0, taken by the member one edge after its issue
    std::optional<LinkFrame> loop;
  };

  // What socket 0 shows at one edge
  struct Edge {
    uint64_t time = 0;            // timestamp of the cycle the edge ends
    bool running = false;         // out of reset with sharing enabled after the edge
    bool start = false;           // the edge is a start edge
    uint64_t platform = 0;        // settings after the edge
    uint32_t floor_value = 0;
    uint32_t epoch = 8, timeout = 16, retry = 4, loss = 12;
    int count = 0;
    // Socket 0's member after the edge
    // After the pass that answers a grant, H is S, because that pass's budget is at most S
    uint32_t member_hold = 0, member_share = 0, member_demand = 0, member_floor = 0;
    uint8_t member_weight = 1;
    bool member_ack = false;
    uint8_t member_seq = 0;
    // Issue at this edge and event pulses of the cycle that the next edge ends, from the coordinator's ports
    bool issue = false;
    LinkFrame issued;
    uint32_t left_next = 0, reclaimed_next = 0, mismatch_next = 0;
  };

  void reset();
  void edge(const PortSample& s, const Edge& in);

  const Entry& entry(int s) const { return table_[static_cast<size_t>(s)]; }
  uint64_t held_platform() const { return held_p_; }
  uint64_t sum() const;
  bool start_quiet() const { return quiet_running_; }
  uint64_t epochs() const { return epochs_; }
  const std::vector<uint32_t>& targets() const { return last_targets_; }
  uint64_t epoch_edge() const { return epoch_edge_; }

  // Prints every report, issue and epoch table
  bool trace = false;
  // Counts of what was checked
  uint64_t issues_checked = 0, frames_checked = 0, reports_taken = 0, epochs_checked = 0, retries = 0,
           held_issues = 0, probes = 0, losses = 0, reclaims = 0;
  std::vector<std::string> take_messages();
  int errors() const { return errors_; }

 private:
  struct Planned {
    int socket = 0;
    uint8_t state = 0;
    bool done = false;
  };

  void note(uint64_t time, const std::string& text);
  void start(const Edge& in);
  void take_report(int s, const LinkFrame& f, const Edge& in);
  void receive(const PortSample& s, const Edge& in);
  void transmit(const PortSample& s, const Edge& in);
  void sent(int s, uint64_t time);
  void leave(int s, uint64_t time);
  void reclaim(int s);
  void epoch(const Edge& in);
  void check_issue(const Edge& in);
  void register_targets();
  int next_planned(const Edge& in);
  LinkFrame count_grant(int s, uint32_t value, bool probe, const Edge& in);
  void issue(int s, uint32_t value, bool probe, const Edge& in);
  void eighth(int s, uint32_t value, const Edge& in);
  void eighth_due(const Edge& in);
  uint32_t raise_value(int s, const Edge& in);

  std::array<Entry, 16> table_{};
  int count_ = 0;
  bool running_ = false;
  uint64_t start_time_ = 0;
  bool quiet_running_ = false;
  int reclaim_next_ = 0;
  uint64_t held_p_ = 0;
  uint64_t platform_ = 0;
  uint32_t floor_ = 0;
  uint32_t timeout_ = 16;
  uint32_t strobes_ = 0;
  uint64_t epochs_ = 0;
  uint64_t epoch_edge_ = 0;
  std::vector<uint32_t> last_targets_;
  std::vector<Planned> plan_;
  size_t plan_next_ = 0;
  bool registered_ = true;

  // Receive port
  std::vector<uint16_t> rx_beats_;
  bool rx_open_ = false;
  std::optional<FrameBeats> judged_;
  // Socket 0's member: epoch report of the edge before, and an owed answer
  bool loop_report_due_ = false;
  bool owed_ = false;
  bool owed_kept_ = false;
  uint64_t owed_from_ = 0;

  // Transmit port
  std::vector<uint16_t> tx_beats_;
  int tx_socket_ = -1;

  // Events of this edge, from the pulses read one edge before, and the reference's own
  uint32_t left_seen_ = 0, reclaimed_seen_ = 0, mismatch_seen_ = 0;
  uint32_t left_ = 0, reclaimed_ = 0, mismatch_ = 0;

  std::vector<std::string> messages_;
  int errors_ = 0;
};

}  // namespace wk
