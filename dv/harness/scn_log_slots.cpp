// Snapshot slots, release order and copy timing
#include <functional>
#include <map>
#include <set>

#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kBlock = 64;
constexpr int kDecim = 4;
constexpr uint64_t kBlockCycles = kBlock * kDecim;

struct Bench {
  ToneSensors sensors;
  FlagWatch flags;
};

// Tone on every site until all flags set, then off until all clear
bool episode(Context& ctx, Bench& b) {
  const uint32_t sets = b.flags.sets, clears = b.flags.clears;
  b.sensors.tones[0].amplitude = 30.0;
  const bool set = ctx.wait_until([&]() { return b.flags.sets >= sets + kNumSites; }, 12 * kBlockCycles);
  b.sensors.tones[0].amplitude = 0.0;
  const bool clear = ctx.wait_until([&]() { return b.flags.clears >= clears + kNumSites; }, 12 * kBlockCycles);
  if (!set || !clear) {
    ctx.check(false, "episode: %u of %d sites set and %u cleared", b.flags.sets - sets, kNumSites,
              b.flags.clears - clears);
    return false;
  }
  ctx.step(2 * kNumSites + 8);
  return true;
}

// Fail on a copy word that differs from its site's averages at the set event, or a round that meets a copy
void expect_snapshot_rule(Context& ctx) {
  const LogRef& log = ctx.model.log();
  ctx.check(log.rule_breaks() == 0, "%llu breaks of the snapshot rule, the first: %s",
            static_cast<unsigned long long>(log.rule_breaks()), log.first_break().c_str());
}

}  // namespace

