// Allocation unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vwk_alloc.h"
#include "alloc_ref.h"
#include "vbits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef WK_NUM_CORES
#define WK_NUM_CORES 32
#endif

namespace {

using wk_tb::get_bits;
using wk_tb::put_bits;

constexpr int kCores = WK_NUM_CORES;
constexpr int kDomains = 8;
constexpr int kLevels = 8;
constexpr int kPowerW = 16;
constexpr int kWeightW = 8;
constexpr int kLevelW = 3;
constexpr uint32_t kBudgetMax = (1u << 22) - 1;
constexpr int kDoneBound = 999;
constexpr int kWatchdog = 4000;

// Settings held over a pass, and the requests it samples
struct Stimulus {
  uint32_t budget = 0;
  uint16_t quantum = 0;
  std::vector<uint16_t> min = std::vector<uint16_t>(kCores, 0);
  std::vector<uint8_t> weight = std::vector<uint8_t>(kCores, 1);
  std::array<uint16_t, 8> power{};
  std::array<uint8_t, 8> vid{};
  std::array<uint8_t, 8> ratio{};
  std::vector<uint8_t> req_level = std::vector<uint8_t>(kCores, 0);
  std::vector<bool> boost_req = std::vector<bool>(kCores, false);
};

// Outputs of the unit in one cycle
struct Outputs {
  std::vector<uint16_t> grant = std::vector<uint16_t>(kCores, 0);
  std::vector<bool> ack = std::vector<bool>(kCores, false);
  std::array<uint8_t, 8> target{};
  std::array<uint8_t, 8> req{};
  uint32_t grant_sum = 0;
  uint32_t budget = 0;
  bool scaled = false;

  bool operator==(const Outputs& o) const {
    return grant == o.grant && ack == o.ack && target == o.target && req == o.req && grant_sum == o.grant_sum &&
           budget == o.budget && scaled == o.scaled;
  }
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vwk_alloc>(context_.get());
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_sample = 0;
    dut_->i_start = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // Line and branch counts, when built with coverage
  void write_coverage(const std::string& path) {
#if VM_COVERAGE
    context_->coveragep()->write(path.c_str());
    std::printf("coverage written to %s\n", path.c_str());
#else
    (void)path;
#endif
  }

  std::mt19937_64& rng() { return rng_; }
  int failures() const { return failures_; }
  int passes() const { return passes_; }
  uint32_t pass_index() const { return pass_index_; }
  int max_latency() const { return max_latency_; }
  int max_cycles() const { return max_cycles_; }

  void fail(const std::string& what) {
    ++failures_;
    if (failures_ <= 20) std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
  }

  // Advance one rising edge
  void tick() {
    dut_->i_clk = 1;
    dut_->eval();
    dut_->i_clk = 0;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (context_->gotError() && !assert_seen_) {
      assert_seen_ = true;
      fail("assertion failed in the unit");
    }
  }

  // Synchronous reset from a random state
  void reset(int edges) {
    dut_->i_rst_n = 0;
    dut_->i_sample = 0;
    dut_->i_start = 0;
    for (int i = 0; i < edges; ++i) tick();
    dut_->i_rst_n = 1;
    held_ = Outputs{};
    pass_index_ = 0;
    check_hold("after reset");
    if (get_bits(dut_->o_cycles, 0, 12) != 0) fail("o_cycles not 0 after reset");
    if (dut_->o_done) fail("o_done high after reset");
  }

