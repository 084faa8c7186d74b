// Reset with drops waiting and in the middle of a snapshot copy
#include <vector>

#include "log_util.h"

namespace {

using namespace wk;

constexpr int kWords = LogRef::kSlotWords;

// A stray response and a trip pin change every cycle while on
struct Storm {
  bool on = false;
  bool trip = false;

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this](PortSample& s) {
      if (on) {
        trip = !trip;
        s.vr_rsp_valid[0] = true;
        s.vr_rsp_error[0] = false;
      }
      s.therm_trip = trip;
    });
  }
};

struct Bench : ToneBench {
  Storm storm;
};

// Sites, short blocks with bin 0 on the tone, and a detector that follows each block
void program(Context& ctx) {
  program_quiet_sites(ctx);
  program_short_blocks(ctx);
}

// Word `word` of a copy of the site's averages as they stand now
uint32_t packed_averages(Context& ctx, int site, int word) {
  const ResdetRef& r = ctx.model.resdet();
  const int bin0 = 2 * word, bin1 = 2 * word + 1;
  const uint32_t low = bin0 < kNumBins ? static_cast<uint16_t>(r.average(site, bin0)) : 0u;
  const uint32_t high = bin1 < kNumBins ? static_cast<uint16_t>(r.average(site, bin1)) : 0u;
  return low | (high << 16);
}

// The reference's snapshot memory; every word must be known
std::vector<uint32_t> memory(Context& ctx) {
  std::vector<uint32_t> words(LogRef::kWords);
  for (int a = 0; a < LogRef::kWords; ++a)
    if (!ctx.model.log().memory_word(a, &words[a]) && a < kNumSites * kWords)
      ctx.fail("snapshot word %d unknown to the reference", a);
  return words;
}

// Queue a read that is set up in cycle 0 after a reset of `cycles` cycles
ApbResult read_over_reset(Context& ctx, uint16_t addr, int cycles) {
  ApbResult out;
  bool done = false;
  ApbOp op;
  op.addr = addr;
  op.done = [&](const ApbResult& r) {
    out = r;
    done = true;
  };
  ctx.apb.push(op);
  ctx.reset(cycles);
  if (!ctx.wait_until([&]() { return done; }, 20)) ctx.fail("read of 0x%04x set up in cycle 0 did not complete", addr);
  ctx.check(!out.error && out.dut_cycle == 2 && out.wait_states == 1,
            "read of 0x%04x set up in cycle 0: PSLVERR %d, %d wait states, done in cycle %lld", addr, out.error,
            out.wait_states, static_cast<long long>(out.dut_cycle));
  return out;
}

// Drops at the last edge before reset, with events held, are not counted
void reset_with_drops(Context& ctx, Bench& b, int cycles) {
  b.storm.on = true;
  if (!ctx.wait_until([&]() { return ctx.model.log().size() == LogRef::kDepth; }, 4096)) ctx.fail("the log never filled");
  ctx.step(50);
  const LogRef& log = ctx.model.log();
  if (!ctx.wait_until([&]() { return log.drops_pending() > 0 && log.held(LogRef::source_stray()); }, 64))
    ctx.fail("no drop at the edge before reset");
  uint32_t care = 0;
  ctx.info("reset of %d cycles with %u drops waiting and the stray event held, LOG_DROP %u before it", cycles,
           log.drops_pending(), log.read(0x00C, &care) & 0xFFFF);
  b.storm.on = false;
  b.storm.trip = false;
  const ApbResult first = read_over_reset(ctx, WK_PCU_LOG_DROP, cycles);
  ctx.check(first.rdata == 0, "LOG_DROP read in cycle 0 gave %u", first.rdata);
  ctx.step(40);
  ctx.expect_read(WK_PCU_LOG_DROP, 0, 0xFFFF, "LOG_DROP after reset");
  ctx.expect_read(WK_PCU_LOG_COUNT, 0, 0xFF, "LOG_COUNT after reset");
  ctx.expect_read(WK_PCU_IRQ_STATUS, 0, WK_PCU_IRQ_LOG | WK_PCU_IRQ_LOG_DROP, "IRQ_STATUS after reset");
  ctx.expect_read(WK_PCU_LOG_DATA_LO, 0, 0xFFFFFFFFu, "LOG_DATA_LO after reset");
}

}  // namespace

