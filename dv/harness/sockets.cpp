// Several sockets joined by the fabric
#include "sockets.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "scenario_util.h"

namespace wk {

namespace {

std::vector<std::string>& coverage_sides() {
  static std::vector<std::string> sides;
  return sides;
}

// Runs after socket 0 has written the run's coverage file, as the process ends
void merge_coverage_sides() {
  const char* path = std::getenv("WK_COVERAGE_FILE");
  if (!path || coverage_sides().empty()) return;
  std::string command = std::string("verilator_coverage --write '") + path + "' '" + path + "'";
  for (const std::string& side : coverage_sides()) command += " '" + side + "'";
  command += " > /dev/null";
  if (std::system(command.c_str()) != 0) {
    std::printf("coverage: the other sockets' counts could not be merged into %s\n", path);
    return;
  }
  for (const std::string& side : coverage_sides()) std::remove(side.c_str());
  std::printf("coverage: counts of %zu more sockets merged into %s\n", coverage_sides().size(), path);
}

Options socket_options(const Options& base, int s) {
  Options o = base;
  o.seed = base.seed * 16 + static_cast<uint64_t>(s);
  o.progress = 0;
  return o;
}

}  // namespace

Platform::Platform(Context& main, const SocketStraps& straps)
    : fabric(straps.count, main.opt.seed),
      main_(main),
      strap_(static_cast<size_t>(straps.count), straps.strap),
      reset_low_(static_cast<size_t>(straps.count), true),
      out_(static_cast<size_t>(straps.count)),
      rst_n_(static_cast<size_t>(straps.count), false) {
  if (!kHasSharePorts) main.fail("this build of wk_pcu has no straps or link ports");
  if (straps.count < 1 || straps.count > kNumSockets)
    main.fail("socket count %d outside 1 to NUM_SOCKETS (%d)", straps.count, kNumSockets);
  progress_ = main.opt.progress;
  main.opt.progress = 0;
  for (int s = 0; s < straps.count; ++s) {
    if (s == 0) {
      sockets_.push_back(&main);
    } else {
      owned_.push_back(std::make_unique<Context>(socket_options(main.opt, s), main.cycle_limit()));
      sockets_.push_back(owned_.back().get());
    }
    Context& ctx = *sockets_.back();
    ctx.hold_reset(true);
    ctx.before_edge.push_back([this, s](PortSample& sample) {
      sample.socket_id = static_cast<uint8_t>(s);
      sample.socket_count = static_cast<uint8_t>(count());
      sample.share_strap = strap_[static_cast<size_t>(s)];
      const LinkIn& in = fabric.in(s);
      sample.link_tx_ready = in.tx_ready;
      sample.link_rx_valid = in.rx_valid;
      sample.link_rx_sof = in.rx_sof;
      sample.link_rx_data = in.rx_data;
    });
    ctx.after_edge.push_back([this, s](const PortSample& sample) {
      out_[static_cast<size_t>(s)] = {sample.link_tx_valid, sample.link_tx_sof, sample.link_tx_data};
      rst_n_[static_cast<size_t>(s)] = sample.rst_n;
    });
  }
  check.platform = static_cast<uint64_t>(straps.count) * 1000;
  check.active = straps.strap;
  main.info("platform of %d sockets, strap %s", straps.count, straps.strap ? "high" : "low");
}

// The other sockets end first, so that socket 0, which ends with the run, writes the coverage counts that
// are kept, those of the coordinator
Platform::~Platform() {
  for (Context* ctx : sockets_) {
    ctx->before_edge.clear();
    ctx->after_edge.clear();
  }

  // Each other socket writes its counts beside the run's file, and they are merged into it at exit
  const char* path = std::getenv("WK_COVERAGE_FILE");
  const std::string file = path ? path : "";
  while (!owned_.empty()) {
    const int s = static_cast<int>(owned_.size());
    if (!file.empty()) {
      const std::string side = file + ".socket" + std::to_string(s);
      setenv("WK_COVERAGE_FILE", side.c_str(), 1);
      coverage_sides().push_back(side);
    }
    owned_.pop_back();
  }
  if (!file.empty()) {
    setenv("WK_COVERAGE_FILE", file.c_str(), 1);
    static bool registered = false;
    if (!registered) {
      registered = true;
      std::atexit(merge_coverage_sides);
    }
  }
  main_.opt.progress = progress_;
  main_.dut.make_current();
}

void Platform::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) {
    for (Context* ctx : sockets_) {
      ctx->dut.make_current();
      ctx->step(1);
    }
    fabric.edge(out_, rst_n_);
    ++cycle_;
    platform_edge();
    for (auto& hook : after_edge) hook();
    if (progress_ > 0 && cycle_ % static_cast<uint64_t>(progress_) == 0) {
      int errors = 0;
      uint64_t violations = 0;
      for (Context* ctx : sockets_) {
        errors += ctx->model.errors();
        violations += ctx->checks.violations;
      }
      std::printf("  ... platform cycle %llu, model errors %d, invariant violations %llu, platform violations %llu\n",
                  static_cast<unsigned long long>(cycle_), errors, static_cast<unsigned long long>(violations),
                  static_cast<unsigned long long>(check.violations));
      std::fflush(stdout);
    }
  }
}