  void drive(const Stimulus& s) {
    dut_->i_budget = s.budget;
    dut_->i_quantum = s.quantum;
    for (int c = 0; c < kCores; ++c) {
      put_bits(dut_->i_core_min, c * kPowerW, kPowerW, s.min[c]);
      put_bits(dut_->i_core_weight, c * kWeightW, kWeightW, s.weight[c]);
    }
    for (int l = 0; l < kLevels; ++l) {
      const int base = l * wk_tb::kVfEntryW;
      put_bits(dut_->i_vf, base + wk_tb::kVfVidLsb, 8, s.vid[l]);
      put_bits(dut_->i_vf, base + wk_tb::kVfRatioLsb, 6, s.ratio[l]);
      put_bits(dut_->i_vf, base + wk_tb::kVfPowerLsb, 16, s.power[l]);
      put_bits(dut_->i_vf, base + wk_tb::kVfEnergyLsb, 16, static_cast<uint16_t>(s.power[l] * 3 + l));
    }
    drive_requests(s.req_level, s.boost_req);
  }

  void drive_requests(const std::vector<uint8_t>& level, const std::vector<bool>& boost) {
    for (int c = 0; c < kCores; ++c) {
      put_bits(dut_->i_core_req_level, c * kLevelW, kLevelW, level[c]);
      put_bits(dut_->i_core_boost_req, c, 1, boost[c] ? 1 : 0);
    }
  }

  Outputs sample() const {
    Outputs o;
    for (int c = 0; c < kCores; ++c) {
      o.grant[c] = static_cast<uint16_t>(get_bits(dut_->o_core_grant, c * kPowerW, kPowerW));
      o.ack[c] = get_bits(dut_->o_core_boost_ack, c, 1);
    }
    for (int d = 0; d < kDomains; ++d) {
      o.target[d] = static_cast<uint8_t>(get_bits(dut_->o_domain_target, d * kLevelW, kLevelW));
      o.req[d] = static_cast<uint8_t>(get_bits(dut_->o_domain_req, d * kLevelW, kLevelW));
    }
    o.grant_sum = dut_->o_grant_sum;
    o.budget = dut_->o_budget;
    o.scaled = dut_->o_scaled;
    return o;
  }

  // Results must hold between passes
  void check_hold(const char* where) {
    if (!(sample() == held_)) fail(std::string("results changed without o_done ") + where);
  }

  void idle(int edges) {
    for (int i = 0; i < edges; ++i) {
      tick();
      if (dut_->o_done) fail("o_done with no pass running");
      check_hold("while idle");
    }
  }

  // One pass: start, optional request scramble, wait for o_done, compare
  wk::AllocResult pass(const Stimulus& given, const char* name, bool scramble = true) {
    const Stimulus s = fit_quantum(given);
    drive(s);
    dut_->i_sample = 1;
    dut_->i_start = 1;

    const wk::AllocInput in = reference_input(s);
    const wk::AllocResult expect = wk::alloc_ref(in);
    const std::string self = wk::alloc_ref_check(in, expect);
    if (!self.empty()) fail(std::string("reference self-check, ") + name + ": " + self);

    // Edge 0 samples the requests and the budget
    tick();
    dut_->i_sample = 0;
    dut_->i_start = 0;
    if (scramble) scramble_requests();

    int edge = 0;
    while (!dut_->o_done) {
      check_hold("during a pass");
      if (edge >= kWatchdog) {
        fail(std::string("watchdog: no o_done within 4000 cycles, ") + name);
        return expect;
      }
      tick();
      ++edge;
    }

    // Results changed at this edge; the pass spans cycles edge + 1 counting the start cycle
    const int cycles = static_cast<int>(get_bits(dut_->o_cycles, 0, 12));
    max_latency_ = std::max(max_latency_, edge);
    max_cycles_ = std::max(max_cycles_, cycles);
    ++cycle_histogram_[cycles];
    if (cycles != edge && cycles != edge + 1)
      fail(std::string(name) + ": o_cycles " + std::to_string(cycles) + " but the pass took " +
           std::to_string(edge + 1) + " cycles");
    if (edge > kDoneBound)
      fail(std::string(name) + ": results changed " + std::to_string(edge) + " cycles after the start, bound " +
           std::to_string(kDoneBound));
    compare(expect, s, name);
    tally(expect, s);
    held_ = sample();
    ++pass_index_;
    ++passes_;
    if (verbose_ || std::strcmp(name, "random") != 0)
      std::printf("  pass %d %s: results %d cycles after the start, o_cycles %d\n", passes_, name, edge, cycles);
    return expect;
  }

