// DVFS sequencer unit testbench

#include <algorithm>
#include <array>
#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vwk_dvfs.h"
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
constexpr int kVr = 0;
constexpr int kCg = 1;
constexpr int kPorts = 2;
constexpr uint32_t kCountMax = 65535;
constexpr int kIssueWindow = 4;
constexpr uint32_t kOwedMax = 15;

// Fault causes
constexpr uint8_t kCauseVrAccept = 1;
constexpr uint8_t kCauseVrResponse = 2;
constexpr uint8_t kCauseVrError = 3;
constexpr uint8_t kCauseCgAccept = 4;
constexpr uint8_t kCauseCgResponse = 5;
constexpr uint8_t kCauseCgError = 6;

// Status fields of one domain
constexpr int kStatusW = 24;
constexpr int kStVidLsb = 0;
constexpr int kStRatioLsb = 8;
constexpr int kStVKnown = 14;
constexpr int kStFKnown = 15;
constexpr int kStFault = 16;
constexpr int kStCauseLsb = 17;
constexpr int kStBusy = 20;
constexpr int kStTargetLsb = 21;

// Configuration fields
constexpr int kCfgEnable = 0;
constexpr int kCfgAcceptLsb = 1;
constexpr int kCfgResponseLsb = 25;
constexpr int kCfgBootLsb = 49;

const char* kPortName[kPorts] = {"regulator", "clock generator"};

std::string hex(unsigned value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%02x", value);
  return text;
}

bool domain_empty(int d) {
  for (int c = 0; c < kCores; ++c)
    if (c * kDomains / kCores == d) return false;
  return true;
}

struct VfTable {
  std::array<uint8_t, kLevels> vid{};
  std::array<uint8_t, kLevels> ratio{};
  std::array<uint16_t, kLevels> power{};
  bool operator==(const VfTable& o) const { return vid == o.vid && ratio == o.ratio && power == o.power; }
};

// A voltage supports a ratio at some level of the table, or at level 0's ratio
bool supports(const VfTable& vf, uint8_t vid, uint8_t ratio) {
  if (ratio <= vf.ratio[0]) return true;
  for (int l = 0; l < kLevels; ++l)
    if (vf.vid[l] <= vid && vf.ratio[l] >= ratio) return true;
  return false;
}

struct Command {
  int port = -1;
  uint8_t code = 0;
  bool none() const { return port < 0; }
  bool operator==(const Command& o) const { return port == o.port && (port < 0 || code == o.code); }
};

// Inputs of the unit in one cycle
struct Inputs {
  bool enable = false;
  uint32_t accept_timeout = 0;
  uint32_t response_timeout = 0;
  uint8_t boot_vid = 0;
  bool pending = false;
  VfTable vf;
  std::array<uint8_t, kDomains> target{};
  uint8_t fault_clear = 0;
  bool stray_clear = false;
  std::array<uint8_t, kPorts> ready{};
  std::array<uint8_t, kPorts> rsp_valid{};
  std::array<uint8_t, kPorts> rsp_error{};
  std::array<std::array<uint8_t, kDomains>, kPorts> rsp_code{};
};

// Outputs of the unit in one cycle
struct Outputs {
  std::array<uint8_t, kPorts> valid{};
  std::array<std::array<uint8_t, kDomains>, kPorts> code{};
  std::array<uint8_t, kDomains> nominal{};
  std::array<uint32_t, kDomains> status{};
  bool active = false;
  uint8_t fault_set = 0;
  uint32_t stray_count = 0;
  bool stray_event = false;
};

// Checker state of one port of a domain
struct PortModel {
  bool valid = false;
  bool expired = false;
  bool awaiting = false;
  uint8_t code = 0;
  uint32_t count = 0;
  uint32_t owed = 0;
};

// Checker state of one domain
struct DomainModel {
  bool v_known = false;
  bool f_known = false;
  uint8_t vid = 0;
  uint8_t ratio = 0;
  bool fault = false;
  uint8_t cause = 0;
  bool vr_failed = false;
  uint8_t vr_failed_low = 0;
  std::array<PortModel, kPorts> port{};

  bool outstanding() const {
    return port[kVr].valid || port[kVr].awaiting || port[kCg].valid || port[kCg].awaiting;
  }
};

struct Model {
  std::array<DomainModel, kDomains> domain{};
  uint32_t stray_per_response = 0;
  uint32_t stray_per_cycle = 0;
};

// What one edge did, per domain
struct Events {
  std::array<uint8_t, kDomains> fault_cause{};
  std::array<bool, kDomains> cleared{};
  std::array<std::array<bool, kPorts>, kDomains> completed{};
  std::array<std::array<bool, kPorts>, kDomains> failed{};
  std::array<bool, kDomains> known_dropped_at_disable{};
  std::array<DomainModel, kDomains> before_disable_clear{};
  int strays = 0;
  int strays_wrong_code = 0;
  int strays_late_while_awaiting = 0;
  int strays_older = 0;
  int strays_older_matching = 0;
  bool stray_event = false;
};

// Decision rules of a running sequencer with nothing outstanding
Command decide(const DomainModel& m, const Inputs& in, int d) {
  Command c;
  if (!in.enable || in.pending || domain_empty(d) || m.fault || m.outstanding()) return c;
  const int t = in.target[d];
  const uint8_t tv = in.vf.vid[t];
  const uint8_t tr = in.vf.ratio[t];
  if (!m.f_known)
    c = Command{kCg, in.vf.ratio[0]};
  else if (!m.v_known)
    c = Command{kVr, tv};
  else if (tr > m.ratio)
    c = m.vid >= tv ? Command{kCg, tr} : Command{kVr, tv};
  else if (tr < m.ratio)
    c = Command{kCg, tr};
  else if (m.vid != tv)
    c = Command{kVr, tv};

  // A port owing 15 answers waits for one
  if (!c.none() && m.port[c.port].owed >= kOwedMax) return Command{};
  return c;
}

