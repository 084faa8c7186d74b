// Coordinator edges seen at the top
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "loop_util.h"
#include "share_util.h"

namespace wk {

// A grant frame at socket 0's transmit port: the cycle of its first beat 0 and the cycle whose ending edge
// took its beat 6, which is the edge at which it counts as sent
struct EdgeGrant {
  int dst = -1;
  int64_t first = -1;
  int64_t sent = -1;
  bool crc_ok = false;
  LinkFrame frame;
};

// A frame at socket 0's receive port and the cycle of its seventh beat
struct EdgeReport {
  int64_t last = -1;
  bool crc_ok = false;
  LinkFrame frame;
};

// The specification gives the edge of each issue, but not the edge at which an issued grant enters its slot. The
// loss test reads the retry's issue edge in SOCK_STATE on both sides and sees its frame begin three cycles later,
// and every frame check takes that distance.
constexpr int64_t kIssueToFrame = 3;

// Read of one register whose first access cycle is fixed in advance
struct EdgeRead {
  int socket = 0;
  uint16_t addr = 0;
  int64_t first = 0;
  std::string label;
  bool pushed = false;
  bool done = false;
  bool missed = false;
  ApbResult result;
};

// Watches socket 0's link ports and runs reads at chosen cycles, all on socket 0's time base
class EdgeWatch {
 public:
  explicit EdgeWatch(ShareBench& bench);

  // Timestamp of the cycle that socket 0's last edge ended
  int64_t now() const { return bench_.p().socket(0).dut_cycle(); }
  void step_to(int64_t cycle);

  std::vector<EdgeGrant> grants;
  std::vector<EdgeReport> reports;
  // Called after every beat that socket 0 receives, with the beats of the open frame and their cycle
  std::function<void(const std::vector<uint16_t>& beats, int64_t cycle)> on_rx_beat;

  // Grant frames to socket s whose beat 0 came at or after `from`
  std::vector<const EdgeGrant*> grants_to(int s, int64_t from) const;
  // Last grant frame to socket s that started at or before `until`, or nullptr
  const EdgeGrant* last_started(int s, int64_t until) const;
  // Wait for the next grant frame to socket s that starts after now and is sent; nullptr on time-out
  const EdgeGrant* wait_grant(int s, uint64_t max_cycles);

  // Schedule a read, and run one to its end; a read whose first access misses its cycle fails
  EdgeRead* schedule(int s, uint16_t addr, int64_t first, const std::string& label);
  uint32_t read_at(int s, uint16_t addr, int64_t first, const std::string& label);
  void finish_read(EdgeRead* read);

  // Every entry in socket 0's log, popped; read it only where no event is due, since a pop holds the log's
  // move register for an edge
  std::vector<LogEntry> drain_log();

 private:
  void edge();

  ShareBench& bench_;
  std::vector<uint16_t> tx_beats_;
  int tx_index_ = -1;
  std::vector<uint16_t> rx_beats_;
  bool rx_open_ = false;
  std::vector<EdgeRead*> reads_;
  std::vector<std::unique_ptr<EdgeRead>> owned_;
};

// Offset of every timed read from its edge: 0 reads the cycle that the edge ends, 1 the cycle after
int edge_offset(Context& ctx);

// Check a read taken at `offset` from an edge against the value before and after it
void expect_edge_read(Context& ctx, const EdgeRead& read, int offset, uint32_t mask, uint32_t before,
                      uint32_t after);

// Check that the log holds exactly one event of a kind for socket s and that its TIME is `time`
void expect_event_time(Context& ctx, const std::vector<LogEntry>& entries, uint16_t kind, int s, int64_t time,
                       const char* what);

}  // namespace wk