  void compare(const wk::AllocResult& e, const Stimulus& s, const char* name) {
    const Outputs o = sample();
    char line[256];
    int shown = 0;
    auto report = [&](const char* text) {
      if (shown++ < 6) fail(std::string(name) + ": " + text);
    };
    for (int c = 0; c < kCores; ++c) {
      if (o.grant[c] != e.grant[c]) {
        std::snprintf(line, sizeof line, "core %d grant %u expected %u", c, o.grant[c], e.grant[c]);
        report(line);
      }
      if (o.ack[c] != e.boost_ack[c]) {
        std::snprintf(line, sizeof line, "core %d boost ack %d expected %d", c, int(o.ack[c]), int(e.boost_ack[c]));
        report(line);
      }
    }
    for (int d = 0; d < kDomains; ++d) {
      if (o.target[d] != e.target[d]) {
        std::snprintf(line, sizeof line, "domain %d target %u expected %u", d, o.target[d], e.target[d]);
        report(line);
      }
      if (o.req[d] != e.req[d]) {
        std::snprintf(line, sizeof line, "domain %d requested %u expected %u", d, o.req[d], e.req[d]);
        report(line);
      }
    }
    if (o.grant_sum != e.grant_sum) {
      std::snprintf(line, sizeof line, "o_grant_sum %u expected %u", o.grant_sum, e.grant_sum);
      report(line);
    }
    if (o.budget != s.budget) {
      std::snprintf(line, sizeof line, "o_budget %u expected %u", o.budget, s.budget);
      report(line);
    }
    if (o.scaled != e.scaled) {
      std::snprintf(line, sizeof line, "o_scaled %d expected %d", int(o.scaled), int(e.scaled));
      report(line);
    }
    if (shown > 0) {
      ++failed_passes_;
      if (failed_passes_ <= 3) dump(s);
    }
  }

  // Print the stimulus of a failing pass
  void dump(const Stimulus& s) {
    std::printf("  stimulus: pass_index %u budget %u quantum %u\n  power", pass_index_, s.budget, s.quantum);
    for (uint16_t p : s.power) std::printf(" %u", p);
    std::printf("\n  min/weight/req/boost per core:");
    for (int c = 0; c < kCores; ++c)
      std::printf("%s%u/%u/%u/%d", c % 8 ? " " : "\n   ", s.min[c], s.weight[c], s.req_level[c], int(s.boost_req[c]));
    std::printf("\n");
  }

  // Reset in the middle of a pass
  void reset_during_pass(const Stimulus& s, int after) {
    drive(s);
    dut_->i_sample = 1;
    dut_->i_start = 1;
    tick();
    dut_->i_sample = 0;
    dut_->i_start = 0;
    for (int i = 0; i < after; ++i) tick();
    reset(2);
  }

  void set_verbose(bool v) { verbose_ = v; }

  // Reference inputs of one stimulus for the next pass
  wk::AllocInput reference_input(const Stimulus& s) const {
    wk::AllocInput in;
    in.budget = s.budget;
    in.quantum = s.quantum;
    in.min = s.min;
    in.weight = s.weight;
    in.power = s.power;
    in.req_level = s.req_level;
    in.boost_req = s.boost_req;
    in.pass_index = pass_index_;
    in.num_cores = kCores;
    return in;
  }

  // A boosted grant above 16 bits is outside the specification, so lower the
  // quantum until no admitted core would pass 65,535
  Stimulus fit_quantum(const Stimulus& given) const {
    Stimulus s = given;
    for (;;) {
      const wk::AllocInput in = reference_input(s);
      const wk::AllocResult r = wk::alloc_ref(in);
      uint32_t sum = 0;
      for (uint16_t g : r.grant) sum += g;
      if (sum == r.grant_sum || s.quantum == 0) return s;
      s.quantum = static_cast<uint16_t>(s.quantum / 2);
    }
  }

