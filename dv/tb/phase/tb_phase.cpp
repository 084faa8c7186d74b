// Phase tracker testbench with a known sinusoid

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "Vwk_phase.h"
#include "phase_ref.h"
#include "vbits.h"
#include "verilated.h"

#ifndef WK_ROOT
#define WK_ROOT "."
#endif

#ifndef WK_NUM_SITES
#define WK_NUM_SITES 1
#endif

namespace {

using wk_tb::get_bits;
using wk_tb::put_bits;

constexpr int kSites = WK_NUM_SITES;
constexpr double kClockHz = 400.0e6;
constexpr int kBins = 8;
constexpr int kSampleW = 12;
constexpr int kWordW = 24;
constexpr int kPowerW = 16;
constexpr int kTagW = 8;
constexpr int kResultW = 1 + kTagW + kWordW + kPowerW;
constexpr int kDomains = 8;
constexpr int kSeedBin = 5;
constexpr int kOtherBin = 2;

// Settings word: enable [0], lead [8:1], width [16:9], then the loop settings from bit 17,
// dc_shift first and unlock_count last
constexpr int kLeadLsb = 1;
constexpr int kWidthLsb = 9;
constexpr int kLoopLsb = 17;
struct Field {
  const char* name;
  int width;
};
constexpr Field kLoopFields[] = {{"DCS", 4},   {"LPO", 5},     {"KPO", 5},    {"KIO", 5},      {"RANGE", 16},
                                 {"AMP", 16},  {"SETTLE", 16}, {"LOCKN", 16}, {"UNLOCKN", 16}};

// Status of a site, 72 bits: running [0], locked [1], settled [2], seeding [3], bin [7:4],
// F [39:8], Iv [71:40]
constexpr int kStatusW = 72;
constexpr int kStatusRunning = 0;
constexpr int kStatusLocked = 1;
constexpr int kStatusBinLsb = 4;
constexpr int kStatusAmpLsb = 40;

// A code presented in cycle k is sampled at the edge that ends it, calibrated at the next edge
// and passed on at the one after, so the spectrum input of cycle u carries the code of cycle
// u - 3. The request of cycle v stretches cycle v + 1 + L (o_clk_stretch one edge later, then
// the clock generator's latency), which should be the cycle of a supply minimum.
constexpr int kPredictToStretch = 1;
constexpr int kCodeToInput = 3;

// Architecture figures: lock within 16,384 cycles of the flag, the window centre within
// max(1 cycle, 1/16 period) of the minimum in 95% of periods, the request high for W/256 of
// each period within one cycle
constexpr long kLockLimit = 16384;
constexpr double kCentreShare = 0.95;

struct Options {
  std::string scenario = "tone";
  double tone_mhz = 37.5;
  int lead = 0;
  int width = -1;
  double offset = 0.25;
  int ratio = 4;
  int block = 256;
  long lock_limit = kLockLimit;
  int off_before = 16;
  int dcs = -1;
  bool figures = true;
  double amplitude = 40.0;
  double level = 2000.0;
  double noise = 0.0;
  long cycles = 60000;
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
  for (const char* name : {"DCS", "LPO", "KPO", "KIO", "RANGE", "AMP", "SETTLE", "LOCKN", "UNLOCKN", "WIDTH"}) {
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
    else if (next("--case")) options.scenario = argv[++i];
    else if (next("--tone")) options.tone_mhz = std::atof(argv[++i]);
    else if (next("--lead")) options.lead = std::atoi(argv[++i]);
    else if (next("--width")) options.width = std::atoi(argv[++i]);
    else if (next("--offset")) options.offset = std::atof(argv[++i]);
    else if (next("--amp")) options.amplitude = std::atof(argv[++i]);
    else if (next("--noise")) options.noise = std::atof(argv[++i]);
    else if (next("--cycles")) options.cycles = std::atol(argv[++i]);
    else if (next("--ratio")) options.ratio = std::atoi(argv[++i]);
    else if (next("--block")) options.block = std::atoi(argv[++i]);
    else if (next("--lock-limit")) options.lock_limit = std::atol(argv[++i]);
    else if (next("--off-before")) options.off_before = std::atoi(argv[++i]);
    else if (next("--dcs")) options.dcs = std::atoi(argv[++i]);
    else if (!std::strcmp(argv[i], "--no-figures")) options.figures = false;
    else if (argv[i][0] == '-' && argv[i][1] == '-') {
      printf("FAIL: unknown option %s\n", argv[i]);
      std::exit(1);
    }
  }
  if (options.scenario != "tone" && options.scenario != "events" && options.scenario != "seeds" &&
      options.scenario != "tone_off" && options.scenario != "beyond") {
    printf("FAIL: unknown case %s\n", options.scenario.c_str());
    std::exit(1);
  }
  return options;
}

// Clear every word of a wide port
template <typename T>
void clear(T& port) {
  if constexpr (std::is_integral_v<T>) {
    port = 0;
  } else {
    for (size_t i = 0; i < sizeof(port) / sizeof(port[0]); ++i) port[i] = 0;
  }
}

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context)
      : options_(options), defaults_(package_defaults()), rng_(options.seed), dut_(new Vwk_phase(context)) {
    settings_ = defaults_;
    if (options.dcs >= 0) settings_["DCS"] = static_cast<uint64_t>(options.dcs);
    width_ = options.width >= 0 ? options.width : static_cast<int>(defaults_.at("WIDTH"));
    tone_ = options.tone_mhz * 1.0e6 / kClockHz;
    period_ = 1.0 / tone_;
    amplitude_ = options.amplitude;
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    start_angle_ = 2.0 * M_PI * uniform(rng_);
    seed_word_ = static_cast<uint64_t>(
        std::llround((tone_ * options.ratio + options.offset / options.block) * (1 << kWordW)));
    printf("tb_phase: %d sites, case %s, tone %.4f MHz (%.3f cycles a period), amplitude %.1f on %.1f, noise %.1f rms\n",
           kSites, options.scenario.c_str(), options.tone_mhz, period_, amplitude_, options.level, options.noise);
    printf("tb_phase: R %d, N %d, seed word 0x%06llx (%.3f bins off) in bin %d, lead %d, width %d, seed %u\n",
           options.ratio, options.block, static_cast<unsigned long long>(seed_word_), options.offset, kSeedBin,
           options.lead, width_, options.seed);

    printf("tb_phase: loop settings");
    for (const Field& field : kLoopFields) {
      printf(" %s %llu", field.name, static_cast<unsigned long long>(settings_.at(field.name)));
    }
    printf("\n");
    for (int s = 0; s < kSites; ++s) lock_start_[s] = -1;

    // Lock band |F - f| < 2**(30 - KPS) + 2**28 / LT of the seed's base K
    const uint64_t recip = ((1ull << 24) + options.ratio / 2) / options.ratio;
    const uint32_t seed = static_cast<uint32_t>((seed_word_ * recip) >> 16);
    int base = 31;
    for (int bit = 31; bit >= 0; --bit) {
      if ((seed >> bit) & 1u) {
        base = 31 - bit;
        break;
      }
    }
    int block_log = 0;
    while ((1 << (block_log + 1)) <= options.block) ++block_log;
    block_log_ = block_log;
    const uint64_t range = (settings_.at("RANGE") * recip) >> block_log;
    low_edge_ = seed > range ? seed - range : 0;
    high_edge_ = std::min<uint64_t>(uint64_t(seed) + range, 0xFFFFFFFFull);
    printf("tb_phase: F0 %u, range %llu (%.3f kHz), F held within %llu to %llu\n", seed,
           static_cast<unsigned long long>(range), range / 4294967296.0 * kClockHz / 1e3,
           static_cast<unsigned long long>(low_edge_), static_cast<unsigned long long>(high_edge_));
    const int kp_shift = std::min(base + static_cast<int>(settings_.at("KPO")), 31);
    const int count_scale = std::min(std::max(base - 6, 0), 8);
    const double lock_cycles = std::ldexp(static_cast<double>(std::max<uint64_t>(1, settings_.at("LOCKN"))), count_scale);
    band_ = (std::ldexp(1.0, 30 - kp_shift) + std::ldexp(1.0, 28) / lock_cycles) / 4294967296.0;
    printf("tb_phase: K %d, lock band %.2f kHz; a lock gained with F outside it is false\n", base,
           band_ * kClockHz / 1e3);

    // The DC blocker y' = y + 256 (x - xp) - (y >> DS), b = y >> 8 scales the tone by its gain
    const int dc_shift = std::min(static_cast<int>(settings_.at("DCS")) + count_scale, 15);
    const double pole = 1.0 - std::ldexp(1.0, -dc_shift);
    const std::complex<double> delay = std::polar(1.0, -2.0 * M_PI * tone_);
    const std::complex<double> blocker = (1.0 - delay) / (1.0 - pole * delay);
    blocker_gain_ = std::abs(blocker);
    printf("tb_phase: DC shift %d, blocker gain %.4f and lead %.2f degrees at the tone\n", dc_shift, blocker_gain_,
           std::arg(blocker) * 180.0 / M_PI);
  }

  // Supply code presented in cycle k
  double supply(double k) const { return options_.level + amplitude_ * std::cos(2.0 * M_PI * tone_ * k + start_angle_); }

  void fail(const char* what, long cycle, double seen, double expected) {
    if (failures_ < 20) printf("FAIL: %s at cycle %ld: seen %.3f, expected %.3f\n", what, cycle, seen, expected);
    ++failures_;
  }

  void set_cfg(bool enable) {
    clear(dut_->i_cfg);
    put_bits(dut_->i_cfg, 0, 1, enable ? 1 : 0);
    put_bits(dut_->i_cfg, kLeadLsb, 8, static_cast<uint64_t>(options_.lead));
    put_bits(dut_->i_cfg, kWidthLsb, 8, static_cast<uint64_t>(width_));
    int lsb = kLoopLsb;
    for (const Field& field : kLoopFields) {
      put_bits(dut_->i_cfg, lsb, field.width, settings_.at(field.name));
      lsb += field.width;
    }
  }

  // Two flagged bins per site, the seed bin with the higher average
  void set_flags(bool on) {
    for (int s = 0; s < kSites; ++s) {
      put_bits(dut_->i_bin_flag, s * kBins, kBins, on ? ((1u << kSeedBin) | (1u << kOtherBin)) : 0u);
    }
  }

  void set_site(int site, bool enable, bool fault) {
    put_bits(dut_->i_site_enable, site, 1, enable ? 1 : 0);
    put_bits(dut_->i_site_fault, site, 1, fault ? 1 : 0);
  }

  bool locked(int site) const { return get_bits(dut_->o_status, site * kStatusW + kStatusLocked, 1) != 0; }
  bool running(int site) const { return get_bits(dut_->o_status, site * kStatusW + kStatusRunning, 1) != 0; }
  int bin(int site) const { return static_cast<int>(get_bits(dut_->o_status, site * kStatusW + kStatusBinLsb, 4)); }
  int32_t amp(int site) const {
    return static_cast<int32_t>(get_bits(dut_->o_status, site * kStatusW + kStatusAmpLsb, 32));
  }
  bool predict(int domain) const { return ((dut_->o_predict >> domain) & 1u) != 0; }
  uint32_t freq(int site) const { return static_cast<uint32_t>(get_bits(dut_->o_status, site * kStatusW + 8, 32)); }
  bool seeding(int site) const { return get_bits(dut_->o_status, site * kStatusW + 3, 1) != 0; }

  // Reset, one result per bin to carry the words, then enable with the flags set
  void start() {
    set_cfg(false);
    for (int s = 0; s < kSites; ++s) {
      set_site(s, true, false);

      // Domain s for the site alone, and domain kDomains - 1 shared by every site
      put_bits(dut_->i_site_mask, s * kDomains, kDomains, (1u << s) | (1u << (kDomains - 1)));
      put_bits(dut_->i_bin_avg, (s * kBins + kSeedBin) * kPowerW, kPowerW, 3000);
      put_bits(dut_->i_bin_avg, (s * kBins + kOtherBin) * kPowerW, kPowerW, 1200);
    }
    dut_->i_ratio = options_.ratio;
    dut_->i_block_log = block_log_;
    dut_->i_event_ready = 1;
    dut_->i_res_valid = 0;
    dut_->i_rst_n = 0;
    for (int i = 0; i < 4; ++i) step();
    dut_->i_rst_n = 1;
    send_words(seed_word_);
    set_cfg(true);
    set_flags(true);
    flag_cycle_ = cycle_;
    printf("tb_phase: enabled and flagged at cycle %ld\n", cycle_);
  }

  // One result per bin to carry the words, the seed bin's word given
  void send_words(uint64_t seed_word) {
    for (int b = 0; b < kBins; ++b) {
      const uint64_t word = b == kSeedBin ? seed_word : static_cast<uint64_t>(std::llround((0.05 + 0.04 * b) * (1 << kWordW)));
      dut_->i_res_valid = 1;
      dut_->i_res_bin = b;
      for (int s = 0; s < kSites; ++s) {
        const int lsb = s * kResultW;
        put_bits(dut_->i_res, lsb, 1, 1);
        put_bits(dut_->i_res, lsb + 1, kTagW, 0);
        put_bits(dut_->i_res, lsb + 1 + kTagW, kWordW, word);
        put_bits(dut_->i_res, lsb + 1 + kTagW + kWordW, kPowerW, 2000);
      }
      step();
    }
    dut_->i_res_valid = 0;
  }

  // One cycle: drive the input, check the outputs of the cycle, then the edge that ends it
  void step(const std::function<void()>& check = nullptr) {
    std::normal_distribution<double> gauss(0.0, 1.0);
    for (int s = 0; s < kSites; ++s) {
      const double x = supply(static_cast<double>(cycle_ - kCodeToInput)) + options_.noise * gauss(rng_);
      put_bits(dut_->i_cal_sample, s * kSampleW, kSampleW, static_cast<uint64_t>(std::clamp(std::lround(x), 0L, 4095L)));
    }
    dut_->i_clk = 0;
    dut_->eval();
    if (dut_->i_rst_n) observe();
    if (check) check();
    const bool in_reset = !dut_->i_rst_n;
    const wk::PhaseRef::Inputs inputs = model_inputs();
    // A lost pulse in a reset cycle is dropped by the pending bits, which reset at the same edge
    lost_in_cycle_ = !in_reset && dut_->o_lost != 0;
    dut_->i_clk = 1;
    dut_->eval();
    if (in_reset) {
      model_.reset();
    } else {
      model_.edge(inputs);
    }
    compare_model();
    ++cycle_;
  }

  // Settings and inputs of the cycle as the reference model takes them
  wk::PhaseRef::Inputs model_inputs() {
    uint64_t field[16] = {};
    int lsb = kLoopLsb;
    for (size_t k = 0; k < sizeof(kLoopFields) / sizeof(kLoopFields[0]); ++k) {
      field[k] = get_bits(dut_->i_cfg, lsb, kLoopFields[k].width);
      lsb += kLoopFields[k].width;
    }
    model_.write(0x000, static_cast<uint32_t>(get_bits(dut_->i_cfg, 0, 1)));
    model_.write(0x004, static_cast<uint32_t>(get_bits(dut_->i_site_enable, 0, kSites)));
    model_.write(0x008, static_cast<uint32_t>(get_bits(dut_->i_cfg, kLeadLsb, 8)));
    model_.write(0x00C, static_cast<uint32_t>(get_bits(dut_->i_cfg, kWidthLsb, 8)));
    model_.write(0x010, static_cast<uint32_t>(field[0] | field[1] << 8 | field[2] << 16 | field[3] << 24));
    model_.write(0x014, static_cast<uint32_t>(field[4]));
    model_.write(0x018, static_cast<uint32_t>(field[5]));
    model_.write(0x01C, static_cast<uint32_t>(field[6]));
    model_.write(0x020, static_cast<uint32_t>(field[7] | field[8] << 16));

    wk::PhaseRef::Inputs in;
    for (int s = 0; s < kSites; ++s) {
      in.sample[s] = static_cast<uint16_t>(get_bits(dut_->i_cal_sample, s * kSampleW, kSampleW));
      in.fault[s] = get_bits(dut_->i_site_fault, s, 1) != 0;
      in.mask[s] = static_cast<uint8_t>(get_bits(dut_->i_site_mask, s * kDomains, kDomains));
      in.res_word[s] = static_cast<uint32_t>(get_bits(dut_->i_res, s * kResultW + 1 + kTagW, kWordW));
      for (int b = 0; b < kBins; ++b) {
        in.flag[s * kBins + b] = get_bits(dut_->i_bin_flag, s * kBins + b, 1) != 0;
        in.average[s * kBins + b] = static_cast<int16_t>(get_bits(dut_->i_bin_avg, (s * kBins + b) * kPowerW, kPowerW));
      }
    }
    in.ratio = static_cast<int>(dut_->i_ratio);
    in.block_log = static_cast<int>(dut_->i_block_log);
    in.res_valid = dut_->i_res_valid != 0;
    in.res_bin = static_cast<int>(dut_->i_res_bin);
    in.event_ready = dut_->i_event_ready != 0;
    return in;
  }

  // Status and requests after the edge, and the lost pulse of the cycle that the edge ended,
  // against the reference model
  void compare_model() {
    for (int s = 0; s < kSites; ++s) {
      const wk::PhaseRef::Tracker& t = model_.tracker(s);
      const uint64_t expected_state = (t.st != wk::PhaseRef::kIdle ? 1u : 0u) | (t.lk ? 2u : 0u) |
                                      (t.n >= model_.settings().settle ? 4u : 0u) |
                                      (t.st == wk::PhaseRef::kSeed ? 8u : 0u) | (static_cast<uint64_t>(t.j & 0xF) << 4);
      const uint64_t state = get_bits(dut_->o_status, s * kStatusW, 8);
      const uint32_t expected_amp = static_cast<uint32_t>(t.iv());
      if (state != expected_state || freq(s) != t.freq() || static_cast<uint32_t>(amp(s)) != expected_amp) {
        if (model_errors_++ < 5)
          printf("FAIL: model: site %d after cycle %ld: state 0x%02llx F 0x%08x Iv %d, expected 0x%02llx 0x%08x %d\n", s,
                 cycle_, static_cast<unsigned long long>(state), freq(s), amp(s),
                 static_cast<unsigned long long>(expected_state), t.freq(), static_cast<int32_t>(expected_amp));
      }
    }
    if (dut_->o_predict != model_.predicted() || lost_in_cycle_ != model_.lost()) {
      if (model_errors_++ < 5)
        printf("FAIL: model: after cycle %ld: predict 0x%02x lost %d, expected 0x%02x %d\n", cycle_, dut_->o_predict,
               lost_in_cycle_ ? 1 : 0, model_.predicted(), model_.lost() ? 1 : 0);
    }
  }

  // Track lock, Iv, request runs and the cycles at which they may be judged
  void observe() {
    for (int s = 0; s < kSites; ++s) {
      const bool now = locked(s);
      if (now && !locked_before_[s]) {
        lock_start_[s] = cycle_;
        ++locks_;
        printf("tb_phase: site %d locked at cycle %ld, Iv %d, F %.4f MHz\n", s, cycle_, amp(s),
               freq(s) / 4294967296.0 * kClockHz / 1e6);
      }

      // A lock gained with F outside the lock band of a tone that is on is false
      const double distance = std::fabs(freq(s) / 4294967296.0 - tone_);
      if (now && amplitude_ > 0.0) worst_distance_ = std::max(worst_distance_, distance);
      if (now && !locked_before_[s] && amplitude_ > 0.0 && distance >= band_) {
        fail("false lock: F outside the lock band when lock is gained, kHz from the tone", cycle_,
             distance * kClockHz / 1e3, band_ * kClockHz / 1e3);
      }
      if (!now && locked_before_[s]) {
        ++losses_;
        printf("tb_phase: site %d lost lock at cycle %ld\n", s, cycle_);
      }
      locked_before_[s] = now;
      const bool tracking = running(s) && !seeding(s);
      if (check_range_ && tracking && (freq(s) < low_edge_ || freq(s) > high_edge_) && !outside_range_) {
        outside_range_ = true;
        fail("F outside F0 -+ the range", cycle_, freq(s), freq(s) < low_edge_ ? low_edge_ : high_edge_);
      }
      if (running(s) && bin(s) != kSeedBin && !wrong_bin_) {
        wrong_bin_ = true;
        fail("tracked bin", cycle_, bin(s), kSeedBin);
      }
      // A tracker whose tone stops stays locked until its unlock count runs out, with Iv falling
      // to 0 meanwhile, so Iv is checked only while the tone is on
      if (now && amplitude_ > 0.0 && amp(s) <= 0) fail("Iv not positive in lock", cycle_, amp(s), 1);
      if (now) ++locked_cycles_;
      if (now && settled_window_ && amplitude_ > 0.0) {
        const double ratio = amp(s) / (255.5 * amplitude_ * blocker_gain_);
        amp_low_ = std::min(amp_low_, ratio);
        amp_high_ = std::max(amp_high_, ratio);
      }

      // A run is judged only when it lies wholly within a locked stretch of a steady tone
      const bool judge = now && amplitude_ > 0.0 && cycle_ > lock_start_[s] + 2;
      const bool high = predict(s);
      if (high && !in_run_[s]) runs_[s].push_back({cycle_, cycle_, judge});
      if (high) {
        runs_[s].back().last = cycle_;
        runs_[s].back().judge = runs_[s].back().judge && judge;
      }
      in_run_[s] = high;
    }

    // The shared domain carries the OR of the sites' requests of the same cycle
    bool any = false;
    for (int s = 0; s < kSites; ++s) any = any || predict(s);
    if (predict(kDomains - 1) != any && !shared_wrong_) {
      shared_wrong_ = true;
      fail("shared domain request is not the OR of its sites", cycle_, predict(kDomains - 1), any);
    }
    const uint32_t used = ((1u << kSites) - 1) | (1u << (kDomains - 1));
    if ((dut_->o_predict & ~used) != 0 && !stray_) {
      stray_ = true;
      fail("request on a domain outside every mask", cycle_, dut_->o_predict, 0);
    }
    if (dut_->o_lost) ++lost_pulses_;
    if ((cycle_ - flag_cycle_) % 10000 == 0) {
      printf("tb_phase: cycle %ld, site 0 locked %d, Iv %d, %zu request runs\n", cycle_, locked(0) ? 1 : 0, amp(0),
             runs_[0].size());
      fflush(stdout);
    }
  }

  // Run until every site is locked, failing past the lock figure
  bool wait_lock(long from, const char* what) {
    while (cycle_ - from <= options_.lock_limit + 8) {
      bool all = true;
      for (int s = 0; s < kSites; ++s) all = all && locked(s);
      if (all) {
        printf("tb_phase: %s: every site locked %ld cycles after the flag\n", what, cycle_ - from);
        return true;
      }
      step();
    }
    fail(what, cycle_, 0, 1);
    return false;
  }

  // Every site stays locked and running for a number of cycles
  void hold_lock(long cycles, const char* what) {
    for (long i = 0; i < cycles; ++i) {
      step([&]() {
        for (int s = 0; s < kSites; ++s) {
          if (!locked(s) || !running(s)) fail(what, cycle_, 0, 1);
        }
      });
    }
  }

  // Stop every site at the next edge, then check the stop and the requests
  void check_stop(const char* what, const std::function<void()>& cause) {
    const uint64_t lost_before = lost_pulses_;
    cause();
    step();
    step([&]() {
      for (int s = 0; s < kSites; ++s) {
        if (locked(s) || running(s)) fail(what, cycle_, 1, 0);
      }
    });
    step([&]() {
      if ((dut_->o_predict & ((1u << kSites) - 1)) != 0) fail("request two edges after a stop", cycle_, 1, 0);
    });
    if (lost_pulses_ == lost_before) fail("no lock loss reported at a stop", cycle_, 0, 1);
  }

  void run_tone() {
    start();
    wait_lock(flag_cycle_, "first lock");
    const long end = flag_cycle_ + options_.cycles;
    const long half = (std::max(cycle_, flag_cycle_) + end) / 2;
    const uint64_t losses_before = losses_;
    while (cycle_ < end) {
      settled_window_ = cycle_ >= half;
      step();
    }
    if (losses_ != losses_before) fail("lock lost on a steady tone, times", cycle_, losses_ - losses_before, 0);
  }

  void run_events() {
    start();

    // Lock, then keep lock through a flag drop
    wait_lock(flag_cycle_, "first lock");
    hold_lock(6000, "lock before the flag drop");
    settled_window_ = true;
    hold_lock(4000, "lock before the flag drop");
    settled_window_ = false;
    set_flags(false);
    printf("tb_phase: flags dropped at cycle %ld\n", cycle_);
    hold_lock(6000, "lock through a flag drop");

    // Stop the tone with the flags up: lock is lost and the tracker runs on unlocked
    set_flags(true);
    amplitude_ = 0.0;
    printf("tb_phase: tone stopped at cycle %ld\n", cycle_);
    const long silent = cycle_;
    auto any_locked = [&]() {
      bool any = false;
      for (int s = 0; s < kSites; ++s) any = any || locked(s);
      return any;
    };
    while (any_locked() && cycle_ - silent < 20000) step();
    if (any_locked()) fail("lock kept without a tone", cycle_, 1, 0);
    step([&]() {
      for (int s = 0; s < kSites; ++s) {
        if (!running(s)) fail("unlocked tracker with its bin flagged stopped", cycle_, 0, 1);
      }
    });

    // Drop the flags of the unlocked tracker: it stops at the next edge
    set_flags(false);
    step();
    step([&]() {
      for (int s = 0; s < kSites; ++s) {
        if (running(s)) fail("unlocked tracker ran on without a flag", cycle_, 1, 0);
      }
    });

    // Tone and flags back: lock is regained
    amplitude_ = options_.amplitude;
    for (int i = 0; i < 500; ++i) step();
    set_flags(true);
    wait_lock(cycle_, "lock regained");
    hold_lock(4000, "lock after regaining it");

    // Sensor fault, then its clear, which starts the tracker again after the settle count
    check_stop("stop on a sensor fault", [&]() {
      for (int s = 0; s < kSites; ++s) set_site(s, true, true);
    });
    for (int i = 0; i < 500; ++i) step();
    for (int s = 0; s < kSites; ++s) set_site(s, true, false);
    wait_lock(cycle_, "lock after a sensor fault");
    hold_lock(4000, "lock after a sensor fault");

    // Site disable and enable
    check_stop("stop on a site disable", [&]() {
      for (int s = 0; s < kSites; ++s) set_site(s, false, false);
    });
    for (int i = 0; i < 500; ++i) step();
    for (int s = 0; s < kSites; ++s) set_site(s, true, false);
    wait_lock(cycle_, "lock after a site enable");
    hold_lock(4000, "lock after a site enable");

    // Global disable
    check_stop("stop on a global disable", [&]() { set_cfg(false); });
    for (int i = 0; i < 100; ++i) step();
  }

  // The tone stops a few cycles before the seed while the bins stay flagged: no lock may follow
  void run_tone_off() {
    const long settle = static_cast<long>(defaults_.at("SETTLE"));
    start();
    const long stop_at = flag_cycle_ + settle - options_.off_before;
    while (cycle_ < stop_at) step();
    amplitude_ = 0.0;
    printf("tb_phase: tone stopped at cycle %ld, %d cycles before the earliest start\n", cycle_, options_.off_before);
    long seeded_at = -1;
    while (cycle_ < flag_cycle_ + options_.cycles) {
      step([&]() {
        for (int s = 0; s < kSites; ++s) {
          if (locked(s)) fail("lock without a tone", cycle_, 1, 0);
          if (running(s) && !seeding(s) && seeded_at < 0) {
            seeded_at = cycle_;
            printf("tb_phase: site %d seeded at cycle %ld\n", s, cycle_);
          }
        }
      });
    }
    if (seeded_at < 0) fail("no seed taken with the bins flagged", cycle_, 0, 1);
    if (seeded_at >= 0 && seeded_at <= stop_at) fail("seed taken before the tone stopped", seeded_at, seeded_at, stop_at);
    printf("tb_phase: no lock in %ld cycles after the tone stopped\n", cycle_ - stop_at);
  }

  // A tone beyond the range holds F at a clamp edge: the tracker runs and never locks
  void run_beyond() {
    start();
    uint32_t lowest = 0xFFFFFFFFu;
    uint32_t highest = 0;
    while (cycle_ < flag_cycle_ + options_.cycles) {
      step([&]() {
        for (int s = 0; s < kSites; ++s) {
          if (locked(s)) fail("lock on a tone beyond the range", cycle_, 1, 0);
          if (running(s) && !seeding(s)) {
            lowest = std::min(lowest, freq(s));
            highest = std::max(highest, freq(s));
          }
        }
      });
    }
    printf("tb_phase: F from %.4f to %.4f MHz while tracking, no lock in %ld cycles\n", lowest / 4294967296.0 * kClockHz / 1e6,
           highest / 4294967296.0 * kClockHz / 1e6, options_.cycles);
    if (highest == 0) fail("never tracked", cycle_, 0, 1);
    if (options_.offset > 0.0 && lowest != low_edge_) fail("F not held at its low edge", cycle_, lowest, low_edge_);
    if (options_.offset < 0.0 && highest != high_edge_) fail("F not held at its high edge", cycle_, highest, high_edge_);
  }

  // Seed at every ratio with a word drawn for it, and compare F in the first cycle of TRACK with
  // (word * RECIP(R)) >> 16, RECIP(R) = floor((2**24 + R / 2) / R)
  void run_seeds() {
    check_range_ = false;
    start();
    std::uniform_int_distribution<uint64_t> any_word(0, (1u << kWordW) - 1);
    long checked = 0;
    for (int ratio = 4; ratio <= 64; ratio += 2) {
      const uint64_t recip = ((1ull << 24) + ratio / 2) / ratio;
      for (const uint64_t word : {any_word(rng_), static_cast<uint64_t>((1u << kWordW) - 1), any_word(rng_) >> 12}) {
        set_cfg(false);
        set_flags(false);
        step();
        dut_->i_ratio = ratio;
        send_words(word);
        set_cfg(true);
        set_flags(true);
        const long begin = cycle_;
        int seen = 0;
        bool done[kSites] = {};
        while (seen < kSites && cycle_ - begin < 4096 + 64) {
          step([&]() {
            for (int s = 0; s < kSites; ++s) {
              const uint64_t state = get_bits(dut_->o_status, s * kStatusW, 4);
              const bool tracking = (state & 1u) != 0 && (state & 8u) == 0;
              if (done[s] || !tracking) continue;
              const uint64_t freq = get_bits(dut_->o_status, s * kStatusW + 8, 32);
              const uint64_t expected = ((word * recip) >> 16) & 0xffffffffull;
              if (freq != expected) fail("seed F0", cycle_, static_cast<double>(freq), static_cast<double>(expected));
              done[s] = true;
              ++seen;
              ++checked;
            }
          });
        }
        if (seen < kSites) fail("no seed taken", cycle_, ratio, 1);
      }
    }
    printf("tb_phase: %ld seeds checked at every ratio from 4 to 64\n", checked);
    set_cfg(false);
    for (int i = 0; i < 10; ++i) step();
  }

  // Judge every run after lock against the minimum it aims at
  void judge() {
    const double tolerance = std::max(1.0, period_ / 16.0);
    const double duty = width_ / 256.0 * period_;
    const double aim = kPredictToStretch + options_.lead;
    for (int s = 0; s < kSites; ++s) {
      long judged = 0;
      long centred = 0;
      long duty_met = 0;
      long covered = 0;
      double offset_sum = 0.0;
      double worst = 0.0;
      for (size_t i = 0; i + 1 < runs_[s].size(); ++i) {
        const Run& run = runs_[s][i];
        if (!run.judge) continue;
        const double centre = 0.5 * (run.first + run.last);
        const double turns = tone_ * (centre + aim) + start_angle_ / (2.0 * M_PI);
        const double from_minimum = (turns - std::floor(turns) - 0.5) * period_;
        ++judged;
        offset_sum += from_minimum;
        worst = std::max(worst, std::fabs(from_minimum));
        if (std::fabs(from_minimum) <= tolerance) ++centred;
        const double half = 0.5 * static_cast<double>(run.last - run.first + 1);
        if (std::fabs(from_minimum) <= half) ++covered;
        const double length = static_cast<double>(run.last - run.first + 1);
        if (std::fabs(length - duty) <= 1.0) ++duty_met;
        else if (options_.figures) fail("request run length", run.first, length, duty);
      }
      printf("tb_phase: site %d: %ld runs judged after lock\n", s, judged);
      if (width_ == 0) {
        if (!runs_[s].empty()) fail("request with a width of 0", runs_[s].front().first, 1, 0);
        continue;
      }
      if (judged == 0) {
        fail("no request run to judge", cycle_, 0, 1);
        continue;
      }
      printf("tb_phase: site %d: window centre from the minimum: mean %+.3f cycles, worst %.3f, %ld of %ld within %.3f\n",
             s, offset_sum / judged, worst, centred, judged, tolerance);
      printf("tb_phase: site %d: run length within one cycle of %.3f in %ld of %ld runs\n", s, duty, duty_met, judged);
      printf("tb_phase: site %d: minimum inside the window in %ld of %ld runs\n", s, covered, judged);
      if (options_.figures && centred < kCentreShare * judged) {
        fail("window centred within the tolerance in too few periods", cycle_, centred, kCentreShare * judged);
      }
      if (covered < kCentreShare * judged) {
        fail("false lock: the windows miss the minimum in more than 5% of periods", cycle_, covered, kCentreShare * judged);
      }
    }
    if (locked_cycles_ == 0) fail("never locked", cycle_, 0, 1);
    printf("tb_phase: Iv positive in %ld locked cycles, settled Iv from %.3f to %.3f of 255.5 A G\n", locked_cycles_,
           amp_low_, amp_high_);
    printf("tb_phase: %llu locks, F at worst %.3f kHz from the tone while locked\n", static_cast<unsigned long long>(locks_),
           worst_distance_ * kClockHz / 1e3);
    if (!options_.figures) printf("tb_phase: below the alignment tones the centre, run length and Iv are reported only\n");
    if (options_.figures && (amp_low_ < 0.9 || amp_high_ > 1.1))
      fail("settled Iv off 255.5 A times the blocker's gain by more than 10%", cycle_, amp_low_, 1.0);
  }

  int finish() {
    dut_->final();
    printf("tb_phase: %llu cycles against the reference model, %llu mismatches\n", static_cast<unsigned long long>(cycle_),
           static_cast<unsigned long long>(model_errors_));
    failures_ += model_errors_;
    printf("tb_phase: %llu lock losses reported, %llu failures\n", static_cast<unsigned long long>(lost_pulses_),
           static_cast<unsigned long long>(failures_));
    if (failures_ != 0) {
      printf("FAIL\n");
      return 1;
    }
    printf("PASS\n");
    return 0;
  }

 private:
  struct Run {
    long first;
    long last;
    bool judge;
  };

  const Options options_;
  const std::map<std::string, uint64_t> defaults_;
  std::map<std::string, uint64_t> settings_;
  double blocker_gain_ = 1.0;
  std::mt19937 rng_;
  std::unique_ptr<Vwk_phase> dut_;
  int width_ = 0;
  double tone_ = 0.0;
  double period_ = 0.0;
  double amplitude_ = 0.0;
  double start_angle_ = 0.0;
  uint64_t seed_word_ = 0;
  long cycle_ = 0;
  long flag_cycle_ = 0;
  uint64_t failures_ = 0;
  uint64_t lost_pulses_ = 0;
  long locked_cycles_ = 0;
  bool settled_window_ = false;
  double amp_low_ = 1e30;
  double amp_high_ = -1e30;
  bool wrong_bin_ = false;
  bool shared_wrong_ = false;
  bool stray_ = false;
  bool locked_before_[kSites] = {};
  int block_log_ = 8;
  uint64_t low_edge_ = 0;
  uint64_t high_edge_ = 0;
  bool check_range_ = true;
  bool outside_range_ = false;
  double band_ = 0.0;
  double worst_distance_ = 0.0;
  uint64_t locks_ = 0;
  wk::PhaseRef model_;
  uint64_t model_errors_ = 0;
  bool lost_in_cycle_ = false;
  uint64_t losses_ = 0;
  long lock_start_[kSites] = {};
  bool in_run_[kSites] = {};
  std::vector<Run> runs_[kSites];
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const Options options = parse(argc, argv);
  Bench bench(options, context.get());
  if (options.scenario == "tone") {
    bench.run_tone();
    bench.judge();
  } else if (options.scenario == "beyond") {
    bench.run_beyond();
  } else if (options.scenario == "tone_off") {
    bench.run_tone_off();
  } else if (options.scenario == "events") {
    bench.run_events();
    bench.judge();
  } else {
    bench.run_seeds();
  }
  return bench.finish();
}
