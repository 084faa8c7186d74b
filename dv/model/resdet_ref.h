// Reference of resonance detection and sweep
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "dut_probe.h"
#include "ports.h"

namespace wk {

// The bin results wk_goertzel hands to wk_resdet in one cycle. The power words
// cannot be predicted bit-exactly from the sensor codes, so the detection
// reference takes them from the design, through public signals of the
// wk_resdet instance, and checks only what detection does with them.
struct ResultInputs {
  bool res_valid = false;
  int res_bin = 0;
  std::vector<int16_t> power = std::vector<int16_t>(kNumSites);
  std::vector<uint32_t> word = std::vector<uint32_t>(kNumSites);
  std::vector<uint8_t> tag = std::vector<uint8_t>(kNumSites);
  std::vector<bool> ok = std::vector<bool>(kNumSites);
  bool wide_valid = false;
  std::vector<int16_t> wide_power = std::vector<int16_t>(kNumSites);
  std::vector<bool> wide_ok = std::vector<bool>(kNumSites);
  uint8_t wide_tag = 0;
  std::vector<bool> site_fault = std::vector<bool>(kNumSites);
  bool boundary = false;
};

// Public signals of the wk_resdet instance
class ResultProbe {
 public:
  // Finds every signal; false when the build does not expose them
  bool bind();
  bool bound() const { return bound_; }
  std::string missing() const { return missing_; }
  void read(ResultInputs& in);

 private:
  bool bound_ = false;
  std::string missing_;
  DutProbe res_valid_, res_bin_, res_, wide_valid_, wide_power_, wide_ok_, wide_tag_, site_fault_, boundary_;
};

// Detection unit from "Resonance detection and sweep": averages, flags,
// events and the sweep, one edge at a time. Its bin results come from the
// design (see ResultInputs), so what it checks is detection's reaction to them.
class ResdetRef {
 public:
  ResdetRef();

  void reset();

  // One edge: `in` holds the results of the cycle this edge ends, and `cycle`
  // is the timestamp of that cycle
  void edge(const ResultInputs& in, uint64_t cycle);

  // Committed words and enables in force for the block that ended at this edge, one per
  // site and bin; a sweep holds its bin's word apart from these, but never its enable
  void block_ended(const std::vector<uint32_t>& words, const std::vector<bool>& enables);

  // Registers of the detection region
  bool mapped(uint16_t offset) const;
  bool write_legal(uint16_t offset, uint32_t data) const;
  void write(uint16_t offset, uint32_t data, uint64_t cycle);
  uint32_t read(uint16_t offset) const;

  // State as it is after the last edge
  bool site_flag(int site) const { return site_flag_[site]; }
  bool bin_flag(int site, int bin) const { return bins_[site][bin].flag; }
  int16_t average(int site, int bin) const;
  uint32_t site_flags() const;
  bool sweep_running() const { return sweep_.running; }
  uint32_t sweep_peak_word() const { return shown_peak_word_; }
  int16_t sweep_peak_power() const { return shown_peak_power_; }

  // Events of the edge just taken: one bit per site, and the sweep's end
  uint32_t set_events() const { return set_events_; }
  uint32_t clear_events() const { return clear_events_; }
  bool sweep_done() const { return sweep_done_; }
  int sweep_site() const { return sweep_.site; }

  // Checks on the design's result stream, reported once each
  std::vector<std::string> take_messages();

  // Sweep trace: word each counted block ran with, for the sweep scenarios
  struct SweepPoint {
    uint32_t word;
    int16_t power;
    bool ok;
    uint64_t cycle;
  };
  const std::vector<SweepPoint>& sweep_points() const { return sweep_points_; }

 private:
  struct Bin {
    int32_t average = 0;  // 1/128 of a power word
    bool running = false;
    uint32_t last_word = 0;
    bool flag = false;
    uint32_t count = 0;
    // Settings of the block before this round's, for the mark
    uint32_t block_word = 0;
    bool block_enable = false;
    // This round
    bool taken = false;
    bool restarted = false;
    bool ok = false;
    bool marked = false;
  };

  struct Wide {
    int32_t average = 0;
    bool running = false;
    bool valid = false;  // this round's word was valid
  };

  struct Sweep {
    bool running = false;
    bool command = false;  // SWEEP_CMD as read
    int site = 0;
    int bin = 0;
    uint32_t dwell = 1;
    uint32_t start = 0;
    uint32_t step = 0;
    uint32_t count = 1;
    int64_t boundaries = -1;  // boundaries since B(0), -1 before B(0)
    uint32_t peak_word = 0;
    int16_t peak_power = -32768;
  };

  struct Pending {
    uint64_t due;
    std::function<void()> action;
  };

  static int32_t update(int32_t average, int16_t word, int shift);
  void at(uint64_t due, std::function<void()> action) { pending_.push_back({due, std::move(action)}); }
  void note(const std::string& text);

  // Settings
  int shift_ = 2;
  int16_t set_thresh_ = 0x7FFF;
  uint32_t set_count_ = 4;
  int16_t clear_thresh_ = -32768;
  uint32_t clear_count_ = 4;
  int16_t floor_ = 0x0A00;
  int sweep_site_ = 0;
  int sweep_bin_ = 0;
  uint32_t sweep_dwell_ = 1;
  uint32_t sweep_start_ = 0;
  uint32_t sweep_step_ = 0;
  uint32_t sweep_count_ = 1;

  std::vector<std::vector<Bin>> bins_;
  std::vector<uint32_t> ended_words_;
  std::vector<bool> ended_enables_;
  std::vector<bool> swept_;  // bins a sweep has held since reset
  std::vector<Wide> wide_;
  std::vector<bool> site_flag_;
  Sweep sweep_;
  std::deque<Pending> pending_;
  uint32_t set_events_ = 0;
  uint32_t clear_events_ = 0;
  bool sweep_done_ = false;
  std::vector<std::string> messages_;
  std::vector<SweepPoint> sweep_points_;
  int64_t round_block_ = -1;
  bool boundary_now_ = false;
  uint32_t shown_peak_word_ = 0;
  int16_t shown_peak_power_ = -32768;
};

}  // namespace wk
