// Spectrum chain testbench

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <sys/stat.h>
#include <vector>

#include "Vwk_spectrum_chain.h"
#include "vbits.h"
#include "verilated.h"

#ifndef WK_NUM_SITES
#define WK_NUM_SITES 8
#endif
#ifndef WK_NUM_BINS
#define WK_NUM_BINS 8
#endif
#ifndef WK_ROOT
#define WK_ROOT "."
#endif

namespace {

using wk_tb::get_bits;
using wk_tb::put_bits;

constexpr int kSites = WK_NUM_SITES;
constexpr int kBins = WK_NUM_BINS;
constexpr int kEntries = kSites * kBins;
constexpr int kApplyLatency = kSites * kBins + 40;
constexpr int kCalW = 12;
constexpr int kWordW = 24;
constexpr int kResultW = 49;
constexpr int kPowerW = 16;
constexpr int kResetBlockLog = 10;
constexpr int kResetRatio = 4;
constexpr int kResultBound = 256;

// Packed fields of spec_cfg_t and bin_result_t
constexpr int kCfgBlockLogLsb = 0;
constexpr int kCfgWindowLsb = 4;
constexpr int kCfgRatioLsb = 5;
constexpr int kResOkLsb = 0;
constexpr int kResTagLsb = 1;
constexpr int kResWordLsb = 9;
constexpr int kResPowerLsb = 33;

struct Step {
  int block_log = 10;
  int window = 0;
  int hold = 0;
  std::vector<uint32_t> words = std::vector<uint32_t>(kEntries, 0);
  std::vector<bool> enables = std::vector<bool>(kEntries, true);
};

struct Segment {
  int ratio = 4;
  std::vector<std::vector<uint16_t>> tables = std::vector<std::vector<uint16_t>>(kSites);
  std::vector<Step> steps;
};

struct Fault {
  int site;
  int64_t first;
  int64_t last;
};

struct Plan {
  int settle = 0;
  std::vector<Segment> segments;
  std::vector<Fault> faults;
};

// Settings that a tag stands for
struct Applied {
  int segment = -1;
  int step = -1;
  int ratio = kResetRatio;
  int block_log = kResetBlockLog;
  int window = 0;
};

struct Boundary {
  int64_t cycle = 0;
  int64_t last_strobe = 0;
  int strobes = 0;
};

struct Result {
  uint32_t word = 0;
  int power = 0;
  int ok = 0;
  int tag = 0;
};

struct Block {
  Boundary boundary;
  int tag = 0;
  Applied settings;
  std::vector<Result> bins = std::vector<Result>(kEntries);
  std::vector<int> wide_power = std::vector<int>(kSites);
  std::vector<int> wide_ok = std::vector<int>(kSites);
  int wide_tag = 0;
};

struct Options {
  uint64_t seed = 1;
  std::string case_name = "grid";
  std::string ratios;
  std::string out;
  int64_t cycles = 0;
  int progress = 1000000;
  int dump_site = -1;
};

int errors = 0;

void error(int64_t cycle, const char* fmt, ...) __attribute__((format(printf, 2, 3)));
void error(int64_t cycle, const char* fmt, ...) {
  ++errors;
  if (errors > 30) return;
  char text[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("  error: cycle %lld: %s\n", static_cast<long long>(cycle), text);
}

bool read_table(const std::string& path, size_t length, std::vector<uint16_t>& table) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  table.resize(length);
  in.read(reinterpret_cast<char*>(table.data()), static_cast<std::streamsize>(length * 2));
  return static_cast<size_t>(in.gcount()) == length * 2;
}

bool read_plan(const std::string& path, Plan& plan) {
  std::ifstream in(path);
  if (!in) {
    std::printf("tb_spectrum: cannot open %s\n", path.c_str());
    return false;
  }
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    ++number;
    std::istringstream words(line);
    std::string key;
    if (!(words >> key)) continue;
    bool ok = true;
    if (key == "sites") {
      int sites = 0, bins = 0;
      std::string label;
      words >> sites >> label >> bins >> label >> plan.settle;
      ok = sites == kSites && bins == kBins;
    } else if (key == "ratio") {
      Segment segment;
      ok = static_cast<bool>(words >> segment.ratio);
      plan.segments.push_back(segment);
    } else if (key == "table") {
      int site = 0;
      size_t length = 0;
      std::string file;
      ok = (words >> site >> length >> file) && !plan.segments.empty() && site < kSites &&
           read_table(file, length, plan.segments.back().tables[site]);
    } else if (key == "step") {
      Step step;
      ok = (words >> step.block_log >> step.window >> step.hold) && !plan.segments.empty();
      if (ok) plan.segments.back().steps.push_back(step);
    } else if (key == "word") {
      int site = 0, bin = 0, enable = 0;
      uint32_t word = 0;
      ok = (words >> site >> bin >> word >> enable) && !plan.segments.empty() &&
           !plan.segments.back().steps.empty() && site < kSites && bin < kBins;
      if (ok) {
        Step& step = plan.segments.back().steps.back();
        step.words[site * kBins + bin] = word;
        step.enables[site * kBins + bin] = enable != 0;
      }
    } else if (key == "fault") {
      Fault fault{};
      ok = static_cast<bool>(words >> fault.site >> fault.first >> fault.last);
      if (ok) plan.faults.push_back(fault);
    } else {
      ok = false;
    }
    if (!ok) {
      std::printf("tb_spectrum: %s:%d: cannot use the line: %s\n", path.c_str(), number, line.c_str());
      return false;
    }
  }
  for (const Segment& segment : plan.segments) {
    for (int site = 0; site < kSites; ++site) {
      if (segment.tables[site].empty()) {
        std::printf("tb_spectrum: no table for site %d at R = %d\n", site, segment.ratio);
        return false;
      }
    }
  }
  return !plan.segments.empty();
}

