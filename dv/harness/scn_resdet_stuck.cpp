// Stuck sensor while resonance is flagged
#include "loop_util.h"

WK_SCENARIO(resdet_stuck, "a site's flag holds while its sensor is stuck, and moves again after the fault clears",
            2000000) {
  using namespace wk;
  constexpr int kBlock = 64;
  constexpr uint64_t kBlockCycles = kBlock * 4;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  ToneSensors sensors;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  sensors.tones.push_back(tone);
  sensors.noise_codes = 0.5;
  sensors.attach(ctx);
  FlagWatch flags;
  flags.attach(ctx);
  ctx.write_ok(WK_PCU_FAULT_STUCK_LIMIT, 32);
  ctx.write_ok(WK_PCU_FAULT_GOOD_LIMIT, 64);
  program_quiet_sites(ctx);
  LoopSpectrum spectrum;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  DetectSetup detect;
  detect.shift = 1;
  detect.set_count = 2;
  detect.clear_count = 2;
  detect.clear_thresh = -1024;
  program_detect(ctx, detect);
  const uint32_t all = (1u << kNumSites) - 1u;

  // Flag every site
  sensors.tones[0].amplitude = 30.0;
  ctx.wait_until([&]() { return flags.sets >= static_cast<uint32_t>(kNumSites); }, 20 * kBlockCycles);
  ctx.expect_read(WK_PCU_RES_FLAGS, all, 0xFFFF, "RES_FLAGS with the tone");

  // Site 0 sticks; the tone goes away everywhere
  const int64_t now = ctx.dut_cycle();
  sensors.stuck_from[0] = now + 10;
  sensors.stuck_to[0] = now + 10 + 12 * static_cast<int64_t>(kBlockCycles);
  sensors.tones[0].amplitude = 0.0;
  ctx.step(10 * kBlockCycles);
  const uint32_t live = ctx.read(WK_PCU_FAULT_LIVE) & 1u;
  const uint32_t held = ctx.read(WK_PCU_RES_FLAGS);
  ctx.info("site 0 in fault %u, RES_FLAGS 0x%x with the tone gone", live, held);
  ctx.check(live == 1, "site 0 not in fault while its sensor is stuck");
  ctx.check(held == 1u, "RES_FLAGS 0x%x: site 0 should hold its flag and the others clear", held);

  // The fault clears and the flag follows the spectrum again
  ctx.step(6 * kBlockCycles + 64 + 10 * kBlockCycles);
  const uint32_t after = ctx.read(WK_PCU_RES_FLAGS);
  ctx.info("after the fault: FAULT_LIVE %u, RES_FLAGS 0x%x", ctx.read(WK_PCU_FAULT_LIVE) & 1u, after);
  ctx.check(after == 0, "RES_FLAGS 0x%x after the fault cleared", after);
}
