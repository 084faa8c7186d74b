// Sweep of one bin across a tone, with dwell 1 and a longer dwell
#include <algorithm>
#include <cmath>

#include "loop_util.h"
#include "spectrum_util.h"

namespace {

using namespace wk;

constexpr int kBlockLog = 8;
constexpr int kBlock = 1 << kBlockLog;
constexpr int kDecim = 4;
constexpr int64_t kBlockCycles = kBlock * kDecim;
constexpr int64_t kResultDelay = 24;  // bin 0 leaves 24 cycles after the strobe of the block's last sample
constexpr uint32_t kWordMask = 0xFFFFFF;
constexpr double kCheckedAboveFloorDb = 20.0;

// Boundary edges of the spectrum reference, by the DUT cycle they end
struct Boundaries {
  std::vector<int64_t> cycles;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this, &ctx](const PortSample&) {
      const int64_t b = ctx.model.spectrum().last_boundary();
      if (b >= 0 && (cycles.empty() || cycles.back() != b)) cycles.push_back(b);
    });
  }
};

// Run one sweep and check the result of every counted block against the reference over its input
void sweep(Context& ctx, const SpectrumTap& tap, const Boundaries& boundaries, int site, int dwell, uint32_t start,
           uint32_t step, int count, uint32_t tone_word) {
  ctx.write_ok(WK_PCU_SWEEP_CTRL, static_cast<uint32_t>(site) | (static_cast<uint32_t>(dwell) << 8));
  ctx.write_ok(WK_PCU_SWEEP_START, start);
  ctx.write_ok(WK_PCU_SWEEP_STEP, step);
  ctx.write_ok(WK_PCU_SWEEP_COUNT, static_cast<uint32_t>(count));

  // Start in mid-block so that B(0) is the next boundary
  while (ctx.dut_cycle() - boundaries.cycles.back() < kBlockCycles / 4 ||
         ctx.dut_cycle() - boundaries.cycles.back() > kBlockCycles / 2)
    ctx.step();
  ctx.write_ok(WK_PCU_SWEEP_CMD, WK_PCU_SWEEP_CMD_START);
  const int64_t b0 = boundaries.cycles.back() + kBlockCycles;
  ctx.model.spectrum().set_tag_unsure();
  ctx.write_err(WK_PCU_SWEEP_STEP, step);
  ctx.info("sweep of site %d bin 0: %d words from 0x%06x by 0x%06x, dwell %d, B(0) at %lld", site, count, start,
           step, dwell, static_cast<long long>(b0));

  const bool done = poll(ctx, WK_PCU_SWEEP_CMD, 1, 0, (static_cast<uint64_t>(count) * dwell + 4) * kBlockCycles);
  ctx.check(done, "sweep still running after %d blocks", count * dwell + 4);

  // Counted blocks end at B(2) to B(count * dwell + 1), each in the cycle of its last sample
  const auto& points = ctx.model.resdet().sweep_points();
  const int blocks = count * dwell;
  ctx.check(points.size() == static_cast<size_t>(blocks), "%zu counted results, expected %d", points.size(), blocks);
  const size_t span = static_cast<size_t>(kBlock * kDecim);
  const uint32_t far_word = (tone_word + (40u << (24 - kBlockLog))) & kWordMask;
  std::vector<double> reference(points.size());
  double floor_word = -1e9;
  for (size_t i = 0; i < points.size(); ++i) {
    const int64_t n = static_cast<int64_t>(i) + 2;
    const int64_t boundary = b0 + n * kBlockCycles;
    const uint32_t word = (start + static_cast<uint32_t>((n - 2) / dwell) * step) & kWordMask;
    const auto& p = points[i];
    ctx.check(p.word == word && static_cast<int64_t>(p.cycle) == boundary + kResultDelay,
              "block B(%lld): word 0x%06x in cycle %llu, expected 0x%06x in cycle %lld", static_cast<long long>(n),
              p.word, static_cast<unsigned long long>(p.cycle), word, static_cast<long long>(boundary + kResultDelay));
    const std::vector<double> codes = tap.ending_at(site, boundary - spectrum_reference_lead(kDecim), span);
    reference[i] = spectrum_ref_word(codes.data(), codes.size(), kDecim, kBlockLog, false, word);
    floor_word = std::max(floor_word, spectrum_ref_word(codes.data(), codes.size(), kDecim, kBlockLog, false, far_word));
  }

  // Every point, which the comb keeps 20 dB above the floor
  int checked = 0;
  for (size_t i = 0; i < points.size(); ++i) {
    const auto& p = points[i];
    const double above_db = (reference[i] - floor_word) * kLogLsbDb;
    ctx.info("  block B(%zu): word 0x%06x (%.3f MHz) power %d, reference %.1f, %.1f dB above the floor", i + 2,
             p.word, hz_of(p.word, kDecim) / 1e6, p.power, reference[i], above_db);
    ctx.check(above_db >= kCheckedAboveFloorDb, "block B(%zu) is only %.1f dB above the floor, so the tolerance does "
              "not apply to it", i + 2, above_db);
    ctx.check(p.ok, "block B(%zu) has its OK bit clear", i + 2);
    ctx.check(std::fabs(p.power - reference[i]) <= kSpectrumToleranceLsb, "block B(%zu): power %d, reference %.1f",
              i + 2, p.power, reference[i]);
    ++checked;
  }
  const uint32_t peak_word = ctx.read(WK_PCU_SWEEP_PEAK_WORD) & kWordMask;
  const int peak_power = static_cast<int16_t>(ctx.read(WK_PCU_SWEEP_PEAK_POWER) & 0xFFFF);
  ctx.info("peak at 0x%06x (%.3f MHz), power %d; %d of %zu counted results checked, floor %.0f", peak_word,
           hz_of(peak_word, kDecim) / 1e6, peak_power, checked, points.size(), floor_word);
  ctx.check(peak_word == tone_word, "peak word 0x%06x, the tone is at 0x%06x", peak_word, tone_word);
  ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SWEEP_DONE, "SWEEP_DONE interrupt status clear");
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SWEEP_DONE);
}

}  // namespace

