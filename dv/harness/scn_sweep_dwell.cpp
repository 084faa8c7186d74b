// Sweep of one bin across a tone, with dwell 1 and a longer dwell
#include <cmath>

#include "loop_util.h"
#include "spectrum_util.h"

namespace {

using namespace wk;

constexpr int kBlockLog = 8;
constexpr int kBlock = 1 << kBlockLog;
constexpr int kDecim = 4;
constexpr uint64_t kBlockCycles = kBlock * kDecim;
constexpr int kResultDelay = 24;  // bin 0 leaves 24 cycles after the strobe of the block's last sample

// Run one sweep and check its points, its peak and its end
void sweep(Context& ctx, const SpectrumTap& tap, int site, int dwell, uint32_t start, uint32_t step, int count,
           uint32_t tone_word) {
  ctx.write_ok(WK_PCU_SWEEP_CTRL, static_cast<uint32_t>(site) | (static_cast<uint32_t>(dwell) << 8));
  ctx.write_ok(WK_PCU_SWEEP_START, start);
  ctx.write_ok(WK_PCU_SWEEP_STEP, step);
  ctx.write_ok(WK_PCU_SWEEP_COUNT, static_cast<uint32_t>(count));
  ctx.write_ok(WK_PCU_SWEEP_CMD, WK_PCU_SWEEP_CMD_START);
  ctx.model.spectrum().set_tag_unsure();
  ctx.write_err(WK_PCU_SWEEP_STEP, step);
  ctx.info("sweep of site %d bin 0: %d words from 0x%06x by 0x%06x, dwell %d", site, count, start, step, dwell);

  const bool done = poll(ctx, WK_PCU_SWEEP_CMD, 1, 0, (static_cast<uint64_t>(count) * dwell + 4) * kBlockCycles);
  ctx.check(done, "sweep still running after %d blocks", count * dwell + 4);

  // Every counted block against the reference over the same input codes
  const auto& points = ctx.model.resdet().sweep_points();
  ctx.check(points.size() == static_cast<size_t>(count * dwell), "%zu sweep points, expected %d", points.size(),
            count * dwell);
  // The floor is the highest reference, over the same blocks, of a word far from the tone
  std::vector<double> reference;
  double floor_word = -1e9;
  const uint32_t far_word = (tone_word + (40u << (24 - kBlockLog))) & 0xFFFFFFu;
  for (const auto& p : points) {
    const std::vector<double> codes =
        tap.ending_at(site, static_cast<int64_t>(p.cycle) - kResultDelay - spectrum_decimator_delay(kDecim),
                      static_cast<size_t>(kBlock * kDecim));
    reference.push_back(spectrum_ref_word(codes.data(), codes.size(), kDecim, kBlockLog, false, p.word));
    floor_word = std::max(floor_word, spectrum_ref_word(codes.data(), codes.size(), kDecim, kBlockLog, false, far_word));
  }
  int checked = 0;
  for (size_t n = 0; n < points.size(); ++n) {
    const auto& p = points[n];
    ctx.info("  point %zu: word 0x%06x (%.3f MHz) power %d, reference %.1f", n, p.word,
             hz_of(p.word, kDecim) / 1e6, p.power, reference[n]);
    if (reference[n] < floor_word + 20.0 / kLogLsbDb) continue;
    ++checked;
    ctx.check(std::fabs(p.power - reference[n]) <= kSpectrumToleranceLsb, "point %zu: power %d, reference %.1f", n,
              p.power, reference[n]);
  }
  const uint32_t peak_word = ctx.read(WK_PCU_SWEEP_PEAK_WORD) & 0xFFFFFF;
  const int peak_power = static_cast<int16_t>(ctx.read(WK_PCU_SWEEP_PEAK_POWER) & 0xFFFF);
  ctx.info("peak at 0x%06x (%.3f MHz), power %d; %d points 20 dB or more above the floor (%.0f) checked",
           peak_word, hz_of(peak_word, kDecim) / 1e6, peak_power, checked, floor_word);
  ctx.check(peak_word == tone_word, "peak word 0x%06x, the tone is at 0x%06x", peak_word, tone_word);
  ctx.check(checked >= dwell, "only %d points were far enough above the floor to check", checked);
  ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SWEEP_DONE, "SWEEP_DONE interrupt status clear");
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SWEEP_DONE);
}

}  // namespace

WK_SCENARIO(sweep_dwell, "a sweep across a tone with dwell 1 and dwell 3, every point against the reference, "
            "and the peak on the tone", 2000000) {
  using namespace wk;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  SpectrumTap tap;
  tap.attach(ctx);
  ToneSensors sensors;
  ToneSensors::Tone tone;
  const int tone_bin = static_cast<int>(ctx.opt.get_int("tone_bin", 60));
  tone.hz = kClockHz / kDecim * tone_bin / kBlock;
  tone.amplitude = 20.0;
  sensors.tones.push_back(tone);
  sensors.noise_codes = 0.5;
  sensors.attach(ctx);
  program_quiet_sites(ctx);

  LoopSpectrum spectrum;
  spectrum.decim = kDecim;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  ctx.step(2 * kBlockCycles);

  // Words on the block's grid, from four grid steps below the tone to four above, then half-grid steps
  const uint32_t grid = 1u << (24 - kBlockLog);
  const uint32_t tone_word = static_cast<uint32_t>(tone_bin) * grid;
  const int site = kNumSites - 1;
  sweep(ctx, tap, site, 1, tone_word - 4 * grid, grid, 9, tone_word);
  // Half-grid steps put the points next to the tone on its main lobe, so they are checked too
  sweep(ctx, tap, 0, 3, tone_word - grid, grid / 2, 5, tone_word);
}