std::string dirname_of(const std::string& path) {
  const size_t slash = path.rfind('/');
  return slash == std::string::npos ? "." : path.substr(0, slash);
}

void make_dirs(const std::string& path) {
  std::string partial;
  std::istringstream parts(path);
  std::string part;
  if (!path.empty() && path[0] == '/') partial = "/";
  while (std::getline(parts, part, '/')) {
    if (part.empty()) continue;
    partial += part + "/";
    mkdir(partial.c_str(), 0755);
  }
}

class Bench {
 public:
  Bench(const Options& options, const Plan& plan) : opt_(options), plan_(plan) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(options.seed & 0x7fffffff));
    top_ = std::make_unique<Vwk_spectrum_chain>(context_.get(), "wk_spectrum_chain");
    if (options.dump_site >= 0 && options.dump_site < kSites) {
      dump_ = std::fopen((options.out + "/samples.txt").c_str(), "w");
    }
  }

  ~Bench() {
    top_->final();
    if (dump_) std::fclose(dump_);
  }

  bool run(std::vector<Block>& blocks, std::vector<std::pair<int64_t, int>>& segments);
  const std::vector<int64_t>& restarts() const { return restarts_; }

 private:
  void drive(int64_t cycle);
  void observe(int64_t cycle);
  void commit_next(int64_t cycle);
  int64_t budget() const;

  Options opt_;
  const Plan& plan_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vwk_spectrum_chain> top_;
  FILE* dump_ = nullptr;

  // Input segment in force
  int segment_ = 0;
  int64_t segment_start_ = 0;

  // Commit state
  size_t next_segment_ = 0;
  size_t next_step_ = 0;
  bool committing_ = false;
  int64_t commit_cycle_ = -1;
  int expected_tag_ = 0;
  bool awaiting_apply_ = false;
  int64_t applied_cycle_ = 0;
  int hold_samples_ = 0;
  int hold_ratio_ = 4;
  bool done_committing_ = false;
  std::map<int, Applied> applied_;

  // Observation
  int64_t last_strobe_ = -1;
  int64_t previous_strobe_ = -1;
  int64_t last_boundary_edge_ = -1;
  int strobes_in_block_ = 0;
  int tag_ = 0;
  bool pending_ = false;
  uint32_t block_count_ = 0;
  std::deque<Boundary> boundaries_;
  Block round_;
  std::vector<bool> round_seen_ = std::vector<bool>(kBins, false);
  int round_next_bin_ = 0;
  std::vector<Block>* blocks_ = nullptr;
  std::vector<std::pair<int64_t, int>>* segments_ = nullptr;
  std::vector<int64_t> restarts_;
  int last_block_tag_ = -1;
  int final_tag_ = -1;
  int blocks_after_final_ = 0;
};

