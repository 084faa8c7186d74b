// Folding tone with detection and damping on
#include <cmath>
#include <string>
#include <vector>

#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kBootVid = 150;

struct Readout {
  double highest_margin = -1e9;  // bin 0 minus wideband, less SET_THRESH, in power words
  std::vector<int> bin;
  std::string line;
};

// Bin 0 against the wideband word of every site, as detection compares them
Readout read_bin0(Context& ctx, int16_t set_thresh) {
  Readout r;
  char text[96];
  for (int s = 0; s < kNumSites; ++s) {
    const uint32_t bin = ctx.read(bin_power_addr(s, 0));
    const uint32_t wide = ctx.read(wide_power_addr(s));
    const int difference = static_cast<int16_t>(bin & 0xFFFF) - static_cast<int16_t>(wide & 0xFFFF);
    r.bin.push_back(static_cast<int16_t>(bin & 0xFFFF));
    r.highest_margin = std::max(r.highest_margin, static_cast<double>(difference - set_thresh));
    std::snprintf(text, sizeof text, " site %d %.1f/%.1f dB", s, word_db(static_cast<int16_t>(bin & 0xFFFF)),
                  word_db(static_cast<int16_t>(wide & 0xFFFF)));
    r.line += text;
  }
  return r;
}

}  // namespace

WK_SCENARIO(fold_detect, "a 62.5 MHz tone at R = 4 with detection and damping on raises no flag and starts no "
            "damping, and the same tone at 37.5 MHz does", 2000000) {
  using namespace wk;
  const int block = static_cast<int>(ctx.opt.get_int("block", 256));
  const double amplitude = ctx.opt.get_double("amplitude", 30.0);
  const int blocks = static_cast<int>(ctx.opt.get_int("blocks", 40));
  const uint64_t block_cycles = static_cast<uint64_t>(block) * 4;

  // Every site carries the tone over a noise floor
  ToneSensors sensors;
  ToneSensors::Tone tone;
  tone.hz = 62.5e6;
  sensors.tones.push_back(tone);
  sensors.noise_codes = ctx.opt.get_double("noise", 2.0);
  sensors.attach(ctx);
  FlagWatch flags;
  flags.attach(ctx);
  uint64_t pulse_cycles = 0;
  ctx.after_edge.push_back([&pulse_cycles](const PortSample& s) {
    for (int c = 0; c < kNumCores; ++c) pulse_cycles += s.core_throttle[c] == 1;
  });
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, kBootVid);
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, kBootVid, 20);
  program_quiet_sites(ctx);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.activity[c] = 1.0;

  // Bin 0 of every site on 37.5 MHz, where 62.5 MHz folds at R = 4
  LoopSpectrum spectrum;
  spectrum.decim = 4;
  spectrum.block = block;
  spectrum.f_res = 37.5e6;
  spectrum.window = ctx.opt.get_int("window", 0) != 0;
  if (!program_loop_spectrum(ctx, spectrum)) ctx.fail("spectrum settings were not applied");
  const DetectSetup detect;
  program_detect(ctx, detect);
  DampSetup damp;
  damp.tight_rate = 2;
  damp.tight_depth = 8;
  program_damp(ctx, damp);
  ctx.info("tone %.1f codes at %.1f MHz, noise %.1f codes, R = 4, N = %d, bin 0 at %.1f MHz", amplitude,
           tone.hz / 1e6, sensors.noise_codes, block, spectrum.f_res / 1e6);

  // Folding tone: no flag, no tight domain, no pulse
  sensors.tones[0].amplitude = amplitude;
  ctx.step(static_cast<uint64_t>(blocks) * block_cycles);
  const Readout folded = read_bin0(ctx, detect.set_thresh);
  ctx.info("62.5 MHz: bin 0 and wideband%s", folded.line.c_str());
  ctx.info("62.5 MHz: bin 0 above the wideband by at most %.1f dB less than SET_THRESH; %u flag sets, %llu pulse "
           "core-cycles",
           -folded.highest_margin * 10.0 * std::log10(2.0) / 256.0, flags.sets,
           static_cast<unsigned long long>(pulse_cycles));
  ctx.check(flags.sets == 0, "the folding tone flagged %u sites", flags.sets);
  ctx.expect_read(WK_PCU_RES_FLAGS, 0, (1u << kNumSites) - 1, "RES_FLAGS under the folding tone");
  ctx.expect_read(WK_PCU_DAMP_TIGHT, 0, 0xFF, "DAMP_TIGHT under the folding tone");
  ctx.check(pulse_cycles == 0, "damping pulsed on %llu core-cycles under the folding tone",
            static_cast<unsigned long long>(pulse_cycles));

  // The same tone in the passband on bin 0 flags every site and tightens damping
  sensors.tones[0].hz = 37.5e6;
  pulse_cycles = 0;
  ctx.step(static_cast<uint64_t>(blocks) * block_cycles);
  const Readout direct = read_bin0(ctx, detect.set_thresh);
  ctx.info("37.5 MHz: bin 0 and wideband%s", direct.line.c_str());
  ctx.info("37.5 MHz: %u flag sets, %llu pulse core-cycles", flags.sets, static_cast<unsigned long long>(pulse_cycles));
  ctx.check(flags.sets >= static_cast<uint32_t>(kNumSites), "the passband tone flagged %u sites of %d", flags.sets,
            kNumSites);
  ctx.check(pulse_cycles > 0, "no damping pulse under the passband tone");

  // The bin under the folding tone holds noise as well, so this is a lower bound of the rejection
  double least = 1e9;
  for (int s = 0; s < kNumSites; ++s)
    least = std::min(least, word_db(static_cast<int16_t>(direct.bin[s] - folded.bin[s])));
  ctx.info("62.5 MHz reads at least %.1f dB under 37.5 MHz on bin 0 at every site, noise included", least);
  sensors.tones[0].amplitude = 0.0;
  ctx.step(4 * block_cycles);
}
