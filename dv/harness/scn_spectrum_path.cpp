// Spectrum path scenarios at the top level

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <memory>
#include <vector>

#include "scenario_util.h"
#include "spectrum_util.h"

namespace wk {
namespace {

constexpr int kMidCode = 512;

// One steady tone, as a fraction num/den of the output rate
struct Tone {
  int num = 1;
  int den = 64;
  double amplitude = 100.0;
  double phase = 0.0;
  bool passband() const { return num * 100 >= den && num * 100 <= 40 * den; }
  uint32_t word() const { return static_cast<uint32_t>((static_cast<uint64_t>(num) << 24) / den) & 0xFFFFFF; }
};

// Sensor codes of every site: a mid-scale level plus its tones, valid every cycle
struct ToneSource {
  int ratio = 4;
  std::vector<std::vector<Tone>> tones = std::vector<std::vector<Tone>>(kNumSites);
  int64_t count = 0;

  int code(int site, int64_t m) const {
    double value = kMidCode;
    for (const Tone& t : tones[site]) {
      const int64_t period = static_cast<int64_t>(t.den) * ratio;
      const int64_t turns = (static_cast<int64_t>(t.num) * m) % period;
      value += t.amplitude * std::cos(2.0 * M_PI * static_cast<double>(turns) / static_cast<double>(period) + t.phase);
    }
    return std::clamp(static_cast<int>(std::lround(value)), 0, 1023);
  }