WK_SCENARIO(log_slots, "snapshot slots filled with the log unread, drops with the log full, every snapshot "
            "checked, no-snapshot entries and release order", 3000000) {
  using namespace wk;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  Bench b;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  b.sensors.tones.push_back(tone);
  b.sensors.noise_codes = 0.5;
  b.sensors.attach(ctx);
  b.flags.attach(ctx);
  program_quiet_sites(ctx);

  // Short blocks, bin 0 on the tone, and a detector that follows each block
  LoopSpectrum spectrum;
  spectrum.decim = kDecim;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  DetectSetup detect;
  detect.shift = 0;
  detect.set_count = 1;
  detect.clear_count = 1;
  detect.clear_thresh = -1024;
  program_detect(ctx, detect);
  ctx.step(4 * kBlockCycles);
  const uint32_t info = ctx.read(WK_PCU_SNAP_INFO);
  const int words = static_cast<int>(info & 0xFF), slots = static_cast<int>((info >> 16) & 0x1FF);
  ctx.info("%d slots of %d words", slots, words);
  ctx.check(words == (kNumBins + 1) / 2 && slots == 256 / words, "SNAP_INFO 0x%08x", info);

  // Take every slot, or fill the log, whichever comes first, without reading the log
  const int episodes = std::min(slots / kNumSites, 128 / (2 * kNumSites));
  for (int e = 0; e < episodes; ++e)
    if (!episode(ctx, b)) return;
  const uint32_t reserved = ctx.read(WK_PCU_SNAP_STATUS) & WK_PCU_SNAP_STATUS_RESERVED_MASK;
  const uint32_t count = ctx.read(WK_PCU_LOG_COUNT) & 0xFF;
  ctx.info("after %d episodes: %u slots reserved, %u entries", episodes, reserved, count);
  ctx.check(reserved == static_cast<uint32_t>(episodes * kNumSites), "SNAP_STATUS reserved %u", reserved);

  // One more episode: with the log full its events are dropped, otherwise it finds no slot
  const uint32_t drops_before = ctx.read(WK_PCU_LOG_DROP) & 0xFFFF;
  if (!episode(ctx, b)) return;
  const uint32_t drops = (ctx.read(WK_PCU_LOG_DROP) & 0xFFFF) - drops_before;
  const uint32_t no_snapshot = ctx.read(WK_PCU_LOG_NO_SNAPSHOT) & 0xFFFF;
  ctx.info("extra episode: %u dropped, %u without a snapshot", drops, no_snapshot);
  if (count == 128) ctx.check(drops == 2u * kNumSites, "%u events dropped with the log full", drops);

  // Read the whole log; every snapshot entry names the next slot in order
  int next_slot = 0, entries = 0, flagged = 0;
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    ++entries;
    if (e.type == 3) {
      if (e.data & 0x100) {
        ++flagged;
      } else {
        ctx.check(e.data == next_slot, "RES_SET of site %u names slot %u, expected %d", e.index, e.data, next_slot);
        next_slot = (next_slot + 1) % slots;
      }
    }
  }
  ctx.info("read %d entries, %d without a snapshot", entries, flagged);
  ctx.check(static_cast<uint32_t>(flagged) == no_snapshot, "%d flagged entries, LOG_NO_SNAPSHOT %u", flagged,
            no_snapshot);

  // Every snapshot word against the model's copy of the averages
  for (int a = 0; a < slots * words; ++a) ctx.read(static_cast<uint16_t>(WK_PCU_SNAP_WORD(a)));
  ctx.info("read %d snapshot words", slots * words);

  // Popped but not released: a new resonance takes no reserved slot
  if (reserved == static_cast<uint32_t>(slots)) {
    const uint32_t before = ctx.read(WK_PCU_LOG_NO_SNAPSHOT) & 0xFFFF;
    if (!episode(ctx, b)) return;
    const uint32_t after = ctx.read(WK_PCU_LOG_NO_SNAPSHOT) & 0xFFFF;
    ctx.check(after - before == static_cast<uint32_t>(kNumSites), "%u entries without a snapshot, expected %d",
              after - before, kNumSites);
    ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_NO_SNAPSHOT, "NO_SNAPSHOT interrupt status clear");
    while (pop_log(ctx).type != 0) {
    }
  }

  // Releases: out of order and unread ones fail, in order they succeed
  const uint32_t pointer = ctx.read(WK_PCU_SNAP_RELEASE) & 0xFF;
  ctx.write_err(WK_PCU_SNAP_RELEASE, (pointer + 1) % static_cast<uint32_t>(slots));
  ctx.write_ok(WK_PCU_SNAP_RELEASE, pointer);
  ctx.write_ok(WK_PCU_SNAP_RELEASE, (pointer + 1) % static_cast<uint32_t>(slots));

  // Free slots after the releases: the next episode fills them and the rest go without; a snapshot read
  // waits on the copies
  const uint32_t reserved_now = ctx.read(WK_PCU_SNAP_STATUS) & WK_PCU_SNAP_STATUS_RESERVED_MASK;
  const int free_slots = slots - static_cast<int>(reserved_now);
  b.sensors.tones[0].amplitude = 30.0;
  const uint32_t sets = b.flags.sets;
  ctx.wait_until([&]() { return b.flags.sets > sets; }, 12 * kBlockCycles);
  ctx.wait_until([&]() { return ctx.model.log().copy_writes_now(); }, 64);
  const ApbResult r = ctx.access(false, static_cast<uint16_t>(WK_PCU_SNAP_WORD(pointer * words)));
  ctx.info("snapshot read during the copy: %d wait states", r.wait_states);
  ctx.check(r.wait_states > 1, "snapshot read during a copy took %d wait states", r.wait_states);
  b.sensors.tones[0].amplitude = 0.0;
  ctx.step(4 * kBlockCycles);
  int taken = 0;
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type == 3 && !(e.data & 0x100)) ++taken;
  }
  ctx.check(taken == std::min(free_slots, kNumSites), "%d set entries took a slot with %d free", taken, free_slots);
  for (int a = 0; a < 2 * words; ++a)
    ctx.read(static_cast<uint16_t>(WK_PCU_SNAP_WORD((pointer * words + a) % (slots * words))));
  expect_snapshot_rule(ctx);
}

namespace {

using namespace wk;

constexpr uint16_t kCold = 200;
constexpr uint16_t kHot = 900;
constexpr int64_t kResultDelay = 24;

// Missing samples, stray responses and domain 0's temperature, driven over the tone by DUT cycle
struct LoadPins {
  std::map<int64_t, uint32_t> missing;
  std::set<int64_t> stray;
  std::set<int64_t> toggle_heat;
  bool hot = false;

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
      if (toggle_heat.count(driven)) hot = !hot;
      s.domain_temp[0] = hot ? kHot : kCold;
    });
  }
};

