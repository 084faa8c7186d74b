// Reference of resonance detection and sweep
#pragma once

#include <array>
#include <cstdint>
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

}  // namespace wk
