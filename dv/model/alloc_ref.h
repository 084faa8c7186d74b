// Power allocation reference
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace wk {

struct AllocInput {
  uint32_t budget = 0;
  uint16_t quantum = 0;
  std::vector<uint16_t> min;
  std::vector<uint8_t> weight;
  std::array<uint16_t, 8> power{};
  std::vector<uint8_t> req_level;
  std::vector<bool> boost_req;
  uint32_t pass_index = 0;
  int num_cores = 32;
};

struct AllocResult {
  std::vector<uint16_t> grant;
  std::vector<bool> boost_ack;
  std::array<uint8_t, 8> target{};
  std::array<uint8_t, 8> req{};
  uint32_t grant_sum = 0;
  bool scaled = false;
};

// One allocation pass, evaluated exactly
AllocResult alloc_ref(const AllocInput& in);

// Domain of a core and cores per domain
int alloc_core_domain(int core, int num_cores);
int alloc_domain_cores(int domain, int num_cores);

// Consistency of a result with its input: the budget sum, the fluid bound,
// the boost walk and the targets. Returns an empty string when every check
// holds, else a description of the first failure.
std::string alloc_ref_check(const AllocInput& in, const AllocResult& out);

// Built-in cases of the reference itself, including the weighted example of
// the fluid bound. Returns the number of failures and prints each.
int alloc_ref_selftest();

}  // namespace wk
