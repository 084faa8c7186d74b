// Sharing coordinator reference
#include "share_coord_ref.h"

#include <algorithm>
#include <cstdio>

namespace wk {

namespace {

constexpr uint64_t kPeriod = 4000;
constexpr uint64_t kStartQuiet = (63 + 3) * kPeriod;
constexpr int kAckLimit = 8;
// An answer of socket 0's member comes one edge after the pass that follows its grant; the pass's length is
// not the coordinator's, so the reference takes the answer at the latest this long after the pass starts
constexpr uint64_t kAnswerWindow = 1500;
// Cycles by which an arbitrated operation (reclaim, retry) may wait behind others
constexpr uint64_t kOpSlack = 24;
// Edges by which a sent edge, and so a timer, may differ (a frame sent at a loopback delivery)
constexpr uint64_t kEdgeSlack = 2;

std::string grant_text(const LinkFrame& f) {
  char text[120];
  std::snprintf(text, sizeof text, "grant to %u: value %u, F %u, T %u, seq %u", f.dst, f.value, f.floor_value,
                f.timeout, f.seq);
  return text;
}

// Report of socket 0's member as it stands after the edge, with the given H
LinkFrame member_report(const ShareCoordRef::Edge& in, uint32_t hold) {
  LinkFrame f;
  f.type = kFrameReport;
  f.hold = hold;
  f.demand = in.member_demand;
  f.floor_value = in.member_floor;
  f.weight = in.member_weight;
  f.ack = in.member_ack;
  f.seq = in.member_seq;
  return f;
}

}  // namespace

void ShareCoordRef::note(uint64_t time, const std::string& text) {
  ++errors_;
  if (messages_.size() < 40) messages_.push_back("coordinator at " + std::to_string(time) + ": " + text);
}

std::vector<std::string> ShareCoordRef::take_messages() {
  std::vector<std::string> out;
  out.swap(messages_);
  return out;
}

uint64_t ShareCoordRef::sum() const {
  uint64_t total = 0;
  for (int s = 0; s < count_; ++s) total += table_[static_cast<size_t>(s)].committed;
  return total;
}

void ShareCoordRef::reset() {
  table_ = {};
  running_ = false;
  quiet_running_ = false;
  held_p_ = 0;
  strobes_ = 0;
  plan_.clear();
  plan_next_ = 0;
  rx_beats_.clear();
  rx_open_ = false;
  judged_.reset();
  loop_report_due_ = false;
  owed_ = owed_kept_ = false;
  tx_beats_.clear();
  tx_socket_ = -1;
  left_seen_ = reclaimed_seen_ = mismatch_seen_ = 0;
}

void ShareCoordRef::start(const Edge& in) {
  count_ = in.count;
  floor_ = in.floor_value;
  platform_ = in.platform;
  table_ = {};
  for (int s = 0; s < count_; ++s) table_[static_cast<size_t>(s)].committed = floor_;
  running_ = true;
  start_time_ = in.time;
  quiet_running_ = true;
  reclaim_next_ = 0;
  held_p_ = platform_;
  strobes_ = 0;
  epochs_ = 0;
  plan_.clear();
  plan_next_ = 0;
  last_targets_.assign(static_cast<size_t>(count_), 0);
  rx_beats_.clear();
  rx_open_ = false;
  judged_.reset();
  loop_report_due_ = false;
  owed_ = owed_kept_ = false;
}

// Report handling of the rules: answers, C in and out of contact, the floor mismatch
void ShareCoordRef::take_report(int s, const LinkFrame& f, const Edge& in) {
  Entry& e = table_[static_cast<size_t>(s)];
  ++reports_taken;
  if (trace)
    std::printf("  coord %llu: report of %d, H %u D %u F %u ack %d seq %u, newest %u, C %u\n",
                static_cast<unsigned long long>(in.time), s, f.hold, f.demand, f.floor_value, f.ack ? 1 : 0, f.seq,
                e.newest, e.committed);
  const bool answers = e.issued && f.ack && f.seq == e.newest;
  const uint32_t base = std::max({floor_, f.floor_value, f.hold});
  if (e.state == kOut) {
    if (answers && !e.first_after_reclaim) {
      e.state = kContact;
      e.unanswered = 0;
      e.oldest_known = e.oldest_wait = false;
    }
  } else if (answers) {
    e.committed = base;
    e.pending_valid = false;
    e.pending = 0;
    e.unanswered = 0;
    e.oldest_known = e.oldest_wait = false;
  } else {
    e.committed = std::max(base, e.pending_valid ? e.pending : 0u);
  }
  e.first_after_reclaim = false;
  if (f.floor_value != floor_) {
    if (!e.mismatch) mismatch_ |= 1u << s;
    e.mismatch = true;
  } else {
    e.mismatch = false;
  }
  e.report = f;
  e.seen = true;
}

// Receive port of socket 0 with the drop rules; a frame judged in one cycle is taken at the next edge
void ShareCoordRef::receive(const PortSample& s, const Edge& in) {
  if (judged_) {
    LinkFrame f;
    const bool ok = LinkFrame::decode(*judged_, &f) && f.type == kFrameReport && f.dst == 0 && f.src != 0 &&
                    f.src < count_;
    judged_.reset();
    if (ok) take_report(f.src, f, in);
  }
  if (!s.link_rx_valid) return;
  if (s.link_rx_sof) {
    rx_beats_.assign(1, s.link_rx_data);
    rx_open_ = true;
  } else if (rx_open_) {
    rx_beats_.push_back(s.link_rx_data);
  }
  if (rx_open_ && rx_beats_.size() == kFrameBeats) {
    FrameBeats beats{};
    std::copy(rx_beats_.begin(), rx_beats_.end(), beats.begin());
    judged_ = beats;
    rx_beats_.clear();
    rx_open_ = false;
  }
}

// A grant counts as sent at this edge: the coordinator's sent edges and the quiet time
void ShareCoordRef::sent(int s, uint64_t time) {
  Entry& e = table_[static_cast<size_t>(s)];
  e.sent_any = true;
  e.last_sent = time;
  if (e.newest_wait) {
    e.newest_wait = false;
    e.newest_known = true;
    e.newest_sent = time;
  }
  if (e.oldest_wait) {
    e.oldest_wait = false;
    e.oldest_known = true;
    e.oldest_sent = time;
  }
}

// Grant frames at socket 0's transmit port, each against the grant its slot held when the frame started
void ShareCoordRef::transmit(const PortSample& s, const Edge& in) {
  if (!s.link_tx_valid) return;
  if (s.link_tx_sof && tx_beats_.empty() && tx_socket_ < 0) {
    const int dst = (s.link_tx_data >> 4) & 0xF;
    tx_socket_ = dst;
    if (dst >= count_ || dst == 0) {
      note(in.time, "a frame started toward socket " + std::to_string(dst));
    } else {
      Entry& e = table_[static_cast<size_t>(dst)];
      if (!e.slot) note(in.time, "a frame started toward socket " + std::to_string(dst) + " with no grant waiting");
      e.on_wire = e.slot;
      e.slot.reset();
    }
  }
  if (!s.link_tx_ready) return;
  tx_beats_.push_back(s.link_tx_data);
  if (tx_beats_.size() < kFrameBeats) return;

  FrameBeats beats{};
  std::copy(tx_beats_.begin(), tx_beats_.end(), beats.begin());
  tx_beats_.clear();
  const int dst = tx_socket_;
  tx_socket_ = -1;
  ++frames_checked;
  LinkFrame f;
  if (!LinkFrame::decode(beats, &f)) {
    note(in.time, "a grant frame was sent with a bad CRC");
    return;
  }
  if (dst <= 0 || dst >= count_) return;
  Entry& e = table_[static_cast<size_t>(dst)];
  if (e.on_wire) {
    const LinkFrame& g = *e.on_wire;
    if (f.type != kFrameGrant || f.src != 0 || f.dst != g.dst || f.value != g.value || f.floor_value != g.floor_value ||
        f.timeout != g.timeout || f.seq != g.seq)
      note(in.time, "frame sent " + f.text() + ", the waiting " + grant_text(g));
    e.on_wire.reset();
  }
  sent(dst, in.time);
  if (e.state == kQuiet) e.quiet_end = in.time + (static_cast<uint64_t>(f.timeout) + 3) * kPeriod;
}

void ShareCoordRef::leave(int s, uint64_t time) {
  Entry& e = table_[static_cast<size_t>(s)];
  e.state = kQuiet;
  e.slot.reset();
  e.held = false;
  left_ |= 1u << s;
  ++losses;
  const uint64_t from = e.sent_any ? e.last_sent : time;
  e.quiet_end = from + (static_cast<uint64_t>(timeout_) + 3) * kPeriod;
}

void ShareCoordRef::reclaim(int s) {
  Entry& e = table_[static_cast<size_t>(s)];
  e.committed = std::max(floor_, e.seen ? e.report.floor_value : floor_);
  e.pending_valid = false;
  e.pending = 0;
  e.unanswered = 0;
  e.state = kOut;
  e.newest = static_cast<uint8_t>((e.newest + 1) & 0xF);
  e.first_after_reclaim = true;
  e.newest_wait = e.newest_known = e.oldest_wait = e.oldest_known = false;
  e.held = false;
  reclaimed_ |= 1u << s;
  ++reclaims;
}

// Epoch: copy of the table, the fill, and the issue plan of the rules
void ShareCoordRef::epoch(const Edge& in) {
  ShareFillInput fill;
  fill.platform = in.platform;
  fill.floor_value = floor_;
  for (int s = 0; s < count_; ++s) {
    const Entry& e = table_[static_cast<size_t>(s)];
    fill.contact.push_back(e.state == kContact);
    fill.committed.push_back(e.committed);
    fill.demand.push_back(e.report.demand);
    fill.weight.push_back(e.report.weight);
  }
  last_targets_ = share_fill(fill);
  ++epochs_;
  ++epochs_checked;
  epoch_edge_ = in.time;
  plan_.clear();
  plan_next_ = 0;
  if (trace) {
    std::printf("  coord %llu: epoch %llu, P %llu, sum %llu\n", static_cast<unsigned long long>(in.time),
                static_cast<unsigned long long>(epochs_), static_cast<unsigned long long>(in.platform),
                static_cast<unsigned long long>(sum()));
    for (int s = 0; s < count_; ++s) {
      const Entry& e = table_[static_cast<size_t>(s)];
      std::printf("    socket %d: state %u C %u target %u pending %u/%d unanswered %u held %d seq %u D %u H %u\n", s,
                  e.state, e.committed, last_targets_[static_cast<size_t>(s)], e.pending, e.pending_valid ? 1 : 0,
                  e.unanswered, e.held ? 1 : 0, e.newest, e.report.demand, e.report.hold);
    }
  }
  for (int s = 0; s < count_; ++s) {
    Entry& e = table_[static_cast<size_t>(s)];
    if (e.state == kContact || e.state == kOut) plan_.push_back({s, e.state, false});
  }
  registered_ = false;
}

// Targets of the epoch registered: they replace the last ones and the held bits clear
void ShareCoordRef::register_targets() {
  if (registered_) return;
  registered_ = true;
  for (int s = 0; s < count_; ++s) {
    Entry& e = table_[static_cast<size_t>(s)];
    e.target = last_targets_[static_cast<size_t>(s)];
    e.held = false;
  }
}

uint32_t ShareCoordRef::raise_value(int s, const Edge& in) {
  Entry& e = table_[static_cast<size_t>(s)];
  if (e.target <= e.committed) {
    e.held = false;
    return e.target;
  }
  const uint64_t total = sum();
  const uint64_t room = in.platform > total ? in.platform - total : 0;
  e.committed += static_cast<uint32_t>(std::min<uint64_t>(e.target - e.committed, room));
  e.held = e.committed < e.target;
  return e.committed;
}

LinkFrame ShareCoordRef::count_grant(int s, uint32_t value, bool probe, const Edge& in) {
  Entry& e = table_[static_cast<size_t>(s)];
  LinkFrame g;
  g.type = kFrameGrant;
  g.dst = static_cast<uint8_t>(s);
  g.value = value;
  g.floor_value = floor_;
  g.timeout = static_cast<uint8_t>(in.timeout);
  e.issued = true;
  if (probe) {
    g.seq = e.newest;
  } else {
    e.newest = static_cast<uint8_t>((e.newest + 1) & 0xF);
    g.seq = e.newest;
    e.newest_value = value;
    e.pending = e.pending_valid ? std::max(e.pending, value) : value;
    e.pending_valid = true;
    if (e.unanswered == 0) e.oldest_wait = true;
    e.unanswered = static_cast<uint8_t>(std::min(15, e.unanswered + 1));
    e.newest_wait = true;
    e.newest_known = false;
  }
  return g;
}

void ShareCoordRef::issue(int s, uint32_t value, bool probe, const Edge& in) {
  Entry& e = table_[static_cast<size_t>(s)];
  const LinkFrame g = count_grant(s, value, probe, in);

  // Compare the design's issue with the grant of the rules
  const LinkFrame& d = in.issued;
  if (trace)
    std::printf("  coord %llu: %s%s, C %u, sum %llu\n", static_cast<unsigned long long>(in.time), probe ? "probe " : "",
                grant_text(d).c_str(), e.committed, static_cast<unsigned long long>(sum()));
  if (d.value != g.value || d.floor_value != g.floor_value || d.timeout != g.timeout || d.seq != g.seq)
    note(in.time, "issued " + grant_text(d) + ", the rules give " + grant_text(g));

  if (!probe && e.unanswered >= kAckLimit && e.state == kContact) {
    leave(s, in.time);
    return;
  }
  if (s == 0) {
    e.loop = g;
  } else {
    e.slot = g;
  }
}

// The eighth unanswered grant is counted and never sent, and its socket leaves at the same edge
void ShareCoordRef::eighth(int s, uint32_t value, const Edge& in) {
  const LinkFrame g = count_grant(s, value, false, in);
  if (trace)
    std::printf("  coord %llu: eighth unanswered %s counted, not sent\n", static_cast<unsigned long long>(in.time),
                grant_text(g).c_str());
  leave(s, in.time);
}

// Grants of the rules to a socket with seven unanswered, by its retry timer or by its turn in the epoch's issue.
// No issue shows at the port for them, so the design's leave pulse gives the edge when it falls within the slack
// allowed for a retry, or within the 1,000 cycles of the epoch's targets and the arbitration after them.
void ShareCoordRef::eighth_due(const Edge& in) {
  for (int k = 0; k < count_; ++k) {
    Entry& e = table_[static_cast<size_t>(k)];
    if (e.state != kContact || e.unanswered != kAckLimit - 1) continue;
    const bool seen = left_seen_ & (1u << k);
    const uint64_t retry_at = e.newest_sent + static_cast<uint64_t>(in.retry) * kPeriod;
    const bool retry_open = e.newest_known && in.time + kEdgeSlack >= retry_at;
    const bool retry_late = e.newest_known && in.time > retry_at + kOpSlack + 1000;
    const bool planned = next_planned(in) == k;
    const uint64_t turn_end = epoch_edge_ + 1000 + kOpSlack + static_cast<uint64_t>(count_);
    const bool planned_late = planned && in.time > turn_end;
    const auto by_turn = [&]() {
      register_targets();
      plan_[plan_next_].done = true;
      eighth(k, raise_value(k, in), in);
    };
    const auto by_retry = [&]() {
      ++retries;
      eighth(k, e.newest_value, in);
    };

    // Take the epoch's turn once the targets are in, and a retry before them
    if (seen && planned && (registered_ || !retry_open) && !planned_late) {
      by_turn();
      continue;
    }
    if (seen && retry_open && !retry_late) {
      by_retry();
      continue;
    }

    // Socket 0's answer is taken by the end of its window, so a missing leave is judged only after that
    if (k == 0 && owed_) continue;
    if (planned_late) {
      note(in.time, "socket " + std::to_string(k) + " did not leave contact at its eighth unanswered grant, due by "
                        "its turn in the epoch's issue by " + std::to_string(turn_end));
      by_turn();
    } else if (retry_late) {
      note(in.time, "socket " + std::to_string(k) + " did not leave contact at its eighth unanswered grant, the "
                        "retry of seq " + std::to_string(e.newest) + " due at " + std::to_string(retry_at));
      by_retry();
    }
  }
}

// Socket whose epoch operation comes next, or -1; leaves plan_next_ at its entry
int ShareCoordRef::next_planned(const Edge& in) {
  (void)in;
  for (int pass = 0; pass < 2; ++pass) {
    for (size_t k = 0; k < plan_.size(); ++k) {
      Planned& p = plan_[k];
      if (p.done) continue;
      const Entry& e = table_[static_cast<size_t>(p.socket)];
      if (e.state != p.state) {
        p.done = true;
        continue;
      }
      const uint32_t target = last_targets_[static_cast<size_t>(p.socket)];
      if (pass == 0 && p.state == kContact && target > e.committed) continue;
      plan_next_ = k;
      return p.socket;
    }
  }
  return -1;
}

// An issue seen at the coordinator's port: which operation of the rules it is, and its fields
void ShareCoordRef::check_issue(const Edge& in) {
  ++issues_checked;
  const int s = in.issued.dst;
  if (s >= count_) {
    note(in.time, "issued " + grant_text(in.issued) + " beyond the socket count");
    return;
  }
  if (quiet_running_) {
    note(in.time, "issued " + grant_text(in.issued) + " during the start quiet time");
    return;
  }
  Entry& e = table_[static_cast<size_t>(s)];

  // The epoch's plan: decreases, keep-alives and probes in socket order, then the raises, each socket judged
  // against its C when its turn comes, and skipped once it left the state it had in the copy
  const int next = next_planned(in);
  if (next == s) {
    register_targets();
    Planned& p = plan_[plan_next_];
    p.done = true;
    if (p.state == kOut) {
      ++probes;
      issue(s, floor_, true, in);
    } else {
      issue(s, raise_value(s, in), false, in);
    }
    return;
  }

  // A retry of the newest grant, or a held increase
  const bool retry_due = e.state == kContact && e.unanswered > 0 && e.newest_known &&
                         in.time + kEdgeSlack >= e.newest_sent + static_cast<uint64_t>(in.retry) * kPeriod;
  if (retry_due) {
    ++retries;
    // A retry to socket 0 inside the pass that owes its answer comes before that answer, which then names it
    owed_kept_ = s == 0 && owed_ && in.time >= owed_from_;
    issue(s, e.newest_value, false, in);
    return;
  }
  if (owed_ && in.time >= owed_from_) {
    // Socket 0's answer came first and freed the budget this issue uses
    take_report(0, member_report(in, in.member_share), in);
    owed_ = owed_kept_ = false;
  }
  if (e.state == kContact && e.held && e.unanswered == 0 && in.platform > sum()) {
    ++held_issues;
    issue(s, raise_value(s, in), false, in);
    return;
  }
  note(in.time, "issued " + grant_text(in.issued) + ", which no rule issues now (state " +
                    std::to_string(e.state) + ", unanswered " + std::to_string(e.unanswered) + ", held " +
                    std::to_string(e.held) + ")");
  issue(s, in.issued.value, in.issued.seq == e.newest && e.state == kOut, in);
}

void ShareCoordRef::edge(const PortSample& s, const Edge& in) {
  if (!s.rst_n) {
    reset();
    return;
  }
  if (in.start) {
    start(in);
    left_seen_ = in.left_next;
    reclaimed_seen_ = in.reclaimed_next;
    mismatch_seen_ = in.mismatch_next;
    return;
  }
  if (!running_) return;
  if (!in.running) {
    running_ = false;
    return;
  }
  platform_ = in.platform;
  timeout_ = in.timeout;
  left_ = reclaimed_ = mismatch_ = 0;

  // Reports: the port's first, then socket 0's member
  const bool port_report = judged_.has_value();
  receive(s, in);
  const bool port_taken = port_report;
  if (loop_report_due_ && !port_taken) {
    loop_report_due_ = false;
    take_report(0, member_report(in, in.member_hold), in);
  }
  if (owed_ && in.time >= owed_from_ + kAnswerWindow) {
    take_report(0, member_report(in, in.member_share), in);
    owed_ = owed_kept_ = false;
  }

  // Loss of contact at the loss time
  for (int k = 0; k < count_; ++k) {
    Entry& e = table_[static_cast<size_t>(k)];
    if (e.state != kContact || e.unanswered == 0 || !e.oldest_known) continue;
    const uint64_t due = e.oldest_sent + static_cast<uint64_t>(in.loss) * kPeriod;
    if ((left_seen_ & (1u << k)) && in.time + kEdgeSlack >= due) {
      leave(k, in.time);
    } else if (in.time >= due + kEdgeSlack) {
      note(in.time, "socket " + std::to_string(k) + " did not leave contact at its loss time " + std::to_string(due));
      leave(k, in.time);
    }
  }

  // Sent edges: frames at the port and the loopback's grant of the edge before
  transmit(s, in);
  Entry& own = table_[0];
  if (own.loop) {
    own.loop.reset();
    sent(0, in.time);
    if (own.state == kQuiet) own.quiet_end = in.time + (static_cast<uint64_t>(in.timeout) + 3) * kPeriod;
    owed_ = true;
    if (!owed_kept_) owed_from_ = (in.time / kPeriod + 1) * kPeriod;
    owed_kept_ = false;
  }

  // Reclaims: at the start quiet time's end in socket order, and at each quiet time's end
  // A start edge at a reset ends the cycle before cycle 0, so the end may show one edge early here
  if (quiet_running_ && in.time + kEdgeSlack >= start_time_ + kStartQuiet) {
    if (reclaimed_seen_ & (1u << reclaim_next_)) {
      reclaim(reclaim_next_++);
      if (reclaim_next_ >= count_) quiet_running_ = false;
    } else if (in.time > start_time_ + kStartQuiet + kOpSlack + static_cast<uint64_t>(count_)) {
      note(in.time, "socket " + std::to_string(reclaim_next_) + " not reclaimed at the start quiet time's end");
      reclaim(reclaim_next_++);
      if (reclaim_next_ >= count_) quiet_running_ = false;
    }
  }
  for (int k = 0; k < count_ && !quiet_running_; ++k) {
    Entry& e = table_[static_cast<size_t>(k)];
    if (e.state != kQuiet) continue;
    const bool seen = reclaimed_seen_ & (1u << k);
    if (seen && in.time + kEdgeSlack < e.quiet_end) {
      note(in.time, "socket " + std::to_string(k) + " reclaimed before its quiet time ends at " +
                        std::to_string(e.quiet_end));
      reclaim(k);
    } else if (seen) {
      reclaim(k);
    } else if (in.time > e.quiet_end + kOpSlack) {
      note(in.time, "socket " + std::to_string(k) + " not reclaimed at its quiet time's end " +
                        std::to_string(e.quiet_end));
      reclaim(k);
    }
  }

  // Epoch strobe, and socket 0's epoch report
  if (in.time % kPeriod == kPeriod - 1) {
    ++strobes_;
    if (in.epoch && strobes_ % in.epoch == 0) {
      epoch(in);
      loop_report_due_ = true;
    }
  }

  // Issue at this edge, then the retries that are overdue; the targets are registered within 1,000 cycles
  if (in.issue) check_issue(in);
  if (!registered_ && in.time >= epoch_edge_ + 1000) register_targets();
  eighth_due(in);
  for (int k = 0; k < count_; ++k) {
    Entry& e = table_[static_cast<size_t>(k)];
    // Socket 0's answer is taken by the end of its window, so a missing retry is judged only after that
    if (k == 0 && owed_) continue;
    if (e.state == kContact && e.unanswered > 0 && e.newest_known &&
        in.time > e.newest_sent + static_cast<uint64_t>(in.retry) * kPeriod + kOpSlack + 1000) {
      note(in.time, "socket " + std::to_string(k) + ": no retry of seq " + std::to_string(e.newest) +
                        " within its retry time");
      e.newest_known = false;
    }
  }

  // Events against the coordinator's pulses
  for (int k = 0; k < count_; ++k) {
    const uint32_t bit = 1u << k;
    if ((left_seen_ & bit) && !(left_ & bit)) {
      note(in.time, "socket " + std::to_string(k) + " left contact, which the rules do not give now");
      if (table_[static_cast<size_t>(k)].state == kContact) leave(k, in.time);
    } else if ((left_ & bit) && !(left_seen_ & bit)) {
      note(in.time, "socket " + std::to_string(k) + " did not leave contact at its eighth unanswered grant");
    }
  }
  if (mismatch_ != mismatch_seen_)
    note(in.time, "floor mismatch events 0x" + std::to_string(mismatch_seen_) + ", the rules give 0x" +
                      std::to_string(mismatch_));

  // Held P and the table sum
  const uint64_t total = sum();
  if (total <= in.platform) held_p_ = in.platform;
  if (!quiet_running_ && total > held_p_)
    note(in.time, "sum of C " + std::to_string(total) + " above the held P " + std::to_string(held_p_));

  left_seen_ = in.left_next;
  reclaimed_seen_ = in.reclaimed_next;
  mismatch_seen_ = in.mismatch_next;
}

}  // namespace wk
