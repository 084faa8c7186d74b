// Reference of resonance detection and sweep
#include "resdet_ref.h"

#include <algorithm>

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

namespace wk {

namespace {

int32_t floor_div_128(int32_t value) { return value >= 0 ? value / 128 : -((-value + 127) / 128); }

int32_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t(1) << shift;
  return static_cast<int32_t>(value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor));
}

}  // namespace

ResdetRef::ResdetRef() { reset(); }

void ResdetRef::reset() {
  shift_ = 2;
  set_thresh_ = 0x7FFF;
  set_count_ = 4;
  clear_thresh_ = -32768;
  clear_count_ = 4;
  floor_ = 0x0A00;
  sweep_site_ = sweep_bin_ = 0;
  sweep_dwell_ = 1;
  sweep_start_ = sweep_step_ = 0;
  sweep_count_ = 1;
  bins_.assign(kNumSites, std::vector<Bin>(kNumBins));
  ended_words_.assign(kNumSites * kNumBins, 0);
  ended_enables_.assign(kNumSites * kNumBins, false);
  swept_.assign(kNumSites * kNumBins, false);
  wide_.assign(kNumSites, Wide());
  site_flag_.assign(kNumSites, false);
  sweep_ = Sweep();
  pending_.clear();
  set_events_ = clear_events_ = 0;
  sweep_done_ = false;
  round_block_ = -1;
  boundary_now_ = false;
  shown_peak_word_ = 0;
  shown_peak_power_ = -32768;
  sweep_points_.clear();
}

int32_t ResdetRef::update(int32_t average, int16_t word, int shift) {
  return average + floor_shift(128 * static_cast<int64_t>(word) - average, shift);
}

int16_t ResdetRef::average(int site, int bin) const {
  return static_cast<int16_t>(floor_div_128(bins_[site][bin].average));
}

uint32_t ResdetRef::site_flags() const {
  uint32_t flags = 0;
  for (int s = 0; s < kNumSites; ++s)
    if (site_flag_[s]) flags |= 1u << s;
  return flags;
}

void ResdetRef::note(const std::string& text) {
  if (messages_.size() < 20) messages_.push_back(text);
}

std::vector<std::string> ResdetRef::take_messages() {
  std::vector<std::string> out;
  out.swap(messages_);
  return out;
}

void ResdetRef::block_ended(const std::vector<uint32_t>& words, const std::vector<bool>& enables) {
  ended_words_ = words;
  ended_enables_ = enables;
}

