// Several sockets joined by the fabric
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "fabric.h"
#include "harness.h"
#include "share_ref.h"

namespace wk {

// Sharing region, from the register table of the specification
namespace share_reg {
constexpr uint16_t kCtrl = 0xD000;
constexpr uint16_t kPlatform = 0xD004;
constexpr uint16_t kFloor = 0xD008;
constexpr uint16_t kWeight = 0xD00C;
constexpr uint16_t kEpoch = 0xD010;
constexpr uint16_t kTimeout = 0xD014;
constexpr uint16_t kRetry = 0xD018;
constexpr uint16_t kLoss = 0xD01C;
constexpr uint16_t kStraps = 0xD020;
constexpr uint16_t kShare = 0xD024;
constexpr uint16_t kHold = 0xD028;
constexpr uint16_t kDemand = 0xD02C;
constexpr uint16_t kMember = 0xD030;
constexpr uint16_t kCoord = 0xD034;
constexpr uint16_t kSum = 0xD038;
constexpr uint16_t kHeldPlatform = 0xD03C;
constexpr uint16_t kTxFrames = 0xD040;
constexpr uint16_t kRxFrames = 0xD044;
constexpr uint16_t kDropCrc = 0xD048;
constexpr uint16_t kDropShort = 0xD04C;
constexpr uint16_t kDropType = 0xD050;
constexpr uint16_t kDropDest = 0xD054;
constexpr uint16_t kDropSrc = 0xD058;
constexpr uint16_t socket_c(int s) { return static_cast<uint16_t>(0xD100 + 32 * s); }
constexpr uint16_t socket_target(int s) { return static_cast<uint16_t>(0xD104 + 32 * s); }
constexpr uint16_t socket_pending(int s) { return static_cast<uint16_t>(0xD108 + 32 * s); }
constexpr uint16_t socket_state(int s) { return static_cast<uint16_t>(0xD118 + 32 * s); }
}  // namespace share_reg

// Sum over sockets of the grants in force against P, and against the earlier P after a lowering
struct PlatformCheck {
  uint64_t platform = 0;
  uint64_t earlier = 0;
  bool lowering = false;
  bool active = false;
  uint64_t edges = 0;
  uint64_t violations = 0;
  uint64_t highest = 0;
  double highest_ratio = 0.0;
  std::vector<std::string> messages;
};

struct SocketStraps {
  int count = 2;
  bool strap = true;
};

class Platform {
 public:
  // Builds one context per socket, each with its own plants, model and checks. Socket 0 is `main`, the
  // scenario's own context, which also takes the verdicts of every socket at finish()
  Platform(Context& main, const SocketStraps& straps);
  ~Platform();

  int count() const { return static_cast<int>(sockets_.size()); }
  Context& socket(int s) { return *sockets_[static_cast<size_t>(s)]; }
  Context& main() { return main_; }
  Fabric fabric;
  PlatformCheck check;

  // Clock, every socket together
  void step(uint64_t cycles = 1);
  bool wait_until(const std::function<bool()>& pred, uint64_t max_cycles);
  uint64_t cycle() const { return cycle_; }
  uint64_t reset_cycle() const { return reset_cycle_; }
  // Reset of every socket, or one socket while the others run
  void reset(int cycles = 4);
  void hold_reset(int s, bool low);
  // Straps take effect at the next reset of the socket
  void set_strap(int s, bool strap) { strap_[static_cast<size_t>(s)] = strap; }
  bool strap(int s) const { return strap_[static_cast<size_t>(s)]; }

  // APB on one socket while every socket runs
  ApbResult access(int s, bool write, uint16_t addr, uint32_t data = 0);
  uint32_t read(int s, uint16_t addr);
  void write_ok(int s, uint16_t addr, uint32_t data);
  void write_err(int s, uint16_t addr, uint32_t data);
  // The same read on every socket at once
  std::vector<uint32_t> read_all(uint16_t addr);

  // P at socket 0; a lowering holds the check to the earlier P until settle_platform()
  void write_platform(uint64_t p);
  void settle_platform();

  // Edges of the period strobe and the epoch, counted from the last reset of every socket
  uint64_t periods() const;

  // Per-cycle hook after every socket and the fabric have taken the edge
  std::vector<std::function<void()>> after_edge;

  // Fold every socket's model errors, invariant violations, check failures and the platform check into main
  void finish();
  void print_status(const char* title);

 private:
  void platform_edge();

  Context& main_;
  std::vector<Context*> sockets_;
  std::vector<std::unique_ptr<Context>> owned_;
  int progress_ = 0;
  std::vector<bool> strap_;
  std::vector<bool> reset_low_;
  std::vector<LinkOut> out_;
  std::vector<bool> rst_n_;
  uint64_t cycle_ = 0;
  uint64_t reset_cycle_ = 0;
  bool finished_ = false;
};

// Table power per level, so that D is 1,600 times the level plus one at any core count
constexpr uint16_t share_level_power(int level) {
  return static_cast<uint16_t>((level + 1) * 1600 / kNumCores);
}
// Table, a large ceiling and every core at one requested level, on every socket
void share_bring_up(Platform& p, int level, uint32_t ceiling = 200000);
void set_socket_level(Platform& p, int s, int level);
// Demand D of a socket whose cores all request `level` under `ceiling`
uint32_t share_demand(int level, uint32_t ceiling);

}  // namespace wk

namespace wk {

// Settings of a sharing run, each from --opt where given
struct ShareSetup {
  int sockets = 2;
  uint64_t platform = 0;  // 0: 3,000 per socket
  uint32_t ceiling = 200000;
  std::vector<int> level;
  std::vector<uint8_t> weight;
  int latency_min = 20;
  int latency_max = 400;
  double loss = 0.0;
  double bit_error = 0.0;
  double ready_low = 0.0;
};
ShareSetup share_setup(const Options& opt, int default_sockets);

constexpr uint64_t kSharePeriod = 4000;
constexpr uint64_t kShareEpoch = 8 * kSharePeriod;

// Cycles from the start edge of every socket, which the last reset set
uint64_t share_time(const Platform& p);
// Step to a time from the start edge
void share_step_to(Platform& p, uint64_t time);
// Reset, bring up, set P and the weights; returns when every socket of the coordinator's table is in contact
bool share_start(Platform& p, const ShareSetup& setup, uint64_t max_cycles);
// Set-up of one socket again after its reset; at socket 0 P returns to its reset value first, which the
// check treats as a lowering
void share_bring_up_socket(Platform& p, int s, const ShareSetup& setup);
// Targets of the specification's fill with every socket in contact
std::vector<uint32_t> share_reference(const Platform& p, const ShareSetup& setup);
// Every socket's S against the targets; returns the number that differ
int share_compare(Platform& p, const std::vector<uint32_t>& targets, bool report);

}  // namespace wk