// Advance the checker over one rising edge
Model step(const Model& now, const Inputs& in, Events& ev) {
  Model next = now;
  ev = Events{};
  for (int d = 0; d < kDomains; ++d) {
    DomainModel& m = next.domain[d];
    uint8_t cause = 0;
    for (int p = 0; p < kPorts; ++p) {
      PortModel& port = m.port[p];
      const bool transfer = port.valid && ((in.ready[p] >> d) & 1);
      const bool response = (in.rsp_valid[p] >> d) & 1;
      const bool error = (in.rsp_error[p] >> d) & 1;
      const uint8_t code = in.rsp_code[p][d];

      // Response to an awaited command when it is the only answer owed, else stray
      bool resolved = false;
      if (response && port.owed > 1) {
        ++ev.strays;
        ++ev.strays_older;
        if (port.awaiting && !error && code == port.code) ++ev.strays_older_matching;
      } else if (response) {
        if (port.owed == 1 && port.awaiting && error) {
          cause = p == kVr ? kCauseVrError : kCauseCgError;
          ev.failed[d][p] = true;
          port.awaiting = false;
          resolved = true;
        } else if (port.owed == 1 && port.awaiting && code == port.code) {
          ev.completed[d][p] = true;
          port.awaiting = false;
          resolved = true;
          if (p == kVr) {
            m.vid = code;
            m.v_known = true;
          } else {
            m.ratio = code;
            m.f_known = true;
          }
        } else {
          ++ev.strays;
          if (port.awaiting) {
            if (code != port.code) ++ev.strays_wrong_code;
            ++ev.strays_late_while_awaiting;
          }
        }
      }
      if (response && port.owed > 0) --port.owed;

      // Response timeout
      if (port.awaiting && !resolved) {
        ++port.count;
        if (in.response_timeout != 0 && port.count >= in.response_timeout) {
          cause = p == kVr ? kCauseVrResponse : kCauseCgResponse;
          ev.failed[d][p] = true;
          port.awaiting = false;
        }
      }

      // Accept timeout, the valid stays up
      if (port.valid && !transfer && !port.expired) {
        ++port.count;
        if (in.accept_timeout != 0 && port.count >= in.accept_timeout) {
          cause = p == kVr ? kCauseVrAccept : kCauseCgAccept;
          ev.failed[d][p] = true;
          port.expired = true;
        }
      }

      // Transfer; an expired command's answer will be stray
      if (transfer) {
        ++port.owed;
        port.valid = false;
        port.count = 0;
        port.awaiting = !port.expired;
        port.expired = false;
      }
    }

    // Fault entry holds the codes
    const bool was_fault = now.domain[d].fault;
    if (cause != 0) {
      m.fault = true;
      m.cause = cause;
      ev.fault_cause[d] = cause;
      if (ev.failed[d][kVr]) {
        m.vr_failed = true;
        m.vr_failed_low = std::min(now.domain[d].vid, now.domain[d].port[kVr].code);
      }
    } else if (was_fault && ((in.fault_clear >> d) & 1)) {
      m.fault = false;
      m.v_known = false;
      m.f_known = false;
      m.vr_failed = false;
      ev.cleared[d] = true;
    }

    // Disabled with nothing outstanding: codes unknown
    if (!in.enable && !m.outstanding() && (m.v_known || m.f_known)) {
      ev.before_disable_clear[d] = m;
      m.v_known = false;
      m.f_known = false;
      ev.known_dropped_at_disable[d] = true;
    }
  }

  // Stray count, by response or by cycle with any
  ev.stray_event = ev.strays > 0;
  const uint32_t any = ev.stray_event ? 1 : 0;
  const uint32_t all = static_cast<uint32_t>(ev.strays);
  next.stray_per_cycle = in.stray_clear ? any : std::min(kCountMax, now.stray_per_cycle + any);
  next.stray_per_response = in.stray_clear ? all : std::min(kCountMax, now.stray_per_response + all);
  return next;
}

// Regulator or clock generator of one domain
struct Responder {
  struct Job {
    uint8_t code = 0;
    uint64_t due = 0;
    bool error = false;
    bool drop = false;
    bool wrong = false;
    bool apply = true;
  };

  uint8_t phys = 0;
  std::deque<Job> queue;
  uint64_t last_due = 0;
  uint64_t stall_until = 0;
};

// Behaviour of the responders in a phase
struct Profile {
  const char* name = "clean";
  int ready_pct = 70;
  int delay_min = 1;
  int delay_max = 8;
  int error_pct = 0;
  int drop_pct = 0;
  int wrong_pct = 0;
  int late_pct = 0;
  int stall_pct = 0;
  int stray_pct = 0;
  int retarget_pct = 2;
  int clear_pct = 3;
  int toggle_pct = 0;
  int stray_clear_pct = 1;
  bool retime = false;
  uint32_t accept_timeout = 0;
  uint32_t response_timeout = 0;
};

// Where the specification leaves the timing or counting open, every
// observation removes the readings it contradicts, and the readings left must
// explain the whole run
struct Reading {
  const char* name;
  std::vector<const char*> options;
  unsigned alive = ~0u;
  bool told = false;

  // Returns false when no remaining reading explains the observation
  bool check(uint64_t seen, const std::vector<uint64_t>& expected) {
    unsigned fits = 0;
    for (size_t i = 0; i < expected.size(); ++i)
      if (expected[i] == seen) fits |= 1u << i;
    if (!(fits & alive)) return false;
    alive &= fits;
    if (!told && (alive & (alive - 1)) == 0) {
      told = true;
      for (size_t i = 0; i < options.size(); ++i)
        if ((alive >> i) & 1) std::printf("note: %s read as %s\n", name, options[i]);
    }
    return true;
  }
};

// Cover points that must be reached
struct Cover {
  std::map<std::string, uint64_t> hits;
  void hit(const std::string& name) { ++hits[name]; }
  void declare(const std::string& name) { hits.emplace(name, 0); }
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vwk_dvfs>(context_.get());
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->eval();
    for (const char* name :
         {"fault vr accept timeout", "fault vr response timeout", "fault vr error", "fault cg accept timeout",
          "fault cg response timeout", "fault cg error", "stray with nothing awaited", "stray wrong code while awaited",
          "late answer discarded during resync", "fault clear then resync complete", "fault set wins over clear",
          "stray clear with an event", "answer to an older command with more owed",
          "older answer with the awaited code discarded", "port owes 15 answers", "fault clear with no fault",
          "accept timeout lowered below the count", "response timeout lowered below the count",
          "late answer discarded while a command awaits", "stray clear without an event", "stray count saturated",
          "disable with a command outstanding", "retarget while waiting for accept",
          "retarget while awaiting an answer", "retarget in fault", "retarget while disabled",
          "retarget while pending", "retarget while idle and running", "response to an empty domain",
          "responses on both ports in one cycle", "enable while pending", "long stall with no accept timeout",
          "table change", "reset with a command outstanding", "voltage raise", "voltage fall", "frequency raise",
          "frequency fall", "nominal held low after a voltage failure"})
      cover_.declare(name);
    if (kCores == 32 || kCores == 64) cover_.hits.erase("response to an empty domain");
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
  uint64_t cycle() const { return cycle_; }
  const Cover& cover() const { return cover_; }
  Inputs& in() { return in_; }
  Profile& profile() { return profile_; }
  const Model& model() const { return model_; }
  Responder& responder(int p, int d) { return resp_[p][d]; }

  // Print the first few failures of each kind
  void fail(const std::string& what) {
    ++failures_;
    std::string kind;
    for (char ch : what)
      if (!std::isdigit(static_cast<unsigned char>(ch))) kind += ch;
    if (++kinds_[kind] <= 3)
      std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
  }

  void print_failure_kinds() const {
    for (const auto& [kind, count] : kinds_) std::printf("  %6d x %s\n", count, kind.c_str());
  }

