// Sweep settings refused while a sweep runs
#include <algorithm>

#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kBlockLog = 6;
constexpr int kBlock = 1 << kBlockLog;
constexpr int kDecim = 4;
constexpr int64_t kBlockCycles = kBlock * kDecim;
constexpr int64_t kResultDelay = 24;
constexpr uint32_t kWordMask = 0xFFFFFF;

// Boundary edges of the spectrum reference, by the DUT cycle they end
struct Boundaries {
  std::vector<int64_t> cycles;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this, &ctx](const PortSample&) {
      const int64_t b = ctx.model.spectrum().last_boundary();
      if (b >= 0 && (cycles.empty() || cycles.back() != b)) cycles.push_back(b);
    });
  }

  bool seen(int64_t cycle) const { return std::find(cycles.begin(), cycles.end(), cycle) != cycles.end(); }
};

struct Settings {
  int site = 0;
  int bin = 0;
  uint32_t dwell = 1;
  uint32_t start = 0;
  uint32_t step = 0;
  uint32_t count = 1;

  uint32_t ctrl() const { return static_cast<uint32_t>(site) | (static_cast<uint32_t>(bin) << 4) | (dwell << 8); }
};

const char* kNames[4] = {"SWEEP_CTRL", "SWEEP_START", "SWEEP_STEP", "SWEEP_COUNT"};
const uint16_t kAddrs[4] = {WK_PCU_SWEEP_CTRL, WK_PCU_SWEEP_START, WK_PCU_SWEEP_STEP, WK_PCU_SWEEP_COUNT};

uint32_t held_value(const Settings& s, int reg) {
  switch (reg) {
    case 0: return s.ctrl();
    case 1: return s.start;
    case 2: return s.step;
    default: return s.count;
  }
}

// A legal value for the register that differs from the one held
uint32_t other_value(const Settings& s, int reg) {
  Settings o = s;
  o.site = (s.site + 1) % kNumSites;
  o.bin = (s.bin + 1) % kNumBins;
  o.dwell = s.dwell > 1 ? 1 : s.dwell + 3;
  switch (reg) {
    case 0: return o.ctrl();
    case 1: return (s.start ^ 0x123456u) & kWordMask;
    case 2: return (s.step + 0x10000u) & kWordMask;
    default: return (s.count + 2) & 0xFFF;
  }
}

// Check that a refused write left its register as programmed
void expect_held(Context& ctx, const Settings& s, int reg, const char* when) {
  const uint32_t value = ctx.read(kAddrs[reg]);
  ctx.check(value == held_value(s, reg), "%s reads 0x%06x %s, programmed 0x%06x", kNames[reg], value, when,
            held_value(s, reg));
}

// Write each register at once, expecting PSLVERR
void write_all_refused(Context& ctx, const Settings& s, const char* when) {
  for (int reg = 0; reg < 4; ++reg) {
    ctx.write_err(kAddrs[reg], other_value(s, reg));
    expect_held(ctx, s, reg, when);
  }
}

// Complete a write at the edge that ends DUT cycle `when` and return its PSLVERR
bool write_error_at(Context& ctx, int64_t when, int reg, const Settings& s) {
  return write_at(ctx, when, kAddrs[reg], other_value(s, reg)).error;
}

