// Event log arbiter order and snapshot copy bound
#include <map>
#include <set>
#include <string>

#include "log_util.h"

namespace {

using namespace wk;

constexpr int kBlock = 64;
constexpr int kDecim = 4;
constexpr int64_t kBlockCycles = kBlock * kDecim;
constexpr int64_t kResultDelay = 24;
constexpr double kTone = 30.0;
constexpr int kDroopCodes = 120;
constexpr uint32_t kDroopThresh = 200;
constexpr int64_t kDroopCycles = 24;
constexpr int64_t kLead = 64;
constexpr uint64_t kSettle = 96;

// Stimuli: a missing sample, a stray regulator response, a trip pin change (a thermal event, then a limit
// event one edge later), a droop at site 0 that escalates every domain, and a DVFS_FAULT clear after which
// every domain faults again on its clock generator's error
enum class Kind { kSense, kStray, kTrip, kEscalate, kDvfs };

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kSense: return "sense fault";
    case Kind::kStray: return "stray response";
    case Kind::kTrip: return "trip pin";
    case Kind::kEscalate: return "droop escalation";
    case Kind::kDvfs: return "DVFS fault";
  }
  return "?";
}

int source_of(Kind kind, int site) {
  switch (kind) {
    case Kind::kSense: return LogRef::source_sense(site);
    case Kind::kStray: return LogRef::source_stray();
    case Kind::kTrip: return LogRef::source_thermal();
    case Kind::kEscalate: return LogRef::source_escalate(0);
    case Kind::kDvfs: return LogRef::source_dvfs_fault(0);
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
    case 10: return LogRef::source_ldo();
    case 11: return LogRef::source_phase();
    case 12: return LogRef::source_share();
  }
  return -1;
}

// Event type of a source
int type_of_source(int k) {
  if (k < kNumSites) return 1;
  if (k < LogRef::source_res_set(0)) return 2;
  if (k < LogRef::source_res_clear(0)) return 3;
  if (k < LogRef::source_sweep()) return 4;
  if (k == LogRef::source_sweep()) return 5;
  if (k < LogRef::source_stray()) return 6;
  if (k == LogRef::source_stray()) return 7;
  if (k == LogRef::source_limit()) return 8;
  if (k == LogRef::source_thermal()) return 9;
  if (k == LogRef::source_ldo()) return 10;
  return k == LogRef::source_phase() ? 11 : 12;
}

std::string source_name(int k) {
  if (k < 0) return "none";
  if (k < kNumSites) return "sense" + std::to_string(k);
  if (k < LogRef::source_res_set(0)) return "escalate" + std::to_string(k - LogRef::source_escalate(0));
  if (k < LogRef::source_res_clear(0)) return "set" + std::to_string(k - LogRef::source_res_set(0));
  if (k < LogRef::source_sweep()) return "clear" + std::to_string(k - LogRef::source_res_clear(0));
  if (k == LogRef::source_sweep()) return "sweep";
  if (k < LogRef::source_stray()) return "dvfs" + std::to_string(k - LogRef::source_dvfs_fault(0));
  if (k == LogRef::source_stray()) return "stray";
  if (k == LogRef::source_limit()) return "limit";
  if (k == LogRef::source_thermal()) return "thermal";
  if (k == LogRef::source_ldo()) return "ldo";
  return k == LogRef::source_phase() ? "phase" : "share";
}

// Pins driven over the tone sensors, by the DUT cycle they are driven in
struct Pins {
  std::map<int64_t, uint32_t> missing;
  std::set<int64_t> stray;
  std::set<int64_t> trip_toggle;
  std::map<int64_t, int64_t> droop;  // first cycle, end cycle
  bool trip = false;

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this, &ctx](PortSample& s) {
      const int64_t driven = ctx.dut_cycle() + 1;
      const auto miss = missing.find(driven);
      if (miss != missing.end())
        for (int i = 0; i < kNumSites; ++i)
          if ((miss->second >> i) & 1u) s.sense_valid[i] = false;
      if (stray.count(driven)) {
        s.vr_rsp_valid[0] = true;
        s.vr_rsp_error[0] = false;
      }
      if (trip_toggle.count(driven)) trip = !trip;
      s.therm_trip = trip;
      for (const auto& [from, to] : droop)
        if (driven >= from && driven < to) s.sense_code[0] = static_cast<uint16_t>(std::max(0, s.sense_code[0] - kDroopCodes));
    });
  }
};