bool Platform::wait_until(const std::function<bool()>& pred, uint64_t max_cycles) {
  for (uint64_t n = 0; n < max_cycles; ++n) {
    step();
    if (pred()) return true;
  }
  return false;
}

void Platform::reset(int cycles) {
  for (int s = 0; s < count(); ++s) hold_reset(s, true);
  step(static_cast<uint64_t>(cycles));
  for (int s = 0; s < count(); ++s) hold_reset(s, false);
  reset_cycle_ = cycle_;
}

void Platform::hold_reset(int s, bool low) {
  reset_low_[static_cast<size_t>(s)] = low;
  socket(s).hold_reset(low);
}

uint64_t Platform::periods() const { return (cycle_ - reset_cycle_) / 4000; }

ApbResult Platform::access(int s, bool write, uint16_t addr, uint32_t data) {
  ApbResult out;
  bool done = false;
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.strb = 0xF;
  op.done = [&](const ApbResult& result) {
    out = result;
    done = true;
  };
  socket(s).apb.push(op);
  uint64_t guard = 0;
  while (!done) {
    step();
    if (++guard > 100) main_.fail("APB access to 0x%04x at socket %d did not complete", addr, s);
  }
  if (out.aborted) main_.fail("APB access to 0x%04x at socket %d was cut by reset", addr, s);
  return out;
}

uint32_t Platform::read(int s, uint16_t addr) {
  const ApbResult result = access(s, false, addr);
  main_.check(!result.error, "read of 0x%04x at socket %d returned PSLVERR", addr, s);
  return result.rdata;
}

void Platform::write_ok(int s, uint16_t addr, uint32_t data) {
  main_.check(!access(s, true, addr, data).error, "write of 0x%08x to 0x%04x at socket %d returned PSLVERR", data,
              addr, s);
}

void Platform::write_err(int s, uint16_t addr, uint32_t data) {
  main_.check(access(s, true, addr, data).error, "write of 0x%08x to 0x%04x at socket %d did not return PSLVERR",
              data, addr, s);
}

std::vector<uint32_t> Platform::read_all(uint16_t addr) {
  std::vector<uint32_t> values(static_cast<size_t>(count()));
  std::vector<bool> done(static_cast<size_t>(count()), false);
  for (int s = 0; s < count(); ++s) {
    ApbOp op;
    op.write = false;
    op.addr = addr;
    op.strb = 0xF;
    op.done = [&values, &done, s, this, addr](const ApbResult& result) {
      values[static_cast<size_t>(s)] = result.rdata;
      done[static_cast<size_t>(s)] = true;
      main_.check(!result.error && !result.aborted, "read of 0x%04x at socket %d failed", addr, s);
    };
    socket(s).apb.push(op);
  }
  uint64_t guard = 0;
  while (std::find(done.begin(), done.end(), false) != done.end()) {
    step();
    if (++guard > 100) main_.fail("reads of 0x%04x did not complete at every socket", addr);
  }
  return values;
}

void Platform::write_platform(uint64_t p) {
  if (p < check.platform) {
    if (!check.lowering) check.earlier = check.platform;
    check.lowering = true;
  }
  write_ok(0, share_reg::kPlatform, static_cast<uint32_t>(p));
  check.platform = p;
  if (check.lowering && check.platform >= check.earlier) check.lowering = false;
}

void Platform::settle_platform() { check.lowering = false; }

