// Snapshot release across the end of the slot range
#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kBlock = 64;
constexpr int kDecim = 4;
constexpr uint64_t kBlockCycles = kBlock * kDecim;

struct Bench {
  ToneSensors sensors;
  FlagWatch flags;
  int slots = 0;
  int words = 0;
  int next_slot = 0;        // slot the next snapshot entry must name
  int release_pointer = 0;  // slot the next release must name
  std::vector<int> unreleased;
  int releases = 0;
  int wraps = 0;
};

// Tone on every site until all flags set, then off until all clear
bool episode(Context& ctx, Bench& b) {
  const uint32_t sets = b.flags.sets, clears = b.flags.clears;
  b.sensors.tones[0].amplitude = 30.0;
  const bool set = ctx.wait_until([&]() { return b.flags.sets >= sets + kNumSites; }, 12 * kBlockCycles);
  b.sensors.tones[0].amplitude = 0.0;
  const bool clear = ctx.wait_until([&]() { return b.flags.clears >= clears + kNumSites; }, 12 * kBlockCycles);
  ctx.step(2 * kNumSites + 8);
  ctx.check(set && clear, "episode: %u of %d sites set and %u cleared", b.flags.sets - sets, kNumSites,
            b.flags.clears - clears);
  return set && clear;
}

// Read the log; every snapshot entry names the next slot, and its words are read back
void read_entries(Context& ctx, Bench& b) {
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type != WK_PCU_EVENT_RES_SET) continue;
    ctx.check(!(e.data & 0x100), "RES_SET of site %u without a snapshot", e.index);
    ctx.check(e.data == b.next_slot, "RES_SET of site %u names slot %u, expected %d", e.index, e.data, b.next_slot);
    for (int w = 0; w < b.words; ++w) ctx.read(static_cast<uint16_t>(WK_PCU_SNAP_WORD(e.data * b.words + w)));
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
  if (!ctx.model.has_log() || !ctx.model.has_resdet()) ctx.fail("the model found no event log or detection unit");
  const uint32_t info = ctx.read(WK_PCU_SNAP_INFO);
  b.words = static_cast<int>(info & 0xFF);
  b.slots = static_cast<int>((info >> 16) & 0x1FF);
  ctx.info("%d slots of %d words", b.slots, b.words);
  while (pop_log(ctx).type != 0) {
  }

  // Keep one episode's slots reserved behind the next, so the reserved range spans the wrap
  const int target = b.slots + 2 * kNumSites;
  int episodes = 0;
  while (b.releases < target) {
    if (!episode(ctx, b)) return;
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
  const LogRef& log = ctx.model.log();
  ctx.check(log.rule_breaks() == 0, "%llu breaks of the snapshot rule, the first: %s",
            static_cast<unsigned long long>(log.rule_breaks()), log.first_break().c_str());
}
