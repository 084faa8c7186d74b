// Reference of phase-aligned clock stretching
#include "phase_ref.h"

#include <algorithm>
#include <cmath>

namespace wk {

namespace {

constexpr uint64_t kTurn = uint64_t(1) << 32;
constexpr int kSites = kNumSites;

// Phase region offsets
constexpr uint16_t kCtrl = 0x000;
constexpr uint16_t kSiteEnable = 0x004;
constexpr uint16_t kLead = 0x008;
constexpr uint16_t kWidth = 0x00C;
constexpr uint16_t kLoop = 0x010;
constexpr uint16_t kRange = 0x014;
constexpr uint16_t kAmp = 0x018;
constexpr uint16_t kSettle = 0x01C;
constexpr uint16_t kLock = 0x020;
constexpr uint16_t kSiteBase = 0x100;
constexpr uint16_t kSiteStride = 16;

int64_t magnitude(int64_t value) { return value < 0 ? -value : value; }

uint32_t wrap(int64_t value) { return static_cast<uint32_t>(static_cast<uint64_t>(value) & 0xFFFFFFFFu); }

}  // namespace

PhaseRef::PhaseRef() { reset(); }

void PhaseRef::reset() {
  settings_ = Settings();
  trackers_.assign(kSites, Tracker());
  words_.assign(kSites * kNumBins, 0);
  slot_ = 0;
  products_.clear();
  predicted_ = 0;
  pending_gained_ = pending_lost_ = 0;
  gained_bin_.assign(kSites, 0);
  lost_bin_.assign(kSites, 0);
  event_.reset();
  lost_ = gained_ = 0;
}

int PhaseRef::cos_table(int index) {
  return static_cast<int>(std::lround(511.0 * std::cos(2.0 * M_PI * (index & 255) / 256.0)));
}

int PhaseRef::sin_table(int index) {
  return static_cast<int>(std::lround(511.0 * std::sin(2.0 * M_PI * (index & 255) / 256.0)));
}

uint32_t PhaseRef::reciprocal(int ratio) {
  if (ratio <= 0) return 0;
  return static_cast<uint32_t>(((uint64_t(1) << 24) + static_cast<uint64_t>(ratio) / 2) / static_cast<uint64_t>(ratio));
}

int PhaseRef::clz(uint32_t value) {
  if (value == 0) return 31;
  int count = 0;
  for (int bit = 31; bit >= 0 && !((value >> bit) & 1); --bit) ++count;
  return count;
}

int PhaseRef::msb(uint64_t value) {
  int top = 0;
  for (int bit = 0; bit < 64; ++bit)
    if ((value >> bit) & 1) top = bit;
  return top;
}

int64_t PhaseRef::floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  const int64_t divisor = int64_t(1) << shift;
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

bool PhaseRef::in_window(uint32_t phase, uint32_t width) {
  const uint32_t offset = wrap(static_cast<int64_t>(phase) - (int64_t(1) << 31) + int64_t(width) * (int64_t(1) << 23));
  return static_cast<uint64_t>(offset) < static_cast<uint64_t>(width) * (uint64_t(1) << 24);
}

void PhaseRef::clear_loop(Tracker& t) {
  t.cv = t.sv = t.mi = t.mq = t.i = t.q = t.m1 = t.q1 = 0;
  t.z2 = false;
  t.k2 = 0;
  t.q2 = t.e = t.p = 0;
  t.d = t.theta = 0;
  t.fx = 0;
}

void PhaseRef::edge(const Inputs& in) {
  const Settings& g = settings_;
  std::vector<Tracker> next = trackers_;
  uint32_t gained = 0;
  uint32_t lost = 0;

  // Product issued kMulLatency edges back lands at this edge
  std::optional<Issue> landing;
  if (static_cast<int>(products_.size()) == kMulLatency) {
    landing = products_.front();
    products_.pop_front();
  }

  for (int s = 0; s < kSites; ++s) {
    const Tracker& t = trackers_[s];
    Tracker& u = next[s];

    // Conditions of the cycle
    const bool act = g.enable && ((g.site_enable >> s) & 1) && !in.fault[s];
    bool site_flagged = false;
    int best = 0;
    for (int bin = 0; bin < kNumBins; ++bin) {
      const int e = s * kNumBins + bin;
      if (!in.flag[e]) continue;
      if (!site_flagged || in.average[e] > in.average[s * kNumBins + best]) best = bin;
      site_flagged = true;
    }
    const bool settled = t.n >= g.settle;
    const int64_t iv = t.iv();
    const int64_t qv = t.qv();
    const uint32_t f = t.freq();
    const bool clear_of_edges = t.lo < static_cast<int64_t>(f) && static_cast<int64_t>(f) < t.hi;
    const bool good = iv > 0 && 8 * magnitude(qv) < iv && iv >= static_cast<int64_t>(g.amp) && clear_of_edges;
    const bool bad = iv <= 0 || 4 * magnitude(qv) >= iv || 2 * iv < static_cast<int64_t>(g.amp);
    const int lps = std::min(t.k + g.lp_offset, 31);
    const int kps = std::min(t.k + g.kp_offset, 31);
    const int kis = std::min(2 * t.k + g.ki_offset, 39);
    const int count_scale = std::min(std::max(t.k - 6, 0), 8);
    const uint64_t lock_cycles = static_cast<uint64_t>(g.lock_count) << count_scale;
    const uint64_t unlock_cycles = static_cast<uint64_t>(g.unlock_count) << count_scale;

    // Next lock bit and its count
    bool lk_next = t.lk;
    if (!act || t.st != kTrack) {
      lk_next = false;
    } else if (!t.lk) {
      if (good && uint64_t(t.c) + 1 >= lock_cycles) lk_next = true;
    } else {
      if (bad && uint64_t(t.c) + 1 >= unlock_cycles) lk_next = false;
    }
    if (lk_next != t.lk || t.st != kTrack) {
      u.c = 0;
    } else if (!t.lk) {
      u.c = good ? std::min(t.c + 1, kCountMax) : 0;
    } else {
      u.c = bad ? std::min(t.c + 1, kCountMax) : (t.c > 0 ? t.c - 1 : 0);
    }
    u.lk = lk_next;
    if (!t.lk && lk_next) gained |= 1u << s;
    if (t.lk && !lk_next) lost |= 1u << s;

    // Multiplier slot: the range, then the seed, or else the lead
    if (slot_ == s) {
      Issue issue;
      issue.site = s;
      issue.epoch = t.epoch;
      if (t.st == kSeed && t.si == 0) {
        issue.kind = kRangeProduct;
        issue.value = (static_cast<uint64_t>(g.range) * reciprocal(t.sr)) >> t.sn;
        u.si = 1;
      } else if (t.st == kSeed && t.si == 1) {
        issue.kind = kSeedProduct;
        issue.value = (static_cast<uint64_t>(t.sw) * reciprocal(t.sr)) >> 16;
        u.si = 2;
      } else {
        issue.value = (static_cast<uint64_t>(kDelay + g.lead) * f) & 0xFFFFFFFFu;
      }
      products_.push_back(issue);
    }

    // Start, run and stop
    bool load = false;
    if (!act) {
      u.st = kIdle;
    } else if (t.st == kIdle) {
      if (site_flagged && settled) load = true;
    } else if (!(lk_next || in.flag[s * kNumBins + t.j])) {
      if (site_flagged) {
        load = true;
      } else {
        u.st = kIdle;
      }
    }
    if (load) {
      u.j = best;
      u.sw = words_[s * kNumBins + best];
      u.sr = in.ratio;
      u.sn = in.block_log;
      u.st = kSeed;
      u.si = 0;
    }
    if (load || (t.st != kIdle && u.st == kIdle)) u.epoch = t.epoch + 1;

    // DC blocker, its shift growing with the base
    u.ds = std::min(g.dc_shift + count_scale, 15);
    const int64_t x = in.sample[s];
    if (!act) {
      u.xp = x;
      u.y = 0;
      u.b = 0;
      u.n = 0;
    } else {
      u.y = t.y + 256 * (x - t.xp) - floor_shift(t.y, t.ds);
      u.xp = x;
      u.b = std::clamp<int64_t>(floor_shift(t.y, 8), -2048, 2047);
      u.n = std::min(t.n + 1, kSettleMax);
    }

    // Seed and lead products of this edge
    bool seeded = false;
    if (landing && landing->site == s) {
      if (landing->kind == kLeadProduct) {
        u.ld = static_cast<uint32_t>(landing->value);
      } else if (landing->epoch == u.epoch && u.st == kSeed && landing->kind == kRangeProduct) {
        u.g = static_cast<uint32_t>(landing->value);
      } else if (landing->epoch == u.epoch && u.st == kSeed && landing->kind == kSeedProduct) {
        seeded = true;
        u.f0 = static_cast<uint32_t>(landing->value);
        u.k = clz(u.f0);
        u.lo = std::max<int64_t>(static_cast<int64_t>(u.f0) - t.g, 0);
        u.hi = std::min<int64_t>(static_cast<int64_t>(u.f0) + t.g, static_cast<int64_t>(kTurn - 1));
        u.st = kTrack;
      }
    }

    // Loop stages, or the cleared loop
    if (seeded) {
      clear_loop(u);
      u.fx = static_cast<uint64_t>(u.f0) << 8;
    } else if (u.st != kTrack) {
      clear_loop(u);
    } else if (t.st == kTrack) {
      const int index = static_cast<int>(t.theta >> 24);
      u.cv = cos_table(index);
      u.sv = sin_table(index);
      u.mi = t.b * t.cv;
      u.mq = t.b * t.sv;
      u.i = t.i + floor_shift(1024 * t.mi - t.i, lps);
      u.q = t.q + floor_shift(1024 * t.mq - t.q, lps);
      u.m1 = std::max(magnitude(t.i), magnitude(t.q));
      u.q1 = -t.q;
      u.z2 = t.m1 == 0;
      u.k2 = t.m1 == 0 ? 0 : msb(static_cast<uint64_t>(t.m1));
      u.q2 = t.q1;
      u.e = t.z2 ? 0 : floor_shift(t.q2 * 16384, t.k2);
      u.p = floor_shift(t.e * 262144, kps);
      const int64_t stepped = static_cast<int64_t>(t.fx) + floor_shift(t.e * (int64_t(1) << 26), kis);
      u.fx = static_cast<uint64_t>(std::min(std::max(stepped, t.lo * 256), t.hi * 256 + 255));
      u.d = wrap(static_cast<int64_t>(f) + t.p);
      u.theta = wrap(static_cast<int64_t>(t.theta) + t.d);
    }

    // Request from the predicted phase
    u.rq = lk_next && iv >= static_cast<int64_t>(g.amp) && in_window(wrap(int64_t(t.theta) + t.ld), g.width);
  }

  // Predicted request of each domain
  uint8_t predicted = 0;
  for (int s = 0; s < kSites; ++s)
    if (trackers_[s].rq) predicted |= in.mask[s];

  // Lock events: load the lowest pending site, then add this edge's events
  event_.reset();
  if (in.event_ready && (pending_gained_ | pending_lost_)) {
    for (int s = 0; s < kSites; ++s) {
      const uint32_t bit = 1u << s;
      if (pending_gained_ & bit) {
        event_ = Event{s, static_cast<uint16_t>(gained_bin_[s] | 0x100)};
        pending_gained_ &= ~bit;
        break;
      }
      if (pending_lost_ & bit) {
        event_ = Event{s, static_cast<uint16_t>(lost_bin_[s])};
        pending_lost_ &= ~bit;
        break;
      }
    }
  }
  for (int s = 0; s < kSites; ++s) {
    if ((gained >> s) & 1) gained_bin_[s] = static_cast<uint8_t>(trackers_[s].j);
    if ((lost >> s) & 1) lost_bin_[s] = static_cast<uint8_t>(trackers_[s].j);
  }
  pending_gained_ |= gained;
  pending_lost_ |= lost;

  // Bin words carried by the results of this cycle
  if (in.res_valid && in.res_bin >= 0 && in.res_bin < kNumBins)
    for (int s = 0; s < kSites; ++s) words_[s * kNumBins + in.res_bin] = in.res_word[s] & 0xFFFFFF;

  trackers_ = std::move(next);
  predicted_ = predicted;
  gained_ = gained;
  lost_ = lost;
  slot_ = slot_ + 1 == kSites ? 0 : slot_ + 1;
}

bool PhaseRef::mapped(uint16_t offset) const {
  if (offset <= kLock) return (offset & 3) == 0;
  if (offset < kSiteBase) return false;
  const int site = (offset - kSiteBase) / kSiteStride;
  const int field = (offset - kSiteBase) % kSiteStride;
  return site < kSites && field < 12 && (field & 3) == 0;
}

bool PhaseRef::write_legal(uint16_t offset) const {
  if (!mapped(offset) || offset >= kSiteBase) return false;
  if (offset >= kLoop && settings_.enable) return false;
  return true;
}

void PhaseRef::write(uint16_t offset, uint32_t data) {
  Settings& g = settings_;
  const uint32_t sites = kSites >= 32 ? 0xFFFFFFFFu : (1u << kSites) - 1;
  switch (offset) {
    case kCtrl: g.enable = data & 1; break;
    case kSiteEnable: g.site_enable = data & 0xFFFF & sites; break;
    case kLead: g.lead = data & 0xFF; break;
    case kWidth: g.width = data & 0xFF; break;
    case kLoop:
      g.dc_shift = data & 0xF;
      g.lp_offset = (data >> 8) & 0x1F;
      g.kp_offset = (data >> 16) & 0x1F;
      g.ki_offset = (data >> 24) & 0x1F;
      break;
    case kRange: g.range = data & 0xFFFF; break;
    case kAmp: g.amp = data & 0xFFFF; break;
    case kSettle: g.settle = data & 0xFFFF; break;
    case kLock:
      g.lock_count = data & 0xFFFF;
      g.unlock_count = (data >> 16) & 0xFFFF;
      break;
  }
}

uint32_t PhaseRef::read(uint16_t offset) const {
  const Settings& g = settings_;
  switch (offset) {
    case kCtrl: return g.enable ? 1u : 0u;
    case kSiteEnable: return g.site_enable;
    case kLead: return g.lead;
    case kWidth: return g.width;
    case kLoop:
      return static_cast<uint32_t>(g.dc_shift) | (static_cast<uint32_t>(g.lp_offset) << 8) |
             (static_cast<uint32_t>(g.kp_offset) << 16) | (static_cast<uint32_t>(g.ki_offset) << 24);
    case kRange: return g.range;
    case kAmp: return g.amp;
    case kSettle: return g.settle;
    case kLock: return g.lock_count | (g.unlock_count << 16);
  }
  if (!mapped(offset) || offset < kSiteBase) return 0;
  const Tracker& t = trackers_[(offset - kSiteBase) / kSiteStride];
  switch ((offset - kSiteBase) % kSiteStride) {
    case 0x0:
      return (t.st != kIdle ? 1u : 0u) | (t.lk ? 2u : 0u) | (t.n >= g.settle ? 4u : 0u) | (t.st == kSeed ? 8u : 0u) |
             (static_cast<uint32_t>(t.j & 0xF) << 8);
    case 0x4: return t.freq();
    case 0x8: return wrap(t.iv());
  }
  return 0;
}

}  // namespace wk
