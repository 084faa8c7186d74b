// Snapshot slots and release order
#include "log_util.h"

WK_SCENARIO(log_slots, "snapshot slots filled with the log unread, drops with the log full, every snapshot "
            "checked, no-snapshot entries and release order", 3000000) {
  using namespace wk;
  ToneBench b;
  start_tone_bench(ctx, b);
  program_quiet_sites(ctx);
  program_short_blocks(ctx);
  ctx.step(4 * kShortBlockCycles);
  const SnapInfo info = read_snap_info(ctx);
  const int words = info.words, slots = info.slots;
  ctx.info("%d slots of %d words", slots, words);
  ctx.check(words == (kNumBins + 1) / 2 && slots == 256 / words, "SNAP_INFO 0x%08x", info.word);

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
  read_snapshot_words(ctx, 0, slots * words);
  ctx.info("read %d snapshot words", slots * words);

  // Popped but not released: a new resonance takes no reserved slot
  if (reserved == static_cast<uint32_t>(slots)) {
    if (!episode_without_snapshot(ctx, b)) return;
    drain_log(ctx);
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
  b.sensors.tones[0].amplitude = kToneCodes;
  const uint32_t sets = b.flags.sets;
  ctx.wait_until([&]() { return b.flags.sets > sets; }, 12 * kShortBlockCycles);
  ctx.wait_until([&]() { return ctx.model.log().copy_writes_now(); }, 64);
  const ApbResult r = ctx.access(false, static_cast<uint16_t>(WK_PCU_SNAP_WORD(pointer * words)));
  ctx.info("snapshot read during the copy: %d wait states", r.wait_states);
  ctx.check(r.wait_states > 1, "snapshot read during a copy took %d wait states", r.wait_states);
  b.sensors.tones[0].amplitude = 0.0;
  ctx.step(4 * kShortBlockCycles);
  int taken = 0;
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type == 3 && !(e.data & 0x100)) ++taken;
  }
  ctx.check(taken == std::min(free_slots, kNumSites), "%d set entries took a slot with %d free", taken, free_slots);
  read_snapshot_words(ctx, static_cast<int>(pointer) * words, 2 * words, slots * words);
  expect_snapshot_rule(ctx);
}