WK_SCENARIO(sweep_dwell, "a sweep across a tone and a comb around it with dwell 1 and dwell 3, every counted "
            "result against the reference, and the peak on the tone", 2000000) {
  using namespace wk;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  SpectrumTap tap;
  tap.attach(ctx);
  Boundaries boundaries;
  boundaries.attach(ctx);

  // A strong tone on the grid with weaker ones on the four grid steps either side, so every swept word
  // sees a line well above the noise
  ToneSensors sensors;
  const int tone_bin = static_cast<int>(ctx.opt.get_int("tone_bin", 60));
  for (int k = -4; k <= 4; ++k) {
    ToneSensors::Tone tone;
    tone.hz = kClockHz / kDecim * (tone_bin + k) / kBlock;
    tone.amplitude = k == 0 ? 20.0 : 4.0;
    sensors.tones.push_back(tone);
  }
  sensors.noise_codes = 0.5;
  sensors.attach(ctx);
  program_quiet_sites(ctx);

  LoopSpectrum spectrum;
  spectrum.decim = kDecim;
  spectrum.block = kBlock;
  spectrum.f_res = kClockHz / kDecim * tone_bin / kBlock;
  program_loop_spectrum(ctx, spectrum);
  ctx.step(2 * kBlockCycles);
  if (boundaries.cycles.empty()) ctx.fail("the spectrum reference saw no block boundary");

  // Words on the grid from four steps below the tone to four above, then half-grid steps across it
  const uint32_t grid = 1u << (24 - kBlockLog);
  const uint32_t tone_word = static_cast<uint32_t>(tone_bin) * grid;
  sweep(ctx, tap, boundaries, kNumSites - 1, 1, tone_word - 4 * grid, grid, 9, tone_word);
  sweep(ctx, tap, boundaries, 0, 3, tone_word - grid, grid / 2, 5, tone_word);
}