struct Bench {
  ToneSensors sensors;
  Pins pins;
  FlagWatch flags;
  LoopSpectrum spectrum;
  std::map<Kind, int64_t> delay;
  int64_t droop_cycles = kDroopCycles;
  std::vector<int> popped;
  size_t compared = 0;
  int bursts = 0;
};

// Sequencers, sites, spectrum, detection and sweep
void setup(Context& ctx, Bench& b) {
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  b.sensors.tones.push_back(tone);
  b.sensors.noise_codes = 0.5;
  b.sensors.attach(ctx);
  b.pins.attach(ctx);
  b.flags.attach(ctx);

  // Clock generators answer every command with an error, so every domain faults on its first command
  Bringup bring;
  for (int l = 0; l < kNumLevels; ++l) bring.table[l].vid = static_cast<uint8_t>(150 + 4 * l);
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.cg[d].error_probability = 1.0;
  bring_up(ctx, bring);

  // Site 0 trips on the droop, beyond the tone's swing, and throttles every domain
  program_fault_sites(ctx, 0, 2);
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, 1);
  ctx.write_ok(WK_PCU_SITE_THRESH(0), kDroopThresh | (4095u << WK_PCU_SITE_THRESH2_SHIFT));
  ctx.write_ok(WK_PCU_SITE_MASK(0), 0xFF);
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, 1);
  // A hold longer than the droop, so a fault of site 0 in mid-droop cannot let a domain escalate twice
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 16);

  // Short blocks, bin 0 on the tone, and a detector that follows each block
  b.spectrum.decim = kDecim;
  b.spectrum.block = kBlock;
  b.spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, b.spectrum);
  DetectSetup detect;
  detect.shift = 0;
  detect.set_thresh = -512;
  detect.set_count = 1;
  detect.clear_count = 1;
  detect.clear_thresh = -1024;
  program_detect(ctx, detect);

  // One-block sweeps of bin 1 at site 0 on its own word, so its word in force never changes
  ctx.write_ok(WK_PCU_SWEEP_CTRL, (1u << WK_PCU_SWEEP_CTRL_BIN_SHIFT) | (1u << WK_PCU_SWEEP_CTRL_DWELL_SHIFT));
  ctx.write_ok(WK_PCU_SWEEP_START, word_of(bin_hz(b.spectrum, 1), kDecim));
  ctx.write_ok(WK_PCU_SWEEP_STEP, 0);
  ctx.write_ok(WK_PCU_SWEEP_COUNT, 1);
  ctx.model.spectrum().set_tag_unsure();
  ctx.step(4 * kBlockCycles);
  if (!ctx.model.has_log() || !ctx.model.has_resdet()) ctx.fail("the model found no event log or detection unit");
}

// Pop the whole log, keeping the source of every entry in read order and releasing every snapshot
void drain(Context& ctx, Bench& b) {
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    b.popped.push_back(source_of_entry(e));
    if (e.type == WK_PCU_EVENT_RES_SET && !(e.data & 0x100)) ctx.write_ok(WK_PCU_SNAP_RELEASE, e.data & 0xFF);
  }
}

// Apply a stimulus that enters its event at `at` plus the measured delay; a DVFS_FAULT clear is
// written at that edge, so it returns only then
void stimulate(Context& ctx, Bench& b, Kind kind, int site, int64_t at) {
  switch (kind) {
    case Kind::kSense: b.pins.missing[at] |= 1u << site; break;
    case Kind::kStray: b.pins.stray.insert(at); break;
    case Kind::kTrip: b.pins.trip_toggle.insert(at); break;
    case Kind::kEscalate: b.pins.droop[at] = at + b.droop_cycles; break;
    case Kind::kDvfs: write_at(ctx, at, WK_PCU_DVFS_FAULT, 0xFF); break;
  }
}

