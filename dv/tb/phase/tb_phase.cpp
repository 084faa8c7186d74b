// Phase tracker testbench with a known sinusoid

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "Vwk_phase.h"
#include "vbits.h"
#include "verilated.h"

#ifndef WK_ROOT
#define WK_ROOT "."
#endif

namespace {

using wk_tb::get_bits;
using wk_tb::put_bits;

constexpr double kClockHz = 400.0e6;
constexpr int kBins = 8;
constexpr int kRatio = 4;
constexpr int kBlock = 256;
constexpr int kWordW = 24;
constexpr int kPowerW = 16;
constexpr int kTagW = 8;
constexpr int kDomains = 8;

// Settings word: enable [0], lead [8:1], width [16:9], then the loop settings from bit 17,
// dc_shift first and unlock_count last
constexpr int kLeadLsb = 1;
constexpr int kWidthLsb = 9;
constexpr int kLoopLsb = 17;
struct Field {
  const char* name;
  int width;
};
constexpr Field kLoopFields[] = {{"DCS", 4},   {"LPO", 5},    {"KPO", 5},     {"KIO", 5},     {"RANGE", 28},
                                 {"AMP", 16},  {"SETTLE", 16}, {"LOCKN", 16}, {"UNLOCKN", 16}};

// Status word: running [0], locked [1], settled [2], seeding [3], bin [7:4], F [39:8], Iv [71:40]
constexpr int kStatusLocked = 1;
constexpr int kStatusRunning = 0;
constexpr int kStatusBinLsb = 4;
constexpr int kStatusAmpLsb = 40;

// The request of cycle v stretches cycle v + 1 + L (o_clk_stretch one edge later, then the
// clock generator's latency), and the code of that cycle, sampled at its first edge, reaches
// the spectrum input two edges later (calibrated, then passed on). So o_predict in cycle v
// aims at the input of cycle v + 3 + L.
constexpr int kPredictToStretch = 1;
constexpr int kCodeToInput = 2;

// Architecture figures: lock within 16,384 cycles of the flag, the window centre within
// max(1 cycle, 1/16 period) of the minimum in 95% of periods, the request high for W/256 of
// each period within one cycle
constexpr int kLockLimit = 16384;
constexpr double kCentreShare = 0.95;

struct Options {
  double tone_mhz = 37.5;
  int lead = 0;
  int width = -1;
  double offset = 0.25;
  double amplitude = 40.0;
  double level = 2000.0;
  double noise = 0.0;
  int cycles = 60000;
  unsigned seed = 1;
};

// Read the reset values of the loop settings from the phase package
std::map<std::string, uint64_t> package_defaults() {
  const std::string path = std::string(WK_ROOT) + "/rtl/wk_phase_pkg.sv";
  std::ifstream file(path);
  if (!file) {
    printf("FAIL: cannot read %s\n", path.c_str());
    std::exit(1);
  }
  std::stringstream text;
  text << file.rdbuf();
  const std::string source = text.str();
  const std::regex pattern(R"(localparam\s+logic\s*\[[^\]]*\]\s*PHASE_(\w+)_RESET\s*=\s*\d+'d(\d+)\s*;)");
  std::map<std::string, uint64_t> values;
  for (auto it = std::sregex_iterator(source.begin(), source.end(), pattern); it != std::sregex_iterator(); ++it) {
    values[(*it)[1]] = std::stoull((*it)[2]);
  }
  const char* names[] = {"DCS", "LPO", "KPO", "KIO", "RANGE", "AMP", "SETTLE", "LOCKN", "UNLOCKN", "WIDTH"};
  for (const char* name : names) {
    if (!values.count(name)) {
      printf("FAIL: PHASE_%s_RESET not found in %s\n", name, path.c_str());
      std::exit(1);
    }
  }
  return values;
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    auto next = [&](const char* name) { return !std::strcmp(argv[i], name) && i + 1 < argc; };
    if (next("--seed")) options.seed = std::strtoul(argv[++i], nullptr, 0);
    else if (next("--tone")) options.tone_mhz = std::atof(argv[++i]);
    else if (next("--lead")) options.lead = std::atoi(argv[++i]);
    else if (next("--width")) options.width = std::atoi(argv[++i]);
    else if (next("--offset")) options.offset = std::atof(argv[++i]);
    else if (next("--amp")) options.amplitude = std::atof(argv[++i]);
    else if (next("--noise")) options.noise = std::atof(argv[++i]);
    else if (next("--cycles")) options.cycles = std::atoi(argv[++i]);
    else if (argv[i][0] == '-' && argv[i][1] == '-') {
      printf("FAIL: unknown option %s\n", argv[i]);
      std::exit(1);
    }
  }
  return options;
}