void ResdetRef::edge(const ResultInputs& in, uint64_t cycle) {
  set_events_ = clear_events_ = 0;
  sweep_done_ = false;

  // Actions due at this edge, in the order they were scheduled
  for (size_t i = 0; i < pending_.size();) {
    if (pending_[i].due <= cycle) {
      std::function<void()> action = std::move(pending_[i].action);
      pending_.erase(pending_.begin() + static_cast<long>(i));
      action();
    } else {
      ++i;
    }
  }

  // Count boundaries for the sweep
  boundary_now_ = in.boundary;
  if (in.boundary && sweep_.running) {
    sweep_.boundaries = sweep_.boundaries < 0 ? 0 : sweep_.boundaries + 1;
    round_block_ = sweep_.boundaries;
  }
  const int64_t last_block = static_cast<int64_t>(sweep_.count) * sweep_.dwell + 1;
  const bool counted = sweep_.running && round_block_ >= 2 && round_block_ <= last_block;

  // Bin results of this cycle
  if (in.res_valid) {
    const int b = in.res_bin;
    if (b < 0 || b >= kNumBins) {
      note("bin result with index " + std::to_string(b) + " outside the build");
    } else {
      for (int s = 0; s < kNumSites; ++s) {
        Bin& x = bins_[s][b];
        const int entry = s * kNumBins + b;

        // Marked when the word or enable in force differs from the block before
        const bool enable = ended_enables_[entry];
        x.marked = in.word[s] != x.block_word || enable != x.block_enable;
        x.block_word = in.word[s];
        x.block_enable = enable;
        if (!swept_[entry] && in.word[s] != ended_words_[entry])
          note("site " + std::to_string(s) + " bin " + std::to_string(b) + " result carries word " +
               std::to_string(in.word[s]) + ", the block ran with committed word " +
               std::to_string(ended_words_[entry]));
        if (in.ok[s] && !enable)
          note("site " + std::to_string(s) + " bin " + std::to_string(b) + " result has OK set with ENABLE clear");

        x.ok = in.ok[s];
        x.taken = in.ok[s] && !in.site_fault[s];
        x.restarted = false;
        if (!x.taken && x.marked) at(cycle + 2, [this, s, b]() { bins_[s][b].running = false; });
        if (x.taken) {
          x.restarted = x.marked || !x.running || in.word[s] != x.last_word;
          const int32_t value = x.restarted ? 128 * static_cast<int32_t>(in.power[s]) : update(x.average, in.power[s], shift_);
          x.last_word = in.word[s];
          at(cycle + 2, [this, s, b, value]() {
            bins_[s][b].average = value;
            bins_[s][b].running = true;
          });
        }

        // Sweep: the word each counted block ran with, and the peak
        if (counted && s == sweep_.site && b == sweep_.bin) {
          const uint32_t step = static_cast<uint32_t>((round_block_ - 2) / sweep_.dwell);
          const uint32_t expected = (sweep_.start + step * sweep_.step) & 0xFFFFFFu;
          sweep_points_.push_back({in.word[s], in.power[s], in.ok[s], cycle});
          if (in.word[s] != expected)
            note("sweep block " + std::to_string(round_block_) + " ran with word " + std::to_string(in.word[s]) +
                 ", expected word " + std::to_string(expected) + " of step " + std::to_string(step));
          if (in.ok[s] && in.power[s] > sweep_.peak_power) {
            const uint32_t word = in.word[s];
            const int16_t power = in.power[s];
            sweep_.peak_power = power;
            sweep_.peak_word = word;
            at(cycle + 1, [this, word, power]() {
              shown_peak_word_ = word;
              shown_peak_power_ = power;
            });
          }
        }
      }
    }
  }

  // Wideband words close the round
  if (in.wide_valid) {
    std::vector<bool> fault(kNumSites), valid(kNumSites);
    std::vector<std::vector<Bin>> round = bins_;
    for (int s = 0; s < kNumSites; ++s) {
      fault[s] = in.site_fault[s];
      valid[s] = in.wide_ok[s];
      Wide& x = wide_[s];
      if (valid[s] && !fault[s]) {
        const int32_t value = x.running ? update(x.average, in.wide_power[s], shift_) : 128 * static_cast<int32_t>(in.wide_power[s]);
        at(cycle + 2, [this, s, value]() {
          wide_[s].average = value;
          wide_[s].running = true;
        });
      } else if (!valid[s]) {
        at(cycle + 2, [this, s]() { wide_[s].running = false; });
      }
      for (Bin& x : bins_[s]) x.taken = x.restarted = x.ok = x.marked = false;
    }

    // Flags, one bin per edge with the settings of this cycle
    const int16_t set_thresh = set_thresh_, clear_thresh = clear_thresh_, floor = floor_;
    const uint32_t set_limit = std::max<uint32_t>(set_count_, 1), clear_limit = std::max<uint32_t>(clear_count_, 1);
    const bool sweeping = sweep_.running;
    const int swept_site = sweep_.site, swept_bin = sweep_.bin;
    for (int b = 0; b < kNumBins; ++b) {
      at(cycle + 4 + b, [=]() {
        for (int s = 0; s < kNumSites; ++s) {
          Bin& x = bins_[s][b];
          const Bin& r = round[s][b];
          if (fault[s]) {
            if (r.marked) {
              x.flag = false;
              x.count = 0;
            }
            continue;
          }
          if (sweeping && s == swept_site && b == swept_bin) {
            x.flag = false;
            x.count = 0;
          } else if (valid[s] && !r.ok) {
            x.flag = false;
            x.count = 0;
            x.running = false;
          } else if (r.taken) {
            if (r.restarted) {
              x.flag = false;
              x.count = 0;
            }
            const int32_t diff = floor_div_128(x.average) - floor_div_128(wide_[s].average);
            const bool above_floor = floor_div_128(x.average) > floor;
            if (!x.flag) {
              x.count = diff > set_thresh && above_floor ? x.count + 1 : 0;
              if (x.count >= set_limit) {
                x.flag = true;
                x.count = 0;
              }
            } else {
              x.count = diff < clear_thresh || !above_floor ? x.count + 1 : 0;
              if (x.count >= clear_limit) {
                x.flag = false;
                x.count = 0;
              }
            }
          } else if (r.marked) {
            x.flag = false;
            x.count = 0;
          }
        }
      });
    }

    // Site flags, then their events in the next cycle
    const uint64_t flags_due = cycle + 4 + kNumBins;
    at(flags_due, [this, flags_due]() {
      uint32_t rise = 0, fall = 0;
      for (int s = 0; s < kNumSites; ++s) {
        bool any = false;
        for (const Bin& x : bins_[s]) any = any || x.flag;
        if (any && !site_flag_[s]) rise |= 1u << s;
        if (!any && site_flag_[s]) fall |= 1u << s;
        site_flag_[s] = any;
      }
      at(flags_due + 1, [this, rise, fall]() {
        set_events_ |= rise;
        clear_events_ |= fall;
      });
    });

    // The sweep ends with the round of its last block
    if (sweep_.running && round_block_ == last_block) {
      sweep_.running = false;
      at(cycle + 1, [this]() {
        sweep_done_ = true;
        sweep_.command = false;
        shown_peak_word_ = sweep_.peak_word;
        shown_peak_power_ = sweep_.peak_power;
      });
    }
  }
}

}  // namespace wk