// Measure the edges from a stimulus to its event entering a holding register
void calibrate(Context& ctx, Bench& b, Kind kind) {
  ctx.write_ok(WK_PCU_DROOP_ESC_STATUS, 0xFF);
  const size_t from = ctx.model.log().arrivals().size();
  const int64_t at = ctx.dut_cycle() + kLead;
  stimulate(ctx, b, kind, 0, at);
  ctx.step(kLead + kSettle);
  const auto& arrivals = ctx.model.log().arrivals();
  for (size_t n = from; n < arrivals.size(); ++n) {
    if (arrivals[n].source == source_of(kind, 0) && static_cast<int64_t>(arrivals[n].cycle) >= at) {
      b.delay[kind] = static_cast<int64_t>(arrivals[n].cycle) - at;
      ctx.info("%s enters its holding register %lld edges after its stimulus", kind_name(kind),
               static_cast<long long>(b.delay[kind]));
      drain(ctx, b);
      return;
    }
  }
  ctx.fail("no %s event reached the log reference", kind_name(kind));
}

void calibrate_all(Context& ctx, Bench& b) {
  for (Kind kind : {Kind::kSense, Kind::kStray, Kind::kTrip, Kind::kTrip, Kind::kEscalate, Kind::kDvfs})
    calibrate(ctx, b, kind);

  // End each droop just after its escalation, so a sense fault of site 0 that follows cannot let it escalate twice
  b.droop_cycles = b.delay[Kind::kEscalate] + 2;
}

void next_boundary(Context& ctx) {
  const int64_t last = ctx.model.spectrum().last_boundary();
  while (ctx.model.spectrum().last_boundary() == last) ctx.step();
}

// Tone on at `sites` and off elsewhere from the next boundary, optionally behind a one-block sweep that
// ends in the same round; returns the edge H at which that round's set and clear events enter
int64_t start_round(Context& ctx, Bench& b, uint32_t sites, bool sweep) {
  if (sweep) {
    next_boundary(ctx);
    ctx.write_ok(WK_PCU_SWEEP_CMD, WK_PCU_SWEEP_CMD_START);
    next_boundary(ctx);
  }
  next_boundary(ctx);
  b.sensors.tones[0].sites = sites;
  b.sensors.tones[0].amplitude = kTone;
  return ctx.model.spectrum().last_boundary() + kBlockCycles + kResultDelay + 2 * kNumBins + 5;
}

struct Offer {
  Kind kind;
  int site;
  int64_t edge;  // edges after the burst's base
};

enum class Round { kNone, kTone, kToneSweep };