// Clear every word of a wide port
template <typename T>
void clear(T& port) {
  for (size_t i = 0; i < sizeof(port) / sizeof(port[0]); ++i) port[i] = 0;
}

struct Run {
  long first;
  long last;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const Options options = parse(argc, argv);
  const auto defaults = package_defaults();
  const int width = options.width >= 0 ? options.width : static_cast<int>(defaults.at("WIDTH"));
  std::mt19937 rng(options.seed);
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);

  // Tone in turns per cycle, its phase, and the seed word off by a fraction of a bin
  const double tone = options.tone_mhz * 1.0e6 / kClockHz;
  const double period = 1.0 / tone;
  const double start_angle = 2.0 * M_PI * uniform(rng);
  const double seed_turns = tone * kRatio + options.offset / kBlock;
  const uint64_t seed_word = static_cast<uint64_t>(std::llround(seed_turns * (1 << kWordW)));
  const int seed_bin = 5;
  printf("tb_phase: tone %.4f MHz (%.3f cycles a period), amplitude %.1f on %.1f, noise %.1f rms\n",
         options.tone_mhz, period, options.amplitude, options.level, options.noise);
  printf("tb_phase: seed word 0x%06llx (%.3f bins off), bin %d, lead %d, width %d, seed %u\n",
         static_cast<unsigned long long>(seed_word), options.offset, seed_bin, options.lead, width, options.seed);
  printf("tb_phase: loop settings DCS %llu LPO %llu KPO %llu KIO %llu RANGE %llu AMP %llu SETTLE %llu LOCKN %llu "
         "UNLOCKN %llu\n",
         static_cast<unsigned long long>(defaults.at("DCS")), static_cast<unsigned long long>(defaults.at("LPO")),
         static_cast<unsigned long long>(defaults.at("KPO")), static_cast<unsigned long long>(defaults.at("KIO")),
         static_cast<unsigned long long>(defaults.at("RANGE")), static_cast<unsigned long long>(defaults.at("AMP")),
         static_cast<unsigned long long>(defaults.at("SETTLE")), static_cast<unsigned long long>(defaults.at("LOCKN")),
         static_cast<unsigned long long>(defaults.at("UNLOCKN")));

  // Supply code sampled at the edge that starts cycle k; the input of cycle u carries the code
  // of edge u - 2
  auto supply = [&](double k) { return options.level + options.amplitude * std::cos(2.0 * M_PI * tone * k + start_angle); };

  auto dut = std::make_unique<Vwk_phase>(context.get());
  uint64_t failures = 0;
  auto fail = [&](const char* what, long cycle, double seen, double expected) {
    if (failures < 20) printf("FAIL: %s at cycle %ld: seen %.3f, expected %.3f\n", what, cycle, seen, expected);
    ++failures;
  };

  // Settings, disabled at first
  auto set_cfg = [&](bool enable) {
    clear(dut->i_cfg);
    put_bits(dut->i_cfg, 0, 1, enable ? 1 : 0);
    put_bits(dut->i_cfg, kLeadLsb, 8, static_cast<uint64_t>(options.lead));
    put_bits(dut->i_cfg, kWidthLsb, 8, static_cast<uint64_t>(width));
    int lsb = kLoopLsb;
    for (const Field& field : kLoopFields) {
      put_bits(dut->i_cfg, lsb, field.width, defaults.at(field.name));
      lsb += field.width;
    }
  };
  set_cfg(false);
  dut->i_site_enable = 1;
  dut->i_site_fault = 0;
  dut->i_bin_flag = 0;
  clear(dut->i_bin_avg);
  dut->i_res_valid = 0;
  dut->i_res_bin = 0;
  dut->i_res = 0;
  dut->i_ratio = kRatio;
  dut->i_site_mask = 1;
  dut->i_event_ready = 1;

  // Two flagged bins, the seed bin with the higher average, the other bin far off the tone
  const int other_bin = 2;
  put_bits(dut->i_bin_avg, seed_bin * kPowerW, kPowerW, 3000);
  put_bits(dut->i_bin_avg, other_bin * kPowerW, kPowerW, 1200);
  auto word_of_bin = [&](int bin) {
    if (bin == seed_bin) return seed_word;
    return static_cast<uint64_t>(std::llround((0.05 + 0.04 * bin) * (1 << kWordW)));
  };

  long cycle = 0;
  auto tick = [&]() {
    const double x = supply(static_cast<double>(cycle - kCodeToInput)) + options.noise * gauss(rng);
    dut->i_cal_sample = static_cast<uint32_t>(std::clamp(std::lround(x), 0L, 4095L));
    dut->i_clk = 0;
    dut->eval();
  };
  auto edge = [&]() {
    dut->i_clk = 1;
    dut->eval();
    ++cycle;
  };

  // Reset, then one result per bin to carry the words
  dut->i_rst_n = 0;
  for (int i = 0; i < 4; ++i) {
    tick();
    edge();
  }
  dut->i_rst_n = 1;
  for (int bin = 0; bin < kBins; ++bin) {
    dut->i_res_valid = 1;
    dut->i_res_bin = bin;
    uint64_t result = 0;
    put_bits(result, 0, 1, 1);
    put_bits(result, 1, kTagW, 0);
    put_bits(result, 1 + kTagW, kWordW, word_of_bin(bin));
    put_bits(result, 1 + kTagW + kWordW, kPowerW, 2000);
    dut->i_res = result;
    tick();
    edge();
  }
  dut->i_res_valid = 0;

  // Enable with both bins flagged from the same edge on
  set_cfg(true);
  dut->i_bin_flag = (1u << seed_bin) | (1u << other_bin);
  const long flag_cycle = cycle;
  printf("tb_phase: enabled and flagged at cycle %ld\n", flag_cycle);

  long lock_cycle = -1;
  bool lock_lost = false;
  bool early_request = false;
  bool other_domain = false;
  bool wrong_bin = false;
  double amp_low = 1e30;
  double amp_high = -1e30;
  long locked_cycles = 0;
  std::vector<Run> runs;
  bool in_run = false;
  const long end = flag_cycle + options.cycles;
  while (cycle < end) {
    tick();
    const uint64_t status_running = get_bits(dut->o_status, kStatusRunning, 1);
    const bool locked = get_bits(dut->o_status, kStatusLocked, 1) != 0;
    const int bin = static_cast<int>(get_bits(dut->o_status, kStatusBinLsb, 4));
    const int32_t amp = static_cast<int32_t>(get_bits(dut->o_status, kStatusAmpLsb, 32));
    const bool predict = (dut->o_predict & 1u) != 0;
    if ((dut->o_predict & ~1u) != 0) other_domain = true;
    if (status_running && bin != seed_bin && !wrong_bin) {
      wrong_bin = true;
      fail("tracked bin", cycle, bin, seed_bin);
    }

    // Lock and Iv
    if (locked && lock_cycle < 0) {
      lock_cycle = cycle;
      printf("tb_phase: locked at cycle %ld, %ld cycles after the flag, Iv %d\n", cycle, cycle - flag_cycle, amp);
    }
    if (!locked && lock_cycle >= 0 && !lock_lost) {
      lock_lost = true;
      fail("lock lost", cycle, 0, 1);
    }
    if (locked) {
      ++locked_cycles;
      if (amp <= 0) fail("Iv not positive in lock", cycle, amp, 1);
    }

    // Compare the settled Iv with 255.5 A over the last half of the locked time, because lock
    // is judged on the phase and can come before the filters have settled in amplitude
    if (locked && lock_cycle >= 0 && cycle >= (lock_cycle + end) / 2) {
      const double ratio = amp / (255.5 * options.amplitude);
      amp_low = std::min(amp_low, ratio);
      amp_high = std::max(amp_high, ratio);
    }
    if (predict && lock_cycle < 0 && !early_request) {
      early_request = true;
      fail("request before lock", cycle, 1, 0);
    }

    // Runs of the predicted request
    if (predict && !in_run) runs.push_back({cycle, cycle});
    if (predict) runs.back().last = cycle;
    in_run = predict;

    if ((cycle - flag_cycle) % 10000 == 0) {
      printf("tb_phase: cycle %ld, locked %d, Iv %d, %zu request runs\n", cycle, locked ? 1 : 0, amp, runs.size());
      fflush(stdout);
    }
    edge();
  }
  dut->final();

  if (other_domain) fail("request on a domain outside the mask", cycle, 1, 0);
  if (lock_cycle < 0) {
    fail("no lock", cycle, 0, 1);
  } else if (lock_cycle - flag_cycle > kLockLimit) {
    fail("lock later than 16,384 cycles after the flag", lock_cycle, lock_cycle - flag_cycle, kLockLimit);
  }
  if (locked_cycles > 0) {
    printf("tb_phase: Iv positive in %ld locked cycles, settled Iv from %.3f to %.3f of 255.5 A\n", locked_cycles,
           amp_low, amp_high);
    if (amp_low < 0.9 || amp_high > 1.1) fail("settled Iv off 255.5 A by more than 10%", cycle, amp_low, 1.0);
  }

  // Judge every whole run after lock against the minimum it aims at
  const double tolerance = std::max(1.0, period / 16.0);
  const double duty = width / 256.0 * period;
  const double aim = kPredictToStretch + options.lead;
  long judged = 0;
  long centred = 0;
  long duty_met = 0;
  double offset_sum = 0.0;
  double worst = 0.0;
  for (const Run& run : runs) {
    if (lock_cycle < 0 || run.first <= lock_cycle + 2 || run.last >= end - 1) continue;
    const double centre = 0.5 * (run.first + run.last);
    const double target = centre + aim;
    const double turns = (2.0 * M_PI * tone * target + start_angle) / (2.0 * M_PI);
    const double from_minimum = (turns - std::floor(turns) - 0.5) * period;
    ++judged;
    offset_sum += from_minimum;
    worst = std::max(worst, std::fabs(from_minimum));
    if (std::fabs(from_minimum) <= tolerance) ++centred;
    const double length = static_cast<double>(run.last - run.first + 1);
    if (std::fabs(length - duty) <= 1.0) ++duty_met;
    else fail("request run length", run.first, length, duty);
  }
  const double periods = lock_cycle < 0 ? 0.0 : (end - lock_cycle - 2) / period;
  printf("tb_phase: %ld runs judged over %.0f periods after lock\n", judged, periods);
  if (judged > 0) {
    printf("tb_phase: window centre from the minimum: mean %+.3f cycles, worst %.3f, %ld of %ld within %.3f cycles\n",
           offset_sum / judged, worst, centred, judged, tolerance);
    printf("tb_phase: run length within one cycle of %.3f in %ld of %ld runs\n", duty, duty_met, judged);
  }
  if (width > 0 && judged < 0.9 * periods) fail("too few request runs after lock", cycle, judged, periods);
  if (width > 0 && judged > 0 && centred < kCentreShare * judged) {
    fail("window centred within the tolerance in too few periods", cycle, centred, kCentreShare * judged);
  }
  if (width == 0 && !runs.empty()) fail("request with a width of 0", runs.front().first, 1, 0);

  printf("tb_phase: %llu failures\n", static_cast<unsigned long long>(failures));
  if (failures != 0) {
    printf("FAIL\n");
    return 1;
  }
  printf("PASS\n");
  return 0;
}
