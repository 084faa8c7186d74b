// Read access to public signals of the simulated design
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_vpi.h"

namespace wk {

// A signal made public with public_flat_rd, read through VPI (the build needs
// --vpi). The path is relative to the top module, for example
// "u_resdet.i_res_valid". A probe that finds nothing reads as unbound, and
// whoever needs it must report that it cannot run.
class DutProbe {
 public:
  bool bind(const std::string& path) {
    handle_ = nullptr;
    for (const char* prefix : {"wk_pcu.wk_pcu.", "wk_pcu.", "TOP.wk_pcu."}) {
      const std::string full = prefix + path;
      std::vector<char> name(full.begin(), full.end());
      name.push_back('\0');
      handle_ = vpi_handle_by_name(name.data(), nullptr);
      if (handle_) {
        size_ = vpi_get(vpiSize, handle_);
        return true;
      }
    }
    return false;
  }

  bool bound() const { return handle_ != nullptr; }
  int size() const { return size_; }

  // Take the present value; call once per cycle before the reads below
  void sample() {
    words_.assign(static_cast<size_t>((size_ + 31) / 32), 0u);
    if (!handle_) return;
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(handle_, &value);
    for (size_t i = 0; i < words_.size(); ++i) words_[i] = value.value.vector[i].aval;
  }

  // Bits [lsb +: width] of the sampled value, width at most 64
  uint64_t bits(int lsb, int width) const {
    uint64_t out = 0;
    for (int i = 0; i < width; ++i) {
      const int bit = lsb + i;
      if (bit / 32 >= static_cast<int>(words_.size())) break;
      if ((words_[static_cast<size_t>(bit / 32)] >> (bit % 32)) & 1u) out |= 1ull << i;
    }
    return out;
  }

  uint64_t value() const { return bits(0, size_ < 64 ? size_ : 64); }

 private:
  vpiHandle handle_ = nullptr;
  int size_ = 0;
  std::vector<uint32_t> words_;
};

}  // namespace wk
