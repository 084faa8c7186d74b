// Random phase traffic against the model
#include <algorithm>
#include <cstdint>
#include <memory>
#include <vector>

#include "scn_phase_regs_bench.h"

namespace {

using namespace wk;

constexpr uint32_t kStuckLimit = 48;
constexpr uint32_t kGoodLimit = 8;

struct Tally {
  uint64_t gained = 0;
  uint64_t lost = 0;
  uint64_t entries = 0;
  uint64_t refused = 0;
  uint64_t settings = 0;
  uint64_t enables = 0;
  uint64_t disables = 0;
  uint64_t faults = 0;
  uint64_t tone_changes = 0;
  uint64_t dvfs_steps = 0;
  uint64_t lead_width = 0;
  uint64_t stretched = 0;
};

// Loop settings near the defaults, or any word at all now and then
PhaseLoop random_loop(std::mt19937_64& rng) {
  PhaseLoop loop;
  auto pick = [&](uint32_t low, uint32_t high) { return low + static_cast<uint32_t>(rng() % (high - low + 1)); };
  switch (rng() % 4) {
    case 0:
      break;
    case 1:
      loop.dcs = pick(5, 11);
      loop.lpo = pick(2, 5);
      loop.kpo = pick(4, 8);
      loop.kio = pick(9, 13);
      loop.amp = pick(256, 4096);
      loop.settle = pick(0, 4096);
      loop.lock_count = pick(16, 512);
      loop.unlock_count = pick(32, 1024);
      break;
    case 2:
      loop.range = pick(64, 1024);
      loop.lock_count = pick(1, 64);
      loop.unlock_count = pick(1, 64);
      loop.settle = pick(0, 64);
      break;
    default:
      loop.dcs = static_cast<uint32_t>(rng() & 0xF);
      loop.lpo = static_cast<uint32_t>(rng() & 0x1F);
      loop.kpo = static_cast<uint32_t>(rng() & 0x1F);
      loop.kio = static_cast<uint32_t>(rng() & 0x1F);
      loop.range = static_cast<uint32_t>(rng() & WK_PCU_PHASE_RANGE_MASK);
      loop.amp = static_cast<uint32_t>(rng() & 0xFFFF);
      loop.settle = static_cast<uint32_t>(rng() & 0xFFF);
      loop.lock_count = static_cast<uint32_t>(rng() & 0x3FF);
      loop.unlock_count = static_cast<uint32_t>(rng() & 0x3FF);
      break;
  }
  return loop;
}

}  // namespace

