// Spectrum reference and register helpers
#include "spectrum_util.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>

namespace wk {

namespace {

constexpr double kWordScale = 16777216.0;
constexpr double kDecimGain = 32.0;
constexpr int kWindowOffset = 512;

}  // namespace

double spectrum_ref_power(const double* cal, size_t count, int ratio, int block_log, bool window, uint32_t word) {
  const size_t block = size_t{1} << block_log;
  if (count != block * static_cast<size_t>(ratio) || count == 0) return -1.0;
  double mean = 0.0;
  for (size_t m = 0; m < count; ++m) mean += cal[m];
  mean /= static_cast<double>(count);

  // Sum with an exact phase per sample: the word and m are integers, so reduce the turn count first
  const uint64_t period = static_cast<uint64_t>(ratio) << 24;
  std::complex<double> sum = 0.0;
  for (size_t m = 0; m < count; ++m) {
    const uint64_t turns = (static_cast<uint64_t>(word) * m) % period;
    const double phase = 2.0 * M_PI * static_cast<double>(turns) / static_cast<double>(period);
    double value = cal[m] - mean;
    if (window) {
      const double s = std::sin(M_PI * static_cast<double>(m / static_cast<size_t>(ratio)) / static_cast<double>(block));
      value *= s * s;
    }
    sum += value * std::complex<double>(std::cos(phase), -std::sin(phase));
  }
  return std::norm(kDecimGain / ratio * sum);
}

double spectrum_ref_word(const double* cal, size_t count, int ratio, int block_log, bool window, uint32_t word) {
  const double power = spectrum_ref_power(cal, count, ratio, block_log, window, word);
  if (power <= 0.0) return -32768.0;
  const double block = std::ldexp(1.0, block_log);
  return 256.0 * std::log2(power / (block * block)) + (window ? kWindowOffset : 0);
}

double spectrum_ref_wide_word(const double* cal, size_t count, int block_log) {
  if (count == 0) return -32768.0;
  double mean = 0.0;
  for (size_t m = 0; m < count; ++m) mean += cal[m];
  mean /= static_cast<double>(count);
  double power = 0.0;
  for (size_t m = 0; m < count; ++m) power += (cal[m] - mean) * (cal[m] - mean);
  power /= static_cast<double>(count);
  const double energy_per_sample = kDecimGain * kDecimGain * power;
  (void)block_log;
  return energy_per_sample > 0.0 ? 256.0 * std::log2(energy_per_sample) : -32768.0;
}

void SpectrumTap::attach(Context& ctx) {
  ctx.after_edge.push_back([this, &ctx](const PortSample& s) {
    // Calibration from completed SITE_CAL writes
    if (s.psel && !s.penable && s.pwrite) {
      write_setup_ = true;
      write_addr_ = s.paddr & 0xFFFC;
      write_data_ = s.pwdata;
    } else if (s.psel && s.penable && write_setup_ && s.pready) {
      write_setup_ = false;
      const int site = (write_addr_ - 0x1000) / 32;
      if (!s.pslverr && write_addr_ >= 0x1000 && write_addr_ < 0x1800 && (write_addr_ & 0x1F) == 0x04 &&
          site < kNumSites) {
        offset_[site] = static_cast<int16_t>((write_data_ & 0x7FF) << 5) >> 5;
        gain_[site] = static_cast<int>((write_data_ >> 16) & 0x3FFF);
      }
    } else if (!s.psel) {
      write_setup_ = false;
    }
    if (!s.rst_n) return;

    // Calibrate the code, saturated to the 12-bit range, the last one held while invalid
    const size_t slot = count_ % kDepth;
    for (int site = 0; site < kNumSites; ++site) {
      if (s.sense_valid[site]) {
        const double value = (static_cast<double>(s.sense_code[site]) - offset_[site]) * gain_[site] / 4096.0;
        held_[site] = std::clamp(value, 0.0, 4095.0);
      }
      ring_[site][slot] = held_[site];
    }
    ++count_;
    newest_ = ctx.dut_cycle();
  });
}

std::vector<double> SpectrumTap::last(int site, size_t count) const {
  std::vector<double> out(count, 0.0);
  if (count > kDepth || count > count_) return {};
  for (size_t i = 0; i < count; ++i) out[i] = ring_[site][(count_ - count + i) % kDepth];
  return out;
}

std::vector<double> SpectrumTap::ending_at(int site, int64_t cycle, size_t count) const {
  const int64_t back = newest_ - cycle;
  if (back < 0 || static_cast<size_t>(back) + count > std::min(count_, kDepth)) return {};
  std::vector<double> out(count, 0.0);
  const size_t end = count_ - static_cast<size_t>(back);
  for (size_t i = 0; i < count; ++i) out[i] = ring_[site][(end - count + i) % kDepth];
  return out;
}

bool program_spectrum(Context& ctx, const SpectrumSetup& setup, uint64_t max_cycles) {
  ctx.write_ok(kSpecCtrl, spec_ctrl_word(setup.block_log, setup.window, setup.ratio));
  for (int site = 0; site < kNumSites; ++site) {
    for (int bin = 0; bin < kNumBins; ++bin) {
      const int e = site * kNumBins + bin;
      ctx.write_ok(spec_bin_word(site, bin), (setup.words[e] & 0xFFFFFF) | (setup.enables[e] ? kBinEnable : 0));
    }
  }
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
  const uint64_t end = ctx.cycle() + max_cycles;
  while (ctx.cycle() < end) {
    if ((ctx.read(WK_PCU_COMMIT) & WK_PCU_COMMIT_SPECTRUM) == 0) return true;
    ctx.step(64);
  }
  return false;
}

uint32_t spectrum_word(double fraction) {
  return static_cast<uint32_t>(std::llround(fraction * kWordScale)) & 0xFFFFFF;
}

void print_bin_powers(Context& ctx) {
  std::printf("  bin powers (dB, 0 dB = power word 0), blocks ended %u\n", ctx.read(kSpecBlockCount));
  for (int site = 0; site < kNumSites; ++site) {
    std::printf("  site %2d:", site);
    for (int bin = 0; bin < kNumBins; ++bin) {
      const uint32_t word = ctx.read(spec_bin_power(site, bin));
      const uint32_t setting = ctx.read(spec_bin_word(site, bin));
      std::printf(" %.4f:%s%.2f", (setting & 0xFFFFFF) / kWordScale, (word & kResultOk) ? "" : "!",
                  power_field(word) * kLogLsbDb);
    }
    const uint32_t wide = ctx.read(spec_wide_power(site));
    std::printf("  wide %s%.2f\n", (wide & kResultOk) ? "" : "!", power_field(wide) * kLogLsbDb);
  }
  std::fflush(stdout);
}

}  // namespace wk
