// Snapshot slots and release order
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