// Run one sweep with writes refused all through it, then check its steps, end and peak
void sweep(Context& ctx, const Boundaries& boundaries, const Settings& s, uint32_t tone_word, bool odd) {
  const uint32_t dwell = std::max<uint32_t>(s.dwell, 1), count = std::max<uint32_t>(s.count, 1);
  const int64_t blocks = static_cast<int64_t>(dwell) * count;
  ctx.info("sweep of site %d bin %d: DWELL %u, SWEEP_COUNT %u, words from 0x%06x by 0x%06x", s.site, s.bin, s.dwell,
           s.count, s.start, s.step);
  ctx.write_ok(WK_PCU_SWEEP_CTRL, s.ctrl());
  ctx.write_ok(WK_PCU_SWEEP_START, s.start);
  ctx.write_ok(WK_PCU_SWEEP_STEP, s.step);
  ctx.write_ok(WK_PCU_SWEEP_COUNT, s.count);
  ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_SWEEP_DONE);
  while (pop_log(ctx).type != 0) {
  }

  // Start in mid-block so that B(0) is the next boundary
  while (ctx.dut_cycle() - boundaries.cycles.back() < kBlockCycles / 4 ||
         ctx.dut_cycle() - boundaries.cycles.back() > kBlockCycles / 2)
    ctx.step();
  const ApbResult started = ctx.access(true, WK_PCU_SWEEP_CMD, WK_PCU_SWEEP_CMD_START);
  ctx.check(!started.error, "SWEEP_CMD.START completed with PSLVERR");
  ctx.model.spectrum().set_tag_unsure();
  const int64_t b0 = boundaries.cycles.back() + kBlockCycles;
  const int64_t last_boundary = b0 + (blocks + 1) * kBlockCycles;
  const int64_t wide_cycle = last_boundary + kResultDelay + kNumBins;
  ctx.info("  started at %lld, B(0) at %lld, last counted block ends at %lld, its round closes at %lld",
           static_cast<long long>(started.dut_cycle), static_cast<long long>(b0),
           static_cast<long long>(last_boundary), static_cast<long long>(wide_cycle));

  // Every register right after the start
  write_all_refused(ctx, s, "after the start");

  // With a dwell above 1, SWEEP_CTRL with dwell 1 at the boundary where each step's first block starts, where
  // the new dwell would end the step early, and the other registers in turn at the boundaries between
  int refused = 0, placed = 0;
  for (int64_t n = 0; n <= blocks + 1; ++n) {
    const int64_t when = b0 + n * kBlockCycles;
    if (ctx.dut_cycle() > when - 2) continue;
    const bool step_start = dwell > 1 && n >= 1 && (n - 1) % static_cast<int64_t>(dwell) == 0;
    const int reg = step_start ? 0 : static_cast<int>(dwell > 1 ? 1 + n % 3 : n % 4);
    ++placed;
    if (write_error_at(ctx, when, reg, s)) ++refused;
    else ctx.check(false, "%s written at boundary B(%lld) completed without PSLVERR", kNames[reg], static_cast<long long>(n));
    expect_held(ctx, s, reg, "after a write at a boundary");
  }
  ctx.check(placed >= static_cast<int>(blocks), "only %d writes placed on boundaries", placed);

  // Around the end: the sweep ends at the edge of cycle w and SWEEP_CMD reads 0 from cycle w + 2. The reference
  // decides a write by SWEEP_CMD in its setup cycle, as the spectrum group does, so the last write refused is
  // the one that completes in cycle w + 2.
  const int end_reg = static_cast<int>(blocks % 4);
  const int64_t first_end = wide_cycle + (odd ? 1 : 0);
  const bool refused_first = write_error_at(ctx, first_end, end_reg, s);
  const bool refused_second = write_error_at(ctx, first_end + 2, end_reg, s);
  ctx.check(refused_first, "%s written in cycle w + %lld completed without PSLVERR", kNames[end_reg],
            static_cast<long long>(first_end - wide_cycle));
  if (odd) {
    ctx.check(!refused_second, "%s written in cycle w + 3 completed with PSLVERR", kNames[end_reg]);
    ctx.expect_read(kAddrs[end_reg], other_value(s, end_reg), 0xFFFFFFFFu, "sweep setting written in cycle w + 3");
    ctx.write_ok(kAddrs[end_reg], held_value(s, end_reg));
  } else {
    ctx.check(refused_second, "%s written in cycle w + 2 completed without PSLVERR", kNames[end_reg]);
    expect_held(ctx, s, end_reg, "after writes in cycles w and w + 2");
  }
  ctx.info("  %d writes at boundaries, 4 after the start and %d at the end refused, settings unchanged", refused,
           odd ? 1 : 2);

  // Wait for the end
  const bool done = poll(ctx, WK_PCU_SWEEP_CMD, 1, 0, 4 * kBlockCycles);
  ctx.check(done, "SWEEP_CMD still 1 after the last round");
  for (int reg = 0; reg < 4; ++reg) expect_held(ctx, s, reg, "after the sweep");

  // Boundaries where the specification puts them
  for (int64_t n = 0; n <= blocks + 1; ++n)
    ctx.check(boundaries.seen(b0 + n * kBlockCycles), "no boundary at B(%lld) = %lld", static_cast<long long>(n),
              static_cast<long long>(b0 + n * kBlockCycles));

  // Counted blocks B(2) to B(K * D + 1): D results per word, K words, each in its round's bin cycle
  const auto& points = ctx.model.resdet().sweep_points();
  ctx.check(points.size() == static_cast<size_t>(blocks), "%zu counted results, expected %lld", points.size(),
            static_cast<long long>(blocks));
  uint32_t peak_word = s.start;
  int peak_power = -32768;
  for (size_t i = 0; i < points.size(); ++i) {
    const int64_t n = static_cast<int64_t>(i) + 2;
    const uint32_t step = static_cast<uint32_t>((n - 2) / dwell);
    const uint32_t word = (s.start + step * s.step) & kWordMask;
    const int64_t cycle = b0 + n * kBlockCycles + kResultDelay + s.bin;
    const auto& p = points[i];
    ctx.check(p.word == word && static_cast<int64_t>(p.cycle) == cycle,
              "counted block B(%lld): word 0x%06x in cycle %llu, expected word 0x%06x of step %u in cycle %lld",
              static_cast<long long>(n), p.word, static_cast<unsigned long long>(p.cycle), word, step,
              static_cast<long long>(cycle));
    ctx.check(p.ok, "counted block B(%lld) has its OK bit clear", static_cast<long long>(n));
    if (p.ok && p.power > peak_power) {
      peak_power = p.power;
      peak_word = p.word;
    }
  }

  // Peak registers, interrupt and the done entry with its time
  const uint32_t shown_word = ctx.read(WK_PCU_SWEEP_PEAK_WORD) & kWordMask;
  const int shown_power = static_cast<int16_t>(ctx.read(WK_PCU_SWEEP_PEAK_POWER) & 0xFFFF);
  ctx.info("  peak 0x%06x power %d, from the counted results 0x%06x power %d", shown_word, shown_power, peak_word,
           peak_power);
  ctx.check(shown_word == peak_word && shown_power == peak_power, "peak 0x%06x/%d, expected 0x%06x/%d", shown_word,
            shown_power, peak_word, peak_power);
  if (((tone_word - s.start) & kWordMask) % std::max<uint32_t>(s.step, 1) == 0 &&
      ((tone_word - s.start) & kWordMask) / std::max<uint32_t>(s.step, 1) < count)
    ctx.check(peak_word == tone_word, "peak word 0x%06x, the tone is at 0x%06x", peak_word, tone_word);
  ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SWEEP_DONE, "SWEEP_DONE interrupt status clear");
  int done_entries = 0;
  for (;;) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type != WK_PCU_EVENT_SWEEP_DONE) continue;
    ++done_entries;
    ctx.info("  done entry: site %u, data %d, time %u", e.index, static_cast<int16_t>(e.data), e.time);
    ctx.check(e.index == s.site && static_cast<int16_t>(e.data) == peak_power &&
                  e.time == static_cast<uint32_t>(wide_cycle + 1),
              "done entry site %u data %d time %u, expected site %d data %d time %lld", e.index,
              static_cast<int16_t>(e.data), e.time, s.site, peak_power, static_cast<long long>(wide_cycle + 1));
  }
  ctx.check(done_entries == 1, "%d SWEEP_DONE entries", done_entries);

  // Settings take writes again
  for (int reg = 0; reg < 4; ++reg) ctx.write_ok(kAddrs[reg], held_value(s, reg));
}

}  // namespace