int64_t Bench::budget() const {
  int64_t cycles = 4096 + static_cast<int64_t>(plan_.settle) * plan_.segments.front().ratio;
  for (const Segment& segment : plan_.segments) {
    for (const Step& step : segment.steps) {
      cycles += (static_cast<int64_t>(2) << step.block_log) * segment.ratio + kApplyLatency +
                static_cast<int64_t>(step.hold) * segment.ratio;
    }
    cycles += (static_cast<int64_t>(8) << 6) * segment.ratio;
  }
  return 2 * cycles + 100000;
}

void Bench::drive(int64_t cycle) {
  Vwk_spectrum_chain& t = *top_;
  const Segment& segment = plan_.segments[segment_];
  const int64_t index = cycle - segment_start_;
  for (int s = 0; s < kSites; ++s) {
    const std::vector<uint16_t>& table = segment.tables[s];
    const uint16_t code = table[static_cast<size_t>(index % static_cast<int64_t>(table.size()))];
    put_bits(t.i_sample, kCalW * s, kCalW, code);
    bool fault = false;
    for (const Fault& f : plan_.faults) {
      if (f.site == s && cycle >= f.first && cycle <= f.last) fault = true;
    }
    put_bits(t.i_site_fault, s, 1, fault);
  }
  t.i_commit = committing_ ? 1 : 0;
}

void Bench::commit_next(int64_t cycle) {
  committing_ = false;
  if (done_committing_ || pending_ || awaiting_apply_) return;
  if (cycle - applied_cycle_ < static_cast<int64_t>(hold_samples_) * hold_ratio_) return;

  // Settings of the next step on the shadow inputs, then one commit cycle
  const Segment& segment = plan_.segments[next_segment_];
  const Step& step = segment.steps[next_step_];
  Vwk_spectrum_chain& t = *top_;
  uint64_t cfg = 0;
  cfg |= static_cast<uint64_t>(step.block_log) << kCfgBlockLogLsb;
  cfg |= static_cast<uint64_t>(step.window) << kCfgWindowLsb;
  cfg |= static_cast<uint64_t>(segment.ratio) << kCfgRatioLsb;
  put_bits(t.i_cfg_shadow, 0, 12, cfg);
  for (int e = 0; e < kEntries; ++e) {
    put_bits(t.i_word_shadow, kWordW * e, kWordW, step.words[e]);
    put_bits(t.i_enable_shadow, e, 1, step.enables[e]);
  }
  committing_ = true;
  commit_cycle_ = cycle;
  awaiting_apply_ = true;
  expected_tag_ = (tag_ + 1) & 0xff;
  Applied applied;
  applied.segment = static_cast<int>(next_segment_);
  applied.step = static_cast<int>(next_step_);
  applied.ratio = segment.ratio;
  applied.block_log = step.block_log;
  applied.window = step.window;
  applied_[expected_tag_] = applied;

  // The first step holds the input for the settling time, and a ratio change for one
  // more block, because its first block is invalid
  hold_samples_ = step.hold;
  if (next_segment_ == 0 && next_step_ == 0) hold_samples_ = std::max(hold_samples_, plan_.settle);
  if (next_step_ == 0) hold_samples_ = std::max(hold_samples_, 1 << step.block_log);
  hold_ratio_ = segment.ratio;
  if (++next_step_ == segment.steps.size()) {
    next_step_ = 0;
    if (++next_segment_ == plan_.segments.size()) done_committing_ = true;
  }
}

