// Event log arbiter order with staggered events
#include <map>
#include <set>
#include <string>

#include "loop_util.h"

namespace {

using namespace wk;

constexpr uint32_t kGoodLimit = 2;
constexpr uint16_t kCold = 200;
constexpr uint16_t kHot = 900;
constexpr uint32_t kTripTemp = 800;
constexpr uint32_t kThermHyst = 16;
constexpr int64_t kLead = 64;
constexpr uint64_t kSettle = 48;

enum class Kind { kSense, kStray, kThermal };

int source_of(Kind kind, int site) {
  switch (kind) {
    case Kind::kSense: return LogRef::source_sense(site);
    case Kind::kStray: return LogRef::source_stray();
    case Kind::kThermal: return LogRef::source_thermal();
  }
  return -1;
}

// Source of a log entry, from its type and index
int source_of_entry(const LogEntry& e) {
  switch (e.type) {
    case 1: return LogRef::source_sense(e.index);
    case 2: return LogRef::source_escalate(e.index);
    case 3: return LogRef::source_res_set(e.index);
    case 4: return LogRef::source_res_clear(e.index);
    case 5: return LogRef::source_sweep();
    case 6: return LogRef::source_dvfs_fault(e.index);
    case 7: return LogRef::source_stray();
    case 8: return LogRef::source_limit();
    case 9: return LogRef::source_thermal();
  }
  return -1;
}

// Input pins that raise events: a missing sample per site, a stray response on domain 0, and the
// temperature of domain 0, each scheduled by the DUT cycle it is driven in
struct EventPins {
  std::map<int64_t, uint32_t> missing;
  std::set<int64_t> stray;
  std::set<int64_t> toggle_heat;
  bool hot = false;
  uint64_t samples = 0;

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this, &ctx](PortSample& s) {
      const int64_t driven = ctx.dut_cycle() + 1;
      const auto miss = missing.find(driven);
      for (int i = 0; i < kNumSites; ++i) {
        s.sense_code[i] = static_cast<uint16_t>(500 + (samples + i) % 7);
        s.sense_valid[i] = !(miss != missing.end() && ((miss->second >> i) & 1u));
      }
      if (stray.count(driven)) {
        s.vr_rsp_valid[0] = true;
        s.vr_rsp_error[0] = false;
      }
      if (toggle_heat.count(driven)) hot = !hot;
      s.domain_temp[0] = hot ? kHot : kCold;
      ++samples;
    });
  }

  void schedule(Kind kind, int site, int64_t cycle) {
    switch (kind) {
      case Kind::kSense: missing[cycle] |= 1u << site; break;
      case Kind::kStray: stray.insert(cycle); break;
      case Kind::kThermal: toggle_heat.insert(cycle); break;
    }
  }
};

struct Bench {
  EventPins pins;
  std::map<Kind, int64_t> delay;
  std::vector<int> popped;
  size_t compared = 0;
  int bursts = 0;
};

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kSense: return "sense fault";
    case Kind::kStray: return "stray response";
    case Kind::kThermal: return "thermal";
  }
  return "?";
}

std::string source_name(int k) {
  if (k < kNumSites) return "sense" + std::to_string(k);
  if (k == LogRef::source_stray()) return "stray";
  if (k == LogRef::source_thermal()) return "thermal";
  if (k == LogRef::source_limit()) return "limit";
  return "source" + std::to_string(k);
}

// Pop the whole log, keeping the source of every entry in read order
void drain(Context& ctx, Bench& b) {
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    b.popped.push_back(source_of_entry(e));
  }
}

// Measure the cycles from a pin change to the edge at which its event enters a holding register
void calibrate(Context& ctx, Bench& b, Kind kind) {
  const size_t from = ctx.model.log().arrivals().size();
  const int64_t at = ctx.dut_cycle() + kLead;
  b.pins.schedule(kind, 0, at);
  ctx.step(kLead + kSettle);
  const auto& arrivals = ctx.model.log().arrivals();
  for (size_t n = from; n < arrivals.size(); ++n) {
    if (arrivals[n].source == source_of(kind, 0) && static_cast<int64_t>(arrivals[n].cycle) >= at) {
      b.delay[kind] = static_cast<int64_t>(arrivals[n].cycle) - at;
      ctx.info("%s enters its holding register %lld edges after its pin", kind_name(kind),
               static_cast<long long>(b.delay[kind]));
      drain(ctx, b);
      return;
    }
  }
  ctx.fail("no %s event reached the log reference", kind_name(kind));
}

struct Offer {
  Kind kind;
  int site;
  int64_t edge;  // edges after the burst's first arrival
};

// Offer events that enter their holding registers at the given edges, optionally popping the log
// meanwhile (each pop holds the move register for one edge); returns the grants that only the
// round-robin pointer decided
uint64_t burst(Context& ctx, Bench& b, const std::vector<Offer>& offers, int pops, const char* what) {
  const LogRef& log = ctx.model.log();
  const size_t grants_from = log.grants().size();
  const uint64_t decided_from = log.pointer_decided();
  const int pointer = log.pointer();
  const int64_t base = ctx.dut_cycle() + kLead;
  for (const Offer& o : offers) b.pins.schedule(o.kind, o.site, base + o.edge - b.delay[o.kind]);
  while (ctx.dut_cycle() < base - 4) ctx.step();
  for (int n = 0; n < pops; ++n) {
    const LogEntry e = pop_log(ctx);
    if (e.type != 0) b.popped.push_back(source_of_entry(e));
  }
  ctx.step(kSettle);
  drain(ctx, b);

  // Stop at the first entry read out of the reference's grant order
  for (; b.compared < std::min(b.popped.size(), log.grants().size()); ++b.compared) {
    const LogRef::Grant& g = log.grants()[b.compared];
    if (b.popped[b.compared] != g.source)
      ctx.fail("burst %d: entry %zu came from %s, the reference granted %s at %llu with the pointer at %d",
               b.bursts + 1, b.compared, source_name(b.popped[b.compared]).c_str(), source_name(g.source).c_str(),
               static_cast<unsigned long long>(g.cycle), g.pointer);
  }

  std::string order;
  for (size_t n = grants_from; n < log.grants().size(); ++n) {
    if (!order.empty()) order += " ";
    order += source_name(log.grants()[n].source);
  }
  const uint64_t decided = log.pointer_decided() - decided_from;
  ctx.info("burst %d (%s), pointer %d: grants %s; %llu decided by the pointer", ++b.bursts, what, pointer,
           order.c_str(), static_cast<unsigned long long>(decided));
  return decided;
}

}  // namespace