namespace wk {

// Detection region

bool ResdetRef::mapped(uint16_t offset) const {
  if (offset <= 0x02C) return true;
  if (offset >= 0x100 && offset < 0x140) return (offset - 0x100) / 4 < kNumSites;
  if (offset >= 0x400 && offset < 0x800) {
    const int entry = (offset - 0x400) / 4;
    return entry / 16 < kNumSites && entry % 16 < kNumBins;
  }
  return false;
}

bool ResdetRef::write_legal(uint16_t offset, uint32_t data) const {
  if (!mapped(offset)) return false;
  switch (offset) {
    case 0x000:
    case 0x004:
    case 0x008:
    case 0x020:
    case 0x02C:
      return true;
    case 0x010:
      if ((data & 0xF) >= static_cast<uint32_t>(kNumSites) || ((data >> 4) & 0xF) >= static_cast<uint32_t>(kNumBins))
        return false;
      return !sweep_.command;
    case 0x014:
    case 0x018:
    case 0x01C:
      return !sweep_.command;
    default:
      return false;
  }
}

void ResdetRef::write(uint16_t offset, uint32_t data, uint64_t cycle) {
  (void)cycle;
  switch (offset) {
    case 0x000: shift_ = data & 7; break;
    case 0x004:
      set_thresh_ = static_cast<int16_t>(data & 0xFFFF);
      set_count_ = (data >> 16) & 0xFF;
      break;
    case 0x008:
      clear_thresh_ = static_cast<int16_t>(data & 0xFFFF);
      clear_count_ = (data >> 16) & 0xFF;
      break;
    case 0x010:
      sweep_site_ = data & 0xF;
      sweep_bin_ = (data >> 4) & 0xF;
      sweep_dwell_ = (data >> 8) & 0xFF;
      break;
    case 0x014: sweep_start_ = data & 0xFFFFFF; break;
    case 0x018: sweep_step_ = data & 0xFFFFFF; break;
    case 0x01C: sweep_count_ = data & 0xFFF; break;
    case 0x02C: floor_ = static_cast<int16_t>(data & 0xFFFF); break;
    case 0x020:
      if ((data & 1) && !sweep_.command) {
        sweep_ = Sweep();
        sweep_.running = true;
        sweep_.command = true;
        sweep_.site = sweep_site_;
        sweep_.bin = sweep_bin_;
        swept_[sweep_site_ * kNumBins + sweep_bin_] = true;
        sweep_.dwell = std::max<uint32_t>(sweep_dwell_, 1);
        sweep_.count = std::max<uint32_t>(sweep_count_, 1);
        sweep_.start = sweep_start_;
        sweep_.step = sweep_step_;
        sweep_.boundaries = -1;
        sweep_.peak_word = sweep_start_;
        sweep_.peak_power = -32768;
        shown_peak_word_ = sweep_start_;
        shown_peak_power_ = -32768;
        round_block_ = -1;
        sweep_points_.clear();
      }
      break;
  }
}

uint32_t ResdetRef::read(uint16_t offset) const {
  switch (offset) {
    case 0x000: return static_cast<uint32_t>(shift_);
    case 0x004: return static_cast<uint16_t>(set_thresh_) | (set_count_ << 16);
    case 0x008: return static_cast<uint16_t>(clear_thresh_) | (clear_count_ << 16);
    case 0x00C: return site_flags();
    case 0x010: return static_cast<uint32_t>(sweep_site_) | (static_cast<uint32_t>(sweep_bin_) << 4) | (sweep_dwell_ << 8);
    case 0x014: return sweep_start_;
    case 0x018: return sweep_step_;
    case 0x01C: return sweep_count_;
    case 0x020: return sweep_.command ? 1u : 0u;
    case 0x024: return shown_peak_word_;
    case 0x028: return static_cast<uint16_t>(shown_peak_power_);
    case 0x02C: return static_cast<uint16_t>(floor_);
  }
  if (offset >= 0x100 && offset < 0x140) {
    const int s = (offset - 0x100) / 4;
    uint32_t flags = 0;
    for (int b = 0; b < kNumBins; ++b)
      if (bins_[s][b].flag) flags |= 1u << b;
    return flags;
  }
  if (offset >= 0x400 && offset < 0x800) {
    const int entry = (offset - 0x400) / 4;
    const int s = entry / 16, b = entry % 16;
    return static_cast<uint16_t>(average(s, b)) | (bins_[s][b].flag ? 1u << 16 : 0u);
  }
  return 0;
}

}  // namespace wk