  int pct(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  // Plant at a supported point of the table
  void place_plant() {
    for (int d = 0; d < kDomains; ++d) {
      const int l = static_cast<int>(rng_() % kLevels);
      resp_[kVr][d].phys = static_cast<uint8_t>(std::min(255, in_.vf.vid[l] + static_cast<int>(rng_() % 3)));
      resp_[kCg][d].phys = static_cast<uint8_t>(rng_() % (in_.vf.ratio[l] + 1));
      resp_[kVr][d].queue.clear();
      resp_[kCg][d].queue.clear();
      unsynced_[d] = false;
    }
  }

  // Reset from a random state, responders keep their work
  void reset(int edges) {
    bool busy = false;
    for (int d = 0; d < kDomains; ++d) busy |= model_.domain[d].outstanding();
    if (busy) cover_.hit("reset with a command outstanding");
    // Regulators and clock generators reset with the block, so none owes an answer
    for (int p = 0; p < kPorts; ++p)
      for (int d = 0; d < kDomains; ++d) {
        resp_[p][d].queue.clear();
        resp_[p][d].last_due = cycle_;
      }
    dut_->i_rst_n = 0;
    for (int i = 0; i < edges; ++i) {
      drive(in_);
      respond_and_tick(true);
      if (dut_->o_vr_cmd_valid || dut_->o_cg_cmd_valid) fail("command valid during reset");
    }
    dut_->i_rst_n = 1;
    model_ = Model{};
    stray_now_ = false;
    history_.assign(kDomains, {});
    streak_.assign(kDomains, Streak{});
    skip_known_.fill(false);
    prev_in_ = in_;
    prev_busy_ = false;
    // Outputs in the first cycle after reset
    eval_outputs();
    if (out_.valid[kVr] || out_.valid[kCg]) fail("command valid in the first cycle after reset");
    if (out_.stray_count != 0) fail("stray count not 0 after reset");
  }

  // One cycle: outputs, checks, inputs, edge
  void run_cycle() {
    eval_outputs();
    track_commands();
    check_outputs();
    plan_responses();
    plan_software_pulses();
    drive(in_);
    dut_->eval();
    const Outputs after = read_outputs();
    if (after.valid != out_.valid || after.code != out_.code)
      fail("a command output changed with the inputs of the same cycle");

    // The event pulses may depend on this cycle's responses and ready
    out_.fault_set = after.fault_set;
    out_.stray_event = after.stray_event;
    if (cycle_ >= trace_from_ && cycle_ <= trace_to_) trace();
    record_decisions_and_step();
    respond_and_tick(false);
  }

  void set_trace(uint64_t from, uint64_t to) {
    trace_from_ = from;
    trace_to_ = to;
  }

  // One line per cycle for debugging
  void trace() const {
    std::printf("  trace %llu: en %d pend %d vr v%02x r%02x rsp%02x err%02x | cg v%02x r%02x rsp%02x err%02x | "
                "fclr %02x sclr %d | fault_set %02x stray %u ev %d active %d\n",
                static_cast<unsigned long long>(cycle_), in_.enable, in_.pending, out_.valid[kVr], in_.ready[kVr],
                in_.rsp_valid[kVr], in_.rsp_error[kVr], out_.valid[kCg], in_.ready[kCg], in_.rsp_valid[kCg],
                in_.rsp_error[kCg], in_.fault_clear, in_.stray_clear, out_.fault_set, out_.stray_count,
                out_.stray_event, out_.active);
    for (int d = 0; d < kDomains; ++d) {
      const DomainModel& m = model_.domain[d];
      std::printf("    d%d: fault %d cause %d vr v%d x%d a%d n%u c%u | cg v%d x%d a%d n%u c%u | acc %u rsp %u\n", d,
                  m.fault, m.cause, m.port[kVr].valid, m.port[kVr].expired, m.port[kVr].awaiting,
                  m.port[kVr].count, m.port[kVr].code, m.port[kCg].valid, m.port[kCg].expired,
                  m.port[kCg].awaiting, m.port[kCg].count, m.port[kCg].code, in_.accept_timeout,
                  in_.response_timeout);
    }
  }

  // Let everything finish: disable and wait until nothing is outstanding
  bool drain(int limit) {
    in_.enable = false;
    for (int i = 0; i < limit; ++i) {
      bool busy = false;
      for (int d = 0; d < kDomains; ++d) busy |= model_.domain[d].outstanding();
      if (!busy && !out_.active && i > 2) return true;
      run_cycle();
    }
    return false;
  }

  void mark_table_changed() {
    for (int d = 0; d < kDomains; ++d) unsynced_[d] = true;
    cover_.hit("table change");
  }

  uint64_t active_cycles() const { return active_cycles_; }
  void note_retarget(int d) {
    const DomainModel& m = model_.domain[d];
    if (!in_.enable)
      cover_.hit("retarget while disabled");
    else if (in_.pending)
      cover_.hit("retarget while pending");
    else if (m.fault)
      cover_.hit("retarget in fault");
    else if (m.port[kVr].valid || m.port[kCg].valid)
      cover_.hit("retarget while waiting for accept");
    else if (m.port[kVr].awaiting || m.port[kCg].awaiting)
      cover_.hit("retarget while awaiting an answer");
    else if (!domain_empty(d))
      cover_.hit("retarget while idle and running");
  }

  // Timeouts rewritten below the count of a waiting command
  void note_retime() {
    for (int d = 0; d < kDomains; ++d)
      for (int p = 0; p < kPorts; ++p) {
        const PortModel& port = model_.domain[d].port[p];
        if (port.valid && !port.expired && in_.accept_timeout && port.count >= in_.accept_timeout)
          cover_.hit("accept timeout lowered below the count");
        if (port.awaiting && in_.response_timeout && port.count >= in_.response_timeout)
          cover_.hit("response timeout lowered below the count");
      }
  }

  // Force a stray response on every domain in one cycle
  void stray_burst() { stray_burst_ = true; }

  // Schedule the answer to the next command of a port after a long delay
  void make_next_late(int p, int d, uint64_t extra) { late_next_[p][d] = extra; }

  // Answer the next command of a port with the unchanged code in force
  void make_next_wrong(int p, int d) { wrong_next_[p][d] = true; }

  void cancel_answer_plans() {
    late_next_ = {};
    wrong_next_ = {};
  }

 private:
  struct Decision {
    uint64_t cycle = 0;
    Command command;
  };
  struct Streak {
    uint64_t start = 0;
    bool active = false;
    Command command;
  };

  void drive(const Inputs& in) {
    uint64_t cfg = 0;
    put_bits(cfg, kCfgEnable, 1, in.enable);
    put_bits(cfg, kCfgAcceptLsb, 24, in.accept_timeout);
    put_bits(cfg, kCfgResponseLsb, 24, in.response_timeout);
    put_bits(cfg, kCfgBootLsb, 8, in.boot_vid);
    dut_->i_cfg = cfg;
    for (int l = 0; l < kLevels; ++l) {
      const int base = l * wk_tb::kVfEntryW;
      put_bits(dut_->i_vf, base + wk_tb::kVfVidLsb, 8, in.vf.vid[l]);
      put_bits(dut_->i_vf, base + wk_tb::kVfRatioLsb, 6, in.vf.ratio[l]);
      put_bits(dut_->i_vf, base + wk_tb::kVfPowerLsb, 16, in.vf.power[l]);
      put_bits(dut_->i_vf, base + wk_tb::kVfEnergyLsb, 16, 0);
    }
    dut_->i_vf_pending = in.pending;
    for (int d = 0; d < kDomains; ++d) {
      put_bits(dut_->i_domain_target, d * 3, 3, in.target[d]);
      put_bits(dut_->i_vr_rsp_vid, d * 8, 8, in.rsp_code[kVr][d]);
      put_bits(dut_->i_cg_rsp_ratio, d * 6, 6, in.rsp_code[kCg][d]);
    }
    dut_->i_fault_clear = in.fault_clear;
    dut_->i_stray_clear = in.stray_clear;

    // No LDO regulates here, so every domain's held VID limits nothing
    for (int d = 0; d < kDomains; ++d) put_bits(dut_->i_held_vid, d * 8, 8, 0xFF);
    dut_->i_vr_cmd_ready = in.ready[kVr];
    dut_->i_cg_cmd_ready = in.ready[kCg];
    dut_->i_vr_rsp_valid = in.rsp_valid[kVr];
    dut_->i_cg_rsp_valid = in.rsp_valid[kCg];
    dut_->i_vr_rsp_error = in.rsp_error[kVr];
    dut_->i_cg_rsp_error = in.rsp_error[kCg];
  }

  Outputs read_outputs() const {
    Outputs o;
    o.valid[kVr] = dut_->o_vr_cmd_valid;
    o.valid[kCg] = dut_->o_cg_cmd_valid;
    for (int d = 0; d < kDomains; ++d) {
      o.code[kVr][d] = static_cast<uint8_t>(get_bits(dut_->o_vr_cmd_vid, d * 8, 8));
      o.code[kCg][d] = static_cast<uint8_t>(get_bits(dut_->o_cg_cmd_ratio, d * 6, 6));
      o.nominal[d] = static_cast<uint8_t>(get_bits(dut_->o_nominal_vid, d * 8, 8));
      o.status[d] = static_cast<uint32_t>(get_bits(dut_->o_status, d * kStatusW, kStatusW));
    }
    o.active = dut_->o_active;
    o.fault_set = dut_->o_fault_set;
    o.stray_count = dut_->o_stray_count;
    o.stray_event = dut_->o_stray_event;
    return o;
  }

  void eval_outputs() {
    dut_->eval();
    out_ = read_outputs();
  }

  // Valid rising is an issue; valid and code hold until the transfer
  void track_commands() {
    for (int d = 0; d < kDomains; ++d) {
      DomainModel& m = model_.domain[d];
      bool issued = false;
      for (int p = 0; p < kPorts; ++p) {
        PortModel& port = m.port[p];
        const bool valid = (out_.valid[p] >> d) & 1;
        const uint8_t code = out_.code[p][d];
        if (port.valid) {
          if (!valid) fail("domain " + std::to_string(d) + " " + kPortName[p] + " command withdrawn before transfer");
          else if (code != port.code)
            fail("domain " + std::to_string(d) + " " + kPortName[p] + " code changed while valid, " +
                 std::to_string(port.code) + " to " + std::to_string(code));
          continue;
        }
        if (!valid) continue;

        // New command
        issued = true;
        const Command seen{p, code};
        check_issue(d, seen);
        port.valid = true;
        port.expired = false;
        port.awaiting = false;
        port.code = code;
        port.count = 0;
        if (p == kVr && m.v_known) cover_.hit(code > m.vid ? "voltage raise" : "voltage fall");
        if (p == kCg && m.f_known) cover_.hit(code > m.ratio ? "frequency raise" : "frequency fall");
        if (m.port[kVr].valid && m.port[kCg].valid) fail("domain " + std::to_string(d) + " two commands at once");
      }
      if (issued) {
        history_[d].clear();
        streak_[d].active = false;
      } else if (streak_[d].active && cycle_ - streak_[d].start >= kIssueWindow) {
        fail("domain " + std::to_string(d) + " " + kPortName[streak_[d].command.port] + " command to " +
             std::to_string(streak_[d].command.code) + " not issued within four cycles");
        streak_[d].active = false;
      }
    }
  }

  void check_issue(int d, const Command& seen) {
    const DomainModel& m = model_.domain[d];
    const std::string who = "domain " + std::to_string(d) + " " + kPortName[seen.port] + " command to " +
                            std::to_string(seen.code);
    if (domain_empty(d)) return fail(who + " issued for an empty domain");
    if (!prev_in_.enable) return fail(who + " issued while disabled");
    if (prev_in_.pending) return fail(who + " issued while the VF table is pending");
    if (m.fault) return fail(who + " issued in fault");
    if (m.outstanding()) return fail(who + " issued with a command outstanding");
    if (m.port[seen.port].owed >= kOwedMax) return fail(who + " issued while the port owes 15 answers");
    for (const Decision& decision : history_[d])
      if (decision.cycle + kIssueWindow >= cycle_ && decision.command == seen) return;
    std::string expected;
    for (const Decision& decision : history_[d])
      if (decision.cycle + kIssueWindow >= cycle_)
        expected += " " + std::string(decision.command.port == kVr ? "V" : "F") + std::to_string(decision.command.code);
    const uint8_t t = prev_in_.target[d];
    fail(who + " is not what the rules give (recent decisions:" + (expected.empty() ? " none" : expected) +
         "; known V" + std::to_string(m.v_known) + " F" + std::to_string(m.f_known) + " vid " +
         std::to_string(m.vid) + " ratio " + std::to_string(m.ratio) + " target " + std::to_string(t) + " TV " +
         std::to_string(prev_in_.vf.vid[t]) + " TR " + std::to_string(prev_in_.vf.ratio[t]) + ")");
  }

  void check_outputs() {
    // Frequency-voltage invariant on the plant
    for (int d = 0; d < kDomains; ++d) {
      const uint8_t v = resp_[kVr][d].phys;
      const uint8_t r = resp_[kCg][d].phys;
      if (unsynced_[d] && r <= in_.vf.ratio[0]) unsynced_[d] = false;
      if (!unsynced_[d] && !supports(in_.vf, v, r))
        fail("domain " + std::to_string(d) + " plant ratio " + std::to_string(r) + " not supported by VID " +
             std::to_string(v));
    }

    for (int d = 0; d < kDomains; ++d) {
      const uint32_t st = out_.status[d];
      const std::string who = "domain " + std::to_string(d) + " ";
      auto field = [&](int lsb, int width) { return static_cast<uint32_t>(get_bits(st, lsb, width)); };

      // Known bits of a command that ended as the sequencers stopped
      DomainModel view = model_.domain[d];
      if (skip_known_[d]) {
        const uint64_t seen = field(kStVKnown, 1) | field(kStFKnown, 1) << 1;
        const uint64_t now = view.v_known | view.f_known << 1;
        const uint64_t late = late_clear_[d].v_known | late_clear_[d].f_known << 1;
        if (!clear_reading_.check(seen, {now, late}))
          fail(who + "known bits " + std::to_string(seen) + " after the last command ended while disabled");
        else if (seen == late && seen != now)
          view = late_clear_[d];
      }
      const DomainModel& m = view;

      {
        if (field(kStVKnown, 1) != m.v_known)
          fail(who + "status VID known " + std::to_string(field(kStVKnown, 1)) + " expected " + std::to_string(m.v_known));
        if (field(kStFKnown, 1) != m.f_known)
          fail(who + "status ratio known " + std::to_string(field(kStFKnown, 1)) + " expected " +
               std::to_string(m.f_known));
        if (m.v_known && field(kStVidLsb, 8) != m.vid)
          fail(who + "status VID " + std::to_string(field(kStVidLsb, 8)) + " expected " + std::to_string(m.vid));
        if (m.f_known && field(kStRatioLsb, 6) != m.ratio)
          fail(who + "status ratio " + std::to_string(field(kStRatioLsb, 6)) + " expected " + std::to_string(m.ratio));

        // Nominal VID
        const bool voltage_open = m.port[kVr].valid || m.port[kVr].awaiting;
        uint8_t nominal = m.vid;
        if (!m.v_known)
          nominal = in_.boot_vid;
        else if (m.vr_failed)
          nominal = m.vr_failed_low;
        else if (voltage_open)
          nominal = std::min(m.vid, m.port[kVr].code);
        if (!m.v_known) {
          if (!boot_reading_.check(out_.nominal[d], {in_.boot_vid, prev_in_.boot_vid}))
            fail(who + "nominal VID " + std::to_string(out_.nominal[d]) + " expected DVFS_BOOT_VID " +
                 std::to_string(in_.boot_vid) + " or, a cycle late, " + std::to_string(prev_in_.boot_vid));
        } else if (out_.nominal[d] != nominal) {
          fail(who + "nominal VID " + std::to_string(out_.nominal[d]) + " expected " + std::to_string(nominal));
        }
        if (m.vr_failed && m.fault && m.vr_failed_low < m.vid) cover_.hit("nominal held low after a voltage failure");
      }
      if (field(kStFault, 1) != m.fault)
        fail(who + "status fault " + std::to_string(field(kStFault, 1)) + " expected " + std::to_string(m.fault));
      if (m.fault && field(kStCauseLsb, 3) != m.cause)
        fail(who + "status cause " + std::to_string(field(kStCauseLsb, 3)) + " expected " + std::to_string(m.cause));
      if (field(kStBusy, 1) != m.outstanding())
        fail(who + "status busy " + std::to_string(field(kStBusy, 1)) + " expected " + std::to_string(m.outstanding()));
      const uint32_t target = field(kStTargetLsb, 3);
      if (!target_reading_.check(target, {in_.target[d], prev_in_.target[d]}))
        fail(who + "status target " + std::to_string(target) + " expected " + std::to_string(in_.target[d]) +
             " or, a cycle late, " + std::to_string(prev_in_.target[d]));
    }
    skip_known_.fill(false);

    // Stray count
    if (!count_reading_.check(out_.stray_count, {model_.stray_per_response, model_.stray_per_cycle}))
      fail("o_stray_count " + std::to_string(out_.stray_count) + " expected " +
           std::to_string(model_.stray_per_response) + " counting responses or " +
           std::to_string(model_.stray_per_cycle) + " counting cycles");
    if (model_.stray_per_response == kCountMax) cover_.hit("stray count saturated");

    // Active: enabled or a command outstanding
    bool busy_now = false;
    for (int d = 0; d < kDomains; ++d) busy_now |= model_.domain[d].outstanding();
    const bool active_now = in_.enable || busy_now;
    const bool active_before = prev_in_.enable || prev_busy_;
    const bool active_mixed = prev_in_.enable || busy_now;
    if (!active_reading_.check(out_.active, {active_now, active_before, active_mixed}))
      fail("o_active " + std::to_string(out_.active) + " fits no reading (same cycle " + std::to_string(active_now) +
           ", cycle before " + std::to_string(active_before) + ")");
    if (!out_.active && busy_now) fail("o_active low with a command outstanding");
    if (out_.active) ++active_cycles_;
    prev_busy_ = busy_now;
  }

  // Answers, back-pressure and strays for this cycle
  void plan_responses() {
    in_.ready.fill(0);
    in_.rsp_valid.fill(0);
    in_.rsp_error.fill(0);
    for (int p = 0; p < kPorts; ++p) {
      for (int d = 0; d < kDomains; ++d) {
        Responder& r = resp_[p][d];
        const PortModel& port = model_.domain[d].port[p];
        in_.rsp_code[p][d] = static_cast<uint8_t>(rng_() & (p == kVr ? 0xFF : 0x3F));

        // Back-pressure with the odd long stall
        if (cycle_ >= r.stall_until && pct(profile_.stall_pct) && rng_() % 50 == 0)
          r.stall_until = cycle_ + 1 + rng_() % std::min<uint64_t>(300, profile_.accept_timeout ? 2 * profile_.accept_timeout + 4 : 200);
        const bool ready = cycle_ >= r.stall_until && pct(profile_.ready_pct);
        if (ready) in_.ready[p] |= static_cast<uint8_t>(1u << d);
        if (!ready && port.valid && profile_.accept_timeout == 0 && cycle_ + 1 < r.stall_until &&
            r.stall_until - cycle_ > 64)
          cover_.hit("long stall with no accept timeout");

        // Answer in order
        if (!r.queue.empty() && r.queue.front().due <= cycle_) {
          const Responder::Job job = r.queue.front();
          r.queue.pop_front();
          // A wrong answer reports the unchanged code in force
          if (job.apply) r.phys = job.code;
          if (!job.drop) {
            in_.rsp_valid[p] |= static_cast<uint8_t>(1u << d);
            if (job.error) in_.rsp_error[p] |= static_cast<uint8_t>(1u << d);
            in_.rsp_code[p][d] = r.phys;
          }
          continue;
        }

        // Stray with nothing awaited on this port
        const bool idle = !port.valid && !port.awaiting && r.queue.empty();
        if (idle && (pct(profile_.stray_pct) || stray_burst_)) {
          in_.rsp_valid[p] |= static_cast<uint8_t>(1u << d);
          if (pct(20)) in_.rsp_error[p] |= static_cast<uint8_t>(1u << d);
          if (pct(30)) in_.rsp_code[p][d] = r.phys;
          if (domain_empty(d)) cover_.hit("response to an empty domain");
        }
      }
    }
    stray_burst_ = false;
    for (int d = 0; d < kDomains; ++d)
      if (((in_.rsp_valid[kVr] & in_.rsp_valid[kCg]) >> d) & 1) cover_.hit("responses on both ports in one cycle");
  }

  // Fault clears and stray clears, some timed on an event of this edge
  void plan_software_pulses() {
    in_.fault_clear = 0;
    in_.stray_clear = false;
    Inputs dry = in_;
    Events ev;
    step(model_, dry, ev);
    for (int d = 0; d < kDomains; ++d) {
      const bool faulted = model_.domain[d].fault;
      const bool entering = ev.fault_cause[d] != 0;
      const bool idle_clear = !faulted && !entering && rng_() % 200 == 0;
      if ((faulted && pct(profile_.clear_pct)) || (entering && pct(50)) || idle_clear)
        in_.fault_clear |= static_cast<uint8_t>(1u << d);
      if (idle_clear) cover_.hit("fault clear with no fault");
      if (entering && ((in_.fault_clear >> d) & 1)) cover_.hit("fault set wins over clear");
    }
    if ((ev.stray_event && pct(profile_.stray_clear_pct * 10)) || pct(profile_.stray_clear_pct)) {
      in_.stray_clear = true;
      cover_.hit(ev.stray_event ? "stray clear with an event" : "stray clear without an event");
    }
  }

  // Decisions before and after the edge, then the edge itself
  void record_decisions_and_step() {
    for (int d = 0; d < kDomains; ++d) {
      const Command before = decide(model_.domain[d], in_, d);
      if (!before.none()) {
        history_[d].push_back({cycle_, before});
        if (!streak_[d].active || !(streak_[d].command == before)) streak_[d] = Streak{cycle_, true, before};
      } else {
        streak_[d].active = false;
      }
    }

    Events ev;
    const Model next = step(model_, in_, ev);
    for (int d = 0; d < kDomains; ++d) {
      // Decision on the state after the edge with this cycle's inputs
      const Command after = decide(next.domain[d], in_, d);
      if (!after.none()) history_[d].push_back({cycle_, after});
      while (!history_[d].empty() && history_[d].front().cycle + kIssueWindow < cycle_ + 1) history_[d].pop_front();

      // Known bits of a command that ends as the sequencers stop may clear an edge later
      if (ev.known_dropped_at_disable[d] && model_.domain[d].outstanding()) {
        skip_known_[d] = true;
        late_clear_[d] = ev.before_disable_clear[d];
      }

      const uint8_t cause = ev.fault_cause[d];
      if (cause == kCauseVrAccept) cover_.hit("fault vr accept timeout");
      if (cause == kCauseVrResponse) cover_.hit("fault vr response timeout");
      if (cause == kCauseVrError) cover_.hit("fault vr error");
      if (cause == kCauseCgAccept) cover_.hit("fault cg accept timeout");
      if (cause == kCauseCgResponse) cover_.hit("fault cg response timeout");
      if (cause == kCauseCgError) cover_.hit("fault cg error");
      if (ev.cleared[d]) resync_[d] = true;
      if (resync_[d] && ev.completed[d][kCg] && !next.domain[d].fault && next.domain[d].f_known &&
          !model_.domain[d].f_known) {
        cover_.hit("fault clear then resync complete");
        resync_[d] = false;
      }
      if (!in_.enable && model_.domain[d].outstanding()) cover_.hit("disable with a command outstanding");
      if (in_.enable && in_.pending) cover_.hit("enable while pending");
    }
    if (ev.strays > ev.strays_late_while_awaiting) cover_.hit("stray with nothing awaited");
    if (ev.strays_wrong_code) cover_.hit("stray wrong code while awaited");
    if (ev.strays_older) cover_.hit("answer to an older command with more owed");
    if (ev.strays_older_matching) cover_.hit("older answer with the awaited code discarded");
    for (int d = 0; d < kDomains; ++d)
      for (int p = 0; p < kPorts; ++p)
        if (model_.domain[d].port[p].owed >= kOwedMax) cover_.hit("port owes 15 answers");
    for (int d = 0; d < kDomains; ++d)
      for (int p = 0; p < kPorts; ++p) {
        const PortModel& port = model_.domain[d].port[p];
        if (port.awaiting && port.owed > 1 && ((in_.rsp_valid[p] >> d) & 1))
          cover_.hit("late answer discarded while a command awaits");
      }
    for (int d = 0; d < kDomains; ++d)
      if (resync_[d] && model_.domain[d].port[kCg].awaiting && model_.domain[d].port[kCg].owed > 1 &&
          ((in_.rsp_valid[kCg] >> d) & 1) && model_.domain[d].port[kCg].code == in_.vf.ratio[0])
        cover_.hit("late answer discarded during resync");

    // Fault pulse in the cycle whose edge sets the fault
    uint8_t fault_set = 0;
    for (int d = 0; d < kDomains; ++d)
      if (ev.fault_cause[d]) fault_set |= static_cast<uint8_t>(1u << d);
    if (out_.fault_set != fault_set) {
      std::string detail;
      for (int d = 0; d < kDomains; ++d)
        if (((out_.fault_set ^ fault_set) >> d) & 1)
          detail += " d" + std::to_string(d) + " (fault now " + std::to_string(model_.domain[d].fault) + ", cause " +
                    std::to_string(ev.fault_cause[d]) + ", clear " + std::to_string((in_.fault_clear >> d) & 1) + ")";
      fail("o_fault_set " + hex(out_.fault_set) + " expected " + hex(fault_set) + ":" + detail);
    }

    // Stray event with the responses or a cycle later
    if (!event_reading_.check(out_.stray_event, {ev.stray_event, stray_now_}))
      fail("o_stray_event " + std::to_string(out_.stray_event) + " expected " + std::to_string(ev.stray_event) +
           " with the stray response or " + std::to_string(stray_now_) + " a cycle after it");
    stray_now_ = ev.stray_event;
    model_ = next;
    prev_in_ = in_;
  }

  // Accept commands into the responders and clock the unit
  void respond_and_tick(bool in_reset) {
    if (!in_reset) {
      for (int p = 0; p < kPorts; ++p) {
        for (int d = 0; d < kDomains; ++d) {
          if (!(((out_.valid[p] & in_.ready[p]) >> d) & 1)) continue;
          Responder& r = resp_[p][d];
          Responder::Job job;
          job.code = out_.code[p][d];
          uint64_t delay = profile_.delay_min + rng_() % (profile_.delay_max - profile_.delay_min + 1);
          if (late_next_[p][d]) {
            delay = late_next_[p][d];
            late_next_[p][d] = 0;
          } else if (pct(profile_.late_pct)) {
            delay = profile_.response_timeout + 1 + rng_() % 40;
          }
          job.due = std::max(cycle_ + delay, r.last_due + 1);
          r.last_due = job.due;
          job.error = pct(profile_.error_pct);
          job.drop = !job.error && pct(profile_.drop_pct);
          job.wrong = !job.error && !job.drop && pct(profile_.wrong_pct);
          if (wrong_next_[p][d]) {
            job.error = false;
            job.drop = false;
            job.wrong = true;
            wrong_next_[p][d] = false;
          }
          job.wrong = job.wrong && r.phys != job.code;
          job.apply = !job.wrong && (!job.error || pct(50));
          r.queue.push_back(job);
        }
      }
    }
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

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vwk_dvfs> dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  std::map<std::string, int> kinds_;
  bool assert_seen_ = false;
  Inputs in_;
  Inputs prev_in_;
  Outputs out_;
  Model model_;
  Profile profile_;
  Cover cover_;
  std::array<std::array<Responder, kDomains>, kPorts> resp_{};
  std::array<std::array<uint64_t, kDomains>, kPorts> late_next_{};
  std::array<std::array<bool, kDomains>, kPorts> wrong_next_{};
  std::vector<std::deque<Decision>> history_ = std::vector<std::deque<Decision>>(kDomains);
  std::vector<Streak> streak_ = std::vector<Streak>(kDomains);
  std::array<bool, kDomains> skip_known_{};
  std::array<DomainModel, kDomains> late_clear_{};
  std::array<bool, kDomains> unsynced_{};
  std::array<bool, kDomains> resync_{};
  bool stray_now_ = false;
  Reading count_reading_{"DVFS_STRAY", {"one count per stray response", "one count per cycle with a stray response"}};
  Reading event_reading_{"o_stray_event", {"high in the cycle of the stray response", "high in the cycle after it"}};
  Reading active_reading_{"o_active",
                          {"ENABLE or a command outstanding in the same cycle",
                           "ENABLE or a command outstanding in the cycle before",
                           "ENABLE in the cycle before or a command outstanding in the same cycle"}};
  Reading target_reading_{"status target", {"i_domain_target of the same cycle", "i_domain_target of the cycle before"}};
  Reading clear_reading_{"known bits at disable",
                         {"cleared at the edge the last command ends", "cleared an edge after the last command ends"}};
  Reading boot_reading_{"o_nominal_vid while unknown", {"DVFS_BOOT_VID of the same cycle", "DVFS_BOOT_VID of the cycle before"}};
  bool prev_busy_ = false;
  bool stray_burst_ = false;
  uint64_t trace_from_ = 1;
  uint64_t trace_to_ = 0;
  uint64_t active_cycles_ = 0;
};

// Legal table: VID and ratio non-decreasing
VfTable random_table(std::mt19937_64& rng) {
  VfTable vf;
  uint8_t vid = static_cast<uint8_t>(40 + rng() % 40);
  uint8_t ratio = static_cast<uint8_t>(4 + rng() % 8);
  for (int l = 0; l < kLevels; ++l) {
    if (l > 0 && rng() % 5) vid = static_cast<uint8_t>(std::min(250, vid + 1 + static_cast<int>(rng() % 20)));
    if (l > 0 && rng() % 5) ratio = static_cast<uint8_t>(std::min(63, ratio + 1 + static_cast<int>(rng() % 7)));
    vf.vid[l] = vid;
    vf.ratio[l] = ratio;
    vf.power[l] = static_cast<uint16_t>(100 * (l + 1));
  }
  return vf;
}

Profile pick_profile(std::mt19937_64& rng, int index) {
  Profile p;
  switch (index % 7) {
    case 0:
      p.name = "clean";
      break;
    case 1:
      p.name = "back-pressure";
      p.ready_pct = 10 + static_cast<int>(rng() % 20);
      p.delay_max = 30;
      p.stall_pct = 50;
      p.retarget_pct = 5;
      break;
    case 2:
      p.name = "faults";
      p.ready_pct = 50;
      p.delay_max = 20;
      p.error_pct = 6;
      p.drop_pct = 4;
      p.wrong_pct = 4;
      p.late_pct = 4;
      p.stall_pct = 30;
      p.accept_timeout = 1 + static_cast<uint32_t>(rng() % 12);
      p.response_timeout = 21 + static_cast<uint32_t>(rng() % 10);
      p.clear_pct = 4;
      p.retime = true;
      break;
    case 3:
      p.name = "strays";
      p.stray_pct = 6;
      p.delay_max = 12;
      p.response_timeout = 200;
      p.accept_timeout = 300;
      break;
    case 4:
      p.name = "toggling";
      p.toggle_pct = 1;
      p.retarget_pct = 6;
      p.delay_max = 15;
      p.error_pct = 2;
      p.accept_timeout = 40;
      p.response_timeout = 60;
      break;
    case 6:
      // Timeouts whose low bits alone would expire under these stalls
      p.name = "wide timeouts";
      p.ready_pct = 30;
      p.delay_max = 40;
      p.stall_pct = 60;
      p.accept_timeout = 0x800000 | (3 + static_cast<uint32_t>(rng() % 4));
      p.response_timeout = 0x400000 | (5 + static_cast<uint32_t>(rng() % 4));
      break;
    default:
      p.name = "short timeouts";
      p.ready_pct = 60;
      p.delay_max = 4;
      p.accept_timeout = 1 + static_cast<uint32_t>(rng() % 3);
      p.response_timeout = 1 + static_cast<uint32_t>(rng() % 4);
      p.stray_pct = 1;
      p.clear_pct = 10;
      break;
  }
  return p;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int phases = 28;
  uint64_t trace_from = 1;
  uint64_t trace_to = 0;
  std::string coverage_path = "coverage.dat";
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc)
      seed = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--phases") && i + 1 < argc)
      phases = std::atoi(argv[++i]);
    else if (!std::strcmp(argv[i], "--coverage") && i + 1 < argc)
      coverage_path = argv[++i];
    else if (!std::strcmp(argv[i], "--trace") && i + 2 < argc) {
      trace_from = std::strtoull(argv[++i], nullptr, 0);
      trace_to = std::strtoull(argv[++i], nullptr, 0);
    }
  }
  std::printf("tb_dvfs: NUM_CORES %d seed %llu phases %d\n", kCores, static_cast<unsigned long long>(seed), phases);