WK_SCENARIO(phase_random,
            "random enables, loop settings written only while disabled, lead and width, tones on and off and moved "
            "between bins, stuck sensors and DVFS steps, with the log drained as it goes; the model checks every "
            "edge and the run must gain and lose lock and request stretch",
            40000000) {
  const uint64_t length = static_cast<uint64_t>(ctx.opt.get_int("length", 150000));
  auto pick = [&](int n) { return static_cast<int>(ctx.rng() % static_cast<uint64_t>(n)); };

  // Running sequencers, so that level changes step the rails under the tones
  Bringup bringup;
  bringup.level = 3;
  bring_up(ctx, bringup);
  if (!wait_domains_at(ctx, bringup.table, all_levels(3), 200000)) ctx.fail("domains did not reach level 3");
  PhaseBench bench;
  bench.start(ctx, all_sites(), false, kStuckLimit, kGoodLimit);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_MASK);

  Tally tally;
  auto stretched = std::make_shared<uint64_t>(0);
  ctx.after_edge.push_back([stretched](const PortSample& s) {
    for (int d = 0; d < kNumDomains; ++d) *stretched += s.clk_stretch[d] ? 1 : 0;
  });

  // Start enabled at the reset loop settings
  PhaseSetup setup;
  setup.sites = all_sites();
  enable_phase(ctx, setup);
  bool enabled = true;
  ++tally.enables;

  const uint64_t start = ctx.cycle();
  uint64_t next_report = start + 100000;
  while (ctx.cycle() - start < length) {
    switch (pick(12)) {
      case 0:
        // Disable, and write settings while disabled
        if (enabled) {
          ctx.write_ok(WK_PCU_PHASE_CTRL, 0);
          enabled = false;
          ++tally.disables;
        }
        if (pick(2) == 0) {
          const PhaseLoop loop = random_loop(ctx.rng);
          write_phase_loop(ctx, loop);
          ++tally.settings;
        }
        if (pick(3) != 0) {
          ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
          enabled = true;
          ++tally.enables;
        }
        break;
      case 1:
        if (!enabled) {
          ctx.write_ok(WK_PCU_PHASE_CTRL, WK_PCU_PHASE_CTRL_ENABLE);
          enabled = true;
          ++tally.enables;
        } else {
          // A loop setting under running trackers is refused
          const uint16_t locked[] = {WK_PCU_PHASE_LOOP, WK_PCU_PHASE_RANGE, WK_PCU_PHASE_AMP, WK_PCU_PHASE_SETTLE,
                                     WK_PCU_PHASE_LOCK};
          ctx.write_err(locked[pick(5)], static_cast<uint32_t>(ctx.rng()));
          ++tally.refused;
        }
        break;
      case 2:
        ctx.write_ok(WK_PCU_PHASE_SITE_EN, pick(4) == 0 ? static_cast<uint32_t>(ctx.rng()) : all_sites());
        break;
      case 3:
        ctx.write_ok(WK_PCU_STRETCH_LEAD, pick(3) == 0 ? static_cast<uint32_t>(pick(256)) : static_cast<uint32_t>(pick(24)));
        ctx.write_ok(WK_PCU_STRETCH_WIDTH, static_cast<uint32_t>(pick(256)));
        ++tally.lead_width;
        break;
      case 4:
      case 5: {
        // Tone on or off at one site
        const int site = pick(kNumSites);
        bench.set_tone(site, bench.sensors.tones[site].amplitude > 0.0 ? 0.0 : kBenchToneCodes * (0.5 + pick(4) / 4.0));
        ++tally.tone_changes;
        break;
      }
      case 6: {
        // Move a tone to another bin, or a quarter bin off one
        const int site = pick(kNumSites);
        const LoopSpectrum spectrum = bench_spectrum();
        const double spacing = kClockHz / spectrum.decim / spectrum.block;
        bench.sensors.tones[site].hz = bench_hz(pick(kNumBins)) + spacing * (pick(3) - 1) / 4.0;
        ++tally.tone_changes;
        break;
      }
      case 7: {
        // Stick a sensor, short of the stuck limit or past it
        const int site = pick(kNumSites);
        const int64_t from = ctx.dut_cycle() + 2;
        bench.sensors.stuck_from[site] = from;
        bench.sensors.stuck_to[site] = from + (pick(2) == 0 ? pick(kStuckLimit) : kStuckLimit + pick(400));
        ++tally.faults;
        break;
      }
      case 8:
        set_domain_requests(ctx, pick(kNumDomains), 1 + pick(6));
        ++tally.dvfs_steps;
        break;
      case 9: {
        const int site = pick(kNumSites);
        read_phase(ctx, site);
        ctx.read(WK_PCU_IRQ_STATUS);
        if (pick(4) == 0) ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_PHASE_LOST);
        break;
      }
      default:
        break;
    }
    ctx.step(200 + static_cast<uint64_t>(pick(3000)));

    // Drain the log so that it never fills
    for (int n = 0; n < 64; ++n) {
      const LogEntry e = pop_log(ctx);
      if (e.type == 0) break;
      ++tally.entries;
      if (e.type == WK_PCU_EVENT_PHASE_LOCK) {
        if (e.data & WK_PCU_LOG_ENTRY_PHASE_GAINED) {
          ++tally.gained;
        } else {
          ++tally.lost;
        }
      }
    }
    if (ctx.cycle() >= next_report) {
      ctx.info("%llu cycles: %llu gained, %llu lost, model errors %d",
               static_cast<unsigned long long>(ctx.cycle() - start), static_cast<unsigned long long>(tally.gained),
               static_cast<unsigned long long>(tally.lost), ctx.model.errors());
      next_report += 100000;
    }
  }
  tally.stretched = *stretched;
  ctx.info("enables %llu, disables %llu, loop settings %llu, refused writes %llu, lead and width %llu",
           static_cast<unsigned long long>(tally.enables), static_cast<unsigned long long>(tally.disables),
           static_cast<unsigned long long>(tally.settings), static_cast<unsigned long long>(tally.refused),
           static_cast<unsigned long long>(tally.lead_width));
  ctx.info("tone changes %llu, stuck spells %llu, DVFS steps %llu", static_cast<unsigned long long>(tally.tone_changes),
           static_cast<unsigned long long>(tally.faults), static_cast<unsigned long long>(tally.dvfs_steps));
  ctx.info("log entries %llu, lock gained %llu, lock lost %llu, stretched domain cycles %llu",
           static_cast<unsigned long long>(tally.entries), static_cast<unsigned long long>(tally.gained),
           static_cast<unsigned long long>(tally.lost), static_cast<unsigned long long>(tally.stretched));
  ctx.check(tally.gained > 0, "no lock gained");
  ctx.check(tally.lost > 0, "no lock lost");
  ctx.check(tally.stretched > 0, "no stretch requested");
  ctx.check((ctx.read(WK_PCU_LOG_DROP) & 0xFFFF) == 0, "the log dropped entries");
  ctx.info("model errors %d", ctx.model.errors());
}
