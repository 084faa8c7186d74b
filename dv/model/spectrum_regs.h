// Spectrum region model: shadows, commit and apply, blocks and tags
#pragma once

#include <cstdint>
#include <vector>

#include "ports.h"

namespace wk {

class SpectrumRegs {
 public:
  struct Settings {
    int block_log = 10;
    bool window = false;
    int ratio = 4;
    std::vector<uint32_t> words = std::vector<uint32_t>(kNumSites * kNumBins, 0);
    std::vector<bool> enables = std::vector<bool>(kNumSites * kNumBins, false);
  };

  static constexpr int kApplyLatency = kNumSites * kNumBins + 40;

  void reset();
  // The edge at the end of DUT cycle `cycle`, before a write completing there is applied
  void edge(int64_t cycle);
  void commit(int64_t cycle);
  bool write_error(uint16_t offset, uint32_t data) const;
  void write(uint16_t offset, uint32_t data);
  uint32_t read(uint16_t offset, bool* mapped, uint32_t* mask) const;

  bool pending() const { return pending_; }
  int tag() const { return tag_; }
  uint32_t blocks() const { return blocks_; }
  const Settings& active() const { return active_; }
  // DUT cycle of the last boundary edge, -1 before the first
  int64_t last_boundary() const { return last_boundary_; }
  // A sweep applies words and tags of its own, which this model does not follow
  void set_tag_unsure() { tag_unsure_ = true; }

 private:
  static bool entry_mapped(uint16_t offset, int base);
  static uint32_t ctrl_word(const Settings& s);

  Settings shadow_;
  Settings active_;
  bool pending_ = false;
  int64_t commit_edge_ = 0;
  int tag_ = 0;
  bool tag_unsure_ = false;
  uint32_t blocks_ = 0;
  int samples_ = 0;
  int64_t next_strobe_ = 0;
  int64_t last_boundary_ = -1;
};

}  // namespace wk