  Bench bench(seed, argc, argv);
  bench.set_trace(trace_from, trace_to);
  auto& rng = bench.rng();
  Inputs& in = bench.in();

  // Start from reset with the plant at a supported point
  in.vf = random_table(rng);
  in.boot_vid = in.vf.vid[0];
  for (int d = 0; d < kDomains; ++d) in.target[d] = static_cast<uint8_t>(rng() % kLevels);
  bench.place_plant();
  bench.reset(3);
  for (int i = 0; i < 5; ++i) bench.run_cycle();

  // Late answer: a frequency raise times out, the fault is cleared, and the
  // old answer arrives while the level 0 command awaits its own
  {
    std::printf("case late answer after a response timeout\n");
    Profile& p = bench.profile();
    p = Profile{};
    p.name = "late answer";
    p.ready_pct = 100;
    p.delay_max = 2;
    p.clear_pct = 0;
    p.retarget_pct = 0;
    p.response_timeout = 10;
    p.accept_timeout = 0;
    in.response_timeout = p.response_timeout;
    in.accept_timeout = p.accept_timeout;
    in.pending = false;
    const int d = 0;
    in.target.fill(0);
    in.target[d] = 0;
    in.enable = true;
    for (int i = 0; i < 200; ++i) bench.run_cycle();
    // Raise the target; the frequency raise is the last command of the ramp
    in.target[d] = kLevels - 1;
    bool armed = false;
    for (int i = 0; i < 400; ++i) {
      const DomainModel& m = bench.model().domain[d];
      if (!armed && m.v_known && m.f_known && m.vid >= in.vf.vid[kLevels - 1] && !m.outstanding() &&
          in.vf.ratio[kLevels - 1] > m.ratio) {
        bench.make_next_late(kCg, d, 40);
        armed = true;
      }
      bench.run_cycle();
      if (armed && bench.model().domain[d].fault) break;
    }
    // Clear the fault; resync sends level 0 while the old answer is in flight,
    // with a timeout long enough for the level 0 command to outlive it
    in.response_timeout = 100;
    for (int i = 0; i < 3; ++i) bench.run_cycle();
    bench.profile().clear_pct = 100;
    bench.run_cycle();
    bench.profile().clear_pct = 0;
    for (int i = 0; i < 200; ++i) bench.run_cycle();
    if (!bench.cover().hits.at("late answer discarded during resync"))
      bench.fail("the late answer case did not arise: no late answer met the level 0 command");

    // A wrong code leaves the command awaiting until its response timeout
    bench.make_next_wrong(kCg, d);
    bench.make_next_wrong(kVr, d);
    in.target[d] = 2;
    for (int i = 0; i < 60; ++i) bench.run_cycle();
    bench.cancel_answer_plans();
    bench.profile().clear_pct = 100;
    for (int i = 0; i < 100; ++i) bench.run_cycle();
    bench.profile().clear_pct = 3;
    std::printf("  failures so far %d\n", bench.failures());
  }

