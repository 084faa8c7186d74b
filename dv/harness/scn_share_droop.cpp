// Droop bound under sharing traffic
#include <algorithm>
#include <array>
#include <map>
#include <memory>
#include <random>

#include "scenario_util.h"
#include "sense_cal.h"
#include "share_corner_util.h"

namespace {

using namespace wk;

constexpr int kBoundEdges = 5;
constexpr int kGiveUpEdges = 3 * kBoundEdges;
constexpr int kBootVid = 150;

// What a crossing met on its own socket, from its sampling edge to the fifth edge
enum Tag : unsigned {
  kRxBeat = 1u << 0,
  kFrameJudged = 1u << 1,
  kTxBeat = 1u << 2,
  kTxHeld = 1u << 3,
  kGrantAtEdge = 1u << 4,
  kGrantInFlight = 1u << 5,
  kCoreGrantsInFlight = 1u << 6,
  kStartQuiet = 1u << 7,
  kProbe = 1u << 8,
};
constexpr int kTagCount = 9;

const char* tag_text(int bit) {
  static const char* names[kTagCount] = {
      "a beat received at the sampling edge",
      "a received frame judged at the sampling edge",
      "a beat sent at the sampling edge",
      "a beat held by back-pressure at the sampling edge",
      "a grant applied by the member at the sampling edge",
      "a grant applied by the member at a later edge of the five",
      "core grants registered at one of the five edges",
      "the coordinator's start quiet time",
      "a beat of a probe on the link at the sampling edge",
  };
  return names[bit];
}

struct Site {
  int home = 0;
  uint8_t mask = 1;
  uint16_t thresh[2] = {80, 160};
  uint16_t hyst[2] = {16, 16};
  int64_t trip[2] = {0, 0};
  int quiet = 0;
};

struct Crossing {
  int level = 0;
  uint8_t domains = 0;
  int64_t sampled = -1;
  int64_t latency = -1;
  bool measured = false;
  unsigned tags = 0;
};

// Sensor codes, crossings and their measurement at one socket
class SocketDroop {
 public:
  SocketDroop(Platform& platform, const ShareCoordRef& coord, int socket, double background)
      : p_(platform), coord_(coord), socket_(socket), ctx_(platform.socket(socket)), background_(background),
        rng_(platform.main().opt.seed * 977 + static_cast<uint64_t>(socket)), code_(kNumSites, 512) {
    ctx_.before_edge.push_back([this](PortSample& s) { before(s); });
    ctx_.after_edge.push_back([this](const PortSample& s) { after(s); });
  }