  void attach(Context& ctx) {
    ctx.before_edge.push_back([this](PortSample& s) {
      for (int site = 0; site < kNumSites; ++site) {
        s.sense_code[site] = static_cast<uint16_t>(code(site, count));
        s.sense_valid[site] = true;
      }
      ++count;
    });
  }
};

// Calibration of 1.0 with no offset, so the spectrum input is the code; sites stay disabled
void calibrate_unity(Context& ctx) {
  for (int site = 0; site < kNumSites; ++site) ctx.write_ok(WK_PCU_SITE_CAL(site), 0x1000u << 16);
}

// Tones on the 1/64 grid, two per site, different at every site
void grid_tones(ToneSource& source, int extra) {
  for (int site = 0; site < kNumSites; ++site) {
    const int first = 1 + (site * 3 + extra) % 24;
    const int second = 1 + (first + 11) % 25;
    source.tones[site] = {{first, 64, 220.0, 0.3 * site}, {second, 64, 110.0, 1.1 + 0.2 * site}};
  }
}

// Bins: the site's tones first, then grid bins between them
SpectrumSetup tone_setup(const ToneSource& source, int ratio, int block_log, bool window, int rotate = 0) {
  SpectrumSetup setup;
  setup.ratio = ratio;
  setup.block_log = block_log;
  setup.window = window;
  for (int site = 0; site < kNumSites; ++site) {
    std::vector<uint32_t> words;
    for (const Tone& t : source.tones[site]) words.push_back(t.word());
    for (int k = 0; static_cast<int>(words.size()) < kNumBins; ++k) {
      words.push_back(static_cast<uint32_t>(((3 + 5 * k) % 26) << 18));
    }
    for (int bin = 0; bin < kNumBins; ++bin) {
      setup.word(site, bin) = words[(bin + kNumBins - rotate % kNumBins) % kNumBins];
    }
  }
  return setup;
}

// Amplitude of the tone under a word, 0 when none
double tone_at(const ToneSource& source, int site, uint32_t word) {
  for (const Tone& t : source.tones[site]) {
    if (t.word() == word && t.passband()) return t.amplitude;
  }
  return 0.0;
}

struct Worst {
  double bin_db = 0.0;
  double wide_db = 0.0;
  int checked = 0;
};

// Check the last results of every site against the reference over the last block's inputs;
// the tones are steady and on the grid, so any N x R window of them gives the same power
void check_results(Context& ctx, const ToneSource& source, const SpectrumTap& tap, const SpectrumSetup& setup,
                   int tag, bool expect_ok, Worst& worst, int max_sites = kNumSites) {
  const size_t count = (size_t{1} << setup.block_log) * static_cast<size_t>(setup.ratio);
  for (int site = 0; site < std::min(kNumSites, max_sites); ++site) {
    const std::vector<double> input = tap.last(site, count);
    if (input.empty()) ctx.fail("no recorded input for site %d", site);
    for (int bin = 0; bin < kNumBins; ++bin) {
      const uint32_t word = setup.words[site * kNumBins + bin];
      const double amplitude = tone_at(source, site, word);
      const uint32_t result = ctx.read(spec_bin_power(site, bin));
      ctx.check((result & kResultArrived) != 0, "site %d bin %d: no result has arrived", site, bin);
      ctx.check(tag_field(result) == tag, "site %d bin %d: tag %d, expected %d", site, bin, tag_field(result), tag);
      const bool ok = expect_ok && setup.enables[site * kNumBins + bin];
      ctx.check(((result & kResultOk) != 0) == ok, "site %d bin %d: OK %d, expected %d", site, bin,
                (result & kResultOk) != 0, ok);
      if (amplitude == 0.0 || !expect_ok) continue;
      const double expected = spectrum_ref_word(input.data(), count, setup.ratio, setup.block_log, setup.window, word);
      const double error = power_field(result) - expected;
      worst.bin_db = std::max(worst.bin_db, std::fabs(error) * kLogLsbDb);
      ++worst.checked;
      ctx.check(std::fabs(error) <= kSpectrumToleranceLsb,
                "site %d bin %d word 0x%06x: power word %d, reference %.1f (%+.3f dB)", site, bin, word,
                power_field(result), expected, error * kLogLsbDb);
    }
    const uint32_t wide = ctx.read(spec_wide_power(site));
    ctx.check(tag_field(wide) == tag, "site %d wideband tag %d, expected %d", site, tag_field(wide), tag);
    ctx.check(((wide & kResultOk) != 0) == expect_ok, "site %d wideband valid bit %d, expected %d", site,
              (wide & kResultOk) != 0, expect_ok);
    if (!expect_ok) continue;
    const double expected = spectrum_ref_wide_word(input.data(), count, setup.block_log);
    const double error = power_field(wide) - expected;
    worst.wide_db = std::max(worst.wide_db, std::fabs(error) * kLogLsbDb);
    ctx.check(std::fabs(error) <= kSpectrumToleranceLsb, "site %d wideband word %d, reference %.1f (%+.3f dB)", site,
              power_field(wide), expected, error * kLogLsbDb);
  }
}

// Step to the cycle after the last result of the next block that ends with the model's tag `tag`
void wait_results(Context& ctx, int tag, uint64_t max_cycles) {
  const uint32_t start = ctx.model.spectrum().blocks();
  const bool found = ctx.wait_until(
      [&]() { return ctx.model.spectrum().blocks() > start && ctx.model.spectrum().tag() == tag; }, max_cycles);
  if (!found) ctx.fail("no block boundary with tag %d within %llu cycles", tag, static_cast<unsigned long long>(max_cycles));
  ctx.step(24 + kNumBins + 2);
}

int option_ratio(Context& ctx) { return static_cast<int>(ctx.opt.get_int("decim", 4)); }
int option_block_log(Context& ctx) {
  const int64_t block = ctx.opt.get_int("block", 256);
  int log = 6;
  while ((int64_t{1} << log) < block && log < 12) ++log;
  return log;
}

}  // namespace

WK_SCENARIO(spectrum_tones, "bin and wideband words of steady tones at every site against the reference", 3000000) {
  ToneSource source;
  source.ratio = option_ratio(ctx);
  grid_tones(source, static_cast<int>(ctx.opt.seed % 7));
  source.attach(ctx);
  SpectrumTap tap;
  tap.attach(ctx);
  calibrate_unity(ctx);

  Worst worst;
  const bool windows[2] = {false, true};
  for (bool window : windows) {
    const SpectrumSetup setup = tone_setup(source, source.ratio, option_block_log(ctx), window);
    ctx.info("R = %d, N = %d, window %s", setup.ratio, 1 << setup.block_log, window ? "on" : "off");
    if (!program_spectrum(ctx, setup)) ctx.fail("the commit did not apply");
    const int tag = ctx.model.spectrum().tag();
    ctx.expect_read(kSpecActive, spec_ctrl_word(setup.block_log, window, setup.ratio), 0xFFFFFFFFu, "SPEC_ACTIVE");

    // The first block after a ratio change is invalid; the next one is checked
    wait_results(ctx, tag, 4u << 20);
    wait_results(ctx, tag, 4u << 20);
    check_results(ctx, source, tap, setup, tag, true, worst);
  }
  if (ctx.opt.get_int("print", 0)) print_bin_powers(ctx);
  ctx.info("worst bin error %.3f dB over %d bins, worst wideband error %.3f dB", worst.bin_db, worst.checked,
           worst.wide_db);
  ctx.check(worst.checked > 0, "no bin was checked");
}

WK_SCENARIO(spectrum_commit, "spectrum writes refused while a commit is pending, illegal encodings and the invalid first block after a ratio change", 3000000) {
  ToneSource source;
  source.ratio = 8;
  grid_tones(source, 2);
  source.attach(ctx);
  SpectrumTap tap;
  tap.attach(ctx);
  calibrate_unity(ctx);

  // Illegal encodings and read-only registers
  const uint32_t legal = spec_ctrl_word(8, false, 8);
  ctx.write_err(kSpecCtrl, spec_ctrl_word(5, false, 8));
  ctx.write_err(kSpecCtrl, spec_ctrl_word(13, false, 8));
  ctx.write_err(kSpecCtrl, spec_ctrl_word(8, false, 2));
  ctx.write_err(kSpecCtrl, spec_ctrl_word(8, false, 5));
  ctx.write_err(kSpecCtrl, spec_ctrl_word(8, false, 66));
  ctx.write_err(kSpecStatus, 0);
  ctx.write_err(kSpecBlockCount, 0);
  ctx.write_err(spec_bin_power(0, 0), 0);
  ctx.write_err(spec_wide_power(0), 0);
  if (kNumBins < 16) ctx.write_err(spec_bin_word(0, kNumBins), 0);
  if (kNumSites < 16) ctx.write_err(spec_bin_word(kNumSites, 0), 0);
  ctx.expect_read(kSpecCtrl, spec_ctrl_word(10, false, 4), 0xFFFFFFFFu, "SPEC_CTRL after refused writes");

  // Commit, then every spectrum write and a second commit are refused until the apply
  SpectrumSetup setup = tone_setup(source, 8, 8, false);
  ctx.write_ok(kSpecCtrl, legal);
  for (int site = 0; site < kNumSites; ++site) {
    for (int bin = 0; bin < kNumBins; ++bin) {
      ctx.write_ok(spec_bin_word(site, bin), setup.word(site, bin) | kBinEnable);
    }
  }
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
  ctx.expect_read(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM, WK_PCU_COMMIT_SPECTRUM, "COMMIT while pending");
  ctx.expect_read(kSpecStatus, 1, 1, "SPEC_STATUS while pending");
  ctx.write_err(kSpecCtrl, spec_ctrl_word(6, true, 4));
  ctx.write_err(spec_bin_word(0, 0), 0x123456 | kBinEnable);
  ctx.write_err(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
  ctx.write_err(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM | WK_PCU_COMMIT_LOOP);
  ctx.expect_read(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM, 0xFFFFFFFFu, "COMMIT after the refused commits");
  ctx.expect_read(kSpecCtrl, legal, 0xFFFFFFFFu, "SPEC_CTRL shadow");
  ctx.expect_read(spec_bin_word(0, 0), setup.word(0, 0) | kBinEnable, 0xFFFFFFFFu, "BIN_WORD shadow");
  if (!poll(ctx, WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM, 0, 100000)) ctx.fail("the commit did not apply");
  ctx.expect_read(kSpecActive, legal, 0xFFFFFFFFu, "SPEC_ACTIVE after the apply");
  const int tag = ctx.model.spectrum().tag();
  ctx.check(tag == 1, "settings tag %d after the first apply", tag);

  // First block after the ratio change: results invalid; second: valid and accurate
  Worst worst;
  wait_results(ctx, tag, 1u << 20);
  check_results(ctx, source, tap, setup, tag, false, worst, 2);
  wait_results(ctx, tag, 1u << 20);
  check_results(ctx, source, tap, setup, tag, true, worst, 2);

  // A commit that keeps R: its first block is valid
  setup = tone_setup(source, 8, 9, true);
  if (!program_spectrum(ctx, setup)) ctx.fail("the second commit did not apply");
  wait_results(ctx, tag + 1, 1u << 20);
  check_results(ctx, source, tap, setup, tag + 1, true, worst, 2);
  ctx.info("worst bin error %.3f dB over %d bins", worst.bin_db, worst.checked);
}

WK_SCENARIO(spectrum_reprogram, "the last block before an apply and the first after it, with N from 4,096 to 64 and every word changed", 3000000) {
  ToneSource source;
  source.ratio = 8;
  grid_tones(source, 4);
  source.attach(ctx);
  SpectrumTap tap;
  tap.attach(ctx);
  calibrate_unity(ctx);
  constexpr int kSitesRead = 2;

  // Long blocks first, settled
  const SpectrumSetup long_setup = tone_setup(source, 8, 12, false);
  if (!program_spectrum(ctx, long_setup)) ctx.fail("the commit did not apply");
  const int tag = ctx.model.spectrum().tag();
  wait_results(ctx, tag, 1u << 20);

  // Commit short blocks with rotated words in the middle of a long block
  const SpectrumSetup short_setup = tone_setup(source, 8, 6, false, 1);
  ctx.step(8000);
  ctx.write_ok(kSpecCtrl, spec_ctrl_word(short_setup.block_log, false, 8));
  for (int site = 0; site < kNumSites; ++site) {
    for (int bin = 0; bin < kNumBins; ++bin) {
      ctx.write_ok(spec_bin_word(site, bin), short_setup.words[site * kNumBins + bin] | kBinEnable);
    }
  }
  ctx.write_ok(WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);

  // The block that ends at the apply edge keeps N = 4,096 and the old words
  Worst worst;
  const uint32_t before = ctx.model.spectrum().blocks();
  if (!ctx.wait_until([&]() { return ctx.model.spectrum().blocks() > before; }, 1u << 20)) {
    ctx.fail("no boundary after the commit");
  }
  ctx.check(ctx.model.spectrum().tag() == tag + 1, "the apply was not at the boundary after the commit");
  ctx.step(24 + kNumBins + 2);
  check_results(ctx, source, tap, long_setup, tag, true, worst, kSitesRead);
  const double old_worst = worst.bin_db;

  // The first short block runs with the new words and N
  wait_results(ctx, tag + 1, 1u << 16);
  Worst fresh;
  check_results(ctx, source, tap, short_setup, tag + 1, true, fresh, kSitesRead);
  ctx.info("last N = 4096 block: worst %.3f dB; first N = 64 block: worst %.3f dB over %d bins", old_worst,
           fresh.bin_db, fresh.checked);
}

WK_SCENARIO(spectrum_fold, "a 62.5 MHz tone at R = 4 raises no bin, and beside an equal 37.5 MHz tone leaves that bin accurate", 3000000) {
  ToneSource source;
  source.ratio = 4;
  for (int site = 0; site < kNumSites; ++site) {
    if (site % 2 == 0) {
      source.tones[site] = {{5, 8, 300.0, 0.4 * site}};
    } else {
      source.tones[site] = {{3, 8, 200.0, 0.1}, {5, 8, 200.0, 1.3 + site}};
    }
  }
  source.attach(ctx);
  SpectrumTap tap;
  tap.attach(ctx);
  calibrate_unity(ctx);

  // Bins at the folding point, 37.5 MHz, and across the band
  SpectrumSetup setup;
  setup.ratio = 4;
  setup.block_log = static_cast<int>(std::max(8, option_block_log(ctx)));
  for (int site = 0; site < kNumSites; ++site) {
    for (int bin = 0; bin < kNumBins; ++bin) {
      setup.word(site, bin) = bin == 0 ? (3u << 21) : static_cast<uint32_t>((2 + 3 * bin) % 26) << 18;
    }
  }
  for (int round = 0; round < 2; ++round) {
    setup.window = round == 1;
    if (!program_spectrum(ctx, setup)) ctx.fail("the commit did not apply");
    const int tag = ctx.model.spectrum().tag();
    wait_results(ctx, tag, 1u << 20);
    wait_results(ctx, tag, 1u << 20);

    const size_t count = (size_t{1} << setup.block_log) * 4;
    double highest = -1e9;
    double worst = 0.0;
    for (int site = 0; site < kNumSites; ++site) {
      const std::vector<double> input = tap.last(site, count);
      for (int bin = 0; bin < kNumBins; ++bin) {
        const uint32_t result = ctx.read(spec_bin_power(site, bin));
        ctx.check((result & kResultOk) != 0, "site %d bin %d: OK clear", site, bin);
        if (site % 2 == 0) {
          // At least 40 dB below a passband tone of the same amplitude
          const double limit = 256.0 * std::log2(std::pow(32.0 * 300.0, 2) / 4.0) - 40.0 / kLogLsbDb;
          highest = std::max(highest, (power_field(result) - limit) * kLogLsbDb);
          ctx.check(power_field(result) <= limit, "site %d bin %d: %.2f dB, above the limit %.2f dB", site, bin,
                    power_field(result) * kLogLsbDb, limit * kLogLsbDb);
        } else if (bin == 0) {
          const double expected = spectrum_ref_word(input.data(), count, 4, setup.block_log, setup.window, 3u << 21);
          worst = std::max(worst, std::fabs(power_field(result) - expected) * kLogLsbDb);
          ctx.check(std::fabs(power_field(result) - expected) <= kSpectrumToleranceLsb,
                    "site %d 37.5 MHz bin: %d, reference %.1f", site, power_field(result), expected);
        }
      }
    }
    ctx.info("window %s: highest bin of a folded tone %.2f dB from the limit, 37.5 MHz bin worst %.3f dB",
             setup.window ? "on" : "off", highest, worst);
  }
}

}  // namespace wk

namespace wk {

WK_SCENARIO(spectrum_apply_edges, "commits placed around L_APPLY before a boundary, with SPEC_STATUS and BLOCK_COUNT read through each apply", 400000) {
  calibrate_unity(ctx);
  const SpectrumRegs& spectrum = ctx.model.spectrum();
  const int64_t block_cycles = 1024 * 4;

  // Commits that land L_APPLY + 1, L_APPLY and L_APPLY - 1 cycles before a boundary, then a
  // commit late in a block with no other write before it
  const int offsets[] = {SpectrumRegs::kApplyLatency + 1, SpectrumRegs::kApplyLatency,
                         SpectrumRegs::kApplyLatency - 1, 600};
  for (const int offset : offsets) {
    if (!ctx.wait_until([&]() { return spectrum.last_boundary() >= 0 && !spectrum.pending(); }, 20000)) {
      ctx.fail("no boundary with nothing pending");
    }
    const int64_t next = spectrum.last_boundary() + block_cycles;
    const int tag = spectrum.tag();
    write_at(ctx, next - offset, WK_PCU_COMMIT, WK_PCU_COMMIT_SPECTRUM);
    ctx.info("commit %d cycles before the boundary at %lld", offset, static_cast<long long>(next));

    // Read through the apply; the model compares every read
    while (ctx.dut_cycle() < next + 4 * block_cycles && spectrum.pending()) {
      ctx.read(kSpecStatus);
      ctx.read(kSpecBlockCount);
    }
    ctx.read(kSpecStatus);
    const int64_t applied = spectrum.last_boundary();
    ctx.check(spectrum.tag() == ((tag + 1) & 0xFF), "no apply after the commit");
    ctx.check(applied == (offset >= SpectrumRegs::kApplyLatency ? next : next + block_cycles),
              "applied at %lld, expected %lld", static_cast<long long>(applied),
              static_cast<long long>(offset >= SpectrumRegs::kApplyLatency ? next : next + block_cycles));
  }
}

}  // namespace wk
