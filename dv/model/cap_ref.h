// Power and current capping reference model
#pragma once

#include <array>
#include <cstdint>

namespace wk {

constexpr int kLimiters = 3;
constexpr uint32_t kBudgetMax = (1u << 22) - 1;

// Binding input of the budget
enum CapBinding : uint8_t {
  kBindCeiling = 0,
  kBindShort = 1,
  kBindLong = 2,
  kBindCurrent = 3,
  kBindTrip = 4,
  kBindShare = 5,
};

struct CapBudget {
  uint32_t budget = 0;
  uint8_t binding = kBindCeiling;
};

class CapRef {
 public:
  CapRef();

  void reset();

  // Budget of a cycle from the registered values of that cycle, with the share S while sharing is enabled
  CapBudget budget(uint32_t ceiling, bool trip) const;
  // Release 1.2 budget, without S
  CapBudget local_budget(uint32_t ceiling, bool trip) const;
  // Share S of the cycle after the edge the model has just taken
  void set_share(bool enabled, uint32_t share) {
    share_enable_ = enabled;
    share_ = share;
  }

  // One rising edge: a limiter enabled at the strobe edge before restarts from the ceiling, the limiter step
  // at s + 73 takes the averages, and the integrators at s + 74 take the budget of the cycle before that edge
  void edge(uint64_t cycle, const std::array<uint32_t, kLimiters>& averages, uint32_t ceiling, bool trip);
  void apply();

  // Registers of the region, by offset
  bool read(uint16_t offset, uint32_t ceiling, bool trip, uint32_t* value) const;
  bool writable(uint16_t offset) const;
  void write(uint16_t offset, uint32_t data);

  uint32_t output(int j) const { return output_[j]; }
  uint64_t integral(int j) const { return integral_[j]; }
  uint64_t steps() const { return steps_; }

 private:
  struct Settings {
    std::array<uint32_t, kLimiters> limit{};
    std::array<bool, kLimiters> enable{};
    std::array<uint32_t, kLimiters> kp{};
    std::array<uint32_t, kLimiters> ki{};
    std::array<uint32_t, kLimiters> ki_shift{};
    uint32_t emergency = 0;
  };

  Settings shadow_;
  Settings active_;
  std::array<uint32_t, kLimiters> output_{};
  std::array<uint64_t, kLimiters> integral_{};
  std::array<int64_t, kLimiters> stepped_{};
  std::array<bool, kLimiters> restart_{};  // enabled at the last apply, left out of the budget until edge s + 1
  uint64_t step_edge_ = 0;
  bool rewrite_due_ = false;
  uint64_t steps_ = 0;
  bool share_enable_ = false;
  uint32_t share_ = 0;
};

}  // namespace wk
