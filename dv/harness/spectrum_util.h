// Spectrum reference and register helpers
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

#include "harness.h"

namespace wk {

// Spectrum region
constexpr uint16_t kSpecCtrl = 0x3000;
constexpr uint16_t kSpecStatus = 0x3004;
constexpr uint16_t kSpecActive = 0x3008;
constexpr uint16_t kSpecBlockCount = 0x300C;
inline uint16_t spec_bin_word(int site, int bin) { return static_cast<uint16_t>(0x3400 + 4 * (16 * site + bin)); }
inline uint16_t spec_bin_power(int site, int bin) { return static_cast<uint16_t>(0x3800 + 4 * (16 * site + bin)); }
inline uint16_t spec_wide_power(int site) { return static_cast<uint16_t>(0x3C00 + 4 * site); }

// Fields
constexpr uint32_t kBinEnable = 1u << 31;
constexpr uint32_t kResultOk = 1u << 24;
constexpr uint32_t kResultArrived = 1u << 25;
constexpr int kSpectrumToleranceLsb = 21;  // 0.25 dB
constexpr double kLogLsbDb = 0.011758984;  // 10 log10(2) / 256

inline uint32_t spec_ctrl_word(int block_log, bool window, int ratio) {
  return static_cast<uint32_t>(block_log & 0xF) | (window ? 1u << 4 : 0u) | (static_cast<uint32_t>(ratio & 0x7F) << 8);
}
inline int power_field(uint32_t word) { return static_cast<int16_t>(word & 0xFFFF); }
inline int tag_field(uint32_t word) { return static_cast<int>((word >> 16) & 0xFF); }

// P_ref of "Bin power" over count = N x R calibrated input samples, with the block mean
// removed because the decimator removes the supply level
double spectrum_ref_power(const double* cal, size_t count, int ratio, int block_log, bool window, uint32_t word);

// Power word of P_ref, unrounded: 256 log2(P_ref / N^2), plus 512 with the window on
double spectrum_ref_word(const double* cal, size_t count, int ratio, int block_log, bool window, uint32_t word);

// Cycles from a sense code to the spectrum input it becomes
constexpr int kSpectrumInputDelay = 3;

// Cycles from the last code of a block's reference input to the cycle of the block's last sample.
// The reference's N x R input cycles end 7 R + 24 cycles before that sample, which centres each
// group of R on the decimator's delay of 7.5 R + 23.5 cycles, and each input cycle holds the code
// presented three cycles earlier. Where several lines share a window width, their relative phases
// are then the ones the bins saw.
inline int spectrum_reference_lead(int ratio) { return 7 * ratio + 24 + kSpectrumInputDelay; }

// Wideband word expected from the input: 256 log2(E / N) with E the block's energy of x,
// taking x as 32 times the input less its mean
double spectrum_ref_wide_word(const double* cal, size_t count, int block_log);

// Every site's sense codes by the DUT cycle that presented them, calibrated in double precision
// from the SITE_CAL writes the tap saw
class SpectrumTap {
 public:
  static constexpr size_t kDepth = 4096 * 64;

  void attach(Context& ctx);
  // The count samples that end with the last sampled cycle, oldest first
  std::vector<double> last(int site, size_t count) const;
  // The count calibrated codes that end with the one presented in DUT cycle `cycle`
  std::vector<double> ending_at(int site, int64_t cycle, size_t count) const;
  int64_t newest_cycle() const { return newest_; }

 private:
  std::vector<std::vector<double>> ring_ = std::vector<std::vector<double>>(kNumSites, std::vector<double>(kDepth));
  std::vector<double> held_ = std::vector<double>(kNumSites, 0.0);
  std::vector<int> offset_ = std::vector<int>(kNumSites, 0);
  std::vector<int> gain_ = std::vector<int>(kNumSites, 0x1000);
  int64_t newest_ = -1;
  size_t count_ = 0;
  bool write_setup_ = false;
  uint16_t write_addr_ = 0;
  uint32_t write_data_ = 0;
};

// Settings of the spectrum group
struct SpectrumSetup {
  int block_log = 10;
  bool window = false;
  int ratio = 4;
  std::vector<uint32_t> words = std::vector<uint32_t>(kNumSites * kNumBins, 0);
  std::vector<bool> enables = std::vector<bool>(kNumSites * kNumBins, true);
  uint32_t& word(int site, int bin) { return words[site * kNumBins + bin]; }
};

// Write the group, commit it and wait until COMMIT.SPECTRUM reads 0; false on a time-out
bool program_spectrum(Context& ctx, const SpectrumSetup& setup, uint64_t max_cycles = 600000);

// Frequency word of a fraction of the output rate
uint32_t spectrum_word(double fraction);

// Read and print every bin and wideband word, in dB
void print_bin_powers(Context& ctx);

}  // namespace wk
