// Goertzel magnitude engine testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <vector>

#include "Vwk_goertzel_mag.h"
#include "verilated.h"

namespace {

constexpr int kBins = 8;
constexpr int kStateW = 42;
constexpr int kCoefW = 27;
constexpr int kCoefFrac = 24;
constexpr int kWordW = 24;
constexpr int kEnergyW = 48;
constexpr int kSampleW = 18;
constexpr int kReadDelay = 1;
constexpr int kResultDelay = 14;
constexpr int kZeroWord = -32768;
constexpr double kLsbDb = 10.0 * 0.30102999566398120 / 256.0;

struct Bin {
  int64_t s1;
  int64_t s2;
  int64_t coef;
  uint32_t word;
  bool zero;
  bool checked;
  int expected;
};

struct Block {
  Bin bins[kBins];
  int block_log;
  bool window;
  uint64_t energy;
  int wide_expected;
};

uint64_t mask(int width) { return (width >= 64) ? ~0ull : ((1ull << width) - 1); }

// Round the exact coefficient from the C library
int64_t coef_of(uint32_t word) {
  const double angle = 2.0 * M_PI * static_cast<double>(word) / static_cast<double>(1u << kWordW);
  return std::llround(std::ldexp(2.0 * std::cos(angle), kCoefFrac));
}

int log_word(long double ratio) {
  const long double value = std::nearbyint(256.0L * std::log2(ratio));
  return static_cast<int>(value);
}

int16_t as_signed16(uint32_t raw) { return static_cast<int16_t>(raw & 0xffff); }

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  uint64_t bits(int width) {
    const uint64_t value = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    return value & mask(width);
  }
  double uniform(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng_); }
  int below(int n) { return static_cast<int>(rng_() % static_cast<uint32_t>(n)); }

  // Choose a word in the passband
  uint32_t word() {
    return static_cast<uint32_t>(std::llround(uniform(0.01, 0.40) * static_cast<double>(1u << kWordW)));
  }

  // Run a double-precision Goertzel over random tones plus noise
  void realistic(const std::vector<double>& x, Bin& bin) {
    const double c = std::ldexp(static_cast<double>(bin.coef), -kCoefFrac);
    double s1 = 0.0;
    double s2 = 0.0;
    for (double v : x) {
      const double s0 = v + c * s1 - s2;
      s2 = s1;
      s1 = s0;
    }
    bin.s1 = std::llround(s1);
    bin.s2 = std::llround(s2);
  }

  // Draw a signed value of a random size within the state range
  int64_t state() {
    const int width = 1 + below(kStateW);
    const int64_t magnitude = static_cast<int64_t>(bits(width - 1));
    return (rng_() & 1) ? -magnitude : magnitude;
  }

  std::vector<double> samples(int n, bool window) {
    std::vector<double> x(n, 0.0);
    const int tones = below(4);
    const double full = static_cast<double>((1 << (kSampleW - 1)) - 1);
    const double noise = full * std::pow(10.0, -uniform(0.5, 6.0));
    std::normal_distribution<double> gauss(0.0, noise);
    std::vector<double> amp(tones), freq(tones), phase(tones);
    for (int t = 0; t < tones; ++t) {
      amp[t] = full * std::pow(10.0, -uniform(0.0, 3.0)) / 2.0;
      freq[t] = uniform(0.0, 0.5);
      phase[t] = uniform(0.0, 2.0 * M_PI);
    }
    for (int i = 0; i < n; ++i) {
      double v = gauss(rng_);
      for (int t = 0; t < tones; ++t) v += amp[t] * std::cos(2.0 * M_PI * freq[t] * i + phase[t]);
      v = std::max(-full - 1.0, std::min(full, std::round(v)));
      if (window) v = std::floor(v * 0.5 * (1.0 - std::cos(2.0 * M_PI * i / n)) + 0.5);
      x[i] = v;
    }
    return x;
  }

  std::mt19937& rng() { return rng_; }

 private:
  std::mt19937 rng_;
};

