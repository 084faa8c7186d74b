// Detection on noise alone, then its latency on a tone
#include "loop_util.h"

WK_SCENARIO(resdet_noise, "noise alone raises no flag at any site, then a tone on bin 0 is flagged within its "
            "persistence count", 2000000) {
  using namespace wk;
  constexpr int kBlock = 256;
  constexpr int kDecim = 4;
  constexpr uint64_t kBlockCycles = kBlock * kDecim;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  ToneSensors sensors;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  sensors.tones.push_back(tone);
  sensors.noise_codes = ctx.opt.get_double("noise", 2.0);
  sensors.attach(ctx);
  FlagWatch flags;
  flags.attach(ctx);
  program_quiet_sites(ctx);

  LoopSpectrum spectrum;
  spectrum.decim = kDecim;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  const DetectSetup detect;
  program_detect(ctx, detect);

  // Noise alone
  const int blocks = static_cast<int>(ctx.opt.get_int("blocks", 40));
  ctx.info("noise of %.1f codes rms for %d blocks", sensors.noise_codes, blocks);
  ctx.step(blocks * kBlockCycles);
  const uint32_t noise_flags = ctx.read(WK_PCU_RES_FLAGS);
  for (int s = 0; s < kNumSites; ++s)
    for (int b = 0; b < kNumBins; ++b) ctx.read(static_cast<uint16_t>(WK_PCU_RES_AVG(16 * s + b)));
  ctx.info("noise alone: RES_FLAGS 0x%x, %u set events", noise_flags, flags.sets);
  ctx.check(noise_flags == 0 && flags.sets == 0, "noise alone raised flags 0x%x (%u set events)", noise_flags,
            flags.sets);

  // A tone on bin 0 of every site
  const int64_t start = ctx.dut_cycle();
  sensors.tones[0].amplitude = 20.0;
  const bool all = ctx.wait_until([&]() { return flags.sets >= static_cast<uint32_t>(kNumSites); },
                                  (detect.set_count + 6) * kBlockCycles);
  const int64_t latency = *std::max_element(flags.rose.begin(), flags.rose.end()) - start;
  ctx.info("tone flagged at every site %lld cycles after it started (%.2f blocks of %llu cycles)",
           static_cast<long long>(latency), static_cast<double>(latency) / kBlockCycles,
           static_cast<unsigned long long>(kBlockCycles));
  ctx.check(all, "the tone was flagged at %u of %d sites", flags.sets, kNumSites);
  // A SHIFT 2 average takes about five blocks to climb from the noise floor past the threshold
  const int bound = 5 + detect.set_count + 3;
  ctx.check(latency <= static_cast<int64_t>(bound * kBlockCycles), "detection took %lld cycles, more than %d blocks",
            static_cast<long long>(latency), bound);
  ctx.expect_read(WK_PCU_RES_FLAGS, (1u << kNumSites) - 1, 0xFFFF, "RES_FLAGS with the tone");
}