  // Program sites with random masks, thresholds and hysteresis against the boot VID's reference
  void program() {
    p_.write_ok(socket_, WK_PCU_DVFS_BOOT_VID, kBootVid);
    p_.write_ok(socket_, WK_PCU_DROOP_ESC_TIME, 0);
    p_.write_ok(socket_, WK_PCU_DROOP_HOLD_TIME, 0);
    const int64_t reference = 16 * kBootVid;
    sites_.assign(kNumSites, Site());
    for (int site = 0; site < kNumSites; ++site) {
      Site& c = sites_[site];
      c.home = static_cast<int>(rng_() % kNumDomains);
      c.mask = static_cast<uint8_t>(rng_() & 0xFF);
      c.mask |= static_cast<uint8_t>(1u << domain_of_core(static_cast<int>(rng_() % kNumCores)));
      c.thresh[0] = static_cast<uint16_t>(20 + rng_() % 200);
      c.thresh[1] = static_cast<uint16_t>(c.thresh[0] + 10 + rng_() % 200);
      c.hyst[0] = static_cast<uint16_t>(rng_() % 64);
      c.hyst[1] = static_cast<uint16_t>(rng_() % 64);
      for (int k = 0; k < 2; ++k) c.trip[k] = std::max<int64_t>(0, reference - c.thresh[k]);
      c.quiet = code_at_or_above(std::max(c.trip[0] + c.hyst[0], c.trip[1] + c.hyst[1]) + 8);
      code_[site] = static_cast<uint16_t>(c.quiet);

      p_.write_ok(socket_, WK_PCU_SITE_CAL(site),
                  (uint32_t(kCalOffset) & WK_PCU_SITE_CAL_OFFSET_MASK) | (kCalGain << WK_PCU_SITE_CAL_GAIN_SHIFT));
      p_.write_ok(socket_, WK_PCU_SITE_THRESH(site),
                  c.thresh[0] | (uint32_t(c.thresh[1]) << WK_PCU_SITE_THRESH2_SHIFT));
      p_.write_ok(socket_, WK_PCU_SITE_HYST(site), c.hyst[0] | (uint32_t(c.hyst[1]) << WK_PCU_SITE_HYST2_SHIFT));
      p_.write_ok(socket_, WK_PCU_SITE_MASK(site), c.mask);
      p_.write_ok(socket_, WK_PCU_SITE_CTRL(site),
                  WK_PCU_SITE_CTRL_ENABLE | (uint32_t(c.home) << WK_PCU_SITE_CTRL_HOME_SHIFT));
      ctx_.info("socket %d site %d: home %d, mask 0x%02x, trip points %lld and %lld, hysteresis %u and %u, quiet "
                "code %d",
                socket_, site, c.home, c.mask, static_cast<long long>(c.trip[0]), static_cast<long long>(c.trip[1]),
                c.hyst[0], c.hyst[1], c.quiet);
    }
  }

  // Check the nominal VID and trip points that the crossing codes assume
  void check_reference() {
    for (int site = 0; site < kNumSites; ++site) {
      const Site& c = sites_[site];
      const int nominal = ctx_.model.nominal_vid(c.home);
      p_.main().check(nominal == kBootVid, "socket %d: nominal VID of domain %d is %d, not the boot VID %d", socket_,
                      c.home, nominal, kBootVid);
      for (int k = 0; k < 2; ++k)
        p_.main().check(ctx_.model.site_trip(site, k) == c.trip[k],
                        "socket %d site %d: the reference model's trip point %d is %d, expected %lld", socket_, site,
                        k + 1, ctx_.model.site_trip(site, k), static_cast<long long>(c.trip[k]));
    }
  }

  void start() { running_ = true; }
  void stop() { running_ = false; }
  bool idle() const { return open_.empty() && phase_ == kReady; }

  // Cross in the next cycle of this socket, if no crossing is under way
  void cross_next(double probability) {
    if (running_ && phase_ == kReady && planned_ < 0 && chance(probability)) next_ = true;
  }
  void set_quiet_time(bool quiet) { quiet_time_ = quiet; }

  uint64_t crossings() const { return crossings_; }
  int64_t worst() const { return worst_; }
  uint64_t late() const { return late_; }
  const std::map<int64_t, uint64_t>& histogram() const { return histogram_; }
  const std::array<uint64_t, kTagCount>& tag_counts() const { return tag_counts_; }
  uint64_t grants_seen() const { return grants_seen_; }
  uint64_t pass_changes() const { return pass_changes_; }

 private:
  enum Phase { kReady, kLow, kSettle };

  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability; }

  // Drive a crossing at up to three sites, at level 1 between the trip points or level 2 below both
  void cross(PortSample& s) {
    const int count = 1 + static_cast<int>(rng_() % std::min(3, kNumSites));
    std::vector<int> order(kNumSites);
    for (int site = 0; site < kNumSites; ++site) order[site] = site;
    std::shuffle(order.begin(), order.end(), rng_);
    for (int k = 0; k < count; ++k) {
      const Site& c = sites_[order[k]];
      const int level = 1 + static_cast<int>(rng_() % 2);
      int code = code_below(c.trip[level - 1]) - static_cast<int>(rng_() % 4);
      if (level == 1) code = std::max(code, code_at_or_above(c.trip[1]));
      code_[order[k]] = static_cast<uint16_t>(std::max(code, 0));
      Crossing crossing;
      crossing.level = level;
      crossing.domains = c.mask;
      crossing.sampled = static_cast<int64_t>(s.cycle);
      open_.push_back(crossing);
    }
    phase_ = kLow;
    low_left_ = 1 + static_cast<int>(rng_() % 8);
  }

