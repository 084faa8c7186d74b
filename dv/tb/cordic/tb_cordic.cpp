// Coefficient CORDIC testbench

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vwk_cordic.h"
#include "verilated.h"

namespace {

constexpr int kWordW = 24;
constexpr uint32_t kWords = 1u << kWordW;
constexpr int kCoefW = 27;
constexpr int kCoefFrac = 24;
constexpr int kIdW = 8;
constexpr int kLatencyMax = 32;
constexpr uint64_t kWatchdog = 40'000'000;

// Rounded exact coefficient from the C library
int64_t expected_coef(uint32_t word) {
  const double angle = 2.0 * M_PI * static_cast<double>(word) / static_cast<double>(kWords);
  return std::llround(std::ldexp(2.0 * std::cos(angle), kCoefFrac));
}

int64_t signed_coef(uint32_t raw) {
  const uint32_t sign = 1u << (kCoefW - 1);
  const uint32_t value = raw & ((1u << kCoefW) - 1);
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

struct Sent {
  uint32_t word;
  uint32_t id;
  uint64_t cycle;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint32_t seed = 1;
  uint32_t stride = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoul(argv[++i], nullptr, 0);
    if (!std::strcmp(argv[i], "--stride") && i + 1 < argc) stride = std::strtoul(argv[++i], nullptr, 0);
  }
  std::mt19937 rng(seed);
  auto dut = std::make_unique<Vwk_cordic>(context.get());

  // Drive reset
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  for (int i = 0; i < 4; ++i) {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
  }
  dut->i_rst_n = 1;

  // Every word once in order, then random words with gaps
  std::deque<Sent> pending;
  uint64_t cycle = 0;
  uint64_t checked = 0;
  uint64_t failures = 0;
  int64_t worst = 0;
  int latency = -1;
  uint32_t next_word = 0;
  const uint64_t random_words = 200000;
  uint64_t random_sent = 0;
  const uint32_t ordered = kWords / stride;
  uint32_t ordered_sent = 0;
  printf("tb_cordic: seed %u, %u ordered words (stride %u), %llu random words\n", seed, ordered,
         stride, static_cast<unsigned long long>(random_words));

  while (ordered_sent < ordered || random_sent < random_words || !pending.empty()) {
    if (cycle > kWatchdog) {
      printf("FAIL: watchdog at cycle %llu with %zu words outstanding\n",
             static_cast<unsigned long long>(cycle), pending.size());
      return 1;
    }

    // Offer a word
    bool send = false;
    uint32_t word = 0;
    if (ordered_sent < ordered) {
      send = true;
      word = next_word;
      next_word += stride;
      ++ordered_sent;
    } else if (random_sent < random_words && (rng() % 4) != 0) {
      send = true;
      word = rng() & (kWords - 1);
      ++random_sent;
    }
    const uint32_t id = rng() & ((1u << kIdW) - 1);
    dut->i_valid = send;
    dut->i_word = send ? word : (rng() & (kWords - 1));
    dut->i_id = id;
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
    ++cycle;
    if (send) pending.push_back({word, id, cycle});

    // Check a result
    if (dut->o_valid) {
      if (pending.empty()) {
        printf("FAIL: result with nothing outstanding at cycle %llu\n",
               static_cast<unsigned long long>(cycle));
        return 1;
      }
      const Sent sent = pending.front();
      pending.pop_front();
      const int seen_latency = static_cast<int>(cycle - sent.cycle);
      if (latency < 0) {
        latency = seen_latency;
        printf("tb_cordic: latency %d cycles\n", latency);
        if (latency > kLatencyMax) {
          printf("FAIL: latency %d above %d\n", latency, kLatencyMax);
          ++failures;
        }
      } else if (seen_latency != latency) {
        printf("FAIL: word %06x latency %d, first was %d\n", sent.word, seen_latency, latency);
        ++failures;
      }
      const int64_t seen = signed_coef(dut->o_coef);
      const int64_t want = expected_coef(sent.word);
      const int64_t error = std::llabs(seen - want);
      worst = std::max(worst, error);
      if (error > 1 || dut->o_id != sent.id) {
        if (failures < 20) {
          printf("FAIL: word %06x coef %lld expected %lld, id %u expected %u\n", sent.word,
                 static_cast<long long>(seen), static_cast<long long>(want), dut->o_id, sent.id);
        }
        ++failures;
      }
      ++checked;
      if ((checked & ((1u << 22) - 1)) == 0) {
        printf("tb_cordic: %llu words checked\n", static_cast<unsigned long long>(checked));
      }
    }
  }

  dut->final();
  printf("tb_cordic: %llu words checked, largest error %lld LSB, %llu failures\n",
         static_cast<unsigned long long>(checked), static_cast<long long>(worst),
         static_cast<unsigned long long>(failures));
  if (failures != 0 || checked == 0) {
    printf("FAIL\n");
    return 1;
  }
  printf("PASS\n");
  return 0;
}
