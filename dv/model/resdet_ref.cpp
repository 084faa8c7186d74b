// Reference of resonance detection and sweep
#include "resdet_ref.h"

namespace wk {

namespace {

constexpr const char* kScope = "u_resdet.";

// Field widths of one packed bin result: power, word, tag, ok from the top
constexpr int kResultW = 16 + 24 + 8 + 1;

}  // namespace

bool ResultProbe::bind() {
  missing_.clear();
  struct Entry {
    DutProbe* probe;
    const char* name;
  };
  const Entry entries[] = {{&res_valid_, "i_res_valid"},   {&res_bin_, "i_res_bin"},   {&res_, "i_res"},
                           {&wide_valid_, "i_wide_valid"}, {&wide_power_, "i_wide_power"},
                           {&wide_ok_, "i_wide_ok"},       {&wide_tag_, "i_wide_tag"}, {&site_fault_, "i_site_fault"},
                           {&boundary_, "i_boundary"}};
  for (const Entry& e : entries) {
    if (!e.probe->bind(std::string(kScope) + e.name)) missing_ += std::string(missing_.empty() ? "" : " ") + e.name;
  }
  bound_ = missing_.empty();
  return bound_;
}

void ResultProbe::read(ResultInputs& in) {
  for (DutProbe* p : {&res_valid_, &res_bin_, &res_, &wide_valid_, &wide_power_, &wide_ok_, &wide_tag_,
                      &site_fault_, &boundary_})
    p->sample();
  in.res_valid = res_valid_.value() & 1;
  in.res_bin = static_cast<int>(res_bin_.value());
  in.wide_valid = wide_valid_.value() & 1;
  in.wide_tag = static_cast<uint8_t>(wide_tag_.value());
  in.boundary = boundary_.value() & 1;
  for (int s = 0; s < kNumSites; ++s) {
    const int base = s * kResultW;
    in.ok[s] = res_.bits(base, 1) & 1;
    in.tag[s] = static_cast<uint8_t>(res_.bits(base + 1, 8));
    in.word[s] = static_cast<uint32_t>(res_.bits(base + 9, 24));
    in.power[s] = static_cast<int16_t>(res_.bits(base + 33, 16));
    in.wide_power[s] = static_cast<int16_t>(wide_power_.bits(16 * s, 16));
    in.wide_ok[s] = wide_ok_.bits(s, 1) & 1;
    in.site_fault[s] = site_fault_.bits(s, 1) & 1;
  }
}

}  // namespace wk