  // Tag what the sampling edge meets
  unsigned edge_tags(const PortSample& s) const {
    unsigned tags = 0;
    if (s.link_rx_valid) tags |= kRxBeat;
    if (judge_at_ == static_cast<int64_t>(s.cycle)) tags |= kFrameJudged;
    if (s.link_tx_valid) tags |= s.link_tx_ready ? kTxBeat : kTxHeld;
    if (quiet_time_) tags |= kStartQuiet;
    if (s.link_rx_valid && rx_probe_) tags |= kProbe;
    if (s.link_tx_valid && tx_probe_) tags |= kProbe;
    return tags;
  }

  // A grant to a socket that the coordinator holds out of contact is a probe
  bool probe(uint16_t header, int destination) const {
    return (header >> 12) == kFrameGrant && coord_.entry(destination).state == ShareCoordRef::kOut;
  }

  void track_frames(const PortSample& s) {
    // Count received beats, and mark the edge that judges the seventh
    if (s.link_rx_valid) {
      if (s.link_rx_sof) {
        rx_index_ = 0;
        rx_probe_ = probe(s.link_rx_data, socket_);
      } else if (rx_index_ >= 0) {
        ++rx_index_;
      }
      if (s.link_rx_sof && running_ && phase_ == kReady && planned_ < 0 && (rx_probe_ || chance(0.6))) {
        // Aim at the edge that takes the frame, or an edge up to four before it
        const int64_t early = chance(0.5) ? 0 : 1 + static_cast<int64_t>(rng_() % (kBoundEdges - 1));
        planned_ = static_cast<int64_t>(s.cycle) + kFrameBeats - early;
      } else if (s.link_rx_sof) {
        rx_target_ = static_cast<int>(rng_() % kFrameBeats);
      }
      if (rx_index_ == kFrameBeats - 1) judge_at_ = static_cast<int64_t>(s.cycle) + 1;
    }

    // Pick one beat of each sent frame to cross at, held or not
    if (s.link_tx_valid && s.link_tx_sof && tx_index_ < 0) {
      tx_index_ = 0;
      tx_target_ = static_cast<int>(rng_() % kFrameBeats);
      tx_fresh_ = true;
      tx_probe_ = probe(s.link_tx_data, (s.link_tx_data >> 4) & 0xF);
    }
  }

  void before(PortSample& s) {
    track_frames(s);

    // Start a crossing when one is due and the last has settled
    bool now = false;
    if (running_ && phase_ == kReady) {
      if (next_) now = true;
      if (planned_ == static_cast<int64_t>(s.cycle)) now = true;
      if (planned_ < 0) {
        if (s.link_rx_valid && rx_index_ >= 0 && rx_index_ == rx_target_) now = true;
        if (s.link_tx_valid && tx_fresh_ && tx_index_ == tx_target_) now = true;
        if (chance(background_)) now = true;
      }
    }
    if (planned_ >= 0 && planned_ <= static_cast<int64_t>(s.cycle)) planned_ = -1;
    if (rx_index_ >= 0 && rx_index_ == rx_target_) rx_target_ = -1;
    if (s.link_tx_valid && tx_index_ == tx_target_) tx_fresh_ = false;
    next_ = false;
    if (now) {
      const size_t first = open_.size();
      cross(s);
      const unsigned tags = edge_tags(s);
      for (size_t i = first; i < open_.size(); ++i) open_[i].tags |= tags;
    }

    // Hold the low codes for their cycles, then return every site to its quiet code
    if (phase_ == kLow && !now && --low_left_ <= 0) {
      for (int site = 0; site < kNumSites; ++site) code_[site] = static_cast<uint16_t>(sites_[site].quiet);
      phase_ = kSettle;
    }

    for (int site = 0; site < kNumSites; ++site) {
      s.sense_code[site] = code_[site];
      s.sense_valid[site] = true;
    }
  }