// Fill one block with states, settings and the expected words
Block make_block(Stimulus& stim, uint64_t index) {
  Block block{};
  block.block_log = 6 + static_cast<int>(index % 7);
  block.window = ((index / 7) & 1) != 0;
  const int n = 1 << block.block_log;
  const bool real = stim.below(2) == 0;
  std::vector<double> x;
  if (real) x = stim.samples(n, block.window);
  for (int b = 0; b < kBins; ++b) {
    Bin& bin = block.bins[b];
    bin.word = stim.word();
    bin.coef = coef_of(bin.word);
    if (real) {
      stim.realistic(x, bin);
    } else if (stim.below(40) == 0) {
      bin.s1 = 0;
      bin.s2 = 0;
    } else {
      bin.s1 = stim.state();
      bin.s2 = stim.below(3) == 0 ? stim.state() : bin.s1 + stim.state() / 4;
      const int64_t top = (1ll << (kStateW - 1)) - 1;
      bin.s2 = std::max(-top - 1, std::min(top, bin.s2));
    }
    const long double s1 = bin.s1;
    const long double s2 = bin.s2;
    const long double c = std::ldexp(static_cast<long double>(bin.coef), -kCoefFrac);
    const long double power = s1 * s1 + s2 * s2 - c * s1 * s2;
    const long double nn = static_cast<long double>(n) * n;
    bin.zero = bin.s1 == 0 && bin.s2 == 0;
    bin.checked = bin.zero || (power >= 1e-3L * (s1 * s1 + s2 * s2) &&
                               bin.word >= static_cast<uint32_t>(0.005 * (1u << kWordW)));
    bin.expected = bin.zero ? kZeroWord : log_word(power / nn) + (block.window ? 512 : 0);
  }
  if (stim.below(50) == 0) {
    block.energy = 0;
  } else {
    block.energy = stim.bits(1 + stim.below(kEnergyW));
  }
  block.wide_expected =
      block.energy == 0 ? kZeroWord
                        : log_word(static_cast<long double>(block.energy) / static_cast<long double>(n));
  return block;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint32_t seed = 1;
  uint64_t blocks = 20000;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoul(argv[++i], nullptr, 0);
    if (!std::strcmp(argv[i], "--blocks") && i + 1 < argc) blocks = std::strtoull(argv[++i], nullptr, 0);
  }
  Stimulus stim(seed);
  auto dut = std::make_unique<Vwk_goertzel_mag>(context.get());
  printf("tb_mag: seed %u, %llu blocks of %d bins\n", seed, static_cast<unsigned long long>(blocks), kBins);

  auto tick = [&]() {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
  };
  auto scramble = [&]() {
    dut->i_s1 = stim.bits(kStateW);
    dut->i_s2 = stim.bits(kStateW);
    dut->i_coef = static_cast<uint32_t>(stim.bits(kCoefW));
  };

  // Drive reset
  dut->i_rst_n = 0;
  dut->i_start = 0;
  scramble();
  for (int i = 0; i < 4; ++i) tick();
  dut->i_rst_n = 1;
  tick();

  uint64_t checked = 0;
  uint64_t skipped = 0;
  uint64_t wide_checked = 0;
  uint64_t failures = 0;
  int worst = 0;
  uint64_t off_by_one = 0;
  auto fail = [&](const char* what, uint64_t index, const Block& block, int bin, int seen, int want) {
    if (failures < 20) {
      if (bin >= 0) {
        const Bin& b = block.bins[bin];
        printf("FAIL: %s block %llu bin %d: s1 %lld s2 %lld coef %lld word %06x N %d window %d: seen %d expected %d\n",
               what, static_cast<unsigned long long>(index), bin, static_cast<long long>(b.s1),
               static_cast<long long>(b.s2), static_cast<long long>(b.coef), b.word, 1 << block.block_log,
               block.window, seen, want);
      } else {
        printf("FAIL: %s block %llu: energy %llu N %d: seen %d expected %d\n", what,
               static_cast<unsigned long long>(index), static_cast<unsigned long long>(block.energy),
               1 << block.block_log, seen, want);
      }
    }
    ++failures;
  };

  for (uint64_t index = 0; index < blocks; ++index) {
    const Block block = make_block(stim, index);
    dut->i_block_log = block.block_log;
    dut->i_window = block.window;
    dut->i_energy = block.energy & mask(kEnergyW);
    int results = 0;
    bool wide_seen = false;

    // Start the block, feed each bin when it is read and collect its results
    for (int cycle = 0; cycle <= kResultDelay + kBins + 2; ++cycle) {
      dut->i_start = cycle == 0;
      const int read = cycle - kReadDelay;
      if (read >= 0 && read < kBins) {
        const Bin& bin = block.bins[read];
        dut->i_s1 = static_cast<uint64_t>(bin.s1) & mask(kStateW);
        dut->i_s2 = static_cast<uint64_t>(bin.s2) & mask(kStateW);
        dut->i_coef = static_cast<uint32_t>(static_cast<uint64_t>(bin.coef) & mask(kCoefW));
        dut->i_clk = 0;
        dut->eval();
        if (static_cast<int>(dut->o_index) != read) fail("index", index, block, read, dut->o_index, read);
      } else {
        scramble();
      }
      tick();
      const int out = cycle + 1 - kResultDelay;
      if (dut->o_valid) {
        if (out < 0 || out >= kBins || static_cast<int>(dut->o_index_out) != out) {
          fail("result timing", index, block, -1, static_cast<int>(dut->o_index_out), out);
          continue;
        }
        ++results;
        const Bin& bin = block.bins[out];
        const int seen = as_signed16(dut->o_power);
        const int error = std::abs(seen - bin.expected);
        if (!bin.checked) {
          ++skipped;
        } else {
          ++checked;
          worst = std::max(worst, error);
          if (error == 1) ++off_by_one;
          if (error > 1) fail("power", index, block, out, seen, bin.expected);
        }
      } else if (out >= 0 && out < kBins) {
        fail("missing result", index, block, out, -1, out);
      }
      if (dut->o_wide_valid) {
        if (out != kBins || wide_seen) {
          fail("wide timing", index, block, -1, out, kBins);
          continue;
        }
        wide_seen = true;
        ++wide_checked;
        const int seen = as_signed16(dut->o_wide_power);
        const int error = std::abs(seen - block.wide_expected);
        worst = std::max(worst, error);
        if (error == 1) ++off_by_one;
        if (error > 1) fail("wideband", index, block, -1, seen, block.wide_expected);
      }
    }
    if (results != kBins || !wide_seen) fail("result count", index, block, -1, results, kBins);

    // Report progress
    if ((index + 1) % 2000 == 0) {
      printf("tb_mag: %llu blocks, %llu bins checked, %llu skipped, worst %d LSB\n",
             static_cast<unsigned long long>(index + 1), static_cast<unsigned long long>(checked),
             static_cast<unsigned long long>(skipped), worst);
      fflush(stdout);
    }
  }

  dut->final();
  printf("tb_mag: %llu bins and %llu wideband words checked, %llu bins skipped (cancelling or low word)\n",
         static_cast<unsigned long long>(checked), static_cast<unsigned long long>(wide_checked),
         static_cast<unsigned long long>(skipped));
  printf("tb_mag: worst error %d LSB (%.4f dB), %llu words off by 1 LSB, %llu failures\n", worst,
         worst * kLsbDb, static_cast<unsigned long long>(off_by_one),
         static_cast<unsigned long long>(failures));
  if (failures != 0 || checked == 0 || wide_checked == 0) {
    printf("FAIL\n");
    return 1;
  }

  // Check the rounding: the word is round(256 log2(...)), so a 1-LSB miss may
  // only come from a value near a rounding tie, a small share of the words
  const double off_share = static_cast<double>(off_by_one) / static_cast<double>(checked + wide_checked);
  printf("tb_mag: %.2f%% of words off by 1 LSB (limit 2%%)\n", 100.0 * off_share);
  if (off_share > 0.02) {
    printf("FAIL: more words off by 1 LSB than rounding near ties explains\n");
    return 1;
  }
  printf("PASS\n");
  return 0;
}