WK_SCENARIO(log_reset_copy, "reset with drops waiting and events held, and reset at the edge of each word of a "
            "snapshot copy: the slot keeps its old words from there on, read from cycle 0", 1500000) {
  using namespace wk;
  Bench b;
  start_tone_bench(ctx, b);
  b.storm.attach(ctx);
  ctx.step(20);
  if (!ctx.model.has_log()) ctx.fail("the model found no event log in this build");

  // Drops waiting at reset, for a one-cycle and a longer reset
  reset_with_drops(ctx, b, 1);
  reset_with_drops(ctx, b, 3);

  // Fill the first slots with complete copies
  program(ctx);
  b.sensors.tones[0].amplitude = kToneCodes;
  if (!ctx.wait_until([&]() { return b.flags.sets >= static_cast<uint32_t>(kNumSites); }, 12 * kShortBlockCycles))
    ctx.fail("%u of %d sites set", b.flags.sets, kNumSites);
  const LogRef& log = ctx.model.log();
  if (!ctx.wait_until([&]() { return log.reserved() >= static_cast<uint32_t>(kNumSites) && !log.copy_writes_now(); },
                      64 * kWords * kNumSites))
    ctx.fail("the copies never ended");
  b.sensors.tones[0].amplitude = 0.0;
  std::vector<uint32_t> old = memory(ctx);
  read_snapshot_words(ctx, 0, kNumSites * kWords);

  // Cut a copy at each word of the first slot, then in the middle of the second
  struct Cut {
    int slot;
    int word;
  };
  std::vector<Cut> cuts;
  for (int w = 0; w < kWords; ++w) cuts.push_back({0, w});
  if (kNumSites > 1) cuts.push_back({1, kWords / 2});
  const double noise[] = {2.0, 0.5, 1.0, 3.0, 0.25};
  int round = 0;
  for (const Cut& cut : cuts) {
    // A new round after a plain reset, at another noise level so that the averages differ
    ctx.reset(4);
    b.sensors.noise_codes = noise[round++ % 5];
    program(ctx);
    ctx.step(2 * kShortBlockCycles);
    b.sensors.tones[0].amplitude = kToneCodes;

    // Follow the copies word by word up to the edge that would write the cut word
    std::vector<uint32_t> fresh = old;
    uint32_t would_write = 0;
    const uint64_t end = ctx.cycle() + 12 * kShortBlockCycles;
    for (;;) {
      if (ctx.cycle() > end) ctx.fail("no copy reached slot %d word %d", cut.slot, cut.word);
      if (log.copy_slot() >= 0) {
        const int address = log.copy_slot() * kWords + log.copy_word();
        const uint32_t value = packed_averages(ctx, log.copy_site(), log.copy_word());
        if (log.copy_slot() == cut.slot && log.copy_word() == cut.word) {
          would_write = value;
          break;
        }
        fresh[address] = value;
      }
      ctx.step();
    }
    b.sensors.tones[0].amplitude = 0.0;
    const int cut_address = cut.slot * kWords + cut.word;
    ctx.info("reset at the edge of slot %d word %d, which would write 0x%08x over 0x%08x", cut.slot, cut.word,
             would_write, old[cut_address]);
    ctx.check(would_write != old[cut_address], "slot %d word %d: the new copy equals the old word", cut.slot,
              cut.word);

    // Read the cut word in cycle 0, then every word of the slots
    const ApbResult first = read_over_reset(ctx, static_cast<uint16_t>(WK_PCU_SNAP_WORD(cut_address)), 2);
    ctx.check(first.rdata == old[cut_address], "slot %d word %d read 0x%08x in cycle 0, its old word is 0x%08x",
              cut.slot, cut.word, first.rdata, old[cut_address]);
    ctx.expect_read(WK_PCU_SNAP_STATUS, 0, 0xFFFFFFFFu, "SNAP_STATUS after reset");
    int changed = 0;
    for (int a = 0; a < kNumSites * kWords; ++a) {
      const uint32_t word = ctx.read(static_cast<uint16_t>(WK_PCU_SNAP_WORD(a)));
      ctx.check(word == fresh[a], "snapshot word %d (slot %d word %d) reads 0x%08x, expected 0x%08x", a, a / kWords,
                a % kWords, word, fresh[a]);
      if (fresh[a] != old[a]) ++changed;
    }
    ctx.info("%d words written before the cut, all with new values", changed);
    ctx.check(changed == cut_address, "%d words changed before the cut at word %d", changed, cut_address);
    old = fresh;
  }
}