  // Timeouts written while commands wait: lowered below the elapsed count, the
  // command has not been accepted or answered within the new timeout
  {
    std::printf("case timeouts written while commands wait\n");
    if (!bench.drain(20000)) bench.fail("sequencers did not become inactive after disable");
    Profile stuck;
    stuck.name = "stuck";
    stuck.ready_pct = 0;
    stuck.clear_pct = 0;
    stuck.retarget_pct = 0;
    bench.profile() = stuck;
    in.accept_timeout = 0;
    in.response_timeout = 0;
    in.enable = true;
    for (int i = 0; i < 60; ++i) bench.run_cycle();
    in.accept_timeout = 10;
    bench.note_retime();
    for (int i = 0; i < 10; ++i) bench.run_cycle();

    // Reset withdraws the waiting commands
    in.accept_timeout = 0;
    for (int i = 0; i < 10; ++i) bench.run_cycle();
    bench.reset(2);
    for (int i = 0; i < 10; ++i) bench.run_cycle();

    // Clear the faults and let the level 0 commands go
    bench.profile().ready_pct = 100;
    bench.profile().clear_pct = 100;
    for (int i = 0; i < 30; ++i) bench.run_cycle();
    if (!bench.drain(20000)) bench.fail("sequencers did not become inactive after disable");

    // Slow answers, then a response timeout below the time already waited
    Profile slow;
    slow.name = "slow";
    slow.ready_pct = 100;
    slow.delay_min = 80;
    slow.delay_max = 80;
    slow.clear_pct = 0;
    slow.retarget_pct = 0;
    bench.profile() = slow;
    in.accept_timeout = 0;
    in.response_timeout = 0;
    in.enable = true;
    for (int i = 0; i < 50; ++i) bench.run_cycle();
    in.response_timeout = 20;
    bench.note_retime();
    for (int i = 0; i < 10; ++i) bench.run_cycle();
    bench.profile().clear_pct = 100;
    bench.profile().delay_min = 1;
    bench.profile().delay_max = 4;
    for (int i = 0; i < 200; ++i) bench.run_cycle();
    bench.profile().clear_pct = 3;
    std::printf("  failures so far %d\n", bench.failures());
  }

