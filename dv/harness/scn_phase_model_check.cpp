// Reference model sensitivity on the phase path
#include <algorithm>
#include <cmath>
#include <memory>

#include "scenario_util.h"
#include "spectrum_util.h"
#include "loop_util.h"

// A second model sees the DUT's samples with single-cycle faults planted in its
// copy of the outputs once every site has locked. The sites stay disabled for
// the droop path, so a high stretch is the predicted request alone. Every
// planted fault must be reported, and the main model must report none.
WK_SCENARIO(phase_model_check, "a second model flags every fault planted in its copy of the stretch, read data and "
            "PSLVERR while trackers predict", 400000) {
  using namespace wk;
  const double hz = ctx.opt.get_double("f", 25e6);
  const double level = 600.0;
  const double amplitude = 40.0;
  const int block_log = 8;
  const int ratio = 4;

  struct Shadow {
    Model model{1};
    bool armed = false;
    uint64_t planted = 0;
    uint64_t stretch_high = 0;
    uint64_t stretch_low = 0;
    uint64_t read_data = 0;
    uint64_t slave_error = 0;
  };
  auto shadow = std::make_shared<Shadow>();
  auto rng = std::make_shared<std::mt19937_64>(ctx.opt.seed * 7919 + 3);
  ctx.after_edge.push_back([shadow, rng](const PortSample& s) {
    PortSample copy = s;
    // Plant on one response in four and on one other cycle in 40, on a domain with a mask site
    if (shadow->armed && s.rst_n && s.pready && (*rng)() % 4 == 0) {
      if ((*rng)() % 2 == 0) {
        copy.prdata ^= 1u << ((*rng)() % 32);
        ++shadow->read_data;
      } else {
        copy.pslverr = !copy.pslverr;
        ++shadow->slave_error;
      }
      ++shadow->planted;
    } else if (shadow->armed && s.rst_n && (*rng)() % 40 == 0) {
      const int domain = static_cast<int>((*rng)() % std::min(kNumSites, kNumDomains));
      copy.clk_stretch[domain] = !copy.clk_stretch[domain];
      ++(s.clk_stretch[domain] ? shadow->stretch_high : shadow->stretch_low);
      ++shadow->planted;
    }
    shadow->model.edge(copy);
  });

  // Start the second model at a reset of its own
  ctx.hold_reset(true);
  ctx.step(2);
  ctx.hold_reset(false);

  // Tone on every sensor, in codes, with a small dither
  auto cycle = std::make_shared<uint64_t>(0);
  ctx.before_edge.push_back([cycle, hz, level, amplitude](PortSample& s) {
    const double phase = 2.0 * M_PI * hz * static_cast<double>(*cycle) / kClockHz;
    for (int site = 0; site < kNumSites; ++site) {
      const double dither = static_cast<double>((*cycle * 7 + static_cast<uint64_t>(site) * 3) % 5) - 2.0;
      s.sense_code[site] = static_cast<uint16_t>(std::lround(level + amplitude * std::cos(phase) + dither));
      s.sense_valid[site] = true;
    }
    ++*cycle;
  });

  // Bin 0 half a bin spacing above the tone, the other bins away from it
  ctx.info("programming the spectrum, bin 0 half a bin above %.3f MHz", hz / 1e6);
  const double rate = kClockHz / ratio;
  const double spacing = rate / (1 << block_log);
  SpectrumSetup spectrum;
  spectrum.block_log = block_log;
  spectrum.ratio = ratio;
  const double others[] = {0.03, 0.09, 0.15, 0.21, 0.29, 0.33, 0.39};
  for (int site = 0; site < kNumSites; ++site) {
    spectrum.word(site, 0) = spectrum_word((hz + spacing / 2) / rate);
    for (int bin = 1; bin < kNumBins; ++bin)
      spectrum.word(site, bin) = spectrum_word(others[(bin - 1) % 7] + 0.004 * ((bin - 1) / 7));
  }
  ctx.check(program_spectrum(ctx, spectrum, 100000), "spectrum commit did not apply");

  DetectSetup detect;
  detect.shift = 1;
  detect.clear_thresh = -1024;
  program_detect(ctx, detect);
  for (int site = 0; site < kNumSites; ++site) ctx.write_ok(WK_PCU_SITE_MASK(site), 1u << (site % kNumDomains));
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_PHASE_LOST);
  ctx.write_ok(WK_PCU_STRETCH_WIDTH, 64);
  ctx.write_ok(WK_PCU_PHASE_SITE_EN, (1u << kNumSites) - 1u);
  ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);

  // Wait for every tracker to lock, as the main model has it
  ctx.info("waiting for every tracker to lock");
  const bool locked = ctx.wait_until(
      [&]() {
        for (int site = 0; site < kNumSites; ++site)
          if (!ctx.model.phase().tracker(site).lk) return false;
        return true;
      },
      120000);
  ctx.check(locked, "not every tracker locked within 120,000 cycles");
  if (!locked) return;

  // Plant faults under phase register reads and locked writes
  shadow->armed = true;
  // Go on past 300 rounds until 20 faults sit on predicted stretch, which one site gives rarely
  for (int round = 0; round < 300 || (shadow->stretch_high < 20 && round < 3000); ++round) {
    const int site = static_cast<int>(ctx.rng() % kNumSites);
    ctx.read(WK_PCU_PHASE_STATE(site));
    ctx.read(WK_PCU_PHASE_FREQ(site));
    ctx.read(WK_PCU_PHASE_AMP_I(site));
    if (round % 20 == 0) {
      const ApbResult result = ctx.access(true, WK_PCU_PHASE_AMP, 512);
      ctx.check(result.error, "PHASE_AMP written without PSLVERR while ENABLE is 1");
    }
    ctx.step(ctx.rng() % 40);
    if (round % 100 == 99)
      ctx.info("%d rounds, %llu faults planted, shadow model errors %d", round + 1,
               static_cast<unsigned long long>(shadow->planted), shadow->model.errors());
  }
  shadow->armed = false;

  ctx.info("planted %llu faults (stretch high %llu, stretch low %llu, read data %llu, PSLVERR %llu); shadow model "
           "errors %d; main model errors %d",
           static_cast<unsigned long long>(shadow->planted), static_cast<unsigned long long>(shadow->stretch_high),
           static_cast<unsigned long long>(shadow->stretch_low), static_cast<unsigned long long>(shadow->read_data),
           static_cast<unsigned long long>(shadow->slave_error), shadow->model.errors(), ctx.model.errors());
  ctx.check(shadow->stretch_high >= 20, "only %llu faults planted on a predicted stretch",
            static_cast<unsigned long long>(shadow->stretch_high));
  ctx.check(shadow->read_data + shadow->slave_error >= 20, "only %llu faults planted on read responses",
            static_cast<unsigned long long>(shadow->read_data + shadow->slave_error));
  ctx.check(static_cast<uint64_t>(shadow->model.errors()) == shadow->planted,
            "the shadow model reported %d errors for %llu planted faults", shadow->model.errors(),
            static_cast<unsigned long long>(shadow->planted));
}