WK_SCENARIO(log_order, "round-robin order of the event log arbiter with events that arrive at lower sources "
            "while higher ones wait, against the log reference", 400000) {
  using namespace wk;
  Bench b;
  b.pins.attach(ctx);
  program_fault_sites(ctx, 0, kGoodLimit);
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, 1);
  ctx.write_ok(WK_PCU_THERM_LIMIT, kTripTemp | (kThermHyst << WK_PCU_THERM_LIMIT_HYST_SHIFT));
  ctx.write_ok(WK_PCU_THERM_CTRL, 1);
  ctx.step(20);
  if (!ctx.model.has_log()) ctx.fail("the model found no event log in this build");
  drain(ctx, b);

  // Measure each pin's delay to its holding register
  calibrate(ctx, b, Kind::kSense);
  calibrate(ctx, b, Kind::kStray);

  // Site 0 and the stray at one edge, the pointer past 0
  burst(ctx, b, {{Kind::kSense, 0, 0}}, 0, "site 0 alone");
  const uint64_t together =
      burst(ctx, b, {{Kind::kSense, 0, 0}, {Kind::kStray, 0, 0}}, 0, "site 0 beside the stray");
  ctx.check(together > 0, "site 0 beside the stray left no grant to the round-robin pointer");

  // Heat domain 0 and cool it again
  calibrate(ctx, b, Kind::kThermal);
  calibrate(ctx, b, Kind::kThermal);

  // Stray and thermal wait together; site 0 arrives after the stray is taken
  burst(ctx, b, {{Kind::kSense, 0, 0}}, 0, "site 0 alone");
  const uint64_t staggered = burst(ctx, b, {{Kind::kStray, 0, 0}, {Kind::kThermal, 0, 0}, {Kind::kSense, 0, 1}},
                                   0, "site 0 behind the stray and thermal");
  ctx.check(staggered > 0, "the staggered burst left no grant to the round-robin pointer");

  // Upper sites wait while the lower sites arrive
  if (kNumSites > 1) {
    std::vector<Offer> offers;
    for (int s = 0; s < kNumSites; ++s) offers.push_back({Kind::kSense, s, s < kNumSites / 2 ? 2 : 0});
    offers.push_back({Kind::kStray, 0, 1});
    const uint64_t sites = burst(ctx, b, offers, 0, "lower sites behind the upper sites");
    ctx.check(sites > 0, "the site burst left no grant to the round-robin pointer");
  }

  // Random staggered bursts with log pops in between
  const int rounds = static_cast<int>(ctx.opt.get_int("rounds", 24));
  std::uniform_int_distribution<int> edge(0, 5);
  std::bernoulli_distribution coin(0.5);
  for (int r = 0; r < rounds; ++r) {
    std::vector<Offer> offers;
    for (int s = 0; s < kNumSites; ++s)
      if (coin(ctx.rng)) offers.push_back({Kind::kSense, s, edge(ctx.rng)});
    if (coin(ctx.rng)) offers.push_back({Kind::kStray, 0, edge(ctx.rng)});
    if (coin(ctx.rng)) offers.push_back({Kind::kThermal, 0, edge(ctx.rng)});
    burst(ctx, b, offers, static_cast<int>(edge(ctx.rng) % 3), "random");
  }

  // The log, read in full, holds the grants of the reference in their order
  ctx.step(kSettle);
  drain(ctx, b);
  const LogRef& log = ctx.model.log();
  ctx.check(log.dropped() == 0, "%llu events dropped", static_cast<unsigned long long>(log.dropped()));
  ctx.check(b.popped.size() == log.grants().size(), "read %zu entries, the reference granted %zu", b.popped.size(),
            log.grants().size());
  size_t mismatches = 0;
  for (size_t n = 0; n < std::min(b.popped.size(), log.grants().size()); ++n) {
    if (b.popped[n] == log.grants()[n].source) continue;
    if (++mismatches <= 4)
      ctx.check(false, "entry %zu came from %s, the reference granted %s at %llu", n, source_name(b.popped[n]).c_str(),
                source_name(log.grants()[n].source).c_str(), static_cast<unsigned long long>(log.grants()[n].cycle));
  }
  ctx.info("%zu entries read in grant order, %llu grants decided by the pointer", b.popped.size(),
           static_cast<unsigned long long>(log.pointer_decided()));
  ctx.expect_read(WK_PCU_LOG_DROP, 0, 0xFFFF, "LOG_DROP");
  ctx.check(log.rule_breaks() == 0, "%llu breaks of the snapshot rule, the first: %s",
            static_cast<unsigned long long>(log.rule_breaks()), log.first_break().c_str());
}
