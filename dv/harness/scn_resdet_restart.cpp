// Bin restart on an apply, and RES_BIN_FLAGS reads
#include <functional>
#include <map>
#include <utility>

#include "loop_util.h"
#include "spectrum_util.h"

namespace {

using namespace wk;

constexpr int kBlock = 64;
constexpr int kDecim = 4;
constexpr int64_t kBlockCycles = kBlock * kDecim;
constexpr int64_t kResultDelay = 24;
constexpr double kLoud = 30.0;
constexpr double kSoft = 15.0;

// Missing samples of site 0 over windows of DUT cycles
struct MissPins {
  std::map<int64_t, int64_t> windows;  // first cycle, end cycle

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this, &ctx](PortSample& s) {
      const int64_t driven = ctx.dut_cycle() + 1;
      for (const auto& [from, to] : windows)
        if (driven >= from && driven < to) s.sense_valid[0] = false;
    });
  }
};

struct Bench {
  ToneSensors sensors;
  FlagWatch flags;
  MissPins miss;
  LoopSpectrum spectrum;
  uint32_t word0 = 0;
  uint64_t reads_set = 0;
  uint64_t reads_clear = 0;
  int next_site = 0;
};

// Read RES_BIN_FLAGS back to back, every site in turn and site 0 at every other read, until DUT cycle `end`
void sample_flags(Context& ctx, Bench& b, int64_t end) {
  bool site0 = true;
  while (ctx.dut_cycle() < end - 3) {
    const int site = site0 ? 0 : b.next_site;
    if (!site0) b.next_site = (b.next_site + 1) % kNumSites;
    site0 = !site0;
    const uint32_t flags = ctx.read(static_cast<uint16_t>(WK_PCU_RES_BIN_FLAGS(site)));
    if (flags) ++b.reads_set;
    else ++b.reads_clear;
  }
  while (ctx.dut_cycle() < end) ctx.step();
}

// Commit the spectrum group and return the apply edge
int64_t commit_spectrum(Context& ctx) {
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
  if (!ctx.wait_until([&]() { return !ctx.model.spectrum().pending(); }, 4 * kBlockCycles))
    ctx.fail("the spectrum commit never applied");
  return ctx.model.spectrum().last_boundary();
}

bool bin0_flag(Context& ctx) { return ctx.read(static_cast<uint16_t>(WK_PCU_RES_BIN_FLAGS(0))) & 1u; }

// Two applies back to back at boundaries `A` and `A + N R`: the first writes `first`, the second `second`
// to bin 0 of site 0; `between` runs after the first apply, before the second commit
std::pair<int64_t, int64_t> two_applies(Context& ctx, uint32_t first, uint32_t second,
                                        const std::function<void(int64_t)>& between) {
  ctx.write_ok(static_cast<uint16_t>(bin_word_addr(0, 0)), first);
  const int64_t apply_a = commit_spectrum(ctx);
  between(apply_a);
  ctx.write_ok(static_cast<uint16_t>(bin_word_addr(0, 0)), second);
  const int64_t apply_b = commit_spectrum(ctx);
  if (apply_b != apply_a + kBlockCycles)
    ctx.fail("applies at %lld and %lld, not in consecutive blocks", static_cast<long long>(apply_a),
             static_cast<long long>(apply_b));
  return {apply_a, apply_b};
}

// Bin 0 of site 0 from the round of the block that ends at `block_end`: the flag reads clear after the
// round, the average equals the block's power word once it restarts, and SET_COUNT rounds later the flag is back
void expect_restart(Context& ctx, Bench& b, const char* what, int64_t cleared_round, int64_t restart_round) {
  const int64_t flag_edge = cleared_round + kResultDelay + kNumBins + 4;
  sample_flags(ctx, b, flag_edge + 2);
  ctx.check(!bin0_flag(ctx), "%s: bin 0 of site 0 still flagged after the round of the block that ended at %lld",
            what, static_cast<long long>(cleared_round));
  ctx.check(!(ctx.read(static_cast<uint16_t>(WK_PCU_RES_AVG(0))) & WK_PCU_RES_AVG_FLAG), "%s: RES_AVG flag set",
            what);

  // The restart takes the power word of its result, which BIN_POWER holds until the next block
  sample_flags(ctx, b, restart_round + kResultDelay + kNumBins + 8);
  const uint32_t average = ctx.read(static_cast<uint16_t>(WK_PCU_RES_AVG(0))) & 0xFFFF;
  const uint32_t power = ctx.read(bin_power_addr(0, 0)) & 0xFFFF;
  ctx.info("%s: average %.1f dB, power %.1f dB after the restart", what, word_db(static_cast<int16_t>(average)),
           word_db(static_cast<int16_t>(power)));
  ctx.check(average == power, "%s: RES_AVG 0x%04x after the restart, the block's power word 0x%04x", what, average,
            power);
  ctx.check(!bin0_flag(ctx), "%s: bin 0 flagged again one round after its restart, SET_COUNT is 2", what);

  const int64_t set_edge = restart_round + kBlockCycles + kResultDelay + kNumBins + 4;
  sample_flags(ctx, b, set_edge + 2);
  ctx.check(bin0_flag(ctx), "%s: bin 0 not flagged again two rounds after its restart", what);
}

}  // namespace

