// Event log and snapshot helpers
#pragma once

#include <cstdint>

#include "loop_util.h"

namespace wk {

// Short blocks with bin 0 on the tone
constexpr int kShortBlock = 64;
constexpr int kShortDecim = 4;
constexpr uint64_t kShortBlockCycles = kShortBlock * kShortDecim;
constexpr double kToneHz = 25e6;
constexpr double kToneCodes = 30.0;

// Tone sensors and the model's flag events
struct ToneBench {
  ToneSensors sensors;
  FlagWatch flags;
};

// Set the plants, add a silent tone over light noise, and attach the sensors and the flag watch
inline void start_tone_bench(Context& ctx, ToneBench& b) {
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  ToneSensors::Tone tone;
  tone.hz = kToneHz;
  b.sensors.tones.push_back(tone);
  b.sensors.noise_codes = 0.5;
  b.sensors.attach(ctx);
  b.flags.attach(ctx);
}

// Program short blocks and a detector that follows each block
inline void program_short_blocks(Context& ctx) {
  LoopSpectrum spectrum;
  spectrum.decim = kShortDecim;
  spectrum.block = kShortBlock;
  spectrum.f_res = kToneHz;
  program_loop_spectrum(ctx, spectrum);
  DetectSetup detect;
  detect.shift = 0;
  detect.set_count = 1;
  detect.clear_count = 1;
  detect.clear_thresh = -1024;
  program_detect(ctx, detect);
}

// Turn the tone on until every site sets, then off until every site clears.
// With `settle_always` the settling steps also run after a failed wait, before the failure is recorded.
inline bool episode(Context& ctx, ToneBench& b, bool settle_always = false) {
  const uint32_t sets = b.flags.sets, clears = b.flags.clears;
  b.sensors.tones[0].amplitude = kToneCodes;
  const bool set = ctx.wait_until([&]() { return b.flags.sets >= sets + kNumSites; }, 12 * kShortBlockCycles);
  b.sensors.tones[0].amplitude = 0.0;
  const bool clear = ctx.wait_until([&]() { return b.flags.clears >= clears + kNumSites; }, 12 * kShortBlockCycles);
  const bool done = set && clear;
  if (done || settle_always) ctx.step(2 * kNumSites + 8);
  ctx.check(done, "episode: %u of %d sites set and %u cleared", b.flags.sets - sets, kNumSites,
            b.flags.clears - clears);
  return done;
}

// Run an episode with every slot reserved: each site logs an entry without a snapshot
inline bool episode_without_snapshot(Context& ctx, ToneBench& b) {
  const uint32_t before = ctx.read(WK_PCU_LOG_NO_SNAPSHOT) & 0xFFFF;
  if (!episode(ctx, b)) return false;
  const uint32_t after = ctx.read(WK_PCU_LOG_NO_SNAPSHOT) & 0xFFFF;
  ctx.check(after - before == static_cast<uint32_t>(kNumSites), "%u entries without a snapshot, expected %d",
            after - before, kNumSites);
  ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_NO_SNAPSHOT, "NO_SNAPSHOT interrupt status clear");
  return true;
}

// Pop entries until the log reads empty; returns how many were popped
inline int drain_log(Context& ctx) {
  int entries = 0;
  while (pop_log(ctx).type != 0) ++entries;
  return entries;
}

// SNAP_INFO fields
struct SnapInfo {
  uint32_t word = 0;
  int words = 0;
  int slots = 0;
};

inline SnapInfo read_snap_info(Context& ctx) {
  SnapInfo info;
  info.word = ctx.read(WK_PCU_SNAP_INFO);
  info.words = static_cast<int>(info.word & 0xFF);
  info.slots = static_cast<int>((info.word >> 16) & 0x1FF);
  return info;
}

// Read `count` snapshot words from `first` on, wrapping at `wrap` words when it is set
inline void read_snapshot_words(Context& ctx, int first, int count, int wrap = 0) {
  for (int a = 0; a < count; ++a) {
    const int address = wrap > 0 ? (first + a) % wrap : first + a;
    ctx.read(static_cast<uint16_t>(WK_PCU_SNAP_WORD(address)));
  }
}

// Fail on a copy word that differs from its site's averages at the set event, or a round that meets a copy
inline void expect_snapshot_rule(Context& ctx) {
  const LogRef& log = ctx.model.log();
  ctx.check(log.rule_breaks() == 0, "%llu breaks of the snapshot rule, the first: %s",
            static_cast<unsigned long long>(log.rule_breaks()), log.first_break().c_str());
}

}  // namespace wk