  // Two late answers: the first carries the code the newest command awaits and
  // must not complete it, because older answers are still owed
  {
    std::printf("case two late answers\n");
    if (!bench.drain(20000)) bench.fail("sequencers did not become inactive after disable");
    Profile slow;
    slow.name = "two late answers";
    slow.ready_pct = 100;
    slow.delay_min = 300;
    slow.delay_max = 300;
    slow.clear_pct = 0;
    slow.retarget_pct = 0;
    bench.profile() = slow;
    in.accept_timeout = 0;
    in.response_timeout = 10;
    in.enable = true;
    for (int round = 0; round < 2; ++round) {
      for (int i = 0; i < 30; ++i) bench.run_cycle();
      if (round == 1) in.response_timeout = 0;
      bench.profile().clear_pct = 100;
      bench.run_cycle();
      bench.profile().clear_pct = 0;
    }
    for (int i = 0; i < 400; ++i) bench.run_cycle();
    in.response_timeout = 50;
    bench.profile().delay_min = 1;
    bench.profile().delay_max = 8;
    for (int i = 0; i < 300; ++i) bench.run_cycle();
    std::printf("  failures so far %d\n", bench.failures());
  }

  // A port owing 15 answers issues nothing until one arrives
  {
    std::printf("case fifteen answers owed\n");
    if (!bench.drain(20000)) bench.fail("sequencers did not become inactive after disable");
    Profile slow;
    slow.name = "fifteen owed";
    slow.ready_pct = 100;
    slow.delay_min = 2000;
    slow.delay_max = 2000;
    slow.clear_pct = 100;
    slow.retarget_pct = 0;
    bench.profile() = slow;
    in.accept_timeout = 0;
    in.response_timeout = 3;
    in.enable = true;
    for (int i = 0; i < 2600; ++i) bench.run_cycle();
    in.response_timeout = 50;
    bench.profile().delay_min = 1;
    bench.profile().delay_max = 8;
    bench.profile().clear_pct = 3;
    for (int i = 0; i < 300; ++i) bench.run_cycle();
    std::printf("  failures so far %d\n", bench.failures());
  }

