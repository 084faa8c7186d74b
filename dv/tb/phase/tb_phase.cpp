// Phase tracker testbench with a known sinusoid

#include <algorithm>
#include <cmath>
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
constexpr int kRatio = 4;
constexpr int kBlock = 256;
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
constexpr Field kLoopFields[] = {{"DCS", 4},   {"LPO", 5},     {"KPO", 5},    {"KIO", 5},      {"RANGE", 28},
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
    else if (argv[i][0] == '-' && argv[i][1] == '-') {
      printf("FAIL: unknown option %s\n", argv[i]);
      std::exit(1);
    }
  }
  if (options.scenario != "tone" && options.scenario != "events" && options.scenario != "seeds") {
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
    width_ = options.width >= 0 ? options.width : static_cast<int>(defaults_.at("WIDTH"));
    tone_ = options.tone_mhz * 1.0e6 / kClockHz;
    period_ = 1.0 / tone_;
    amplitude_ = options.amplitude;
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    start_angle_ = 2.0 * M_PI * uniform(rng_);
    seed_word_ = static_cast<uint64_t>(std::llround((tone_ * kRatio + options.offset / kBlock) * (1 << kWordW)));
    printf("tb_phase: %d sites, case %s, tone %.4f MHz (%.3f cycles a period), amplitude %.1f on %.1f, noise %.1f rms\n",
           kSites, options.scenario.c_str(), options.tone_mhz, period_, amplitude_, options.level, options.noise);
    printf("tb_phase: seed word 0x%06llx (%.3f bins off) in bin %d, lead %d, width %d, seed %u\n",
           static_cast<unsigned long long>(seed_word_), options.offset, kSeedBin, options.lead, width_, options.seed);
    printf("tb_phase: loop settings");
    for (const Field& field : kLoopFields) {
      printf(" %s %llu", field.name, static_cast<unsigned long long>(defaults_.at(field.name)));
    }
    printf("\n");
    for (int s = 0; s < kSites; ++s) lock_start_[s] = -1;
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
      put_bits(dut_->i_cfg, lsb, field.width, defaults_.at(field.name));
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
    dut_->i_ratio = kRatio;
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
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
  }

  // Track lock, Iv, request runs and the cycles at which they may be judged
  void observe() {
    for (int s = 0; s < kSites; ++s) {
      const bool now = locked(s);
      if (now && !locked_before_[s]) {
        lock_start_[s] = cycle_;
        printf("tb_phase: site %d locked at cycle %ld, Iv %d\n", s, cycle_, amp(s));
      }
      if (!now && locked_before_[s]) printf("tb_phase: site %d lost lock at cycle %ld\n", s, cycle_);
      locked_before_[s] = now;
      if (running(s) && bin(s) != kSeedBin && !wrong_bin_) {
        wrong_bin_ = true;
        fail("tracked bin", cycle_, bin(s), kSeedBin);
      }
      // A tracker whose tone stops stays locked until its unlock count runs out, with Iv falling
      // to 0 meanwhile, so Iv is checked only while the tone is on
      if (now && amplitude_ > 0.0 && amp(s) <= 0) fail("Iv not positive in lock", cycle_, amp(s), 1);
      if (now) ++locked_cycles_;
      if (now && settled_window_ && amplitude_ > 0.0) {
        const double ratio = amp(s) / (255.5 * amplitude_);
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
    while (cycle_ - from <= kLockLimit + 8) {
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
    while (cycle_ < end) {
      settled_window_ = cycle_ >= half;
      step([&]() {
        for (int s = 0; s < kSites; ++s) {
          if (lock_start_[s] >= 0 && !locked(s)) fail("lock lost on a steady tone", cycle_, 0, 1);
        }
      });
    }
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

  // Seed at every ratio with a word drawn for it, and compare F in the first cycle of TRACK with
  // (word * RECIP(R)) >> 16, RECIP(R) = floor((2**24 + R / 2) / R)
  void run_seeds() {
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
        const double length = static_cast<double>(run.last - run.first + 1);
        if (std::fabs(length - duty) <= 1.0) ++duty_met;
        else fail("request run length", run.first, length, duty);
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
      if (centred < kCentreShare * judged) {
        fail("window centred within the tolerance in too few periods", cycle_, centred, kCentreShare * judged);
      }
    }
    if (locked_cycles_ == 0) fail("never locked", cycle_, 0, 1);
    printf("tb_phase: Iv positive in %ld locked cycles, settled Iv from %.3f to %.3f of 255.5 A\n", locked_cycles_, amp_low_,
           amp_high_);
    if (amp_low_ < 0.9 || amp_high_ > 1.1) fail("settled Iv off 255.5 A by more than 10%", cycle_, amp_low_, 1.0);
  }

  int finish() {
    dut_->final();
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
  } else if (options.scenario == "events") {
    bench.run_events();
    bench.judge();
  } else {
    bench.run_seeds();
  }
  return bench.finish();
}
