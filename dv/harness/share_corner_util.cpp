// Helpers of the directed sharing tests
#include "share_corner_util.h"

#include <algorithm>

#include "scenario_util.h"

namespace wk {

ShareTiming share_timing(const Options& opt, const ShareTiming& defaults) {
  ShareTiming t;
  t.epoch = static_cast<uint32_t>(opt.get_int("epoch", defaults.epoch));
  t.timeout = static_cast<uint32_t>(opt.get_int("timeout", defaults.timeout));
  t.retry = static_cast<uint32_t>(opt.get_int("retry", defaults.retry));
  t.loss = static_cast<uint32_t>(opt.get_int("loss_time", defaults.loss));
  return t;
}

ShareBench::ShareBench(Context& c, int default_sockets, const ShareTiming& t)
    : ctx(c), setup(share_setup(c.opt, default_sockets)), timing(share_timing(c.opt, t)) {
  SocketStraps straps;
  straps.count = setup.sockets;
  platform = std::make_unique<Platform>(ctx, straps);
  coord = std::make_unique<ShareCoordCheck>(*platform);
  inject_.resize(static_cast<size_t>(setup.sockets));

  // Injected beats replace the fabric's for their cycles
  for (int s = 0; s < setup.sockets; ++s) {
    platform->socket(s).before_edge.push_back([this, s](PortSample& sample) {
      std::deque<uint32_t>& q = inject_[static_cast<size_t>(s)];
      if (q.empty() || !sample.rst_n) return;
      const uint32_t word = q.front();
      q.pop_front();
      sample.link_rx_valid = (word & kIdle) == 0;
      sample.link_rx_sof = (word & kFirst) != 0;
      sample.link_rx_data = static_cast<uint16_t>(word);
    });
  }
}

ShareBench::~ShareBench() = default;

void ShareBench::finish() {
  if (finished_) return;
  finished_ = true;
  coord->finish();
  platform->finish();
  ctx.info("%s", platform->fabric.summary().c_str());
  ctx.hold_reset(true);
}

bool ShareBench::start(uint64_t max_cycles) {
  Platform& pl = p();
  pl.fabric.set_latency(setup.latency_min, setup.latency_max);
  pl.fabric.set_loss(setup.loss);
  pl.fabric.set_bit_error(setup.bit_error);
  pl.fabric.set_ready_chance(setup.ready_low);
  pl.reset();
  share_bring_up(pl, 0, setup.ceiling);
  for (int s = 0; s < pl.count(); ++s) {
    set_socket_level(pl, s, setup.level[static_cast<size_t>(s)]);
    pl.write_ok(s, share_reg::kWeight, setup.weight[static_cast<size_t>(s)]);
  }
  const ShareTiming defaults;
  if (timing.epoch != defaults.epoch || timing.timeout != defaults.timeout || timing.retry != defaults.retry ||
      timing.loss != defaults.loss || !floors.empty()) {
    for (int s = 0; s < pl.count(); ++s) pl.write_ok(s, share_reg::kCtrl, 0);
    for (int s = 0; s < pl.count(); ++s) {
      if (static_cast<size_t>(s) < floors.size() && floors[static_cast<size_t>(s)] != 0) {
        pl.write_ok(s, share_reg::kPlatform, static_cast<uint32_t>(setup.platform));
        pl.write_ok(s, share_reg::kFloor, floors[static_cast<size_t>(s)]);
      }
      pl.write_ok(s, share_reg::kEpoch, timing.epoch);
      pl.write_ok(s, share_reg::kTimeout, timing.timeout);
      pl.write_ok(s, share_reg::kRetry, timing.retry);
      pl.write_ok(s, share_reg::kLoss, timing.loss);
    }
    for (int s = pl.count() - 1; s >= 0; --s) pl.write_ok(s, share_reg::kCtrl, 1);
  }
  pl.write_platform(setup.platform);
  ctx.info("P %llu, epoch %u, timeout %u, retry %u, loss %u periods; waiting out the start quiet time",
           static_cast<unsigned long long>(setup.platform), timing.epoch, timing.timeout, timing.retry, timing.loss);

  const uint64_t limit = pl.cycle() + max_cycles;
  while (pl.cycle() < limit) {
    pl.step(kSharePeriod - 40);
    bool all = true;
    for (int s = 0; s < pl.count() && all; ++s) all = coord->ref.entry(s).state == ShareCoordRef::kContact;
    if (all) {
      ctx.info("every socket in contact at period %llu", static_cast<unsigned long long>(share_time(pl) / kSharePeriod));
      return true;
    }
  }
  return false;
}

void ShareBench::wait_epochs(int epochs, uint64_t periods) {
  const uint64_t target = coord->ref.epochs() + static_cast<uint64_t>(epochs);
  const uint64_t limit = p().cycle() + (static_cast<uint64_t>(epochs) + 1) * (timing.epoch + 1) * kSharePeriod;
  while (coord->ref.epochs() < target && p().cycle() < limit) p().step(100);
  if (coord->ref.epochs() < target) ctx.check(false, "the coordinator reference saw no epoch for %d epochs", epochs);
  p().step(periods * kSharePeriod);
}

bool ShareBench::wait_contact(int s, uint64_t max_cycles) {
  return p().wait_until([&]() { return coord->ref.entry(s).state == ShareCoordRef::kContact; }, max_cycles);
}

int ShareBench::compare_shares(bool report) { return share_compare(p(), share_reference(p(), setup), report); }

void ShareBench::inject(int s, const std::vector<uint16_t>& beats, bool mark_first) {
  std::deque<uint32_t>& q = inject_[static_cast<size_t>(s)];
  for (size_t k = 0; k < beats.size(); ++k) q.push_back(beats[k] | (k == 0 && mark_first ? kFirst : 0u));
  for (int k = 0; k < 3; ++k) q.push_back(kIdle);
}

bool ShareBench::injecting() const {
  for (const auto& q : inject_)
    if (!q.empty()) return true;
  return false;
}

void ShareBench::reset_socket(int s, int cycles) {
  p().hold_reset(s, true);
  p().step(static_cast<uint64_t>(cycles));
  p().hold_reset(s, false);
  share_bring_up_socket(p(), s, setup);
  set_socket_level(p(), s, setup.level[static_cast<size_t>(s)]);
}

void ShareBench::disable_socket(int s) {
  p().write_ok(s, WK_PCU_BUDGET_CEIL, 1000);
  p().write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
  p().step(2 * kSharePeriod);
  p().write_ok(s, share_reg::kCtrl, 0);
}

void ShareBench::enable_socket(int s) {
  p().write_ok(s, share_reg::kCtrl, 1);
  p().write_ok(s, WK_PCU_BUDGET_CEIL, setup.ceiling);
  p().write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
}

std::vector<uint16_t> share_frame(uint8_t type, int src, int dst, uint8_t seq, uint32_t value) {
  LinkFrame f;
  f.type = type;
  f.src = static_cast<uint8_t>(src);
  f.dst = static_cast<uint8_t>(dst);
  f.seq = seq;
  f.value = value;
  f.hold = value;
  f.demand = value;
  f.floor_value = 1000;
  f.weight = 1;
  f.timeout = 16;
  const FrameBeats beats = f.encode();
  return std::vector<uint16_t>(beats.begin(), beats.end());
}

}  // namespace wk
