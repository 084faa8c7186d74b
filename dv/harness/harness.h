// Harness context shared by every scenario
#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../sw/wk_pcu_regs.h"
#include "apb.h"
#include "checks.h"
#include "dut.h"
#include "mirror.h"
#include "model_hook.h"
#include "plants.h"
#include "ports.h"

namespace wk {

struct Options {
  std::string scenario;
  uint64_t seed = 1;
  uint64_t cycles = 0;  // 0: the scenario's own limit
  int progress = 50000;
  std::map<std::string, std::string> values;
  std::vector<std::string> plusargs;

  bool has(const std::string& key) const { return values.count(key) != 0; }
  std::string get(const std::string& key, const std::string& fallback) const;
  int64_t get_int(const std::string& key, int64_t fallback) const;
  double get_double(const std::string& key, double fallback) const;
};

// Thrown to end a scenario at once
struct Abort : std::runtime_error {
  explicit Abort(const std::string& what) : std::runtime_error(what) {}
};

class Context {
 public:
  Context(const Options& options, uint64_t cycle_limit);

  Options opt;
  std::mt19937_64 rng;
  Dut dut;
  Plants plants;
  Apb apb;
  Mirror mirror;
  Checks checks;
  Model model;

  // Per-cycle hooks: before the inputs go to the DUT, and after the edge
  std::vector<std::function<void(PortSample&)>> before_edge;
  std::vector<std::function<void(const PortSample&)>> after_edge;

  // Clock
  void step(uint64_t cycles = 1);
  void reset(int cycles = 4);
  void hold_reset(bool low) { reset_low_ = low; }
  uint64_t cycle() const { return cycle_; }
  int64_t dut_cycle() const { return mirror.dut_cycle; }
  const PortSample& last() const { return last_; }
  // Step until pred holds after an edge; false when max_cycles pass first
  bool wait_until(const std::function<bool()>& pred, uint64_t max_cycles);
  // Step to the edge that ends the next period strobe cycle
  void wait_strobe();

  // Blocking APB helpers
  ApbResult access(bool write, uint16_t addr, uint32_t data = 0, uint8_t strb = 0xF);
  uint32_t read(uint16_t addr);
  bool write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);  // returns PSLVERR
  void write_ok(uint16_t addr, uint32_t data);
  void write_err(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  void expect_read(uint16_t addr, uint32_t expected, uint32_t mask = 0xffffffffu,
                   const char* what = nullptr);
  void expect_read_err(uint16_t addr);

  // Logging and verdicts
  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void check(bool condition, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  [[noreturn]] void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  bool failed() const { return !failures_.empty(); }
  const std::vector<std::string>& failures() const { return failures_; }
  uint64_t cycle_limit() const { return cycle_limit_; }

 private:
  void record(const std::string& text);

  uint64_t cycle_ = 0;
  uint64_t cycle_limit_;
  bool reset_low_ = true;
  PortSample last_;
  PortSample next_;
  std::vector<std::string> failures_;
  uint64_t failures_total_ = 0;
};

// Scenario registry
using ScenarioFn = void (*)(Context&);

struct ScenarioInfo {
  std::string name;
  std::string summary;
  uint64_t cycle_limit;
  ScenarioFn fn;
};

std::vector<ScenarioInfo>& scenarios();

struct Registrar {
  Registrar(const char* name, const char* summary, uint64_t cycle_limit, ScenarioFn fn) {
    scenarios().push_back({name, summary, cycle_limit, fn});
  }
};

}  // namespace wk

// Defines a scenario in its own file: WK_SCENARIO(name, "summary", cycle_limit) { body }
#define WK_SCENARIO(NAME, SUMMARY, LIMIT)                                        \
  static void wk_scenario_##NAME(wk::Context& ctx);                              \
  static const wk::Registrar wk_registrar_##NAME(#NAME, SUMMARY, LIMIT,          \
                                                 &wk_scenario_##NAME);           \
  static void wk_scenario_##NAME(wk::Context& ctx)