// Edges from a pin to its event entering its holding register, measured on the reference
int64_t pin_delay(Context& ctx, int source, const std::function<void(int64_t)>& schedule) {
  const size_t from = ctx.model.log().arrivals().size();
  const int64_t at = ctx.dut_cycle() + 32;
  schedule(at);
  ctx.step(64);
  const auto& arrivals = ctx.model.log().arrivals();
  for (size_t n = from; n < arrivals.size(); ++n)
    if (arrivals[n].source == source && static_cast<int64_t>(arrivals[n].cycle) >= at)
      return static_cast<int64_t>(arrivals[n].cycle) - at;
  ctx.fail("no event from source %d reached the log reference", source);
}

}  // namespace

WK_SCENARIO(log_snapshot_bound, "set events of every site in one round of 64-sample blocks behind sensor faults, "
            "a stray response and a thermal event, with back-to-back log reads and snapshot reads during the copies",
            400000) {
  using namespace wk;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  Bench b;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  b.sensors.tones.push_back(tone);
  b.sensors.noise_codes = 0.5;
  b.sensors.attach(ctx);
  LoadPins pins;
  pins.attach(ctx);
  b.flags.attach(ctx);
  program_fault_sites(ctx, 0, 2);
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, 1);
  ctx.write_ok(WK_PCU_THERM_LIMIT, 800u | (16u << WK_PCU_THERM_LIMIT_HYST_SHIFT));
  ctx.write_ok(WK_PCU_THERM_CTRL, 1);

  // Short blocks, bin 0 on the tone, and a detector that follows each block
  LoopSpectrum spectrum;
  spectrum.decim = kDecim;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  // Set 3 dB under a pure tone's difference, far above what a block of noise reaches at 16 bins
  DetectSetup detect;
  detect.shift = 0;
  detect.set_thresh = -512;
  detect.set_count = 1;
  detect.clear_count = 1;
  detect.clear_thresh = -1024;
  program_detect(ctx, detect);
  ctx.step(4 * kBlockCycles);
  if (!ctx.model.has_log() || !ctx.model.has_resdet()) ctx.fail("the model found no event log or detection unit");
  while (pop_log(ctx).type != 0) {
  }

  // Measure the pins' delays
  const int64_t sense_delay = pin_delay(ctx, LogRef::source_sense(0), [&](int64_t at) { pins.missing[at] |= 1u; });
  const int64_t stray_delay = pin_delay(ctx, LogRef::source_stray(), [&](int64_t at) { pins.stray.insert(at); });
  const int64_t heat_delay = pin_delay(ctx, LogRef::source_thermal(), [&](int64_t at) { pins.toggle_heat.insert(at); });
  ctx.step(4 * kBlockCycles);
  while (pop_log(ctx).type != 0) {
  }

  // Copy of every site's round, at the edge D after its set events at the latest
  const int words = (kNumBins + 1) / 2;
  const int64_t bound = std::max<int64_t>(3 * kNumSites + 33 + kNumSites * words, (9 * kNumSites + 63 + 1) / 2 + words);
  int64_t last_copy = -1;
  ctx.after_edge.push_back([&](const PortSample&) {
    if (ctx.model.log().copy_writes_now()) last_copy = ctx.dut_cycle() + 1;
  });

  const int rounds = static_cast<int>(ctx.opt.get_int("rounds", 4));
  for (int r = 0; r < rounds; ++r) {
    // Alternate rounds flag the even sites only, and the odd ones fault just before the set events
    const bool split = (r % 2 == 1) && kNumSites > 1;
    uint32_t flagged = kNumSites >= 32 ? 0xFFFFFFFFu : (1u << kNumSites) - 1;
    uint32_t faulting = 0;
    if (split) {
      faulting = flagged & 0xAAAAAAAAu;
      flagged &= 0x55555555u;
    }

    // Tone on from just after a boundary, so the next block's round sets the flags at edge H
    const int64_t boundary = ctx.model.spectrum().last_boundary();
    while (ctx.model.spectrum().last_boundary() == boundary) ctx.step();
    const int64_t block_end = ctx.model.spectrum().last_boundary() + static_cast<int64_t>(kBlockCycles);
    const int64_t set_edge = block_end + kResultDelay + 2 * kNumBins + 5;
    b.sensors.tones[0].sites = flagged;
    b.sensors.tones[0].amplitude = 30.0;

    // The other sources enter one edge before the set events
    if (faulting) pins.missing[set_edge - 1 - sense_delay] |= faulting;
    pins.stray.insert(set_edge - 1 - stray_delay);
    pins.toggle_heat.insert(set_edge - 1 - heat_delay);
    const size_t grants_from = ctx.model.log().grants().size();
    const uint32_t sets = b.flags.sets;

    // Back-to-back log reads from a few edges before H, then snapshot reads, while the copies run
    while (ctx.dut_cycle() < set_edge - 8) ctx.step();
    const uint32_t info = ctx.read(WK_PCU_SNAP_INFO);
    const int slots = static_cast<int>((info >> 16) & 0x1FF);
    for (int n = 0; n < 2 * kNumSites + 8; ++n) ctx.read(WK_PCU_LOG_DATA_LO);
    const uint32_t pointer = ctx.read(WK_PCU_SNAP_RELEASE) & 0xFF;
    for (int a = 0; a < kNumSites * words; ++a)
      ctx.read(static_cast<uint16_t>(WK_PCU_SNAP_WORD((pointer * words + a) % (slots * words))));
    ctx.step(kBlockCycles);

    // Every flagged site set at H, and the copies ended within the bound
    ctx.check(b.flags.sets - sets == static_cast<uint32_t>(__builtin_popcount(flagged)), "round %d: %u set events, "
              "expected %d", r, b.flags.sets - sets, __builtin_popcount(flagged));
    for (int s = 0; s < kNumSites; ++s)
      if ((flagged >> s) & 1u)
        ctx.check(b.flags.rose[s] == set_edge, "round %d: site %d set at %lld, expected %lld", r, s,
                  static_cast<long long>(b.flags.rose[s]), static_cast<long long>(set_edge));
    int ahead = 0, taken = 0;
    const auto& grants = ctx.model.log().grants();
    for (size_t n = grants_from; n < grants.size() && taken < __builtin_popcount(flagged); ++n) {
      const int k = grants[n].source;
      if (k >= LogRef::source_res_set(0) && k < LogRef::source_res_set(0) + kNumSites) ++taken;
      else ++ahead;
    }
    ctx.info("round %d: %d sites set at %lld, %d other entries taken among them, last copy word at H + %lld "
             "(bound %lld)", r, __builtin_popcount(flagged), static_cast<long long>(set_edge), ahead,
             static_cast<long long>(last_copy - set_edge), static_cast<long long>(bound));
    ctx.check(last_copy - set_edge <= bound, "round %d: last copy word at H + %lld, beyond %lld", r,
              static_cast<long long>(last_copy - set_edge), static_cast<long long>(bound));

    // Tone off until the flags clear, then read the log and release every slot
    b.sensors.tones[0].amplitude = 0.0;
    const uint32_t clears = b.flags.clears;
    ctx.wait_until([&]() { return b.flags.clears >= clears + __builtin_popcount(flagged); }, 12 * kBlockCycles);
    ctx.step(4 * kBlockCycles);
    while (pop_log(ctx).type != 0) {
    }
    for (;;) {
      const uint32_t reserved = ctx.read(WK_PCU_SNAP_STATUS) & WK_PCU_SNAP_STATUS_RESERVED_MASK;
      if (reserved == 0) break;
      ctx.write_ok(WK_PCU_SNAP_RELEASE, ctx.read(WK_PCU_SNAP_RELEASE) & 0xFF);
    }
    if (ctx.failed()) break;
  }
  ctx.check(ctx.model.log().no_snapshot() == 0, "%llu set entries without a snapshot",
            static_cast<unsigned long long>(ctx.model.log().no_snapshot()));
  expect_snapshot_rule(ctx);
}