  bool reached(const PortSample& s, const Crossing& c) const {
    for (int core = 0; core < kNumCores; ++core)
      if (((c.domains >> domain_of_core(core)) & 1) && s.core_throttle[core] < c.level) return false;
    return true;
  }

  void after(const PortSample& s) {
    const int64_t cycle = static_cast<int64_t>(s.cycle);

    // Advance the transmit beat index once a beat is accepted
    if (s.link_tx_valid && s.link_tx_ready && tx_index_ >= 0) {
      if (++tx_index_ >= kFrameBeats) tx_index_ = -1;
      tx_fresh_ = tx_index_ >= 0;
    }

    // Note a grant taken by the member at this edge and core grants registered at the edge before
    const uint64_t taken = ctx_.model.share().grants_taken();
    const bool grant_here = taken != grants_before_;
    if (grant_here) ++grants_seen_;
    grants_before_ = taken;
    const bool pass_before = have_last_ && s.core_grant != last_grant_;
    if (pass_before) ++pass_changes_;
    last_grant_ = s.core_grant;
    have_last_ = true;

    // Learn where a pass lands after its strobe, and aim at the pass after each new share
    const uint32_t share = ctx_.model.share().share();
    if (share != last_share_) share_changed_ = true;
    last_share_ = share;
    if (pass_before && strobe_edge_ >= 0) {
      pass_offset_ = cycle - 1 - strobe_edge_;
      share_changed_ = false;
    }
    if (ctx_.mirror.strobe) {
      strobe_edge_ = cycle;
      if (pass_offset_ > 0 && running_ && phase_ == kReady && planned_ < 0 && (share_changed_ || chance(0.2))) {
        const int64_t early = chance(0.5) ? 0 : 1 + static_cast<int64_t>(rng_() % (kBoundEdges - 1));
        if (pass_offset_ - early > 0) planned_ = cycle + pass_offset_ - early;
      }
    }

    // Measure every open crossing, counting the sampling edge, and tag what it met
    for (size_t i = 0; i < open_.size();) {
      Crossing& c = open_[i];
      const int64_t edges = cycle - c.sampled;
      if (grant_here && edges == 0) c.tags |= kGrantAtEdge;
      if (grant_here && edges > 0 && edges < kBoundEdges) c.tags |= kGrantInFlight;
      if (pass_before && edges >= 1 && edges <= kBoundEdges) c.tags |= kCoreGrantsInFlight;
      if (!c.measured && edges > 0 && (reached(s, c) || edges > kGiveUpEdges)) {
        c.measured = true;
        c.latency = reached(s, c) ? edges : -1;
        if (c.latency < 0) ++late_;
        histogram_[c.latency] += 1;
        worst_ = std::max(worst_, edges);
        if (c.latency < 0 || c.latency > kBoundEdges)
          p_.main().check(false,
                          "socket %d: crossing sampled in its cycle %lld (level %d, domains 0x%02x) %s %lld edges",
                          socket_, static_cast<long long>(c.sampled), c.level, c.domains,
                          c.latency < 0 ? "not throttled within" : "throttled after",
                          static_cast<long long>(edges));
      }
      if (c.measured && edges >= kBoundEdges) {
        ++crossings_;
        for (int bit = 0; bit < kTagCount; ++bit)
          if (c.tags & (1u << bit)) ++tag_counts_[bit];
        open_.erase(open_.begin() + static_cast<long>(i));
      } else {
        ++i;
      }
    }

    // Get ready again once every core is back at 0 and nothing is open
    if (phase_ == kSettle && open_.empty()) {
      bool clear = true;
      for (int core = 0; core < kNumCores && clear; ++core) clear = s.core_throttle[core] == 0;
      if (clear && --settle_left_ <= 0) {
        phase_ = kReady;
        settle_left_ = 1 + static_cast<int>(rng_() % 3);
      }
    }
  }

