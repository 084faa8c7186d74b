// Sideband fabric between sockets
#include "fabric.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace wk {

Fabric::Fabric(int sockets, uint64_t seed)
    : sockets_(sockets),
      rng_(seed * 0x9E3779B97F4A7C15ull + 17),
      up_(static_cast<size_t>(sockets)),
      down_(static_cast<size_t>(sockets)),
      in_(static_cast<size_t>(sockets)),
      senders_(static_cast<size_t>(sockets)),
      receivers_(static_cast<size_t>(sockets)),
      ready_hold_(static_cast<size_t>(sockets)),
      last_due_(static_cast<size_t>(sockets), std::vector<uint64_t>(static_cast<size_t>(sockets))) {}

void Fabric::set_latency(int low, int high) {
  low = std::clamp(low, 0, kLatencyBound);
  high = std::clamp(high, low, kLatencyBound);
  for (int s = 0; s < sockets_; ++s) {
    up_[s].latency_min = down_[s].latency_min = low;
    up_[s].latency_max = down_[s].latency_max = high;
  }
}

void Fabric::set_loss(double loss) {
  for (int s = 0; s < sockets_; ++s) up_[s].loss = down_[s].loss = loss;
}

void Fabric::set_bit_error(double rate) {
  for (int s = 0; s < sockets_; ++s) up_[s].bit_error = down_[s].bit_error = rate;
}

void Fabric::cut(int socket, bool up_cut, bool down_cut) {
  up_[socket].cut = up_cut;
  down_[socket].cut = down_cut;
}

void Fabric::hold_ready(int socket, uint64_t cycles) { ready_hold_[socket] = std::max(ready_hold_[socket], cycles); }

// Member frames travel up, the coordinator's down; a frame between two members takes both
FabricPath& Fabric::path(int from, int to) { return to == 0 ? up_[from] : down_[to]; }

int Fabric::in_flight(int socket) const {
  const Receiver& r = receivers_[socket];
  return static_cast<int>(r.queue.size()) + (r.next < r.beats.size() ? 1 : 0);
}

// Flip one to three bits, so that the CRC always fails
void Fabric::corrupt(std::vector<uint16_t>& beats) {
  std::uniform_int_distribution<int> count(1, 3);
  std::uniform_int_distribution<int> bit(0, static_cast<int>(beats.size()) * 16 - 1);
  const int flips = count(rng_);
  std::vector<int> done;
  while (static_cast<int>(done.size()) < flips) {
    const int b = bit(rng_);
    if (std::find(done.begin(), done.end(), b) != done.end()) continue;
    done.push_back(b);
    beats[static_cast<size_t>(b / 16)] ^= static_cast<uint16_t>(1u << (b % 16));
  }
}

// Queue a frame, whole or cut short, toward the socket its header names
void Fabric::route(int from, std::vector<uint16_t> beats) {
  if (beats.empty()) return;
  Record record;
  record.cycle = cycle_;
  record.from = from;
  record.beats = static_cast<int>(beats.size());
  const int to = (beats[0] >> 4) & 0xF;
  record.to = to;
  if (beats.size() == kFrameBeats) {
    FrameBeats whole{};
    std::copy(beats.begin(), beats.end(), whole.begin());
    LinkFrame::decode(whole, &record.frame);
  }

  // A destination outside the platform has no path
  if (to >= sockets_ || to == from) {
    record.lost = true;
    if (keep_log) taken_log.push_back(record);
    return;
  }

  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<FabricPath*> legs;
  if (from != 0 && to != 0) {
    legs = {&up_[from], &down_[to]};
  } else {
    legs = {&path(from, to)};
  }
  int latency = 0;
  bool lost = false;
  bool corrupted = false;
  for (FabricPath* leg : legs) {
    ++leg->taken;
    std::uniform_int_distribution<int> draw(leg->latency_min, leg->latency_max);
    latency += draw(rng_);
    if (leg->cut || unit(rng_) < leg->loss) {
      lost = true;
      ++leg->lost;
      break;
    }
    const double p_frame = 1.0 - std::pow(1.0 - leg->bit_error, 16.0 * static_cast<double>(beats.size()));
    if (leg->bit_error > 0.0 && unit(rng_) < p_frame) {
      corrupted = true;
      ++leg->corrupted;
    }
  }
  record.lost = lost;
  record.corrupted = corrupted;
  if (keep_log) taken_log.push_back(record);
  if (lost) return;
  if (corrupted) corrupt(beats);

  // Frames between two sockets keep their order
  uint64_t due = cycle_ + static_cast<uint64_t>(std::min(latency, kLatencyBound));
  due = std::max(due, last_due_[from][to]);
  last_due_[from][to] = due;
  Flight flight;
  flight.due = due;
  flight.from = from;
  flight.beats = std::move(beats);
  std::deque<Flight>& queue = receivers_[to].queue;
  auto at = std::upper_bound(queue.begin(), queue.end(), due,
                             [](uint64_t value, const Flight& f) { return value < f.due; });
  queue.insert(at, std::move(flight));
}

