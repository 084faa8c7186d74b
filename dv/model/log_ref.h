// Reference of the event log and the snapshot memory
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <optional>
#include <string>
#include <vector>

#include "ports.h"

namespace wk {

// The event log from "Event log and snapshots", one edge at a time
class LogRef {
 public:
  static constexpr int kSources = 3 * kNumSites + 23;
  static constexpr int kDepth = 128;
  static constexpr int kWords = 256;
  static constexpr int kSlotWords = (kNumBins + 1) / 2;
  static constexpr int kSlots = kWords / kSlotWords;

  // Source numbers, in arbiter order
  static int source_sense(int site) { return site; }
  static int source_escalate(int domain) { return kNumSites + domain; }
  static int source_res_set(int site) { return kNumSites + 8 + site; }
  static int source_res_clear(int site) { return 2 * kNumSites + 8 + site; }
  static int source_sweep() { return 3 * kNumSites + 8; }
  static int source_dvfs_fault(int domain) { return 3 * kNumSites + 9 + domain; }
  static int source_stray() { return 3 * kNumSites + 17; }
  static int source_limit() { return 3 * kNumSites + 18; }
  static int source_thermal() { return 3 * kNumSites + 19; }
  static int source_ldo() { return 3 * kNumSites + 20; }
  static int source_phase() { return 3 * kNumSites + 21; }
  static int source_share() { return 3 * kNumSites + 22; }

  struct Event {
    int source = 0;
    uint8_t type = 0;
    uint8_t index = 0;
    uint16_t data = 0;
  };

  struct Entry {
    uint8_t type = 0;
    uint8_t index = 0;
    uint16_t data = 0;
    uint32_t time = 0;
    int slot = -1;  // RES_SET with a snapshot
    uint64_t low() const { return data | (uint32_t(index) << 16) | (uint32_t(type) << 24); }
  };

  // Interrupt bits this reference sets
  static constexpr uint16_t kIrqLog = 1u << 8;
  static constexpr uint16_t kIrqDrop = 1u << 9;
  static constexpr uint16_t kIrqNoSnapshot = 1u << 10;

  LogRef();
  void reset();

  // One edge ending cycle `cycle`: the events entering holding registers at
  // this edge, whether this edge captures a LOG_DATA_LO read, and the bin
  // averages of a site as they are in the cycle before the edge. Returns the
  // interrupt status bits set at this edge.
  uint16_t edge(uint64_t cycle, const std::vector<Event>& events, bool pop,
                const std::function<int16_t(int site, int bin)>& average);

  // A snapshot read at this edge must wait while a copy word is written
  bool copy_writes_now() const { return !copies_.empty(); }
  // Slot and word that the next edge outside reset writes, -1 when no copy is queued
  int copy_slot() const { return copies_.empty() ? -1 : copies_.front().slot; }
  int copy_word() const { return copies_.empty() ? -1 : copies_.front().word; }
  int copy_site() const { return copies_.empty() ? -1 : copies_.front().site; }
  // Snapshot word `address` as the reference holds it; false while it is unknown since power-up
  bool memory_word(int address, uint32_t* value) const {
    *value = memory_[address];
    return known_[address];
  }
  // Full holding register of a source, and drops that the next edge counts
  bool held(int source) const { return holding_[source].has_value(); }
  // Holding register of a source empty before the next edge or taken by the arbiter at it, with
  // `pop` whether that edge captures a LOG_DATA_LO read
  bool free_at_edge(int source, bool pop) const;
  uint32_t drops_pending() const { return drops_waiting_; }

  // Registers of the log region
  bool mapped(uint16_t offset) const;
  bool write_legal(uint16_t offset, uint32_t data) const;
  void write(uint16_t offset, uint32_t data);
  // Value of a read in its access cycle; `care` masks bits the reference cannot know
  uint32_t read(uint16_t offset, uint32_t* care) const;

  // Bookkeeping for scenarios
  size_t size() const { return log_.size(); }
  uint32_t reserved() const { return reserved_; }
  uint64_t appended() const { return appended_; }
  uint64_t dropped() const { return dropped_total_; }
  uint64_t no_snapshot() const { return no_snapshot_total_; }
  const std::deque<Entry>& entries() const { return log_; }

  // Arbiter trace for scenarios: every event offered to a holding register and every grant.
  // `from_zero` is the source a scan from 0 would have taken, so a grant where it differs
  // from `source` is one that only the round-robin pointer decides.
  struct Arrival {
    uint64_t cycle = 0;
    int source = 0;
    bool dropped = false;
  };
  struct Grant {
    uint64_t cycle = 0;
    int source = 0;
    int pointer = 0;
    int from_zero = 0;
  };
  const std::vector<Arrival>& arrivals() const { return arrivals_; }
  const std::vector<Grant>& grants() const { return grants_; }
  uint64_t pointer_decided() const { return pointer_decided_; }
  int pointer() const { return arbiter_; }

  // Breaks of the snapshot rule: a copy word that differs from its site's averages at the set event,
  // or set events that arrive while a copy is still queued
  std::vector<std::string> take_messages();
  uint64_t rule_breaks() const { return rule_breaks_; }
  const std::string& first_break() const { return first_break_; }

 private:
  struct Copy {
    int slot = 0;
    int site = 0;
    int word = 0;
  };

  std::array<std::optional<Entry>, kSources> holding_{};
  std::optional<Entry> move_;
  int arbiter_ = 0;
  std::deque<Entry> log_;
  uint32_t data_high_ = 0;
  uint32_t drop_count_ = 0;
  uint32_t no_snapshot_count_ = 0;
  uint32_t drops_waiting_ = 0;
  uint32_t drops_counted_now_ = 0;
  uint32_t no_snapshot_now_ = 0;
  int alloc_ = 0;
  int release_ = 0;
  uint32_t reserved_ = 0;
  std::array<bool, kSlots> slot_read_{};
  std::deque<Copy> copies_;
  std::array<uint32_t, kWords> memory_{};
  std::array<bool, kWords> known_{};
  uint64_t appended_ = 0;
  uint64_t dropped_total_ = 0;
  uint64_t no_snapshot_total_ = 0;
  void note(const std::string& text);

  std::array<std::array<int16_t, kNumBins>, kNumSites> set_averages_{};
  std::vector<std::string> messages_;
  uint64_t rule_breaks_ = 0;
  std::string first_break_;
  std::vector<Arrival> arrivals_;
  std::vector<Grant> grants_;
  uint64_t pointer_decided_ = 0;
};

}  // namespace wk