WK_SCENARIO(resdet_restart, "a flagged bin disabled and enabled, or moved and moved back, by consecutive applies "
            "with invalid blocks between: its average restarts and its flag clears, with RES_BIN_FLAGS read "
            "throughout", 600000) {
  using namespace wk;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  Bench b;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  tone.sites = 0x55555555u;
  b.sensors.tones.push_back(tone);
  b.sensors.noise_codes = 0.5;
  b.sensors.attach(ctx);
  b.miss.attach(ctx);
  b.flags.attach(ctx);
  program_fault_sites(ctx, 0, 1);
  ctx.write_ok(WK_PCU_FAULT_MISS_LIMIT, 1);

  // Short blocks, bin 0 on tone A and bin 1 on tone B
  b.spectrum.decim = kDecim;
  b.spectrum.block = kBlock;
  b.spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, b.spectrum);
  ToneSensors::Tone second;
  second.hz = bin_hz(b.spectrum, 1);
  second.sites = 0xAAAAAAAAu;
  b.sensors.tones.push_back(second);
  b.word0 = word_of(tone.hz, kDecim) | kBinEnable;
  DetectSetup detect;
  detect.shift = 2;
  detect.set_count = 2;
  detect.clear_count = 2;
  program_detect(ctx, detect);
  ctx.step(4 * kBlockCycles);
  if (!ctx.model.has_resdet()) ctx.fail("the model found no detection unit in this build");

  // Flag bin 0 on the even sites and bin 1 on the odd ones
  b.sensors.tones[0].amplitude = kLoud;
  b.sensors.tones[1].amplitude = kLoud;
  sample_flags(ctx, b, ctx.dut_cycle() + 16 * kBlockCycles);
  ctx.check(ctx.model.resdet().bin_flag(0, 0), "bin 0 of site 0 never flagged");
  if (!bin0_flag(ctx)) ctx.fail("bin 0 of site 0 not flagged on its tone");
  ctx.info("bin 0 of site 0 flagged at %lld", static_cast<long long>(b.flags.rose[0]));

  // A commit that changes nothing leaves the flag and average alone
  const uint32_t clears_before = b.flags.clears;
  const int64_t same = commit_spectrum(ctx);
  sample_flags(ctx, b, same + 3 * kBlockCycles);
  ctx.check(bin0_flag(ctx) && b.flags.clears == clears_before, "a commit with no change cleared bin 0 of site 0");
  ctx.info("commit with no change at %lld: flag kept", static_cast<long long>(same));

  // Disabled by one apply and enabled by the next, a missing sample in the block between, and a softer tone
  const auto [off, on] = two_applies(ctx, b.word0 & ~kBinEnable, b.word0, [&](int64_t apply) {
    b.miss.windows[apply + 100] = apply + 101;
    b.sensors.tones[0].amplitude = kSoft;
  });
  ctx.info("disabled at %lld, enabled at %lld", static_cast<long long>(off), static_cast<long long>(on));
  expect_restart(ctx, b, "disable and enable", on, on + kBlockCycles);

  // Moved and moved back, with site 0 in fault from the end of the block between through its round
  const uint32_t moved = ((word_of(tone.hz, kDecim) + 0x200000) & 0xFFFFFF) | kBinEnable;
  const auto [away, back] = two_applies(ctx, moved, b.word0, [&](int64_t apply) {
    const int64_t end = apply + kBlockCycles;
    b.miss.windows[end - 8] = end + kResultDelay + kNumBins + 8;
    b.sensors.tones[0].amplitude = kLoud;
  });
  ctx.info("moved at %lld, moved back at %lld", static_cast<long long>(away), static_cast<long long>(back));
  expect_restart(ctx, b, "word moved and moved back", back, back + 2 * kBlockCycles);

  // Moved with a valid block between, and moved back
  const auto [there, home] = two_applies(ctx, moved, b.word0, [&](int64_t) { b.sensors.tones[0].amplitude = kSoft; });
  ctx.info("moved at %lld with a valid block, moved back at %lld", static_cast<long long>(there),
           static_cast<long long>(home));
  expect_restart(ctx, b, "word moved with a valid block between", home, home + kBlockCycles);

  // Both bins on every site, then each tone off in turn
  b.sensors.tones[0].sites = b.sensors.tones[1].sites = 0xFFFFFFFFu;
  b.sensors.tones[0].amplitude = kLoud;
  sample_flags(ctx, b, ctx.dut_cycle() + 16 * kBlockCycles);
  const uint32_t both = (1u << 0) | (1u << 1);
  for (int s = 0; s < kNumSites; ++s)
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_RES_BIN_FLAGS(s)), both, 0xFFFF, "RES_BIN_FLAGS with both tones");
  b.sensors.tones[0].amplitude = 0.0;
  sample_flags(ctx, b, ctx.dut_cycle() + 16 * kBlockCycles);
  for (int s = 0; s < kNumSites; ++s)
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_RES_BIN_FLAGS(s)), 1u << 1, 0xFFFF, "RES_BIN_FLAGS with tone B");
  b.sensors.tones[1].amplitude = 0.0;
  sample_flags(ctx, b, ctx.dut_cycle() + 16 * kBlockCycles);
  for (int s = 0; s < kNumSites; ++s)
    ctx.expect_read(static_cast<uint16_t>(WK_PCU_RES_BIN_FLAGS(s)), 0, 0xFFFF, "RES_BIN_FLAGS with no tone");
  ctx.info("RES_BIN_FLAGS read %llu times with a flag set and %llu times clear",
           static_cast<unsigned long long>(b.reads_set), static_cast<unsigned long long>(b.reads_clear));
  ctx.check(b.reads_set > 0 && b.reads_clear > 0, "RES_BIN_FLAGS never read both set and clear");
}