  Platform& p_;
  const ShareCoordRef& coord_;
  int socket_;
  Context& ctx_;
  double background_;
  std::mt19937_64 rng_;
  std::vector<Site> sites_;
  std::vector<uint16_t> code_;

  bool running_ = false;
  bool quiet_time_ = false;
  Phase phase_ = kReady;
  int low_left_ = 0;
  int settle_left_ = 1;
  bool next_ = false;
  int64_t planned_ = -1;

  int rx_index_ = -1;
  int rx_target_ = -1;
  int64_t judge_at_ = -1;
  int tx_index_ = -1;
  int tx_target_ = -1;
  bool tx_fresh_ = false;
  bool rx_probe_ = false;
  bool tx_probe_ = false;

  // Edges from a strobe edge to the edge at which the pass registers changed core grants
  int64_t pass_offset_ = -1;
  int64_t strobe_edge_ = -1;
  bool share_changed_ = false;

  uint64_t grants_before_ = 0;
  uint32_t last_share_ = 0;
  bool have_last_ = false;
  std::vector<uint16_t> last_grant_;

  std::vector<Crossing> open_;
  uint64_t crossings_ = 0;
  int64_t worst_ = 0;
  uint64_t late_ = 0;
  std::map<int64_t, uint64_t> histogram_;
  std::array<uint64_t, kTagCount> tag_counts_{};
  uint64_t grants_seen_ = 0;
  uint64_t pass_changes_ = 0;
};

void print_progress(Platform& p, const std::vector<std::unique_ptr<SocketDroop>>& watch, const char* when) {
  uint64_t total = 0;
  int64_t worst = 0;
  int errors = 0;
  for (int s = 0; s < p.count(); ++s) {
    total += watch[static_cast<size_t>(s)]->crossings();
    worst = std::max(worst, watch[static_cast<size_t>(s)]->worst());
    errors += p.socket(s).model.errors();
  }
  p.main().info("%s: %llu crossings measured, worst %lld edges, model errors %d", when,
                static_cast<unsigned long long>(total), static_cast<long long>(worst), errors);
}

void report(Context& ctx, Platform& p, const std::vector<std::unique_ptr<SocketDroop>>& watch, bool backpressure) {
  uint64_t total = 0, late = 0;
  int64_t worst = 0;
  std::map<int64_t, uint64_t> histogram;
  std::array<uint64_t, kTagCount> tags{};
  for (int s = 0; s < p.count(); ++s) {
    const SocketDroop& w = *watch[static_cast<size_t>(s)];
    total += w.crossings();
    late += w.late();
    worst = std::max(worst, w.worst());
    for (const auto& entry : w.histogram()) histogram[entry.first] += entry.second;
    for (int bit = 0; bit < kTagCount; ++bit) tags[bit] += w.tag_counts()[bit];
    ctx.info("socket %d: %llu crossings, worst %lld edges, %llu grants taken by the member, %llu changes of the "
             "core grants",
             s, static_cast<unsigned long long>(w.crossings()), static_cast<long long>(w.worst()),
             static_cast<unsigned long long>(w.grants_seen()), static_cast<unsigned long long>(w.pass_changes()));
    for (int bit = 0; bit < kTagCount; ++bit)
      ctx.info("  with %s: %llu", tag_text(bit), static_cast<unsigned long long>(w.tag_counts()[bit]));
  }

  ctx.info("throttle latency over %llu crossings, in edges counting the sampling edge:",
           static_cast<unsigned long long>(total));
  for (const auto& entry : histogram) {
    if (entry.first < 0)
      ctx.info("  not reached within %d edges: %llu", kGiveUpEdges, static_cast<unsigned long long>(entry.second));
    else
      ctx.info("  %lld edges: %llu", static_cast<long long>(entry.first),
               static_cast<unsigned long long>(entry.second));
  }
  ctx.info("worst throttle latency: %lld edges (bound %d)", static_cast<long long>(worst), kBoundEdges);
  ctx.check(total > 0, "no crossing was measured");
  ctx.check(late == 0 && worst <= kBoundEdges,
            "throttle latency %lld edges exceeds the bound of %d (%llu crossings not reached)",
            static_cast<long long>(worst), kBoundEdges, static_cast<unsigned long long>(late));

  // Require a crossing at every kind of link activity, because a run without one did not test it
  for (int bit = 0; bit < kTagCount; ++bit) {
    if ((1u << bit) == kTxHeld && !backpressure) continue;
    ctx.check(tags[bit] > 0, "no crossing met %s", tag_text(bit));
  }
  for (int s = 0; s < p.count(); ++s)
    ctx.check(watch[static_cast<size_t>(s)]->tag_counts()[__builtin_ctz(kGrantAtEdge)] > 0,
              "no crossing at socket %d was sampled at the edge at which its member applied a grant", s);
}

}  // namespace

