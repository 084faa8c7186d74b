// Sharing member reference
#include "share_ref.h"

#include <algorithm>
#include <cstdio>

namespace wk {

namespace {

constexpr uint32_t kCountMax = 65535;
constexpr uint64_t kPlatformMask = (1u << 25) - 1;

uint32_t bump(uint32_t value) { return value >= kCountMax ? kCountMax : value + 1; }

// Largest lambda on the 1/256 grid, as a count of steps, for which sum(term(lambda)) <= limit
template <typename Term>
uint64_t grid_search(uint64_t limit, int sockets, const Term& term) {
  const uint64_t top = (uint64_t(1) << 30) - 1;
  auto fits = [&](uint64_t steps) {
    uint64_t sum = 0;
    for (int s = 0; s < sockets; ++s) {
      sum += term(s, steps);
      if (sum > limit) return false;
    }
    return true;
  };
  uint64_t low = 0, high = top;
  if (fits(top)) return top;
  while (low + 1 < high) {
    const uint64_t mid = (low + high) / 2;
    if (fits(mid)) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return low;
}

}  // namespace

// Weighted max-min over the wants, then the rest by weight, from the specification's epoch rule
std::vector<uint32_t> share_fill(const ShareFillInput& in) {
  const int sockets = static_cast<int>(in.contact.size());
  uint64_t out_sum = 0, in_count = 0;
  for (int s = 0; s < sockets; ++s) {
    if (in.contact[s]) {
      ++in_count;
    } else {
      out_sum += in.committed[s];
    }
  }
  const uint64_t taken = out_sum + in_count * in.floor_value;
  const uint64_t excess = in.platform > taken ? in.platform - taken : 0;

  std::vector<uint64_t> want(static_cast<size_t>(sockets));
  uint64_t want_sum = 0;
  for (int s = 0; s < sockets; ++s) {
    if (!in.contact[s]) continue;
    want[s] = in.demand[s] > in.floor_value ? in.demand[s] - in.floor_value : 0;
    want_sum += want[s];
  }

  std::vector<uint64_t> part(static_cast<size_t>(sockets));
  if (want_sum <= excess) {
    auto term = [&](int s, uint64_t steps) -> uint64_t {
      return in.contact[s] ? (steps * in.weight[s]) >> 8 : 0;
    };
    const uint64_t mu = grid_search(excess - want_sum, sockets, term);
    for (int s = 0; s < sockets; ++s)
      if (in.contact[s]) part[s] = want[s] + term(s, mu);
  } else {
    auto term = [&](int s, uint64_t steps) -> uint64_t {
      return in.contact[s] ? std::min<uint64_t>(want[s], (steps * in.weight[s]) >> 8) : 0;
    };
    const uint64_t lambda = grid_search(excess, sockets, term);
    for (int s = 0; s < sockets; ++s)
      if (in.contact[s]) part[s] = term(s, lambda);
  }

  std::vector<uint32_t> target(static_cast<size_t>(sockets));
  for (int s = 0; s < sockets; ++s) {
    target[s] = in.contact[s] ? static_cast<uint32_t>(std::min<uint64_t>(in.floor_value + part[s], kShareMax))
                              : in.floor_value;
  }
  return target;
}

void ShareRef::note(const std::string& text) {
  if (messages_.size() < 50) messages_.push_back(text);
}

std::vector<std::string> ShareRef::take_messages() {
  std::vector<std::string> out;
  out.swap(messages_);
  return out;
}

void ShareRef::reset(const PortSample& s) {
  reset_seen_ = true;
  socket_id_ = s.socket_id;
  socket_count_ = s.socket_count;
  strap_ = s.share_strap;
  straps_error_ = socket_count_ == 0 || socket_count_ > kNumSockets || socket_id_ >= socket_count_;
  enable_ = strap_ && !straps_error_;
  platform_ = straps_error_ ? 0 : static_cast<uint64_t>(socket_count_) * kFloorReset;
  floor_ = kFloorReset;
  weight_ = 1;
  epoch_ = 8;
  timeout_ = 16;
  retry_ = 4;
  loss_ = 12;
  share_ = kFloorReset;
  applied_ = false;
  applied_seq_ = 0;
  applied_floor_ = 0;
  state_ = kNone;
  timer_ = 0;
  owed_ = owed_bound_ = false;
  report_waits_ = report_unsure_ = false;
  strobes_ = 0;
  start_cycle_ = 0;
  hold_ = demand_ = hold_before_ = demand_before_ = hold_two_ = demand_two_ = 0;
  rx_beats_.clear();
  rx_open_ = false;
  rx_stray_counted_ = false;
  judged_.reset();
  shorts_due_ = 0;
  loop_due_.reset();
  tx_beats_.clear();
  tx_open_ = false;
  hold_ended_.fill(0);
  demand_ended_.fill(0);
  counters_ = Counters();
  pending_lost_ = pending_regained_ = false;
  pending_coord_ = ShareCoordEvents();
  fresh_coord_ = ShareCoordEvents();
  event_.reset();
  irq_events_ = 0;
  cycle_ = 0;
}

// Start state, which a disabled member holds; the counters keep their values
void ShareRef::hold_start() {
  share_ = floor_;
  applied_ = false;
  applied_seq_ = 0;
  applied_floor_ = 0;
  state_ = kNone;
  timer_ = 0;
  owed_ = owed_bound_ = false;
  report_waits_ = false;
  rx_beats_.clear();
  rx_open_ = false;
  rx_stray_counted_ = false;
  judged_.reset();
  shorts_due_ = 0;
}

// Start edge: the start state, the epoch count and the counters from zero
void ShareRef::start(uint64_t cycle) {
  hold_start();
  strobes_ = 0;
  start_cycle_ = cycle;
  counters_ = Counters();
}

// Coordinator events of the cycle the next edge ends; they join the pending bits after that edge's choice
void ShareRef::coord_events(const ShareCoordEvents& events) { fresh_coord_ = events; }

void ShareRef::take_grant(const ShareGrant& grant, uint64_t cycle) {
  (void)cycle;
  ++grants_taken_;
  if (!applied_ || grant.seq != applied_seq_) {
    share_ = grant.value;
    applied_ = true;
    applied_seq_ = grant.seq;
    applied_floor_ = grant.floor_value;
  }
  timer_ = static_cast<uint64_t>(grant.timeout) * kPeriod;
  if (state_ == kLost) pending_regained_ = true;
  state_ = kContact;
  owed_ = true;
}

// Receive port: frames judged at their seventh beat and taken or dropped at the next edge
void ShareRef::receive(const PortSample& s) {
  if (!enable_ || !s.link_rx_valid) return;
  if (s.link_rx_sof) {
    if (rx_open_) ++shorts_due_;
    rx_beats_.assign(1, s.link_rx_data);
    rx_open_ = true;
  } else if (rx_open_) {
    rx_beats_.push_back(s.link_rx_data);
  } else {
    if (!rx_stray_counted_) ++shorts_due_;
    rx_stray_counted_ = true;
    return;
  }
  if (rx_beats_.size() == kFrameBeats) {
    FrameBeats beats{};
    std::copy(rx_beats_.begin(), rx_beats_.end(), beats.begin());
    judged_ = beats;
    rx_beats_.clear();
    rx_open_ = false;
    rx_stray_counted_ = false;
  }
}

// Transmit port: count sent frames and check every frame against the member's and the settings' values
void ShareRef::transmit(const PortSample& s) {
  // Values a report may carry: those of the cycles around its start, and with a pass ended unseen
  if (s.link_tx_valid && s.link_tx_sof && !tx_open_) {
    tx_open_ = true;
    tx_holds_ = {hold_, hold_before_, hold_two_, hold_ended_[0], hold_ended_[1], hold_ended_[2], hold_, hold_};
    tx_demands_ = {demand_, demand_before_, demand_two_, demand_ended_[0], demand_ended_[1], demand_ended_[2],
                   demand_, demand_};
    tx_applied_ = applied_;
    tx_seq_ = applied_seq_;
    tx_weight_ = weight_;
    tx_floor_ = floor_;
  }
  if (!s.link_tx_valid || !s.link_tx_ready) return;
  if (s.link_tx_sof) tx_open_ = false;
  if (s.link_tx_sof) {
    if (!tx_beats_.empty()) note("a new frame started after " + std::to_string(tx_beats_.size()) + " beats");
    tx_beats_.clear();
  } else if (tx_beats_.empty()) {
    note("a transmit beat without the start mark opened a frame");
    return;
  }
  tx_beats_.push_back(s.link_tx_data);
  if (tx_beats_.size() < kFrameBeats) return;

  counters_.tx = bump(counters_.tx);
  FrameBeats beats{};
  std::copy(tx_beats_.begin(), tx_beats_.end(), beats.begin());
  tx_beats_.clear();
  LinkFrame f;
  char text[240];
  if (!LinkFrame::decode(beats, &f)) {
    std::snprintf(text, sizeof text, "frame sent with a bad CRC: %s", f.text().c_str());
    note(text);
    return;
  }
  if (f.spare_bits) note("frame sent with payload bits set that must be 0: " + f.text());
  if (socket_id_ == 0) {
    const bool ok = f.type == kFrameGrant && f.src == 0 && f.dst > 0 && f.dst < socket_count_ &&
                    f.floor_value == floor_ && f.timeout == timeout_;
    if (!ok) {
      std::snprintf(text, sizeof text, "socket 0 sent %s, expected a grant to a socket below %d with F %u and T %u",
                    f.text().c_str(), socket_count_, floor_, timeout_);
      note(text);
    }
    return;
  }

  // A member's report carries the values of the cycle its frame started in
  ++reports_checked_;
  const bool hold_ok = std::find(tx_holds_.begin(), tx_holds_.end(), f.hold) != tx_holds_.end();
  const bool demand_ok = std::find(tx_demands_.begin(), tx_demands_.end(), f.demand) != tx_demands_.end();
  const bool ok = f.type == kFrameReport && f.src == socket_id_ && f.dst == 0 && f.floor_value == tx_floor_ &&
                  f.weight == tx_weight_ && f.ack == tx_applied_ && (!tx_applied_ || f.seq == tx_seq_) && hold_ok &&
                  demand_ok;
  if (!ok) {
    std::snprintf(text, sizeof text,
                  "socket %d sent %s, expected a report to 0 with H %u (or %u, %u), D %u (or %u, %u), F %u, W %u, "
                  "ack %d seq %d",
                  socket_id_, f.text().c_str(), tx_holds_[1], tx_holds_[0], tx_holds_[4], tx_demands_[1],
                  tx_demands_[0], tx_demands_[4], tx_floor_, tx_weight_, tx_applied_ ? 1 : 0, tx_seq_);
    note(text);
  }
}

void ShareRef::edge(const PortSample& s, const Inputs& in) {
  // Take the reset state here when the first reset was one edge long, because the model's first reset edge
  // does not reach the member; the straps are static and the member reads nothing of cycle 0
  if (!reset_seen_) reset(s);
  cycle_ = in.cycle;
  event_.reset();
  irq_events_ = 0;

  // Load the first pending event into the holding register
  if (in.event_ready) {
    if (pending_lost_) {
      event_ = Event{static_cast<uint8_t>(socket_id_), kMemberLost};
      pending_lost_ = false;
    } else if (pending_regained_) {
      event_ = Event{static_cast<uint8_t>(socket_id_), kMemberRegained};
      pending_regained_ = false;
    } else {
      for (int k = 0; k < 16 && !event_; ++k) {
        const uint32_t bit = 1u << k;
        if (pending_coord_.left & bit) {
          event_ = Event{static_cast<uint8_t>(k), kSocketLeft};
          pending_coord_.left &= ~bit;
        } else if (pending_coord_.reclaimed & bit) {
          event_ = Event{static_cast<uint8_t>(k), kSocketReclaimed};
          pending_coord_.reclaimed &= ~bit;
        } else if (pending_coord_.mismatch & bit) {
          event_ = Event{static_cast<uint8_t>(k), kFloorMismatch};
          pending_coord_.mismatch &= ~bit;
        }
      }
    }
  }

  // Coordinator events of this edge join after the choice
  pending_coord_.left |= fresh_coord_.left;
  pending_coord_.reclaimed |= fresh_coord_.reclaimed;
  pending_coord_.mismatch |= fresh_coord_.mismatch;
  if (fresh_coord_.left) irq_events_ |= kIrqContact;
  if (fresh_coord_.mismatch) irq_events_ |= kIrqFloor;
  fresh_coord_ = ShareCoordEvents();

  // Outputs the link must keep
  if (!enable_ && s.link_tx_valid && tx_beats_.empty() && s.link_tx_sof)
    note("a frame started while sharing is disabled");

  // Frame taken at this edge: one judged in the cycle before, or the loopback's grant
  std::optional<ShareGrant> grant;
  if (judged_) {
    LinkFrame f;
    const bool crc_ok = LinkFrame::decode(*judged_, &f);
    judged_.reset();
    const bool type_ok = socket_id_ == 0 ? f.type == kFrameReport : f.type == kFrameGrant;
    const bool src_ok = f.src < socket_count_ && (f.type == kFrameGrant ? f.src == 0 : f.src != 0);
    if (!crc_ok) {
      counters_.crc = bump(counters_.crc);
    } else if (!type_ok) {
      counters_.type = bump(counters_.type);
    } else if (f.dst != socket_id_) {
      counters_.dest = bump(counters_.dest);
    } else if (!src_ok) {
      counters_.src = bump(counters_.src);
    } else {
      counters_.rx = bump(counters_.rx);
      if (f.type == kFrameGrant) grant = ShareGrant{f.value, f.floor_value, f.timeout, f.seq};
    }
  }
  if (loop_due_) {
    if (socket_id_ == 0 && enable_) grant = loop_due_;
    loop_due_.reset();
  }

  if (enable_) {
    // Answer owed: bound to the first pass that samples after the grant, requested when it ends
    if (owed_bound_ && in.pass_done) {
      report_waits_ = true;
      report_unsure_ = in.pass_done_unsure;
      owed_bound_ = false;
    }
    if (owed_ && in.pass_start) {
      owed_bound_ = true;
      owed_ = false;
    }

    // Contact timer, which a grant at the same edge overrides
    bool expired = false;
    if (state_ == kContact && timer_ > 0) {
      --timer_;
      expired = timer_ == 0;
    }
    if (grant) {
      take_grant(*grant, in.cycle);
    } else if (expired) {
      share_ = std::min(floor_, applied_floor_);
      applied_ = false;
      state_ = kLost;
      pending_lost_ = true;
      irq_events_ |= kIrqContact;
    }

    // Epoch report
    if (in.strobe) {
      ++strobes_;
      if (strobes_ % epoch_ == 0) report_waits_ = true;
    }
  } else {
    share_ = floor_;
  }

  // Ports of the cycle just ended; a short frame counts one edge after the beat that shows it
  for (; shorts_due_ > 0; --shorts_due_) counters_.shorts = bump(counters_.shorts);
  receive(s);
  transmit(s);
  if (s.link_tx_valid && s.link_tx_ready && s.link_tx_sof && socket_id_ != 0) report_waits_ = false;

  // Register write completing at this edge
  if (in.write) {
    const uint32_t data = in.write_data;
    switch (in.write_offset) {
      case 0x000:
        if ((data & 1) && !enable_) {
          enable_ = true;
          start(in.cycle + 1);
        } else if (!(data & 1) && enable_) {
          enable_ = false;
          hold_start();
        }
        break;
      case 0x004: platform_ = data & kPlatformMask; break;
      case 0x008: floor_ = data & kShareMax; break;
      case 0x00C: weight_ = static_cast<uint8_t>(data); break;
      case 0x010: epoch_ = data & 0xFF; break;
      case 0x014: timeout_ = data & 0x3F; break;
      case 0x018: retry_ = data & 0xFF; break;
      case 0x01C: loss_ = data & 0xFF; break;
    }
  }
  if (!enable_) share_ = floor_;

  // Hold and demand of the next cycle
  hold_two_ = hold_before_;
  demand_two_ = demand_before_;
  hold_before_ = hold_;
  demand_before_ = demand_;
  hold_ = std::max(enable_ ? share_ : floor_, in.hold_budgets);
  demand_ = std::min(in.demand_sum, in.local_budget);
  for (int k = 2; k > 0; --k) {
    hold_ended_[k] = hold_ended_[k - 1];
    demand_ended_[k] = demand_ended_[k - 1];
  }
  hold_ended_[0] = in.end_unseen ? std::max(enable_ ? share_ : floor_, in.hold_budgets_ended) : hold_;
  demand_ended_[0] = in.end_unseen ? std::min(in.demand_sum_ended, in.local_budget) : demand_;
}

bool ShareRef::mapped(uint16_t offset) const {
  if (offset & 3) return false;
  if (offset <= 0x058) return true;
  if (offset < 0x100) return false;
  const int socket = (offset - 0x100) / 32;
  const int field = (offset - 0x100) % 32;
  return socket < kNumSockets && field <= 0x18;
}

bool ShareRef::write_error(uint16_t offset, uint32_t data) const {
  const uint64_t least = static_cast<uint64_t>(socket_count_) * floor_;
  switch (offset) {
    case 0x000: return (data & 1) && (straps_error_ || platform_ < least);
    case 0x004: return (data & kPlatformMask) < least;
    case 0x008: return enable_;
    case 0x00C: return false;
    case 0x010:
    case 0x014:
    case 0x018:
    case 0x01C:
      if (enable_) return true;
      return (data & (offset == 0x014 ? 0x3Fu : 0xFFu)) == 0;
  }
  return true;
}

uint32_t ShareRef::read(uint16_t offset, uint32_t* care, uint32_t* alternative, bool* has_alternative) const {
  *care = 0xFFFFFFFFu;
  *has_alternative = false;
  const bool coord_unknown = socket_id_ == 0 && !straps_error_ && (enable_ || start_cycle_ != 0 || strap_);
  switch (offset) {
    case 0x000: return enable_ ? 1u : 0u;
    case 0x004: return static_cast<uint32_t>(platform_);
    case 0x008: return floor_;
    case 0x00C: return weight_;
    case 0x010: return epoch_;
    case 0x014: return timeout_;
    case 0x018: return retry_;
    case 0x01C: return loss_;
    case 0x020:
      return static_cast<uint32_t>(socket_id_) | (static_cast<uint32_t>(socket_count_) << 4) | (strap_ ? 1u << 8 : 0u) |
             (straps_error_ ? 1u << 9 : 0u) | (static_cast<uint32_t>(kNumSockets) << 16);
    case 0x024:
      if (!share_known()) *care = 0;
      return share();
    case 0x028:
      *has_alternative = hold_before_ != hold_ || hold_ended_[0] != hold_;
      *alternative = hold_ended_[0] != hold_ ? hold_ended_[0] : hold_before_;
      return hold_;
    case 0x02C:
      *has_alternative = demand_before_ != demand_ || demand_ended_[0] != demand_;
      *alternative = demand_ended_[0] != demand_ ? demand_ended_[0] : demand_before_;
      return demand_;
    case 0x030:
      // Whether a report waits depends on the transmitter's turn and the pass's end, so it is not compared
      *care = ~(1u << 9);
      if (!applied_) *care &= ~0xF0u;
      return state_ | (static_cast<uint32_t>(applied_seq_) << 4) | (applied_ ? 1u << 8 : 0u);
    case 0x040: return counters_.tx;
    case 0x044: return counters_.rx;
    case 0x048: return counters_.crc;
    case 0x04C: return counters_.shorts;
    case 0x050: return counters_.type;
    case 0x054: return counters_.dest;
    case 0x058: return counters_.src;
  }

  // The coordinator's registers: reset state away from socket 0, unknown to the member reference there
  if (coord_unknown) *care = 0;
  return 0;
}

}  // namespace wk
