// Harness context and cycle loop
#include "harness.h"

#include <cstdio>
#include <cstdlib>
#include <utility>

namespace wk {

std::string Options::get(const std::string& key, const std::string& fallback) const {
  auto it = values.find(key);
  return it == values.end() ? fallback : it->second;
}

int64_t Options::get_int(const std::string& key, int64_t fallback) const {
  auto it = values.find(key);
  return it == values.end() ? fallback : std::strtoll(it->second.c_str(), nullptr, 0);
}

double Options::get_double(const std::string& key, double fallback) const {
  auto it = values.find(key);
  return it == values.end() ? fallback : std::strtod(it->second.c_str(), nullptr);
}

// Straps of a single block, from --opt socket_id=, socket_count= and share_strap=; a platform's own hooks
// drive its sockets' straps after these
namespace {
struct SingleStraps {
  uint8_t id = 0;
  uint8_t count = 0;
  bool strap = false;
};
SingleStraps single_straps;
}  // namespace

std::vector<ScenarioInfo>& scenarios() {
  static std::vector<ScenarioInfo> list;
  return list;
}

Context::Context(const Options& options, uint64_t cycle_limit)
    : opt(options), rng(options.seed), dut(options.seed, options.plusargs), model(options.seed),
      cycle_limit_(cycle_limit) {
  apb.observer = [this](const ApbResult& result) {
    mirror.write(result);
    checks.ldo_regs.write(result);
  };
  checks.model = &model;
  plants.set_pdn(opt.get_double("f_res", 37.5e6), opt.get_double("q", 6.0),
                 opt.get_double("r_pdn", 1.0e-3));
  for (int s = 0; s < kNumSites; ++s) plants.sites[s].noise_codes = opt.get_double("noise", 0.0);
  single_straps.id = static_cast<uint8_t>(opt.get_int("socket_id", 0));
  single_straps.count = static_cast<uint8_t>(opt.get_int("socket_count", 0));
  single_straps.strap = opt.get_int("share_strap", 0) != 0;
}

void Context::step(uint64_t cycles) {
  static const PortSample blank;
  for (uint64_t n = 0; n < cycles; ++n) {
    // Start from a blank sample in storage kept between cycles, which saves allocating every vector
    PortSample& s = next_;
    s = blank;
    s.cycle = cycle_;
    s.rst_n = !reset_low_;
    dut.read(s);

    // Inputs for this cycle
    plants.drive(rng, s, s.rst_n ? mirror.dut_cycle + 1 : -1);
    apb.drive(s);
    s.socket_id = single_straps.id;
    s.socket_count = single_straps.count;
    s.share_strap = single_straps.strap;
    for (auto& hook : before_edge) hook(s);
    dut.apply(s);
    dut.settle();
    dut.read(s);

    // Rising edge
    dut.rise();
    ++cycle_;

    // Observers of the edge, in the order the DUT sees it
    mirror.edge(s);
    if (mirror.vf_applied) {
      checks.note_table(mirror.vf_active, plants);
      plants.set_vf_floor(mirror.vf_active);
    }
    const std::string protocol = apb.tick(s, mirror.dut_cycle);
    if (!protocol.empty()) record("cycle " + std::to_string(s.cycle) + ": " + protocol);
    plants.tick(rng, s);
    checks.edge(s, plants, mirror);
    model.edge(s);
    for (auto& hook : after_edge) hook(s);
    std::swap(last_, s);

    if (opt.progress > 0 && cycle_ % static_cast<uint64_t>(opt.progress) == 0) {
      std::printf("  ... cycle %llu, model errors %d, invariant violations %llu\n",
                  static_cast<unsigned long long>(cycle_), model.errors(),
                  static_cast<unsigned long long>(checks.violations));
      std::fflush(stdout);
    }
    if (cycle_ > cycle_limit_) {
      throw Abort("cycle watchdog: more than " + std::to_string(cycle_limit_) + " cycles");
    }
    if (dut.finished()) throw Abort("the simulation called $finish or a fatal assertion fired");
  }
}

void Context::reset(int cycles) {
  reset_low_ = true;
  step(static_cast<uint64_t>(cycles));
  reset_low_ = false;
}

bool Context::wait_until(const std::function<bool()>& pred, uint64_t max_cycles) {
  for (uint64_t n = 0; n < max_cycles; ++n) {
    step();
    if (pred()) return true;
  }
  return false;
}

void Context::wait_strobe() {
  do {
    step();
  } while (!mirror.strobe);
}

ApbResult Context::access(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
  ApbResult out;
  bool done = false;
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.strb = strb;
  op.done = [&](const ApbResult& result) {
    out = result;
    done = true;
  };
  apb.push(op);
  uint64_t guard = 0;
  while (!done) {
    step();
    if (++guard > 100) fail("APB access to 0x%04x did not complete", addr);
  }
  if (out.aborted) fail("APB access to 0x%04x was cut by reset", addr);
  return out;
}

uint32_t Context::read(uint16_t addr) {
  const ApbResult result = access(false, addr);
  check(!result.error, "read of 0x%04x returned PSLVERR", addr);
  return result.rdata;
}

bool Context::write(uint16_t addr, uint32_t data, uint8_t strb) {
  return access(true, addr, data, strb).error;
}

void Context::write_ok(uint16_t addr, uint32_t data) {
  check(!write(addr, data), "write of 0x%08x to 0x%04x returned PSLVERR", data, addr);
}

void Context::write_err(uint16_t addr, uint32_t data, uint8_t strb) {
  check(write(addr, data, strb), "write of 0x%08x (strobes 0x%x) to 0x%04x did not return PSLVERR",
        data, strb, addr);
}

void Context::expect_read(uint16_t addr, uint32_t expected, uint32_t mask, const char* what) {
  const ApbResult result = access(false, addr);
  check(!result.error, "read of 0x%04x%s%s returned PSLVERR", addr, what ? " " : "",
        what ? what : "");
  check((result.rdata & mask) == (expected & mask),
        "read of 0x%04x%s%s gave 0x%08x, expected 0x%08x under mask 0x%08x", addr,
        what ? " " : "", what ? what : "", result.rdata, expected, mask);
}

void Context::expect_read_err(uint16_t addr) {
  const ApbResult result = access(false, addr);
  check(result.error, "read of 0x%04x did not return PSLVERR", addr);
  check(result.rdata == 0, "read of 0x%04x with PSLVERR returned data 0x%08x", addr, result.rdata);
}

void Context::record(const std::string& text) {
  ++failures_total_;
  if (failures_.size() < 20) {
    failures_.push_back(text);
    std::printf("  error: %s\n", text.c_str());
  }
}

void Context::info(const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("  [%llu] %s\n", static_cast<unsigned long long>(cycle_), text);
  std::fflush(stdout);
}

void Context::check(bool condition, const char* fmt, ...) {
  if (condition) return;
  char text[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  record("cycle " + std::to_string(cycle_) + ": " + text);
}

void Context::fail(const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  throw Abort(text);
}

}  // namespace wk