// Grants in force in the cycle just ended, summed over every socket out of reset
void Platform::platform_edge() {
  if (!check.active) return;
  ++check.edges;
  uint64_t sum = 0;
  for (Context* ctx : sockets_) {
    const PortSample& l = ctx->last();
    if (!l.rst_n) continue;
    for (int c = 0; c < kNumCores; ++c) sum += l.core_grant[static_cast<size_t>(c)];
  }
  const uint64_t limit = check.lowering ? std::max(check.platform, check.earlier) : check.platform;
  check.highest = std::max(check.highest, sum);
  if (limit > 0) check.highest_ratio = std::max(check.highest_ratio, static_cast<double>(sum) / limit);
  if (sum > limit) {
    ++check.violations;
    if (check.messages.size() < 10) {
      char text[200];
      std::snprintf(text, sizeof text, "platform cycle %llu: grants of every socket sum to %llu, above %s P %llu",
                    static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(sum),
                    check.lowering ? "the earlier" : "", static_cast<unsigned long long>(limit));
      check.messages.push_back(text);
      std::printf("  platform: %s\n", text);
    }
  }
}

void Platform::print_status(const char* title) {
  const std::vector<uint32_t> share = read_all(share_reg::kShare);
  const std::vector<uint32_t> hold = read_all(share_reg::kHold);
  const std::vector<uint32_t> demand = read_all(share_reg::kDemand);
  const std::vector<uint32_t> member = read_all(share_reg::kMember);
  std::printf("  [%llu] %s, period %llu\n", static_cast<unsigned long long>(cycle_), title,
              static_cast<unsigned long long>(periods()));
  static const char* member_states[] = {"none", "contact", "lost", "?"};
  static const char* socket_states[] = {"start", "contact", "quiet", "out"};
  for (int s = 0; s < count(); ++s) {
    const uint32_t c = read(0, share_reg::socket_c(s));
    const uint32_t state = read(0, share_reg::socket_state(s));
    std::printf("    socket %d: S %7u  H %7u  D %7u  C %7u  member %-7s coordinator %s\n", s, share[s], hold[s],
                demand[s], c, member_states[member[s] & 3], socket_states[state & 3]);
  }
  std::fflush(stdout);
}

void Platform::finish() {
  if (finished_) return;
  finished_ = true;
  for (int s = 1; s < count(); ++s) {
    Context& ctx = socket(s);
    for (const std::string& text : ctx.failures()) main_.check(false, "socket %d: %s", s, text.c_str());
    for (const std::string& text : ctx.checks.messages)
      main_.check(false, "socket %d invariant: %s", s, text.c_str());
    const auto& messages = ctx.model.messages();
    if (ctx.model.errors() != 0)
      main_.check(false, "socket %d reference model: %d errors, first: %s", s, ctx.model.errors(),
                  messages.empty() ? "(none recorded)" : messages.front().c_str());
    for (size_t i = 1; i < messages.size() && i < 5; ++i) std::printf("  socket %d model: %s\n", s, messages[i].c_str());
  }
  for (const std::string& text : check.messages) main_.check(false, "%s", text.c_str());
  for (const std::string& text : fabric.faults) main_.check(false, "fabric: %s", text.c_str());
  main_.info("platform check: %llu edges, highest sum %llu (%.3f of the limit), %llu violations",
             static_cast<unsigned long long>(check.edges), static_cast<unsigned long long>(check.highest),
             check.highest_ratio, static_cast<unsigned long long>(check.violations));
}

// Demand is the sum over cores of the table power at their requested level
uint32_t share_demand(int level, uint32_t ceiling) {
  return std::min<uint32_t>(static_cast<uint32_t>(kNumCores) * share_level_power(level), ceiling);
}

void share_bring_up(Platform& p, int level, uint32_t ceiling) {
  VfTable table = standard_table();
  for (int l = 0; l < kNumLevels; ++l) table[l].power = share_level_power(l);
  for (int s = 0; s < p.count(); ++s) {
    Context& ctx = p.socket(s);
    for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, table[0].vid, table[0].ratio);
    for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = static_cast<uint8_t>(level);
  }
  for (int l = 0; l < kNumLevels; ++l) {
    for (int s = 0; s < p.count(); ++s) {
      p.write_ok(s, WK_PCU_VF_LEVEL(l), vf_level_word(table[l]));
      p.write_ok(s, WK_PCU_VF_POWER(l), vf_power_word(table[l]));
    }
  }
  for (int s = 0; s < p.count(); ++s) {
    p.write_ok(s, WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
    p.write_ok(s, WK_PCU_BUDGET_CEIL, ceiling);
    p.write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
  }
}

void set_socket_level(Platform& p, int s, int level) {
  for (int c = 0; c < kNumCores; ++c) p.socket(s).plants.req_level[c] = static_cast<uint8_t>(level);
}

}  // namespace wk