  void print_cycle_histogram() const {
    for (const auto& [cycles, count] : cycle_histogram_) std::printf("  o_cycles %4d: %d passes\n", cycles, count);
  }

  // Kinds of pass seen, from the reference results
  struct Tally {
    int scaled = 0;
    int filled_short = 0;
    int demand_met = 0;
    int boost_admitted = 0;
    int boost_refused = 0;
    int target_below_request = 0;
  };
  const Tally& seen() const { return tally_; }

  void tally(const wk::AllocResult& e, const Stimulus& s) {
    if (e.scaled) ++tally_.scaled;
    uint32_t demand = 0;
    int admitted = 0;
    int refused = 0;
    for (int c = 0; c < kCores; ++c) {
      demand += s.power[e.req[c * kDomains / kCores]];
      admitted += e.boost_ack[c];
      refused += s.boost_req[c] && !e.boost_ack[c];
    }
    if (!e.scaled && e.grant_sum < demand) ++tally_.filled_short;
    if (!e.scaled && e.grant_sum >= demand) ++tally_.demand_met;
    if (admitted) ++tally_.boost_admitted;
    if (refused) ++tally_.boost_refused;
    for (int d = 0; d < kDomains; ++d)
      if (e.target[d] < e.req[d]) {
        ++tally_.target_below_request;
        break;
      }
  }