WK_SCENARIO(sweep_locked, "SWEEP_CTRL, SWEEP_START, SWEEP_STEP and SWEEP_COUNT refused all through sweeps of "
            "dwell 1, 2 and 5 and count 1 and above; steps, end cycle and peak", 400000) {
  using namespace wk;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, 150, 20);
  Boundaries boundaries;
  boundaries.attach(ctx);
  ToneSensors sensors;
  ToneSensors::Tone tone;
  const int tone_bin = 15;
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
  if (!ctx.model.has_resdet()) ctx.fail("the model found no detection unit in this build");
  if (boundaries.cycles.empty()) ctx.fail("the spectrum reference saw no block boundary");

  // Dwell and count pairs, the zero settings reading as 1
  const uint32_t grid = 1u << (24 - kBlockLog);
  const uint32_t tone_word = static_cast<uint32_t>(tone_bin) * grid;
  struct Case {
    uint32_t dwell, count;
    int steps_below;
  };
  const Case cases[] = {{1, 1, 0}, {1, 4, 2}, {2, 3, 1}, {5, 1, 0}, {5, 2, 1}, {0, 0, 0}};
  int n = 0;
  for (const Case& c : cases) {
    Settings s;
    s.site = (n % 2) ? kNumSites - 1 : 0;
    s.bin = (n % 2) ? kNumBins - 1 : 0;
    s.dwell = c.dwell;
    s.count = c.count;
    s.step = grid;
    s.start = (tone_word - static_cast<uint32_t>(c.steps_below) * grid) & kWordMask;
    sweep(ctx, boundaries, s, tone_word, n % 2 == 1);
    ++n;
  }
}