  // Phases of mixed traffic
  for (int phase = 0; phase < phases; ++phase) {
    Profile profile = pick_profile(rng, phase);

    // Stop, optionally change the table under a pending commit, set timeouts
    const bool drained = bench.drain(20000);
    if (!drained) {
      bench.fail("sequencers did not become inactive after disable");
      bench.trace();
    }
    bench.profile() = profile;
    bench.profile().error_pct = 0;
    bench.profile().drop_pct = 0;
    bench.profile().wrong_pct = 0;
    bench.profile().late_pct = 0;
    in.accept_timeout = profile.accept_timeout;
    in.response_timeout = profile.response_timeout;
    in.boot_vid = static_cast<uint8_t>(rng() % 256);
    if (phase % 3 == 1 && drained) {
      in.pending = true;
      for (int i = 0; i < 5; ++i) bench.run_cycle();
      if (rng() % 2) in.enable = true;
      for (int i = 0; i < 5; ++i) bench.run_cycle();
      in.vf = random_table(rng);
      in.pending = false;
      bench.mark_table_changed();
    }
    bench.profile() = profile;
    in.enable = true;

    // Reset now and then with traffic running
    const int length = 1500 + static_cast<int>(rng() % 2500);
    const int reset_at = phase % 5 == 4 ? static_cast<int>(rng() % length) : -1;
    for (int i = 0; i < length; ++i) {
      if (i == reset_at) {
        in.enable = false;
        bench.reset(1 + static_cast<int>(rng() % 3));
        in.enable = true;
      }
      for (int d = 0; d < kDomains; ++d) {
        if (bench.pct(profile.retarget_pct) && rng() % 4 == 0) {
          in.target[d] = static_cast<uint8_t>(rng() % kLevels);
          bench.note_retarget(d);
        }
      }
      if (profile.toggle_pct && bench.pct(profile.toggle_pct) && rng() % 4 == 0) in.enable = !in.enable;
      if (rng() % 3000 == 0) in.boot_vid = static_cast<uint8_t>(rng() % 256);

      // Timeouts rewritten with commands outstanding
      if (profile.retime && rng() % 400 == 0) {
        in.accept_timeout = rng() % 4 == 0 ? 0 : 1 + static_cast<uint32_t>(rng() % 12);
        // Lost answers need a response timeout, so it never becomes 0 here
        in.response_timeout = 1 + static_cast<uint32_t>(rng() % 30);
        bench.note_retime();
      }
      bench.run_cycle();
    }
    // Retargets while disabled and pending
    in.enable = false;
    for (int d = 0; d < kDomains; ++d) {
      in.target[d] = static_cast<uint8_t>(rng() % kLevels);
      bench.note_retarget(d);
    }
    std::printf("phase %2d %-15s cycles %6d failures %d\n", phase, profile.name, length, bench.failures());
    std::fflush(stdout);
  }