WK_SCENARIO(share_droop,
            "throttle latency of droop crossings at every socket while grants, reports and probes move on the link, "
            "aimed at frame beats and at the edges that apply a grant",
            4000000) {
  ShareSetup setup = share_setup(ctx.opt, 2);
  ShareTiming defaults;
  defaults.epoch = 4;
  defaults.timeout = 6;
  defaults.retry = 4;
  defaults.loss = 6;
  const ShareTiming timing = share_timing(ctx.opt, defaults);
  const int epochs = static_cast<int>(ctx.opt.get_int("epochs", 16));
  const int cut_from = static_cast<int>(ctx.opt.get_int("cut_from", -1));
  const int cut_epochs = static_cast<int>(ctx.opt.get_int("cut_epochs", 0));
  const double background = ctx.opt.get_double("background", 1.0 / 1500);
  const double gap_inside = ctx.opt.get_double("gap_inside", 0.0);
  const uint64_t hold_spell = static_cast<uint64_t>(ctx.opt.get_int("hold_spell", 0));
  const bool backpressure = setup.ready_low > 0.0 || hold_spell > 0;

  SocketStraps straps;
  straps.count = setup.sockets;
  Platform p(ctx, straps);
  ShareCoordCheck coord(p);
  std::vector<std::unique_ptr<SocketDroop>> watch;
  for (int s = 0; s < p.count(); ++s) watch.push_back(std::make_unique<SocketDroop>(p, coord.ref, s, background));

  // Cross at socket 0 in the cycle whose edge takes a grant over the loopback, or leave it to the frames
  p.after_edge.push_back([&]() {
    if (coord.ref.entry(0).loop) watch[0]->cross_next(0.5);
    for (auto& w : watch) w->set_quiet_time(coord.ref.start_quiet());
  });

  auto finish = [&]() {
    for (auto& w : watch) w->stop();
    coord.finish();
    p.finish();
    ctx.info("%s", p.fabric.summary().c_str());
    ctx.hold_reset(true);
  };

  try {
    // Bring up every socket with sharing, the short timing and the droop sites
    p.fabric.set_latency(setup.latency_min, setup.latency_max);
    p.fabric.set_loss(setup.loss);
    p.fabric.set_bit_error(setup.bit_error);
    p.fabric.set_ready_chance(setup.ready_low);
    p.fabric.set_gaps(0, gap_inside);
    p.reset();
    share_bring_up(p, 0, setup.ceiling);
    for (int s = 0; s < p.count(); ++s) {
      set_socket_level(p, s, setup.level[static_cast<size_t>(s)]);
      p.write_ok(s, share_reg::kWeight, setup.weight[static_cast<size_t>(s)]);
    }
    for (int s = 0; s < p.count(); ++s) p.write_ok(s, share_reg::kCtrl, 0);
    for (int s = 0; s < p.count(); ++s) {
      p.write_ok(s, share_reg::kEpoch, timing.epoch);
      p.write_ok(s, share_reg::kTimeout, timing.timeout);
      p.write_ok(s, share_reg::kRetry, timing.retry);
      p.write_ok(s, share_reg::kLoss, timing.loss);
    }
    for (int s = p.count() - 1; s >= 0; --s) p.write_ok(s, share_reg::kCtrl, 1);
    p.write_platform(setup.platform);
    for (auto& w : watch) w->program();
    p.step(8);
    for (auto& w : watch) w->check_reference();
    ctx.info("%d sockets, P %llu, epoch %u, timeout %u, retry %u, loss time %u periods, latency %d to %d, loss %.3f, "
             "bit errors %.5f, ready low %.2f, gaps %.2f, hold spells %llu cycles",
             p.count(), static_cast<unsigned long long>(setup.platform), timing.epoch, timing.timeout, timing.retry,
             timing.loss, setup.latency_min, setup.latency_max, setup.loss, setup.bit_error, setup.ready_low,
             gap_inside, static_cast<unsigned long long>(hold_spell));

    // Cross through the start quiet time, while reports move, until every socket is in contact
    for (auto& w : watch) w->start();
    const uint64_t contact_limit = p.cycle() + 140 * kSharePeriod;
    bool contact = false;
    while (!contact && p.cycle() < contact_limit) {
      p.step(kSharePeriod);
      contact = true;
      for (int s = 0; s < p.count(); ++s) contact &= coord.ref.entry(s).state == ShareCoordRef::kContact;
    }
    if (!contact) ctx.fail("not every socket reached contact");
    print_progress(p, watch, "every socket in contact");

    // Cross through grants and answers, with a demand step every epoch so that shares move
    std::mt19937_64 rng(ctx.opt.seed * 31 + 7);
    std::vector<int> levels = setup.level;
    const int last = p.count() - 1;
    for (int epoch = 0; epoch < epochs; ++epoch) {
      const int s = epoch % p.count();
      const bool high = levels[static_cast<size_t>(s)] >= 4;
      const int level = high ? static_cast<int>(rng() % 3) : 5 + static_cast<int>(rng() % 3);
      levels[static_cast<size_t>(s)] = level;
      set_socket_level(p, s, level);
      ctx.info("socket %d: every core now requests level %d", s, level);

      // Cut the last socket both ways for a spell, so that it is reclaimed and probed
      if (last > 0 && epoch == cut_from) {
        p.fabric.cut(last, true, true);
        ctx.info("socket %d cut in both directions for %d epochs", last, cut_epochs);
      }
      if (last > 0 && cut_from >= 0 && epoch == cut_from + cut_epochs) {
        p.fabric.cut(last, false, false);
        ctx.info("socket %d joined again, coordinator state %u", last, coord.ref.entry(last).state);
      }
      const uint64_t seen = coord.ref.epochs();
      const uint64_t limit = p.cycle() + (timing.epoch + 2) * kSharePeriod;
      while (coord.ref.epochs() == seen && p.cycle() < limit) {
        if (hold_spell > 0 && rng() % 4000 == 0)
          p.fabric.hold_ready(static_cast<int>(rng() % static_cast<uint64_t>(p.count())), hold_spell);
        p.step(1);
      }
      ctx.check(coord.ref.epochs() != seen, "the coordinator reference saw no epoch in %u periods", timing.epoch + 2);
      char when[64];
      std::snprintf(when, sizeof when, "epoch %d of %d", epoch + 1, epochs);
      print_progress(p, watch, when);
    }

    // Let the last crossings finish
    if (cut_from >= 0)
      ctx.check(coord.ref.entry(last).state == ShareCoordRef::kContact, "socket %d did not return to contact", last);
    for (auto& w : watch) w->stop();
    p.step(4 * kGiveUpEdges);
    for (int s = 0; s < p.count(); ++s)
      ctx.check(watch[static_cast<size_t>(s)]->idle(), "socket %d: a crossing is still open at the end", s);
    report(ctx, p, watch, backpressure);
  } catch (const Abort&) {
    finish();
    throw;
  }
  finish();
}
