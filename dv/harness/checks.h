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

  uint64_t violations = 0;
  std::vector<std::string> messages;

  // Edges at which the frequency-voltage check ran against a table
  uint64_t vf_edges = 0;

  // Highest ratio seen per domain, for coverage lines
  std::array<int, kNumDomains> max_ratio{};

  void edge(const PortSample& s, const Plants& plants, const Mirror& mirror);
  void note_table(const VfTable& next, const Plants& plants);

 private:
  void fail(const PortSample& s, const std::string& text);
  void check_grant_budget(const PortSample& s, const Mirror& mirror);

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
};

}  // namespace wk
