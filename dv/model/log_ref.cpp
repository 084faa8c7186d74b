// Reference of the event log and the snapshot memory
#include "log_ref.h"

#include <algorithm>

namespace wk {

namespace {

constexpr uint8_t kTypeResSet = 3;
constexpr uint32_t kCountMax = 65535;
constexpr size_t kTraceLimit = 1u << 20;

uint32_t add_saturate(uint32_t count, uint32_t more) { return std::min<uint32_t>(count + more, kCountMax); }

}  // namespace

LogRef::LogRef() {
  // The snapshot memory is not cleared by reset, so nothing of it is known at first
  known_.fill(false);
  reset();
}

void LogRef::reset() {
  for (auto& h : holding_) h.reset();
  move_.reset();
  arbiter_ = 0;
  log_.clear();
  data_high_ = 0;
  drop_count_ = no_snapshot_count_ = 0;
  drops_waiting_ = drops_counted_now_ = no_snapshot_now_ = 0;
  alloc_ = release_ = 0;
  reserved_ = 0;
  slot_read_.fill(false);
  copies_.clear();
}

uint16_t LogRef::edge(uint64_t cycle, const std::vector<Event>& events, bool pop,
                      const std::function<int16_t(int site, int bin)>& average) {
  uint16_t irq = 0;

  // Drops of the last edge are counted now
  drops_counted_now_ = drops_waiting_;
  if (drops_waiting_) {
    drop_count_ = add_saturate(drop_count_, drops_waiting_);
    irq |= kIrqDrop;
  }
  drops_waiting_ = 0;
  no_snapshot_now_ = 0;

  // Copy the next word of the oldest copy, with the averages before this edge
  const size_t copies_before = copies_.size();
  if (!copies_.empty()) {
    Copy& c = copies_.front();
    const int bin0 = 2 * c.word, bin1 = 2 * c.word + 1;
    const uint32_t low = bin0 < kNumBins ? static_cast<uint16_t>(average(c.site, bin0)) : 0u;
    const uint32_t high = bin1 < kNumBins ? static_cast<uint16_t>(average(c.site, bin1)) : 0u;
    const int address = c.slot * kSlotWords + c.word;
    const uint32_t low_set = bin0 < kNumBins ? static_cast<uint16_t>(set_averages_[c.site][bin0]) : 0u;
    const uint32_t high_set = bin1 < kNumBins ? static_cast<uint16_t>(set_averages_[c.site][bin1]) : 0u;
    if (low != low_set || high != high_set) {
      note("cycle " + std::to_string(cycle) + ": snapshot word " + std::to_string(c.word) + " of site " +
           std::to_string(c.site) + " in slot " + std::to_string(c.slot) +
           " takes averages that moved after the set event");
    }
    memory_[address] = low | (high << 16);
    known_[address] = true;
    if (++c.word == kSlotWords) copies_.pop_front();
  }

  // Pop the oldest entry at the capture edge of a LOG_DATA_LO read
  if (pop) {
    if (log_.empty()) {
      data_high_ = 0;
    } else {
      const Entry& e = log_.front();
      data_high_ = e.time;
      if (e.slot >= 0) slot_read_[e.slot] = true;
      log_.pop_front();
    }
  }

  // Move register into the log, except at a capture edge
  if (move_ && !pop) {
    Entry e = *move_;
    move_.reset();
    if (log_.size() >= kDepth) {
      ++drops_waiting_;
      ++dropped_total_;
    } else {
      if (e.type == kTypeResSet) {
        if (reserved_ < static_cast<uint32_t>(kSlots) && copies_before < static_cast<size_t>(kNumSites)) {
          e.slot = alloc_;
          e.data = static_cast<uint16_t>(alloc_);
          slot_read_[alloc_] = false;
          copies_.push_back({alloc_, e.index, 0});
          alloc_ = (alloc_ + 1) % kSlots;
          ++reserved_;
        } else {
          e.slot = -1;
          e.data = 0x100;
          no_snapshot_count_ = add_saturate(no_snapshot_count_, 1);
          ++no_snapshot_now_;
          ++no_snapshot_total_;
          irq |= kIrqNoSnapshot;
        }
      }
      log_.push_back(e);
      ++appended_;
      irq |= kIrqLog;
    }
  }

  // Arbiter: the first full holding register from the pointer on
  int taken = -1;
  if (!move_) {
    for (int n = 0; n < kSources; ++n) {
      const int k = (arbiter_ + n) % kSources;
      if (holding_[k]) {
        taken = k;
        int from_zero = 0;
        while (!holding_[from_zero]) ++from_zero;
        if (from_zero != k) ++pointer_decided_;
        if (grants_.size() < kTraceLimit) grants_.push_back({cycle, k, arbiter_, from_zero});
        move_ = holding_[k];
        holding_[k].reset();
        arbiter_ = (k + 1) % kSources;
        break;
      }
    }
  }

  // Keep each site's averages at its set event; the copies of earlier rounds must have ended by then
  bool set_now = false;
  for (const Event& ev : events) {
    if (ev.type != kTypeResSet) continue;
    set_now = true;
    for (int bin = 0; bin < kNumBins; ++bin) set_averages_[ev.index][bin] = average(ev.index, bin);
  }
  if (set_now && !copies_.empty()) {
    note("cycle " + std::to_string(cycle) + ": set events arrive with " + std::to_string(copies_.size()) +
         " copies still queued");
  }

  // Holding registers take this edge's events
  for (const Event& ev : events) {
    const bool drop = holding_[ev.source] && ev.source != taken;
    if (arrivals_.size() < kTraceLimit) arrivals_.push_back({cycle, ev.source, drop});
    if (drop) {
      ++drops_waiting_;
      ++dropped_total_;
      continue;
    }
    Entry e;
    e.type = ev.type;
    e.index = ev.index;
    e.data = ev.data;
    e.time = static_cast<uint32_t>(cycle);
    holding_[ev.source] = e;
  }
  return irq;
}

bool LogRef::free_at_edge(int source, bool pop) const {
  if (!holding_[source]) return true;

  // The arbiter runs only when the move register empties at this edge
  if (move_ && pop) return false;
  for (int n = 0; n < kSources; ++n) {
    const int k = (arbiter_ + n) % kSources;
    if (holding_[k]) return k == source;
  }
  return false;
}

void LogRef::note(const std::string& text) {
  if (rule_breaks_++ == 0) first_break_ = text;
  if (messages_.size() < 20) messages_.push_back(text);
}

std::vector<std::string> LogRef::take_messages() {
  std::vector<std::string> out;
  out.swap(messages_);
  return out;
}

bool LogRef::mapped(uint16_t offset) const {
  if (offset <= 0x01C) return true;
  if (offset >= 0x400 && offset < 0x800) return (offset - 0x400) / 4 < kSlots * kSlotWords;
  return false;
}

bool LogRef::write_legal(uint16_t offset, uint32_t data) const {
  if (offset == 0x00C || offset == 0x010) return true;
  if (offset == 0x014) return reserved_ > 0 && static_cast<int>(data & 0xFF) == release_ && slot_read_[release_];
  return false;
}

void LogRef::write(uint16_t offset, uint32_t data) {
  (void)data;
  if (offset == 0x00C) drop_count_ = drops_counted_now_;
  if (offset == 0x010) no_snapshot_count_ = no_snapshot_now_;
  if (offset == 0x014) {
    release_ = (release_ + 1) % kSlots;
    --reserved_;
  }
}

uint32_t LogRef::read(uint16_t offset, uint32_t* care) const {
  *care = 0xFFFFFFFFu;
  switch (offset) {
    case 0x000: return log_.empty() ? 0u : static_cast<uint32_t>(log_.front().low());
    case 0x004: return data_high_;
    case 0x008: return static_cast<uint32_t>(log_.size());
    case 0x00C: return drop_count_;
    case 0x010: return no_snapshot_count_;
    case 0x014: return static_cast<uint32_t>(release_);
    case 0x018: {
      uint32_t read_slots = 0;
      for (uint32_t n = 0; n < reserved_; ++n)
        if (slot_read_[(release_ + n) % kSlots]) ++read_slots;
      return reserved_ | (read_slots << 16) | (copies_.empty() ? 0u : 1u << 31);
    }
    case 0x01C: return static_cast<uint32_t>(kSlotWords) | (static_cast<uint32_t>(kSlots) << 16);
  }
  if (offset >= 0x400) {
    const int address = (offset - 0x400) / 4;
    if (!known_[address]) *care = 0;
    return memory_[address];
  }
  return 0;
}

}  // namespace wk