namespace wk {

ShareSetup share_setup(const Options& opt, int default_sockets) {
  ShareSetup setup;
  setup.sockets = static_cast<int>(opt.get_int("sockets", default_sockets));
  setup.platform = static_cast<uint64_t>(opt.get_int("platform", 0));
  if (setup.platform == 0) setup.platform = 3000ull * static_cast<uint64_t>(setup.sockets);
  setup.ceiling = static_cast<uint32_t>(opt.get_int("ceiling", 200000));
  setup.latency_min = static_cast<int>(opt.get_int("latency_min", 20));
  setup.latency_max = static_cast<int>(opt.get_int("latency_max", 400));
  setup.loss = opt.get_double("loss", 0.0);
  setup.bit_error = opt.get_double("bit_error", 0.0);
  setup.ready_low = opt.get_double("ready_low", 0.0);
  for (int s = 0; s < setup.sockets; ++s) {
    setup.level.push_back(static_cast<int>((s * 3 + 1) % kNumLevels));
    setup.weight.push_back(static_cast<uint8_t>(1 + s % 3));
  }
  return setup;
}

uint64_t share_time(const Platform& p) { return p.cycle() - p.reset_cycle(); }

void share_step_to(Platform& p, uint64_t time) {
  const uint64_t now = share_time(p);
  if (time > now) p.step(time - now);
}

bool share_start(Platform& p, const ShareSetup& setup, uint64_t max_cycles) {
  Context& main = p.main();
  p.fabric.set_latency(setup.latency_min, setup.latency_max);
  p.fabric.set_loss(setup.loss);
  p.fabric.set_bit_error(setup.bit_error);
  p.fabric.set_ready_chance(setup.ready_low);
  p.reset();
  share_bring_up(p, 0, setup.ceiling);
  for (int s = 0; s < p.count(); ++s) {
    set_socket_level(p, s, setup.level[static_cast<size_t>(s)]);
    p.write_ok(s, share_reg::kWeight, setup.weight[static_cast<size_t>(s)]);
  }
  p.write_platform(setup.platform);
  main.info("P %llu, F 1000, ceiling %u; demands and weights set; waiting out the start quiet time",
            static_cast<unsigned long long>(setup.platform), setup.ceiling);

  // Every socket in contact, read at socket 0 once a period
  const uint64_t limit = p.cycle() + max_cycles;
  while (p.cycle() < limit) {
    p.step(kSharePeriod - 40);
    bool all = true;
    for (int s = 0; s < p.count() && all; ++s) all = (p.read(0, share_reg::socket_state(s)) & 3) == 1;
    if (all) {
      main.info("every socket in contact at period %llu", static_cast<unsigned long long>(share_time(p) / kSharePeriod));
      return true;
    }
  }
  return false;
}

void share_bring_up_socket(Platform& p, int s, const ShareSetup& setup) {
  if (s == 0) {
    const uint64_t reset_value = static_cast<uint64_t>(p.count()) * 1000;
    if (reset_value < p.check.platform) {
      if (!p.check.lowering) p.check.earlier = p.check.platform;
      p.check.lowering = true;
    }
    p.check.platform = reset_value;
  }
  VfTable table = standard_table();
  for (int l = 0; l < kNumLevels; ++l) table[l].power = share_level_power(l);
  for (int l = 0; l < kNumLevels; ++l) {
    p.write_ok(s, WK_PCU_VF_LEVEL(l), vf_level_word(table[l]));
    p.write_ok(s, WK_PCU_VF_POWER(l), vf_power_word(table[l]));
  }
  p.write_ok(s, WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  p.write_ok(s, WK_PCU_BUDGET_CEIL, setup.ceiling);
  p.write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
  p.write_ok(s, share_reg::kWeight, setup.weight[static_cast<size_t>(s)]);
  if (s == 0) p.write_platform(setup.platform);
}

std::vector<uint32_t> share_reference(const Platform& p, const ShareSetup& setup) {
  ShareFillInput in;
  in.platform = p.check.platform;
  in.floor_value = 1000;
  for (int s = 0; s < p.count(); ++s) {
    in.contact.push_back(true);
    in.committed.push_back(0);
    in.demand.push_back(share_demand(setup.level[static_cast<size_t>(s)], setup.ceiling));
    in.weight.push_back(setup.weight[static_cast<size_t>(s)]);
  }
  return share_fill(in);
}

int share_compare(Platform& p, const std::vector<uint32_t>& targets, bool report) {
  const std::vector<uint32_t> share = p.read_all(share_reg::kShare);
  int differ = 0;
  for (int s = 0; s < p.count(); ++s) {
    if ((share[s] & kShareMax) == targets[s]) continue;
    ++differ;
    if (report)
      p.main().check(false, "socket %d: S %u, the reference fill gives %u", s, share[s] & kShareMax, targets[s]);
  }
  return differ;
}

}  // namespace wk