// Offer events that enter their holding registers at the given edges after the base, optionally popping the
// log meanwhile (each pop holds the move register for one edge). The base is the edge H of a round when
// the burst toggles the tone. Returns the grants that only the round-robin pointer decided.
uint64_t burst(Context& ctx, Bench& b, const std::vector<Offer>& offers, int pops, const char* what,
               Round round = Round::kNone, uint32_t tone_sites = 0) {
  const LogRef& log = ctx.model.log();
  ctx.write_ok(WK_PCU_DROOP_ESC_STATUS, 0xFF);
  const size_t grants_from = log.grants().size();
  const uint64_t decided_from = log.pointer_decided();
  const int64_t base = round == Round::kNone ? ctx.dut_cycle() + kLead
                                             : start_round(ctx, b, tone_sites, round == Round::kToneSweep);
  const int pointer = log.pointer();
  const Offer* dvfs = nullptr;
  for (const Offer& o : offers) {
    if (o.kind == Kind::kDvfs) dvfs = &o;
    else stimulate(ctx, b, o.kind, o.site, base + o.edge - b.delay[o.kind]);
  }
  if (dvfs) stimulate(ctx, b, Kind::kDvfs, 0, base + dvfs->edge - b.delay[Kind::kDvfs]);
  while (ctx.dut_cycle() < base - 4) ctx.step();
  for (int n = 0; n < pops; ++n) {
    const LogEntry e = pop_log(ctx);
    if (e.type != 0) b.popped.push_back(source_of_entry(e));
    if (e.type == WK_PCU_EVENT_RES_SET && !(e.data & 0x100)) ctx.write_ok(WK_PCU_SNAP_RELEASE, e.data & 0xFF);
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

// Name the first dropped events, for a failing run
void report_drops(Context& ctx) {
  int shown = 0;
  for (const LogRef::Arrival& a : ctx.model.log().arrivals())
    if (a.dropped && shown++ < 8)
      ctx.info("%s dropped at %llu, its holding register full", source_name(a.source).c_str(),
               static_cast<unsigned long long>(a.cycle));
}

uint32_t all_sites() { return kNumSites >= 32 ? 0xFFFFFFFFu : (1u << kNumSites) - 1; }

}  // namespace

WK_SCENARIO(log_order, "round-robin order of the event log arbiter with events of every source of types 1 to 9, "
            "some arriving at lower sources while higher ones wait, against the log reference", 600000) {
  using namespace wk;
  Bench b;
  setup(ctx, b);
  drain(ctx, b);
  calibrate_all(ctx, b);

  // Site 0 and the stray at one edge, the pointer past 0
  burst(ctx, b, {{Kind::kSense, 0, 0}}, 0, "site 0 alone");
  const uint64_t together = burst(ctx, b, {{Kind::kSense, 0, 0}, {Kind::kStray, 0, 0}}, 0, "site 0 beside the stray");
  ctx.check(together > 0, "site 0 beside the stray left no grant to the round-robin pointer");

  // Stray and trip wait together; site 0 arrives after the stray is taken
  burst(ctx, b, {{Kind::kSense, 0, 0}}, 0, "site 0 alone");
  const uint64_t staggered = burst(ctx, b, {{Kind::kStray, 0, 0}, {Kind::kTrip, 0, 0}, {Kind::kSense, 0, 1}}, 0,
                                   "site 0 behind the stray, thermal and limit");
  ctx.check(staggered > 0, "the staggered burst left no grant to the round-robin pointer");

  // Escalations and DVFS faults of every domain at one edge, with the sites arriving while they wait
  std::vector<Offer> domains = {{Kind::kEscalate, 0, 0}, {Kind::kDvfs, 0, 0}, {Kind::kTrip, 0, 1}};
  for (int s = 0; s < kNumSites; ++s) domains.push_back({Kind::kSense, s, 2 + s % 3});
  const uint64_t domain_decided = burst(ctx, b, domains, 0, "escalations and DVFS faults with the sites behind");
  ctx.check(domain_decided > 0, "the domain burst left no grant to the round-robin pointer");

  // A sweep's done entry sets the pointer just before the set events of every site arrive behind the others
  std::vector<Offer> round = {{Kind::kDvfs, 0, 0}, {Kind::kStray, 0, 0}, {Kind::kTrip, 0, 0}, {Kind::kEscalate, 0, 0}};
  for (int s = 0; s < kNumSites; ++s) round.push_back({Kind::kSense, s, 2});
  burst(ctx, b, round, 0, "set events behind every other source", Round::kToneSweep, all_sites());
  burst(ctx, b, {{Kind::kStray, 0, 1}, {Kind::kEscalate, 0, 0}}, 0, "clear events", Round::kTone, 0);

  // Upper sites wait while the lower sites arrive
  if (kNumSites > 1) {
    std::vector<Offer> offers;
    for (int s = 0; s < kNumSites; ++s) offers.push_back({Kind::kSense, s, s < kNumSites / 2 ? 2 : 0});
    offers.push_back({Kind::kStray, 0, 1});
    const uint64_t sites = burst(ctx, b, offers, 0, "lower sites behind the upper sites");
    ctx.check(sites > 0, "the site burst left no grant to the round-robin pointer");
  }

  // Random staggered bursts with log pops in between, every third one on a round that moves the tone
  const int rounds = static_cast<int>(ctx.opt.get_int("rounds", 24));
  std::uniform_int_distribution<int> edge(0, 5);
  std::uniform_int_distribution<uint32_t> mask(0, all_sites());
  std::bernoulli_distribution coin(0.5);
  for (int r = 0; r < rounds; ++r) {
    std::vector<Offer> offers;
    for (int s = 0; s < kNumSites; ++s)
      if (coin(ctx.rng)) offers.push_back({Kind::kSense, s, edge(ctx.rng)});
    for (Kind kind : {Kind::kStray, Kind::kTrip, Kind::kEscalate, Kind::kDvfs})
      if (coin(ctx.rng)) offers.push_back({kind, 0, edge(ctx.rng)});
    const Round tone = r % 3 != 2 ? Round::kNone : coin(ctx.rng) ? Round::kToneSweep : Round::kTone;
    burst(ctx, b, offers, static_cast<int>(edge(ctx.rng) % 3), "random", tone, mask(ctx.rng) & all_sites());
  }

  // The log, read in full, holds the grants of the reference in their order
  ctx.step(kSettle);
  drain(ctx, b);
  const LogRef& log = ctx.model.log();
  ctx.check(log.dropped() == 0, "%llu events dropped", static_cast<unsigned long long>(log.dropped()));
  report_drops(ctx);
  ctx.check(b.popped.size() == log.grants().size(), "read %zu entries, the reference granted %zu", b.popped.size(),
            log.grants().size());
  size_t mismatches = 0;
  std::set<int> types;
  for (size_t n = 0; n < std::min(b.popped.size(), log.grants().size()); ++n) {
    const int k = b.popped[n];
    if (k >= 0) types.insert(type_of_source(k));
    if (k == log.grants()[n].source) continue;
    if (++mismatches <= 4)
      ctx.check(false, "entry %zu came from %s, the reference granted %s at %llu", n, source_name(k).c_str(),
                source_name(log.grants()[n].source).c_str(), static_cast<unsigned long long>(log.grants()[n].cycle));
  }
  ctx.info("%zu entries read in grant order, %llu grants decided by the pointer, %zu of 9 event types", b.popped.size(),
           static_cast<unsigned long long>(log.pointer_decided()), types.size());
  ctx.check(types.size() == 9, "only %zu of the 9 event types reached the log", types.size());
  ctx.expect_read(WK_PCU_LOG_DROP, 0, 0xFFFF, "LOG_DROP");
  expect_snapshot_rule(ctx);
}

WK_SCENARIO(log_snapshot_bound, "set events of every site in one round of 64-sample blocks behind the other "
            "sources of types 1 to 9, with the arbiter pointer placed by a sweep's done entry, back-to-back log "
            "reads and snapshot reads during the copies", 600000) {
  using namespace wk;
  Bench b;
  setup(ctx, b);
  drain(ctx, b);
  calibrate_all(ctx, b);
  ctx.step(4 * kBlockCycles);
  drain(ctx, b);

  // Copy of every site's round, at the edge D after its set events at the latest
  const int words = (kNumBins + 1) / 2;
  const int64_t first_term = 3 * kNumSites + 38 + kNumSites * words;
  const int64_t bound = std::max<int64_t>(first_term, (9 * kNumSites + 72 + 1) / 2 + words);
  int64_t last_copy = -1, highest = -1;
  ctx.after_edge.push_back([&](const PortSample&) {
    if (ctx.model.log().copy_writes_now()) last_copy = ctx.dut_cycle() + 1;
  });

  const int rounds = static_cast<int>(ctx.opt.get_int("rounds", 4));
  for (int r = 0; r < rounds; ++r) {
    // Alternate rounds flag the even sites only, and the odd ones fault just before the set events
    const bool split = (r % 2 == 1) && kNumSites > 1;
    uint32_t flagged = all_sites();
    uint32_t faulting = 0;
    if (split) {
      faulting = flagged & 0xAAAAAAAAu;
      flagged &= 0x55555555u;
    }

    // Every other source enters at H or just after, before the arbiter reaches it
    ctx.write_ok(WK_PCU_DROOP_ESC_STATUS, 0xFF);
    const int64_t set_edge = start_round(ctx, b, flagged, true);
    for (Kind kind : {Kind::kStray, Kind::kTrip, Kind::kEscalate}) stimulate(ctx, b, kind, 0, set_edge - b.delay[kind]);
    for (int s = 0; s < kNumSites; ++s) {
      if (split && ((faulting >> s) & 1u)) stimulate(ctx, b, Kind::kSense, s, set_edge - 1 - b.delay[Kind::kSense]);
      if (!split) stimulate(ctx, b, Kind::kSense, s, set_edge + 2 - b.delay[Kind::kSense]);
    }
    const size_t grants_from = ctx.model.log().grants().size();
    const uint32_t sets = b.flags.sets;
    stimulate(ctx, b, Kind::kDvfs, 0, set_edge - b.delay[Kind::kDvfs]);

    // Back-to-back log reads from a few edges before H, then snapshot reads, while the copies run
    while (ctx.dut_cycle() < set_edge - 4) ctx.step();
    const int slots = read_snap_info(ctx).slots;
    for (int n = 0; n < 2 * kNumSites + 24; ++n) ctx.read(WK_PCU_LOG_DATA_LO);
    const uint32_t pointer = ctx.read(WK_PCU_SNAP_RELEASE) & 0xFF;
    read_snapshot_words(ctx, static_cast<int>(pointer) * words, kNumSites * words, slots * words);
    ctx.step(kBlockCycles);

    // Every flagged site set at H, and the copies ended within the bound
    ctx.check(b.flags.sets - sets == static_cast<uint32_t>(__builtin_popcount(flagged)), "round %d: %u set events, "
              "expected %d", r, b.flags.sets - sets, __builtin_popcount(flagged));
    for (int s = 0; s < kNumSites; ++s)
      if ((flagged >> s) & 1u)
        ctx.check(b.flags.rose[s] == set_edge, "round %d: site %d set at %lld, expected %lld", r, s,
                  static_cast<long long>(b.flags.rose[s]), static_cast<long long>(set_edge));
    int taken = 0;
    std::map<std::string, int> ahead;
    const auto& grants = ctx.model.log().grants();
    int start_pointer = -1;
    for (size_t n = grants_from; n < grants.size() && start_pointer < 0; ++n)
      if (static_cast<int64_t>(grants[n].cycle) > set_edge) start_pointer = grants[n].pointer;
    for (size_t n = grants_from; n < grants.size() && taken < __builtin_popcount(flagged); ++n) {
      const int k = grants[n].source;
      if (k >= LogRef::source_res_set(0) && k < LogRef::source_res_set(0) + kNumSites) ++taken;
      else ++ahead[source_name(k).substr(0, source_name(k).find_first_of("0123456789"))];
    }
    std::string others;
    int ahead_total = 0;
    for (const auto& [name, count] : ahead) {
      others += " " + name + " " + std::to_string(count);
      ahead_total += count;
    }
    highest = std::max(highest, last_copy - set_edge);
    ctx.info("round %d: %d sites set at %lld, pointer %d, %d other entries taken among them (%s ), last copy word "
             "at H + %lld (bound %lld, first term %lld)", r, __builtin_popcount(flagged),
             static_cast<long long>(set_edge), start_pointer, ahead_total, others.c_str(),
             static_cast<long long>(last_copy - set_edge), static_cast<long long>(bound),
             static_cast<long long>(first_term));
    ctx.check(last_copy - set_edge <= bound, "round %d: last copy word at H + %lld, beyond %lld", r,
              static_cast<long long>(last_copy - set_edge), static_cast<long long>(bound));

    // Tone off until the flags clear, then read the log and release every slot
    b.sensors.tones[0].amplitude = 0.0;
    const uint32_t clears = b.flags.clears;
    ctx.wait_until([&]() { return b.flags.clears >= clears + __builtin_popcount(flagged); }, 16 * kBlockCycles);
    ctx.step(4 * kBlockCycles);
    drain_log(ctx);
    for (;;) {
      const uint32_t reserved = ctx.read(WK_PCU_SNAP_STATUS) & WK_PCU_SNAP_STATUS_RESERVED_MASK;
      if (reserved == 0) break;
      ctx.write_ok(WK_PCU_SNAP_RELEASE, ctx.read(WK_PCU_SNAP_RELEASE) & 0xFF);
    }
    if (ctx.failed()) break;
  }
  ctx.info("highest last copy word at H + %lld of the bound %lld", static_cast<long long>(highest),
           static_cast<long long>(bound));
  ctx.check(ctx.model.log().no_snapshot() == 0, "%llu set entries without a snapshot",
            static_cast<unsigned long long>(ctx.model.log().no_snapshot()));
  ctx.check(ctx.model.log().dropped() == 0, "%llu events dropped", static_cast<unsigned long long>(ctx.model.log().dropped()));
  report_drops(ctx);
  expect_snapshot_rule(ctx);
}