 private:
  void scramble_requests() {
    std::vector<uint8_t> level(kCores);
    std::vector<bool> boost(kCores);
    for (int c = 0; c < kCores; ++c) {
      level[c] = static_cast<uint8_t>(rng_() % 8);
      boost[c] = rng_() % 2;
    }
    drive_requests(level, boost);
    dut_->i_budget = static_cast<uint32_t>(rng_() % (kBudgetMax + 1));
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vwk_alloc> dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint32_t pass_index_ = 0;
  Outputs held_;
  int failures_ = 0;
  int failed_passes_ = 0;
  int passes_ = 0;
  int max_latency_ = 0;
  int max_cycles_ = 0;
  bool assert_seen_ = false;
  bool verbose_ = false;
  Tally tally_;
  std::map<int, int> cycle_histogram_;
};

// Power column with a requested level per core
Stimulus base_stimulus() {
  Stimulus s;
  for (int l = 0; l < kLevels; ++l) {
    s.vid[l] = static_cast<uint8_t>(60 + 10 * l);
    s.ratio[l] = static_cast<uint8_t>(8 + 4 * l);
    s.power[l] = static_cast<uint16_t>(100 * (l + 1));
  }
  return s;
}

uint32_t demand_sum(const Stimulus& s) {
  std::array<uint8_t, 8> req{};
  for (int c = 0; c < kCores; ++c) {
    const int d = c * kDomains / kCores;
    req[d] = std::max(req[d], s.req_level[c]);
  }
  uint32_t sum = 0;
  for (int c = 0; c < kCores; ++c) sum += s.power[req[c * kDomains / kCores]];
  return sum;
}

uint32_t minimum_sum(const Stimulus& s) {
  std::array<uint8_t, 8> req{};
  for (int c = 0; c < kCores; ++c) {
    const int d = c * kDomains / kCores;
    req[d] = std::max(req[d], s.req_level[c]);
  }
  uint32_t sum = 0;
  for (int c = 0; c < kCores; ++c) sum += std::min(s.min[c], s.power[req[c * kDomains / kCores]]);
  return sum;
}

Stimulus random_stimulus(std::mt19937_64& rng) {
  Stimulus s = base_stimulus();
  auto pick = [&](uint64_t n) { return rng() % n; };

  // Power column
  const uint32_t scale = pick(4) == 0 ? 65536 : pick(2) ? 4096 : 600;
  for (int l = 0; l < kLevels; ++l) s.power[l] = static_cast<uint16_t>(pick(scale));
  if (pick(2)) std::sort(s.power.begin(), s.power.end());
  if (pick(8) == 0) s.power[0] = 0;

  // Requested levels
  const int level_mode = static_cast<int>(pick(3));
  const uint8_t shared = static_cast<uint8_t>(pick(8));
  for (int c = 0; c < kCores; ++c)
    s.req_level[c] = level_mode == 0 ? shared : level_mode == 1 ? static_cast<uint8_t>(pick(8))
                                                                 : static_cast<uint8_t>(pick(2) ? pick(8) : 0);

  // Minimums
  const int min_mode = static_cast<int>(pick(4));
  for (int c = 0; c < kCores; ++c) {
    switch (min_mode) {
      case 0: s.min[c] = 0; break;
      case 1: s.min[c] = static_cast<uint16_t>(pick(scale / 4 + 1)); break;
      case 2: s.min[c] = static_cast<uint16_t>(pick(scale)); break;
      default: s.min[c] = pick(4) == 0 ? 65535 : static_cast<uint16_t>(pick(65536)); break;
    }
  }

  // Weights
  const int weight_mode = static_cast<int>(pick(4));
  for (int c = 0; c < kCores; ++c) {
    switch (weight_mode) {
      case 0: s.weight[c] = 1; break;
      case 1: s.weight[c] = static_cast<uint8_t>(pick(256)); break;
      case 2: s.weight[c] = pick(3) == 0 ? 0 : static_cast<uint8_t>(pick(256)); break;
      default: s.weight[c] = c == static_cast<int>(pick(kCores)) ? 255 : static_cast<uint8_t>(pick(3)); break;
    }
  }

  // Boost requests
  const int density = static_cast<int>(pick(5));
  for (int c = 0; c < kCores; ++c) s.boost_req[c] = static_cast<int>(pick(4)) < density;
  s.quantum = static_cast<uint16_t>(pick(3) == 0 ? pick(65536) : pick(3) ? pick(64) : pick(1024));

  // Budget around the interesting points
  const uint32_t total_min = minimum_sum(s);
  const uint32_t total_demand = demand_sum(s);
  switch (pick(7)) {
    case 0: s.budget = total_min ? static_cast<uint32_t>(pick(total_min)) : 0; break;
    case 1: s.budget = total_min; break;
    case 2: s.budget = total_min + static_cast<uint32_t>(pick(total_demand - std::min(total_demand, total_min) + 1)); break;
    case 3: s.budget = total_demand; break;
    case 4: s.budget = total_demand + static_cast<uint32_t>(pick(4 * uint64_t(s.quantum) + 2)); break;
    case 5: s.budget = static_cast<uint32_t>(pick(kBudgetMax + 1)); break;
    default: s.budget = pick(2) ? kBudgetMax : 0; break;
  }
  s.budget = std::min(s.budget, kBudgetMax);
  return s;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int random_passes = 1500;
  bool verbose = false;
  std::string coverage_path = "coverage.dat";
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc)
      seed = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--passes") && i + 1 < argc)
      random_passes = std::atoi(argv[++i]);
    else if (!std::strcmp(argv[i], "--verbose"))
      verbose = true;
    else if (!std::strcmp(argv[i], "--coverage") && i + 1 < argc)
      coverage_path = argv[++i];
  }
  std::printf("tb_alloc: NUM_CORES %d seed %llu random passes %d\n", kCores,
              static_cast<unsigned long long>(seed), random_passes);

  // Reference self-test
  const int self_failures = wk::alloc_ref_selftest();
  std::printf("reference self-test: %d failures\n", self_failures);

  Bench bench(seed, argc, argv);
  bench.set_verbose(verbose);
  auto& rng = bench.rng();
  auto step = [&](const char* name) {
    std::printf("case %-28s passes %5d failures %d\n", name, bench.passes(), bench.failures());
    std::fflush(stdout);
  };

