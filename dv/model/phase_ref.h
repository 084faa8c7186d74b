// Reference of phase-aligned clock stretching
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <vector>

#include "ports.h"

namespace wk {

// The trackers of "Phase-aligned clock stretching", one edge at a time, with
// the settings and status of the phase region
class PhaseRef {
 public:
  static constexpr uint16_t kIrqLost = 1u << 12;
  static constexpr uint8_t kEventType = 11;
  // Edges from an issue to the edge that takes its product
  static constexpr int kMulLatency = 5;
  static constexpr int kDelay = 7;
  static constexpr uint32_t kSettleMax = 65535;
  static constexpr uint32_t kCountMax = (1u << 24) - 1;

  enum State { kIdle = 0, kSeed = 1, kTrack = 2 };

  // Values in the cycle that one edge ends, as the trackers see them
  struct Inputs {
    std::vector<uint16_t> sample = std::vector<uint16_t>(kNumSites);  // spectrum input
    std::vector<bool> fault = std::vector<bool>(kNumSites);           // FAULT_LIVE
    std::vector<bool> flag = std::vector<bool>(kNumSites * kNumBins);
    std::vector<int16_t> average = std::vector<int16_t>(kNumSites * kNumBins);
    int ratio = 4;                                                    // R of the decimator
    int block_log = 10;                                               // BLOCK_LOG in force
    std::vector<uint8_t> mask = std::vector<uint8_t>(kNumSites);      // SITE_MASK
    // Bin result leaving wk_goertzel in the cycle
    bool res_valid = false;
    int res_bin = 0;
    std::vector<uint32_t> res_word = std::vector<uint32_t>(kNumSites);
    bool event_ready = true;  // holding register of the phase source empty or taken at this edge
  };

  struct Settings {
    bool enable = false;
    uint32_t site_enable = 0;
    uint32_t lead = 0;
    uint32_t width = 64;
    int dc_shift = 8;
    int lp_offset = 3;
    int kp_offset = 6;
    int ki_offset = 11;
    uint32_t range = 256;
    uint32_t amp = 1024;
    uint32_t settle = 2048;
    uint32_t lock_count = 1024;
    uint32_t unlock_count = 512;
  };

  struct Tracker {
    int64_t xp = 0, y = 0, b = 0;
    int ds = 0;  // shift of the DC blocker's pole
    uint32_t n = 0;
    State st = kIdle;
    int j = 0;
    uint32_t sw = 0;
    int sr = 0;
    int sn = 0;
    int si = 0;  // issues made: none, the range, the seed
    uint32_t g = 0;
    uint32_t f0 = 0;
    int k = 0;
    int64_t lo = 0, hi = 0;
    bool lk = false;
    uint32_t c = 0;
    int64_t cv = 0, sv = 0, mi = 0, mq = 0, i = 0, q = 0, m1 = 0, q1 = 0;
    bool z2 = false;
    int k2 = 0;
    int64_t q2 = 0, e = 0, p = 0;
    uint64_t fx = 0;  // integrator, 8 fraction bits
    uint32_t d = 0, theta = 0, ld = 0;
    bool rq = false;
    uint64_t epoch = 0;  // stops and restarts, which void a seed in flight
    uint32_t freq() const { return static_cast<uint32_t>(fx >> 8); }
    int64_t iv() const { return floor_shift(i, 10); }
    int64_t qv() const { return floor_shift(q, 10); }
  };

  struct Event {
    int site = 0;
    uint16_t data = 0;
  };

  PhaseRef();
  void reset();
  void edge(const Inputs& in);

  // State after the last edge, as seen in the cycle that follows it
  const Settings& settings() const { return settings_; }
  const Tracker& tracker(int site) const { return trackers_[site]; }
  uint8_t predicted() const { return predicted_; }
  bool predicted(int domain) const { return (predicted_ >> domain) & 1; }
  bool lost() const { return lost_ != 0; }
  uint32_t lost_sites() const { return lost_; }
  uint32_t gained_sites() const { return gained_; }
  const std::optional<Event>& event() const { return event_; }
  uint32_t pending_gained() const { return pending_gained_; }
  uint32_t pending_lost() const { return pending_lost_; }
  uint32_t word(int site, int bin) const { return words_[site * kNumBins + bin]; }

  // Registers of the phase region
  bool mapped(uint16_t offset) const;
  bool write_legal(uint16_t offset) const;
  void write(uint16_t offset, uint32_t data);
  uint32_t read(uint16_t offset) const;

  // Table values and seed arithmetic
  static int cos_table(int index);
  static int sin_table(int index);
  static uint32_t reciprocal(int ratio);
  static int clz(uint32_t value);
  static int msb(uint64_t value);
  static int64_t floor_shift(int64_t value, int shift);
  static bool in_window(uint32_t phase, uint32_t width);

 private:
  enum Product { kLeadProduct = 0, kRangeProduct = 1, kSeedProduct = 2 };

  struct Issue {
    int site = 0;
    Product kind = kLeadProduct;
    uint64_t value = 0;
    uint64_t epoch = 0;
  };

  static void clear_loop(Tracker& t);

  Settings settings_;
  std::vector<Tracker> trackers_;
  std::vector<uint32_t> words_;
  int slot_ = 0;
  std::deque<Issue> products_;
  uint8_t predicted_ = 0;
  uint32_t pending_gained_ = 0;
  uint32_t pending_lost_ = 0;
  std::vector<uint8_t> gained_bin_;
  std::vector<uint8_t> lost_bin_;
  std::optional<Event> event_;
  uint32_t lost_ = 0;
  uint32_t gained_ = 0;
};

}  // namespace wk
