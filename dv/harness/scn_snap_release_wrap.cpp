// Snapshot release across the end of the slot range
#include "log_util.h"

namespace {

using namespace wk;

struct Bench : ToneBench {
  int slots = 0;
  int words = 0;
  int next_slot = 0;        // slot the next snapshot entry must name
  int release_pointer = 0;  // slot the next release must name
  std::vector<int> unreleased;
  int releases = 0;
  int wraps = 0;
};

// Read the log; every snapshot entry names the next slot, and its words are read back
void read_entries(Context& ctx, Bench& b) {
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type != WK_PCU_EVENT_RES_SET) continue;
    ctx.check(!(e.data & 0x100), "RES_SET of site %u without a snapshot", e.index);
    ctx.check(e.data == b.next_slot, "RES_SET of site %u names slot %u, expected %d", e.index, e.data, b.next_slot);
    read_snapshot_words(ctx, e.data * b.words, b.words);
    b.unreleased.push_back(e.data & 0xFF);
    b.next_slot = (b.next_slot + 1) % b.slots;
  }
}

// Release the oldest `count` slots in order, each after a refused release of its neighbour
void release(Context& ctx, Bench& b, size_t count) {
  for (size_t n = 0; n < count && !b.unreleased.empty(); ++n) {
    const int slot = b.unreleased.front();
    ctx.check(slot == b.release_pointer, "slot %d is next to release, the pointer should be at %d", slot,
              b.release_pointer);
    ctx.expect_read(WK_PCU_SNAP_RELEASE, static_cast<uint32_t>(b.release_pointer), 0xFF, "SNAP_RELEASE");
    ctx.write_err(WK_PCU_SNAP_RELEASE, static_cast<uint32_t>((slot + 1) % b.slots));
    if (slot == b.slots - 1) ctx.write_err(WK_PCU_SNAP_RELEASE, static_cast<uint32_t>(b.slots & 0xFF));
    ctx.write_ok(WK_PCU_SNAP_RELEASE, static_cast<uint32_t>(slot));
    b.unreleased.erase(b.unreleased.begin());
    b.release_pointer = (b.release_pointer + 1) % b.slots;
    ++b.releases;
    if (b.release_pointer == 0) {
      ++b.wraps;
      ctx.info("release pointer wrapped to 0 after %d releases, %zu slots still reserved", b.releases,
               b.unreleased.size());
      ctx.expect_read(WK_PCU_SNAP_RELEASE, 0, 0xFF, "SNAP_RELEASE after the wrap");
    }
  }
  ctx.read(WK_PCU_SNAP_STATUS);
}

}  // namespace

WK_SCENARIO(snap_release_wrap, "snapshots taken and released in order until the release pointer wraps, with "
            "reserved slots on both sides of the wrap, against the log reference", 1200000) {
  using namespace wk;
  Bench b;
  start_tone_bench(ctx, b);
  program_quiet_sites(ctx);
  program_short_blocks(ctx);
  ctx.step(4 * kShortBlockCycles);
  if (!ctx.model.has_log() || !ctx.model.has_resdet()) ctx.fail("the model found no event log or detection unit");
  const SnapInfo info = read_snap_info(ctx);
  b.words = info.words;
  b.slots = info.slots;
  ctx.info("%d slots of %d words", b.slots, b.words);
  drain_log(ctx);

  // Keep one episode's slots reserved behind the next, so the reserved range spans the wrap
  const int target = b.slots + 2 * kNumSites;
  int episodes = 0;
  while (b.releases < target) {
    if (!episode(ctx, b, true)) return;
    ++episodes;
    read_entries(ctx, b);
    const size_t keep = std::min<size_t>(kNumSites, b.slots / 4);
    if (b.unreleased.size() > keep) release(ctx, b, b.unreleased.size() - keep);
    if (ctx.failed()) return;
  }
  release(ctx, b, b.unreleased.size());
  ctx.info("%d episodes, %d releases, %d wraps, allocation pointer at %d", episodes, b.releases, b.wraps, b.next_slot);
  ctx.check(b.wraps >= 1, "the release pointer never wrapped");
  ctx.expect_read(WK_PCU_SNAP_STATUS, 0, 0x1FF, "SNAP_STATUS reserved after the last release");
  ctx.write_err(WK_PCU_SNAP_RELEASE, static_cast<uint32_t>(b.release_pointer));
  ctx.check(ctx.model.log().no_snapshot() == 0, "%llu set entries without a snapshot",
            static_cast<unsigned long long>(ctx.model.log().no_snapshot()));
  expect_snapshot_rule(ctx);
}