  bench.reset(3 + static_cast<int>(rng() % 4));
  bench.idle(5);

  // Weighted example: heavy core gets its fluid share 76.3, floored
  {
    Stimulus s = base_stimulus();
    s.power.fill(200);
    s.weight.assign(kCores, 1);
    s.weight[0] = 100;
    s.budget = 100;
    s.req_level.assign(kCores, 3);
    const wk::AllocResult r = bench.pass(s, "weighted example");
    if (kCores == 32 && r.grant[0] != 76) bench.fail("reference grants the heavy core " + std::to_string(r.grant[0]));
    bench.idle(3);
    step("weighted example");
  }

  // Budget below the sum of the minimums
  for (int i = 0; i < 8; ++i) {
    Stimulus s = random_stimulus(rng);
    for (int c = 0; c < kCores; ++c) s.min[c] = static_cast<uint16_t>(rng() % 65536);
    const uint32_t total_min = minimum_sum(s);
    s.budget = total_min ? static_cast<uint32_t>(rng() % total_min) : 0;
    bench.pass(s, "budget below minimums");
    bench.idle(1 + static_cast<int>(rng() % 5));
  }
  step("budget below minimums");

  // Zero demand with POWER[0] = 0
  for (int i = 0; i < 3; ++i) {
    Stimulus s = base_stimulus();
    s.power[0] = 0;
    for (int c = 0; c < kCores; ++c) s.min[c] = static_cast<uint16_t>(rng() % 1000);
    s.budget = i == 0 ? 0 : static_cast<uint32_t>(rng() % 5000);
    s.quantum = 7;
    for (int c = 0; c < kCores; ++c) s.boost_req[c] = i == 2;
    bench.pass(s, "zero demand");
    bench.idle(2);
  }
  step("zero demand");

  // Every core boosting, small and large quantum
  for (uint16_t quantum : {uint16_t(1), uint16_t(5), uint16_t(997), uint16_t(40000), uint16_t(65535 - 800)}) {
    Stimulus s = base_stimulus();
    s.req_level.assign(kCores, 7);
    s.boost_req.assign(kCores, true);
    s.quantum = quantum;
    s.budget = std::min<uint32_t>(kBudgetMax, demand_sum(s) / 2 + static_cast<uint32_t>(rng() % (kCores * 1000)));
    bench.pass(s, "all cores boosting");
    s.budget = kBudgetMax;
    bench.pass(s, "all cores boosting");
    bench.idle(1);
  }
  step("all cores boosting");

  // Weight 0
  for (int i = 0; i < 4; ++i) {
    Stimulus s = random_stimulus(rng);
    for (int c = 0; c < kCores; ++c)
      if (i == 0 || rng() % 2) s.weight[c] = 0;
    s.budget = std::min<uint32_t>(kBudgetMax, minimum_sum(s) + static_cast<uint32_t>(rng() % 10000));
    bench.pass(s, "weight zero");
  }
  step("weight zero");

  // Boost rotation over consecutive passes: one quantum fits
  for (int i = 0; i < kCores + 3; ++i) {
    Stimulus s = base_stimulus();
    s.power.fill(0);
    s.boost_req.assign(kCores, true);
    s.quantum = 50;
    s.budget = 50 + static_cast<uint32_t>(rng() % 50);
    const int start = static_cast<int>(bench.pass_index() % kCores);
    const wk::AllocResult r = bench.pass(s, "boost rotation", false);
    const int first = static_cast<int>(std::find(r.boost_ack.begin(), r.boost_ack.end(), true) - r.boost_ack.begin());
    if (first != start) bench.fail("reference rotation start " + std::to_string(first));
    bench.idle(static_cast<int>(rng() % 3));
  }
  step("boost rotation");