void Bench::observe(int64_t cycle) {
  Vwk_spectrum_chain& t = *top_;

  // Pending from the commit edge to the apply edge
  const bool pending = t.o_pending;
  if (commit_cycle_ >= 0 && cycle == commit_cycle_ + 1 && !pending) {
    error(cycle, "o_pending low in the cycle after the commit");
  }
  pending_ = pending;

  // Strobes: every R cycles and N per block
  if (t.o_strobe) {
    const int ratio = applied_.count(tag_) ? applied_[tag_].ratio : kResetRatio;
    if (previous_strobe_ >= 0 && cycle - previous_strobe_ < 4) {
      error(cycle, "strobes %lld cycles apart", static_cast<long long>(cycle - previous_strobe_));
    } else if (last_strobe_ >= 0 && !t.o_decim_restart && cycle - last_strobe_ != ratio &&
               strobes_in_block_ > 1) {
      error(cycle, "strobe %lld cycles after the last at R = %d",
            static_cast<long long>(cycle - last_strobe_), ratio);
    }
    previous_strobe_ = last_strobe_;
    last_strobe_ = cycle;
    ++strobes_in_block_;
    if (dump_) {
      const int sample = static_cast<int>(static_cast<int64_t>(get_bits(t.o_sample, 18 * opt_.dump_site, 18) << 46) >> 46);
      std::fprintf(dump_, "%lld %d\n", static_cast<long long>(cycle), sample);
    }
  }

  // Apply: the tag steps in the cycle after a boundary edge
  const int tag = t.o_tag;
  if (tag != tag_) {
    if (!awaiting_apply_ || tag != expected_tag_) {
      error(cycle, "tag changed from %d to %d with no commit pending", tag_, tag);
    } else {
      const int64_t apply_edge = cycle - 1;
      if (apply_edge != last_strobe_) {
        error(cycle, "apply edge %lld is not a block boundary (last sample in %lld)",
              static_cast<long long>(apply_edge), static_cast<long long>(last_strobe_));
      }
      if (apply_edge - commit_cycle_ < kApplyLatency) {
        error(cycle, "applied %lld cycles after the commit, under L_APPLY = %d",
              static_cast<long long>(apply_edge - commit_cycle_), kApplyLatency);
      }
      const int64_t earlier = last_boundary_edge_;
      if (earlier >= 0 && earlier != apply_edge && earlier - commit_cycle_ >= kApplyLatency) {
        error(cycle, "the boundary at %lld was already %lld cycles after the commit",
              static_cast<long long>(earlier), static_cast<long long>(earlier - commit_cycle_));
      }
      if (pending) error(cycle, "o_pending still high after the apply");
      awaiting_apply_ = false;
      applied_cycle_ = cycle;
      const Applied& now = applied_[tag];
      const int previous_ratio = applied_.count(tag_) ? applied_[tag_].ratio : kResetRatio;
      if (now.segment != segment_ && plan_.segments[now.segment].ratio != plan_.segments[segment_].ratio) {
        segment_ = now.segment;
        segment_start_ = cycle;
        segments_->push_back({cycle, plan_.segments[segment_].ratio});
      } else if (now.segment != segment_) {
        segment_ = now.segment;
      }
      if (t.o_decim_restart) restarts_.push_back(cycle);
      if ((now.ratio != previous_ratio) != static_cast<bool>(t.o_decim_restart)) {
        error(cycle, "o_decim_restart %d at an apply from R = %d to R = %d", t.o_decim_restart,
              previous_ratio, now.ratio);
      }
      const uint64_t active = get_bits(t.o_cfg_active, 0, 12);
      const uint64_t want = (static_cast<uint64_t>(now.ratio) << kCfgRatioLsb) |
                            (static_cast<uint64_t>(now.window) << kCfgWindowLsb) |
                            static_cast<uint64_t>(now.block_log);
      if (active != want) {
        error(cycle, "o_cfg_active 0x%llx, expected 0x%llx", static_cast<unsigned long long>(active),
              static_cast<unsigned long long>(want));
      }
      if (t.o_decim_ratio != now.ratio) error(cycle, "o_decim_ratio %d, expected %d", t.o_decim_ratio, now.ratio);
      if (done_committing_ && !awaiting_apply_) final_tag_ = tag;
    }
    tag_ = tag;
  } else if (t.o_decim_restart) {
    error(cycle, "o_decim_restart with no apply");
  }

  // Boundary: one pulse shortly after the edge that takes the N-th sample
  if (t.o_boundary) {
    Boundary boundary;
    boundary.cycle = cycle;
    boundary.last_strobe = last_strobe_;
    boundary.strobes = strobes_in_block_;
    if (cycle - last_strobe_ > 3) {
      error(cycle, "boundary pulse %lld cycles after the last sample", static_cast<long long>(cycle - last_strobe_));
    }
    last_boundary_edge_ = last_strobe_;
    strobes_in_block_ = 0;
    boundaries_.push_back(boundary);
    ++block_count_;
    if (boundaries_.size() > 2) error(cycle, "two boundaries without a result round");
  }
  if (t.o_block_count != block_count_ && t.o_block_count != block_count_ - (t.o_boundary ? 1u : 0u)) {
    error(cycle, "o_block_count %u after %u boundaries", t.o_block_count, block_count_);
  }

  // Results: bins in order, the same bin at every site, then the wideband words
  if (t.o_res_valid) {
    const int bin = static_cast<int>(get_bits(t.o_res_bin, 0, 8));
    if (boundaries_.empty()) error(cycle, "bin result with no boundary");
    if (bin != round_next_bin_) error(cycle, "bin %d arrived, expected bin %d", bin, round_next_bin_);
    if (bin < kBins) {
      for (int s = 0; s < kSites; ++s) {
        Result& r = round_.bins[s * kBins + bin];
        const int lsb = kResultW * s;
        r.ok = static_cast<int>(get_bits(t.o_res, lsb + kResOkLsb, 1));
        r.tag = static_cast<int>(get_bits(t.o_res, lsb + kResTagLsb, 8));
        r.word = static_cast<uint32_t>(get_bits(t.o_res, lsb + kResWordLsb, kWordW));
        r.power = static_cast<int16_t>(get_bits(t.o_res, lsb + kResPowerLsb, kPowerW));
      }
      round_seen_[bin] = true;
    }
    round_next_bin_ = bin + 1;
  }
  if (t.o_wide_valid) {
    if (boundaries_.empty()) {
      error(cycle, "wideband result with no boundary");
    } else {
      for (int b = 0; b < kBins; ++b) {
        if (!round_seen_[b]) error(cycle, "result round ended without bin %d", b);
      }
      round_.boundary = boundaries_.front();
      boundaries_.pop_front();
      if (cycle - round_.boundary.cycle > kResultBound) {
        error(cycle, "results %lld cycles after the boundary", static_cast<long long>(cycle - round_.boundary.cycle));
      }
      for (int s = 0; s < kSites; ++s) {
        round_.wide_power[s] = static_cast<int16_t>(get_bits(t.o_wide_power, kPowerW * s, kPowerW));
        round_.wide_ok[s] = static_cast<int>(get_bits(t.o_wide_ok, s, 1));
      }
      round_.wide_tag = t.o_wide_tag;
      round_.tag = round_.wide_tag;
      if (applied_.count(round_.tag)) {
        round_.settings = applied_[round_.tag];
      } else {
        error(cycle, "results carry tag %d, which no apply gave", round_.tag);
      }
      blocks_->push_back(round_);
      if (final_tag_ >= 0 && round_.tag == final_tag_) ++blocks_after_final_;
    }
    round_ = Block();
    std::fill(round_seen_.begin(), round_seen_.end(), false);
    round_next_bin_ = 0;
  }
}