  // Stray count saturates: a stray on every port each cycle
  {
    std::printf("case stray count saturation\n");
    bench.drain(20000);
    Profile quiet;
    quiet.clear_pct = 0;
    quiet.stray_pct = 0;
    quiet.stray_clear_pct = 0;
    bench.profile() = quiet;
    for (int i = 0; i < 66000; ++i) {
      bench.stray_burst();
      bench.run_cycle();
    }
    for (int i = 0; i < 20; ++i) bench.run_cycle();
  }

  // Retargets while pending
  in.enable = true;
  in.pending = true;
  for (int d = 0; d < kDomains; ++d) {
    in.target[d] = static_cast<uint8_t>(rng() % kLevels);
    bench.note_retarget(d);
  }
  for (int i = 0; i < 10; ++i) bench.run_cycle();
  in.pending = false;

  // Cover points
  int missed = 0;
  std::printf("cover points:\n");
  for (const auto& [name, hits] : bench.cover().hits) {
    std::printf("  %-42s %llu\n", name.c_str(), static_cast<unsigned long long>(hits));
    if (hits == 0) ++missed;
  }
  if (missed) bench.fail(std::to_string(missed) + " cover points never reached");

  std::printf("cycles %llu\n", static_cast<unsigned long long>(bench.cycle()));
  bench.write_coverage(coverage_path);
  if (bench.failures()) {
    std::printf("failures by kind:\n");
    bench.print_failure_kinds();
  }
  const int failures = bench.failures();
  std::printf("%s: tb_dvfs NUM_CORES %d seed %llu, %d failures\n", failures ? "FAIL" : "PASS", kCores,
              static_cast<unsigned long long>(seed), failures);
  return failures ? 1 : 0;
}
