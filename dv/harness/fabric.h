// Sideband fabric between sockets
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "link_frame.h"

namespace wk {

// Link inputs of one socket for one cycle
struct LinkIn {
  bool tx_ready = true;
  bool rx_valid = false;
  bool rx_sof = false;
  uint16_t rx_data = 0;
};

// Link outputs of one socket as they were before an edge
struct LinkOut {
  bool tx_valid = false;
  bool tx_sof = false;
  uint16_t tx_data = 0;
};

// One direction between a member and socket 0: up carries the member's frames, down the coordinator's
struct FabricPath {
  int latency_min = 20;
  int latency_max = 200;
  double loss = 0.0;
  double bit_error = 0.0;
  bool cut = false;

  // Frames taken, lost to the loss rate or a cut, corrupted, and delivered
  uint64_t taken = 0;
  uint64_t lost = 0;
  uint64_t corrupted = 0;
  uint64_t delivered = 0;
};

class Fabric {
 public:
  // Up to 16 sockets; latency bound of one control period
  static constexpr int kLatencyBound = 4000;

  Fabric(int sockets, uint64_t seed);

  int sockets() const { return sockets_; }
  FabricPath& up(int socket) { return up_[socket]; }
  FabricPath& down(int socket) { return down_[socket]; }
  const FabricPath& up(int socket) const { return up_[socket]; }
  const FabricPath& down(int socket) const { return down_[socket]; }

  // Settings of every path at once
  void set_latency(int low, int high);
  void set_loss(double loss);
  void set_bit_error(double rate);
  void cut(int socket, bool up_cut, bool down_cut);

  // Transmit back-pressure: ready low for the next cycles, or at random with a chance per cycle
  void hold_ready(int socket, uint64_t cycles);
  void set_ready_chance(double chance) { ready_low_chance_ = chance; }

  // Beats between two frames that a receiver sees with valid low, drawn per frame, and gaps inside a frame
  void set_gaps(int between, double inside) {
    gap_between_ = between;
    gap_inside_ = inside;
  }

  // Inputs of every socket for the cycle about to end
  const LinkIn& in(int socket) const { return in_[socket]; }

  // One edge: the outputs and reset of each socket as they were before it. Transmit beats are taken
  // where ready was high, and the inputs of the next cycle are drawn.
  void edge(const std::vector<LinkOut>& out, const std::vector<bool>& rst_n);

  // Frames in flight or queued toward a socket
  int in_flight(int socket) const;
  // Every frame the fabric took, in order, for the platform checker and the printouts
  struct Record {
    uint64_t cycle = 0;
    int from = 0;
    int to = 0;
    int beats = 0;
    bool lost = false;
    bool corrupted = false;
    LinkFrame frame;
  };
  std::vector<Record> taken_log;
  bool keep_log = false;

  uint64_t cycle() const { return cycle_; }
  uint64_t beats_taken() const { return beats_taken_; }
  std::string summary() const;
  // Protocol faults of the senders that the fabric saw (a beat changed while ready was low)
  std::vector<std::string> faults;

 private:
  struct Flight {
    uint64_t due = 0;
    int from = 0;
    std::vector<uint16_t> beats;
  };
  struct Receiver {
    std::deque<Flight> queue;
    std::vector<uint16_t> beats;
    size_t next = 0;
    int gap = 0;
  };
  struct Sender {
    std::vector<uint16_t> beats;
    bool held = false;
    LinkOut last;
  };

  FabricPath& path(int from, int to);
  void route(int from, std::vector<uint16_t> beats);
  void corrupt(std::vector<uint16_t>& beats);

  int sockets_;
  std::mt19937_64 rng_;
  std::vector<FabricPath> up_;
  std::vector<FabricPath> down_;
  std::vector<LinkIn> in_;
  std::vector<Sender> senders_;
  std::vector<Receiver> receivers_;
  std::vector<uint64_t> ready_hold_;
  std::vector<std::vector<uint64_t>> last_due_;
  double ready_low_chance_ = 0.0;
  int gap_between_ = 0;
  double gap_inside_ = 0.0;
  uint64_t cycle_ = 0;
  uint64_t beats_taken_ = 0;
};

}  // namespace wk