  // One idle core per domain, ample budget reaches the requested level
  {
    Stimulus s = base_stimulus();
    const int per_domain = std::max(1, kCores / kDomains);
    for (int c = 0; c < kCores; ++c) s.req_level[c] = (c % per_domain == per_domain - 1 && per_domain > 1) ? 0 : 6;
    s.budget = demand_sum(s) + 5;
    const wk::AllocResult r = bench.pass(s, "idle core per domain");
    for (int d = 0; d < kDomains; ++d)
      if (wk::alloc_domain_cores(d, kCores) && r.target[d] != 6)
        bench.fail("reference target of domain " + std::to_string(d) + " below the requested level");
    bench.idle(2);
  }
  step("idle core per domain");

  // Widest values
  {
    Stimulus s = base_stimulus();
    s.power.fill(65535);
    s.min.assign(kCores, 65535);
    s.weight.assign(kCores, 255);
    s.req_level.assign(kCores, 7);
    s.budget = kBudgetMax;
    s.quantum = 0;
    s.boost_req.assign(kCores, true);
    bench.pass(s, "widest values");
    s.min.assign(kCores, 0);
    bench.pass(s, "widest values");
    s.weight.assign(kCores, 1);
    s.budget = 12345;
    bench.pass(s, "widest values");
  }
  step("widest values");

  // Boost at the top of the budget range, where running sum plus quantum passes 22 bits
  for (uint16_t quantum : {uint16_t(100), uint16_t(63), uint16_t(64), uint16_t(65535)}) {
    Stimulus s = base_stimulus();
    s.power.fill(65535);
    s.req_level.assign(kCores, 7);
    s.boost_req.assign(kCores, true);
    s.quantum = quantum;
    s.budget = kBudgetMax;
    bench.pass(s, "boost at the budget top");
  }
  step("boost at the budget top");

  // Reset in the middle of a pass, then a pass from index 0
  for (int i = 0; i < 3; ++i) {
    bench.reset_during_pass(random_stimulus(rng), static_cast<int>(rng() % 150));
    Stimulus s = base_stimulus();
    s.power.fill(0);
    s.boost_req.assign(kCores, true);
    s.quantum = 3;
    s.budget = 3;
    const wk::AllocResult r = bench.pass(s, "after reset mid-pass", false);
    if (!r.boost_ack[0]) bench.fail("reference rotation does not start at core 0");
  }
  step("reset mid-pass");

  // Random passes
  for (int i = 0; i < random_passes; ++i) {
    bench.pass(random_stimulus(rng), "random");
    bench.idle(1 + static_cast<int>(rng() % 4));
    if ((i + 1) % 100 == 0) step("random");
  }
  step("random");

  std::printf("o_cycles over all passes (NUM_CORES %d):\n", kCores);
  bench.print_cycle_histogram();
  std::printf("passes %d, longest pass %d cycles from start to results, maximum o_cycles %d (NUM_CORES %d)\n",
              bench.passes(), bench.max_latency(), bench.max_cycles(), kCores);
  // Every kind of pass must have been exercised
  const auto& seen = bench.seen();
  std::printf("pass kinds: scaled %d, filled short of demand %d, demand met %d, boost admitted %d, boost refused %d, "
              "target below request %d\n",
              seen.scaled, seen.filled_short, seen.demand_met, seen.boost_admitted, seen.boost_refused,
              seen.target_below_request);
  if (!seen.scaled || !seen.filled_short || !seen.demand_met || !seen.boost_admitted || !seen.boost_refused ||
      !seen.target_below_request)
    bench.fail("a kind of pass was never exercised");

  bench.write_coverage(coverage_path);
  const int failures = bench.failures() + self_failures;
  std::printf("%s: tb_alloc NUM_CORES %d seed %llu, %d failures\n", failures ? "FAIL" : "PASS", kCores,
              static_cast<unsigned long long>(seed), failures);
  return failures ? 1 : 0;
}