void Fabric::edge(const std::vector<LinkOut>& out, const std::vector<bool>& rst_n) {
  // Transmit beats taken at this edge
  for (int s = 0; s < sockets_; ++s) {
    Sender& sender = senders_[s];
    const LinkOut& o = out[static_cast<size_t>(s)];
    if (!rst_n[static_cast<size_t>(s)]) {
      // A beat offered in the cycle that the first reset edge ends is taken as
      // any other, since valid falls only at that edge; then the reset cuts the
      // frame being sent, which its receiver sees short
      if (o.tx_valid && in_[s].tx_ready) {
        ++beats_taken_;
        if (o.tx_sof) {
          route(s, std::move(sender.beats));
          sender.beats.clear();
        }
        sender.beats.push_back(o.tx_data);
      }
      route(s, std::move(sender.beats));
      sender.beats.clear();
      sender.held = false;
      sender.last = LinkOut();
      continue;
    }
    if (sender.held && (!o.tx_valid || o.tx_sof != sender.last.tx_sof || o.tx_data != sender.last.tx_data)) {
      char text[160];
      std::snprintf(text, sizeof text, "cycle %llu: socket %d changed its transmit beat while ready was low",
                    static_cast<unsigned long long>(cycle_), s);
      if (faults.size() < 20) faults.push_back(text);
    }
    sender.held = o.tx_valid && !in_[s].tx_ready;
    sender.last = o;
    if (!o.tx_valid || !in_[s].tx_ready) continue;
    ++beats_taken_;
    if (o.tx_sof) {
      route(s, std::move(sender.beats));
      sender.beats.clear();
    }
    sender.beats.push_back(o.tx_data);
    if (sender.beats.size() == kFrameBeats) {
      route(s, std::move(sender.beats));
      sender.beats.clear();
    }
  }
  ++cycle_;

  // Receive beats of the next cycle, one frame at a time per receiver
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int s = 0; s < sockets_; ++s) {
    Receiver& r = receivers_[s];
    LinkIn& in = in_[s];
    in.rx_valid = false;
    in.rx_sof = false;
    in.rx_data = 0;
    if (r.next >= r.beats.size()) {
      if (r.gap > 0) {
        --r.gap;
      } else if (!r.queue.empty() && r.queue.front().due <= cycle_) {
        const int from = r.queue.front().from;
        r.beats = std::move(r.queue.front().beats);
        r.queue.pop_front();
        r.next = 0;
        r.gap = gap_between_;
        if (r.beats.size() == kFrameBeats) ++(from != 0 && s != 0 ? down_[s] : path(from, s)).delivered;
      }
    }
    if (r.next < r.beats.size()) {
      const bool gap = r.next > 0 && gap_inside_ > 0.0 && unit(rng_) < gap_inside_;
      if (!gap) {
        in.rx_valid = true;
        in.rx_sof = r.next == 0;
        in.rx_data = r.beats[r.next];
        ++r.next;
      }
    }

    // Transmit ready of the next cycle
    if (ready_hold_[s] > 0) {
      --ready_hold_[s];
      in.tx_ready = false;
    } else {
      in.tx_ready = !(ready_low_chance_ > 0.0 && unit(rng_) < ready_low_chance_);
    }
  }
}

std::string Fabric::summary() const {
  std::string text;
  char line[200];
  for (int s = 1; s < sockets_; ++s) {
    std::snprintf(line, sizeof line,
                  "socket %d up: taken %llu lost %llu corrupted %llu delivered %llu; down: taken %llu lost %llu "
                  "corrupted %llu delivered %llu\n",
                  s, static_cast<unsigned long long>(up_[s].taken), static_cast<unsigned long long>(up_[s].lost),
                  static_cast<unsigned long long>(up_[s].corrupted),
                  static_cast<unsigned long long>(up_[s].delivered),
                  static_cast<unsigned long long>(down_[s].taken), static_cast<unsigned long long>(down_[s].lost),
                  static_cast<unsigned long long>(down_[s].corrupted),
                  static_cast<unsigned long long>(down_[s].delivered));
    text += line;
  }
  return text;
}

}  // namespace wk
