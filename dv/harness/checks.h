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

class Checks {
 public:
  // Table the physical check runs against, the last one the scenario applied
  std::optional<VfTable> table;

  bool check_vf = true;
  bool check_grants = true;
  bool check_handshake = true;
  bool check_reset_outputs = true;
  bool check_empty_domains = true;
  bool check_apb = true;

  uint64_t violations = 0;
  std::vector<std::string> messages;

  // Highest ratio seen per domain, for coverage lines
  std::array<int, kNumDomains> max_ratio{};

  void edge(const PortSample& s, const Plants& plants, const Mirror& mirror);
  void note_table(const VfTable& next, const Plants& plants);

 private:
  void fail(const PortSample& s, const std::string& text);

  bool seen_reset_ = false;
  bool have_prev_ = false;
  PortSample prev_;
  std::array<bool, kNumDomains> excused_{};
  std::array<int, kNumDomains> prev_vid_{};
  uint32_t budget_now_ = 0;
  uint32_t budget_before_ = 0;
  int64_t since_strobe_ = -1;
};

}  // namespace wk
