// Detection floor against a flagged tone
#include "loop_util.h"

namespace {

using namespace wk;

constexpr uint16_t kResFloor = 0x402C;
constexpr int kBootVid = 150;

// Power word of a level in dB
uint32_t floor_word(double db) { return static_cast<uint16_t>(static_cast<int16_t>(std::lround(db * 256.0 / (10.0 * std::log10(2.0))))); }

}  // namespace

WK_SCENARIO(resdet_floor, "a flagged tone cleared by raising RES_FLOOR above its bin, held clear while the floor stands, "
            "and flagged again once the floor is at its bottom", 2000000) {
  using namespace wk;
  constexpr int kBlock = 64;
  const uint64_t block_cycles = kBlock * 4;

  // A tone on site 0, bin 0, over a small noise floor
  ToneSensors sensors;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  tone.sites = 1u;
  sensors.tones.push_back(tone);
  sensors.noise_codes = 0.5;
  sensors.attach(ctx);
  FlagWatch flags;
  flags.attach(ctx);
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, kBootVid);
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, kBootVid, 20);
  program_quiet_sites(ctx);
  ctx.expect_read(kResFloor, 0x0A00, 0xFFFF, "RES_FLOOR after reset");

  LoopSpectrum spectrum;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  DetectSetup detect;
  detect.shift = 0;
  detect.set_count = 2;
  detect.clear_count = 2;
  detect.clear_thresh = -1280;
  program_detect(ctx, detect);

  // Flag the tone at the reset floor
  sensors.tones[0].amplitude = 30.0;
  if (!ctx.wait_until([&]() { return flags.sets > 0; }, 16 * block_cycles)) ctx.fail("site 0 was never flagged");
  const uint32_t word = ctx.read(bin_power_addr(0, 0)) & 0xFFFF;
  ctx.info("site 0 flagged at %lld with bin 0 at %.1f dB", static_cast<long long>(flags.rose[0]),
           word_db(static_cast<int16_t>(word)));

  // A floor 6 dB above the bin clears the flag within CLEAR_COUNT rounds and keeps it clear
  const double above = word_db(static_cast<int16_t>(word)) + 6.0;
  ctx.write_ok(kResFloor, floor_word(above));
  ctx.info("RES_FLOOR at %.1f dB", above);
  if (!ctx.wait_until([&]() { return flags.clears > 0; }, 8 * block_cycles)) ctx.check(false, "the floor did not clear the flag");
  ctx.info("site 0 cleared at %lld", static_cast<long long>(flags.fell[0]));
  const uint32_t sets = flags.sets;
  ctx.step(12 * block_cycles);
  ctx.check(flags.sets == sets, "site 0 flagged again under the floor");
  ctx.expect_read(WK_PCU_RES_FLAGS, 0, 1, "RES_FLAGS under the floor");

  // A floor 6 dB under the bin lets it flag again
  ctx.write_ok(kResFloor, floor_word(above - 12.0));
  if (!ctx.wait_until([&]() { return flags.sets > sets; }, 8 * block_cycles)) ctx.check(false, "no flag with the floor under the bin");
  ctx.expect_read(WK_PCU_RES_FLAGS, 1, 1, "RES_FLAGS over the floor");

  // A weak tone under the reset floor clears, and flags again once the floor is at its bottom
  sensors.tones[0].amplitude = 0.6;
  ctx.write_ok(kResFloor, 0x0A00);
  const uint32_t clears = flags.clears;
  if (!ctx.wait_until([&]() { return flags.clears > clears; }, 12 * block_cycles))
    ctx.check(false, "the weak tone kept its flag under the reset floor");
  const uint32_t weak = ctx.read(bin_power_addr(0, 0)) & 0xFFFF;
  const uint32_t wide = ctx.read(wide_power_addr(0)) & 0xFFFF;
  ctx.info("0.6-code tone: bin 0 %.1f dB, wideband %.1f dB, cleared under the reset floor",
           word_db(static_cast<int16_t>(weak)), word_db(static_cast<int16_t>(wide)));
  const uint32_t sets_weak = flags.sets;
  ctx.write_ok(kResFloor, 0x8000);
  if (!ctx.wait_until([&]() { return flags.sets > sets_weak; }, 12 * block_cycles))
    ctx.check(false, "the weak tone did not flag with the floor at its bottom");
  ctx.expect_read(WK_PCU_RES_FLAGS, 1, 1, "RES_FLAGS for the weak tone with the floor at its bottom");

  // With CLEAR_THRESH at its reset value only the floor clears a flag, once the tone stops
  ctx.write_ok(WK_PCU_RES_CLEAR, 0x8000u | (4u << 16));
  ctx.write_ok(kResFloor, 0x0A00);
  sensors.tones[0].amplitude = 30.0;
  ctx.step(8 * block_cycles);
  ctx.expect_read(WK_PCU_RES_FLAGS, 1, 1, "RES_FLAGS for the tone with the reset clear threshold");
  const uint32_t clears_reset = flags.clears;
  sensors.tones[0].amplitude = 0.0;
  if (!ctx.wait_until([&]() { return flags.clears > clears_reset; }, 16 * block_cycles))
    ctx.check(false, "the flag did not clear under the floor with CLEAR_THRESH at its reset value");
  ctx.info("tone stopped: cleared at %lld with CLEAR_THRESH at -32768", static_cast<long long>(flags.fell[0]));
  ctx.step(4 * block_cycles);
}
