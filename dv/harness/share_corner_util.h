// Helpers of the directed sharing tests
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "share_coord_check.h"
#include "sockets.h"

namespace wk {

// Locked settings of the region, in control periods
struct ShareTiming {
  uint32_t epoch = 8;
  uint32_t timeout = 16;
  uint32_t retry = 4;
  uint32_t loss = 12;
};
ShareTiming share_timing(const Options& opt, const ShareTiming& defaults);

// A platform with the coordinator reference beside it
struct ShareBench {
  ShareBench(Context& ctx, int default_sockets, const ShareTiming& timing);
  ~ShareBench();

  Context& ctx;
  ShareSetup setup;
  ShareTiming timing;
  std::unique_ptr<Platform> platform;
  std::unique_ptr<ShareCoordCheck> coord;
  Platform& p() { return *platform; }
  // Floor per socket written with sharing off before the start, 0 to keep SHARE_FLOOR_RESET
  std::vector<uint32_t> floors;

  // Reset, bring up, the timing written with sharing off, P; true once every socket is in contact
  bool start(uint64_t max_cycles = 140 * kSharePeriod);
  // Step to the given number of epochs after the present one, then on by `periods` control periods
  void wait_epochs(int epochs, uint64_t periods = 2);
  bool wait_contact(int s, uint64_t max_cycles);
  // Every socket's S against the fill with every socket in contact
  int compare_shares(bool report);
  // Frame beats into a socket's receive port, one a cycle in place of the fabric's, then three idle cycles
  void inject(int s, const std::vector<uint16_t>& beats, bool mark_first = true);
  bool injecting() const;
  // Reset of one socket in mid-operation and its set-up again
  void reset_socket(int s, int cycles = 6);
  // Disable and enable with the platform's consent, the ceiling at F while disabled
  void disable_socket(int s);
  void enable_socket(int s);
  uint32_t state(int s) { return p().read(0, share_reg::socket_state(s)); }
  void finish();

 private:
  static constexpr uint32_t kFirst = 1u << 16;
  static constexpr uint32_t kIdle = 1u << 17;
  std::vector<std::deque<uint32_t>> inject_;
  bool finished_ = false;
};

// Frame beats of a report or a grant with chosen fields
std::vector<uint16_t> share_frame(uint8_t type, int src, int dst, uint8_t seq, uint32_t value);

}  // namespace wk