bool Bench::run(std::vector<Block>& blocks, std::vector<std::pair<int64_t, int>>& segments) {
  blocks_ = &blocks;
  segments_ = &segments;
  Vwk_spectrum_chain& t = *top_;
  applied_[0] = Applied();
  const int64_t limit = opt_.cycles ? opt_.cycles : budget();
  std::printf("tb_spectrum: %zu ratios, cycle limit %lld\n", plan_.segments.size(), static_cast<long long>(limit));

  // Reset for four cycles
  t.i_rst_n = 0;
  t.i_clk = 0;
  t.i_commit = 0;
  for (int cycle = 0; cycle < 4; ++cycle) {
    drive(0);
    t.i_commit = 0;
    t.eval();
    context_->timeInc(1);
    t.i_clk = 1;
    t.eval();
    context_->timeInc(1);
    t.i_clk = 0;
    t.eval();
  }
  t.i_rst_n = 1;
  segments.push_back({0, plan_.segments.front().ratio});

  // Run until the last step has given one full block and its result
  for (int64_t cycle = 0;; ++cycle) {
    observe(cycle);
    commit_next(cycle);
    drive(cycle);
    t.eval();
    context_->timeInc(1);
    t.i_clk = 1;
    t.eval();
    context_->timeInc(1);
    t.i_clk = 0;
    t.eval();
    if (context_->gotFinish()) {
      error(cycle, "an assertion fired or the design called $finish");
      return false;
    }
    if (blocks_after_final_ >= 2) break;
    if (cycle >= limit) {
      error(cycle, "cycle watchdog: %lld cycles", static_cast<long long>(limit));
      return false;
    }
    if (opt_.progress > 0 && cycle > 0 && cycle % opt_.progress == 0) {
      std::printf("  ... cycle %lld, %zu blocks, tag %d, errors %d\n", static_cast<long long>(cycle),
                  blocks.size(), tag_, errors);
      std::fflush(stdout);
    }
  }
  return errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  const std::string self = argv[0];
  std::vector<const char*> plusargs{"tb_spectrum"};
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (arg == "--seed") {
      opt.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--case") {
      opt.case_name = value();
    } else if (arg == "--ratios") {
      opt.ratios = value();
    } else if (arg == "--out") {
      opt.out = value();
    } else if (arg == "--cycles") {
      opt.cycles = std::strtoll(value().c_str(), nullptr, 0);
    } else if (arg == "--dump-site") {
      opt.dump_site = std::atoi(value().c_str());
    } else if (arg == "--progress") {
      opt.progress = std::atoi(value().c_str());
    } else if (arg.rfind("+", 0) == 0) {
      plusargs.push_back(argv[i]);
    } else {
      std::printf("usage: tb_spectrum [--seed N] [--case NAME] [--ratios R,R,...] [--out DIR] [--cycles N]\n");
      std::printf("FAIL tb_spectrum: unknown argument %s\n", arg.c_str());
      return 1;
    }
  }
  Verilated::commandArgs(static_cast<int>(plusargs.size()), plusargs.data());

  // NumPy needs no worker threads for the reference
  setenv("OPENBLAS_NUM_THREADS", "1", 1);
  setenv("OMP_NUM_THREADS", "1", 1);

  // Vectors and plan from the case, in the build folder
  const std::string root = WK_ROOT;
  const std::string case_file = root + "/dv/tests/cases/spectrum_" + opt.case_name + ".txt";
  std::string ratios_label = opt.ratios.empty() ? "all" : opt.ratios;
  std::replace(ratios_label.begin(), ratios_label.end(), ',', '_');
  if (opt.out.empty()) {
    opt.out = dirname_of(self) + "/runs/" + opt.case_name + "_" + ratios_label + "_" + std::to_string(opt.seed);
  }
  make_dirs(opt.out);
  std::printf("tb_spectrum: case %s, %d sites x %d bins, seed %llu, vectors in %s\n", opt.case_name.c_str(),
              kSites, kBins, static_cast<unsigned long long>(opt.seed), opt.out.c_str());
  std::fflush(stdout);
  std::string command = "python3 " + root + "/dv/spectrum/gen_vectors.py --case " + case_file + " --sites " +
                        std::to_string(kSites) + " --bins " + std::to_string(kBins) + " --seed " +
                        std::to_string(opt.seed) + " --out " + opt.out;
  if (!opt.ratios.empty()) command += " --ratios " + opt.ratios;
  if (std::system(command.c_str()) != 0) {
    std::printf("FAIL tb_spectrum: the vector generator failed\n");
    return 1;
  }
  Plan plan;
  if (!read_plan(opt.out + "/plan.txt", plan)) {
    std::printf("FAIL tb_spectrum: cannot read the plan\n");
    return 1;
  }

  // Simulate
  std::vector<Block> blocks;
  std::vector<std::pair<int64_t, int>> segments;
  bool ran = false;
  std::vector<int64_t> restarts;
  {
    Bench bench(opt, plan);
    ran = bench.run(blocks, segments);
    restarts = bench.restarts();
  }

  // Results for the NumPy check
  const std::string results = opt.out + "/results.txt";
  FILE* out = std::fopen(results.c_str(), "w");
  if (!out) {
    std::printf("FAIL tb_spectrum: cannot write %s\n", results.c_str());
    return 1;
  }
  for (const auto& segment : segments) {
    std::fprintf(out, "segment %d %lld\n", segment.second, static_cast<long long>(segment.first));
  }
  for (const int64_t cycle : restarts) std::fprintf(out, "restart %lld\n", static_cast<long long>(cycle));
  for (const Fault& fault : plan.faults) {
    std::fprintf(out, "fault %d %lld %lld\n", fault.site, static_cast<long long>(fault.first),
                 static_cast<long long>(fault.last));
  }
  for (size_t i = 0; i < blocks.size(); ++i) {
    const Block& block = blocks[i];
    const Applied& a = block.settings;
    std::fprintf(out, "block %zu %lld %d %d %d %d %d %d\n", i, static_cast<long long>(block.boundary.last_strobe),
                 a.segment, a.ratio, a.block_log, a.window, block.tag, a.step);
    if (block.boundary.strobes != (1 << a.block_log) && i > 0) {
      error(block.boundary.cycle, "block of tag %d took %d samples, expected %d", block.tag, block.boundary.strobes,
            1 << a.block_log);
    }
    for (int s = 0; s < kSites; ++s) {
      for (int b = 0; b < kBins; ++b) {
        const Result& r = block.bins[s * kBins + b];
        std::fprintf(out, "res %d %d %u %d %d %d\n", s, b, r.word, r.power, r.ok, r.tag);
      }
      std::fprintf(out, "wide %d %d %d %d\n", s, block.wide_power[s], block.wide_ok[s], block.wide_tag);
    }
  }
  std::fclose(out);
  std::printf("tb_spectrum: %zu blocks, %d errors in the run\n", blocks.size(), errors);

  // Compare with NumPy
  std::fflush(stdout);
  command = "python3 " + root + "/dv/spectrum/check_results.py --vectors " + opt.out + " --results " + results +
            " --summary " + opt.out + "/summary.json";
  const int checked = std::system(command.c_str());
  if (!ran || errors != 0) {
    std::printf("FAIL tb_spectrum: %d errors in the run\n", errors);
    return 1;
  }
  if (checked != 0) {
    std::printf("FAIL tb_spectrum: results differ from the NumPy reference\n");
    return 1;
  }
  std::printf("PASS tb_spectrum\n");
  return 0;
}
