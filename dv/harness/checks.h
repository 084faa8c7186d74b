// Every-cycle invariants checked by the harness
#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "mirror.h"
#include "plants.h"

namespace wk {

class Model;

class Checks {
 public:
  // Table the physical check runs against, the last one the scenario applied
  std::optional<VfTable> table;

  // Reference model whose capping budget bounds the grants of each pass
  const Model* model = nullptr;

  bool check_vf = true;
  bool check_grants = true;
  bool check_handshake = true;
  bool check_reset_outputs = true;
  bool check_empty_domains = true;
  bool check_apb = true;
  bool check_ldo = true;

  uint64_t violations = 0;
  std::vector<std::string> messages;

  // Edges at which the frequency-voltage check ran against a table
  uint64_t vf_edges = 0;

  // Highest ratio seen per domain, for coverage lines
  std::array<int, kNumDomains> max_ratio{};

  // LDO settings after the last edge, fed by the harness's APB observer
  LdoRegs ldo_regs;

  // Per core, the trim in force in the cycle that the last edge ended, and whether the fault
  // exemption covered it
  std::vector<int> trim_in_force = std::vector<int>(kNumCores);
  std::vector<bool> fault_exempt = std::vector<bool>(kNumCores);

  // Core cycles judged by the per-core rule, those with a trim in force, and exempt ones
  uint64_t ldo_checked = 0;
  uint64_t ldo_trimmed = 0;
  uint64_t ldo_exempt = 0;
  // Lowest margin seen, in VID codes above the lowest VID that supports the ratio
  double ldo_min_margin = 1e9;

  void edge(const PortSample& s, const Plants& plants, const Mirror& mirror);
  void note_table(const VfTable& next, const Plants& plants);

 private:
  void fail(const PortSample& s, const std::string& text);
  void check_grant_budget(const PortSample& s, const Mirror& mirror);
  void check_core_voltage(const PortSample& s, const Plants& plants);

  bool seen_reset_ = false;
  bool have_prev_ = false;
  PortSample prev_;
  std::array<bool, kNumDomains> excused_{};
  std::array<int, kNumDomains> prev_vid_{};

  // Budgets of the last pass and the one before, and whether the last pass's grants have shown
  uint32_t budget_now_ = 0;
  uint32_t budget_before_ = 0;
  bool pass_shown_ = false;
  int64_t since_strobe_ = -1;

  // Per-core rule: settings before the edge, trim each presented setpoint was made from, trim of
  // the last regulating cycle, consecutive bypass cycles and the fault pin
  LdoRegs ldo_before_;
  std::vector<int> made_from_ = std::vector<int>(kNumCores);
  std::vector<int> last_trim_ = std::vector<int>(kNumCores);
  std::vector<int> bypass_ = std::vector<int>(kNumCores, 1 << 20);
  std::vector<bool> pin_before_ = std::vector<bool>(kNumCores);
  int switch_before_ = 0;
  std::optional<VfTable> cycle_table_;
  std::array<bool, kNumDomains> cycle_excused_{};
};

}  // namespace wk
