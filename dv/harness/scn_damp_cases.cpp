// Damping corner cases at the top level
#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kBootVid = 150;

// Every bucket within the depth its last update used, checked at every edge
struct DepthWatch {
  uint64_t checks = 0;
  uint64_t over = 0;
  uint64_t pulse_cycles = 0;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this, &ctx](const PortSample& s) {
      const DampRef& d = ctx.model.damp();
      for (int c = 0; c < kNumCores; ++c) {
        ++checks;
        if (d.main_credit(c) > d.main_depth_used(c) || d.peak_credit(c) > d.peak_depth_used(c)) {
          if (++over <= 3)
            ctx.check(false, "core %d credit %u/%u above depth %u/%u", c, d.main_credit(c), d.peak_credit(c),
                      d.main_depth_used(c), d.peak_depth_used(c));
        }
        if (s.core_throttle[c] == 1) ++pulse_cycles;
      }
    });
  }
};

// Sites calibrated against the boot VID, so that the droop comparators can trip
void program_droop_sites(Context& ctx, int thresh1, int thresh2) {
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, kBootVid);
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, kBootVid, 20);
  program_quiet_sites(ctx);
  for (int s = 0; s < kNumSites; ++s)
    ctx.write_ok(WK_PCU_SITE_THRESH(s), static_cast<uint32_t>(thresh1) |
                                            (static_cast<uint32_t>(thresh2) << WK_PCU_SITE_THRESH2_SHIFT));
}

// One set for both normal and tight: rate, depth, peak rate and peak depth
void program_buckets(Context& ctx, uint32_t rate, uint32_t depth, uint32_t peak_rate, uint32_t peak_depth,
                     uint8_t enable) {
  DampSetup p;
  p.rate = p.tight_rate = rate;
  p.depth = p.tight_depth = depth;
  p.peak_rate = p.tight_peak_rate = peak_rate;
  p.peak_depth = p.tight_peak_depth = peak_depth;
  p.length = 4;
  p.length_spread = 3;
  p.delay_spread = 7;
  p.enable = enable;
  program_damp(ctx, p);
}

// Steady activity on every core so that each current estimate is known
void steady_load(Context& ctx, double activity) {
  for (int c = 0; c < kNumCores; ++c) ctx.plants.activity[c] = activity;
}

}  // namespace

WK_SCENARIO(damp_peak, "buckets driven at their peak rate and above it, with every credit checked against its "
            "depth at every edge", 400000) {
  using namespace wk;
  DepthWatch depth;
  depth.attach(ctx);
  ToneSensors sensors;
  sensors.attach(ctx);
  program_droop_sites(ctx, 4095, 4095);
  steady_load(ctx, 1.0);

  // The peak bucket covers a current at its rate with no credit to spare
  ctx.info("peak rate 6, main rate 3: the main bucket runs dry and pulses follow");
  program_buckets(ctx, 3, 40, 6, 6, 0xFF);
  ctx.step(4000);
  ctx.info("pulses on %.1f%% of core-cycles", 100.0 * depth.pulse_cycles / std::max<uint64_t>(depth.checks, 1));
  ctx.check(depth.pulse_cycles > 0, "no pulse with the main bucket below the current");

  // A peak depth of one current and a high main rate: the peak bucket alone decides
  depth.pulse_cycles = 0;
  program_buckets(ctx, 1023, 0xFFFFF, 4, 12, 0xFF);
  ctx.step(4000);
  ctx.info("peak bucket alone: pulses on %.1f%% of core-cycles", 100.0 * depth.pulse_cycles / 4000.0 / kNumCores);

  // Lower the depths below the credits, then switch damping off with pulses running
  program_buckets(ctx, 1023, 0xFFFFF, 1023, 0xFFFFF, 0xFF);
  ctx.step(200);
  program_buckets(ctx, 1023, 5, 1023, 3, 0xFF);
  ctx.step(200);
  program_buckets(ctx, 2, 8, 2, 8, 0xFF);
  ctx.step(100);
  ctx.write_ok(WK_PCU_DAMP_CTRL, 0);
  ctx.step(400);
  ctx.info("%llu credit checks, %llu above depth", static_cast<unsigned long long>(depth.checks),
           static_cast<unsigned long long>(depth.over));
  ctx.check(depth.over == 0, "%llu credits above their depth", static_cast<unsigned long long>(depth.over));
}

WK_SCENARIO(damp_droop, "a droop during damping pulses reaches every core of the domain within five edges", 400000) {
  using namespace wk;
  DepthWatch depth;
  depth.attach(ctx);
  ToneSensors sensors;
  sensors.attach(ctx);
  program_droop_sites(ctx, 60, 90);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 20);
  steady_load(ctx, 1.0);
  program_buckets(ctx, 3, 16, 1023, 0xFFFFF, 0xFF);
  ctx.step(600);

  // Droop on site 0 (domain 0) while its cores pulse
  int64_t worst = 0;
  for (int round = 0; round < 6; ++round) {
    ctx.step(37 + 13 * round);
    sensors.droop_codes[0] = 45;
    const int64_t sampled = ctx.dut_cycle() + 1;
    int64_t reached = -1;
    for (int n = 0; n < 12 && reached < 0; ++n) {
      ctx.step();
      bool all = true;
      for (int c = 0; c < kNumCores; ++c)
        if (domain_of_core(c) == 0 && ctx.last().core_throttle[c] < 2) all = false;
      // The sample shows the throttle registered at the edge before the last one
      if (all) reached = ctx.dut_cycle() - sampled;
    }
    sensors.droop_codes[0] = 0;
    ctx.check(reached > 0 && reached <= 5, "round %d: level 2 at every core of domain 0 after %lld edges", round,
              static_cast<long long>(reached));
    worst = std::max(worst, reached);
    ctx.step(80);
  }
  ctx.info("worst droop latency during damping: %lld edges, pulses on %.1f%% of core-cycles",
           static_cast<long long>(worst), 100.0 * depth.pulse_cycles / std::max<uint64_t>(depth.checks, 1));
  ctx.check(depth.pulse_cycles > 0, "no damping pulse ran");
}

WK_SCENARIO(damp_conflict, "one site flagged and another in droop on overlapping domains", 2000000) {
  using namespace wk;
  constexpr int kBlock = 64;
  ToneSensors sensors;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  tone.sites = 1u;
  sensors.tones.push_back(tone);
  sensors.noise_codes = 0.5;
  sensors.attach(ctx);
  FlagWatch flags;
  flags.attach(ctx);
  program_droop_sites(ctx, 60, 90);
  steady_load(ctx, 1.0);
  LoopSpectrum spectrum;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  DetectSetup detect;
  detect.shift = 0;
  detect.set_count = 1;
  detect.clear_count = 1;
  detect.clear_thresh = -1024;
  program_detect(ctx, detect);

  // Site 0 covers domains 0 and 1 and is flagged; the last site covers 1 and 2 and droops
  const int other = kNumSites > 1 ? kNumSites - 1 : 0;
  ctx.write_ok(WK_PCU_SITE_MASK(0), 0x3);
  if (other != 0) ctx.write_ok(WK_PCU_SITE_MASK(other), 0x6);
  DampSetup p;
  p.tight_rate = 2;
  p.tight_depth = 8;
  p.length = 6;
  program_damp(ctx, p);
  sensors.tones[0].amplitude = 30.0;
  ctx.wait_until([&]() { return flags.sets > 0; }, 16 * kBlock * 4);
  ctx.expect_read(WK_PCU_DAMP_TIGHT, 0x3, 0xFF, "DAMP_TIGHT with site 0 flagged");
  sensors.droop_codes[other] = 45;
  ctx.step(400);
  int level[3] = {0, 0, 0};
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    if (d < 3) level[d] = std::max<int>(level[d], ctx.last().core_throttle[c]);
  }
  ctx.info("domain 0 (flagged) throttle up to %d, domain 1 (both) %d, domain 2 (droop) %d", level[0], level[1],
           level[2]);
  if (other != 0) ctx.check(level[1] >= 2 && level[2] >= 2, "the droop did not reach domains 1 and 2");
  sensors.droop_codes[other] = 0;
  sensors.tones[0].amplitude = 0.0;
  ctx.step(8 * kBlock * 4);
}

WK_SCENARIO(damp_reset, "reset with damping pulses running, and an APB read in the first cycle after it", 200000) {
  using namespace wk;
  ToneSensors sensors;
  sensors.attach(ctx);
  program_droop_sites(ctx, 4095, 4095);
  steady_load(ctx, 1.0);
  program_buckets(ctx, 2, 8, 1023, 0xFFFFF, 0xFF);
  ctx.step(300);
  int pulsing = 0;
  for (int c = 0; c < kNumCores; ++c) pulsing += ctx.last().core_throttle[c] == 1;
  ctx.info("%d cores pulsing before the reset", pulsing);
  ctx.check(pulsing > 0, "no core was pulsing before the reset");

  // A read set up in cycle 0 after the reset
  uint32_t value = 0xFFFFFFFFu;
  bool done = false;
  ApbOp op;
  op.addr = WK_PCU_DAMP_CTRL;
  op.done = [&](const ApbResult& r) {
    value = r.error ? 0xFFFFFFFEu : r.rdata;
    done = true;
  };
  ctx.apb.push(op);
  ctx.reset(3);
  ctx.wait_until([&]() { return done; }, 20);
  ctx.check(done && value == 0, "DAMP_CTRL read in cycle 0 gave 0x%08x", value);
  ctx.expect_read(WK_PCU_DAMP_PULSE, 16u | (0x0Fu << 8) | (0x3Fu << 16), 0xFFFFFF, "DAMP_PULSE after reset");
  for (int c = 0; c < kNumCores; ++c)
    ctx.check(ctx.last().core_throttle[c] == 0, "core %d throttle %d after reset", c, ctx.last().core_throttle[c]);

  // Damping again from empty buckets
  program_buckets(ctx, 2, 8, 1023, 0xFFFFF, 0xFF);
  ctx.step(300);
}

WK_SCENARIO(damp_site_mask, "SITE_MASK of a flagged site rewritten while damping pulses run, at edges spread over the "
            "pulses, with every throttle and DAMP_TIGHT read compared with the damping model", 2000000) {
  using namespace wk;
  constexpr int kBlock = 64;
  ToneSensors sensors;
  ToneSensors::Tone tone;
  tone.hz = 25e6;
  tone.sites = 1u;
  sensors.tones.push_back(tone);
  sensors.noise_codes = 0.5;
  sensors.attach(ctx);
  FlagWatch flags;
  flags.attach(ctx);
  DepthWatch depth;
  depth.attach(ctx);
  program_droop_sites(ctx, 4095, 4095);
  steady_load(ctx, 1.0);

  // Count pulse cycles per domain
  std::array<uint64_t, kNumDomains> pulses{};
  ctx.after_edge.push_back([&pulses](const PortSample& s) {
    for (int c = 0; c < kNumCores; ++c)
      if (s.core_throttle[c] == 1) ++pulses[domain_of_core(c)];
  });

  // Flag site 0 with a tone on bin 0
  LoopSpectrum spectrum;
  spectrum.block = kBlock;
  spectrum.f_res = tone.hz;
  program_loop_spectrum(ctx, spectrum);
  DetectSetup detect;
  detect.shift = 0;
  detect.set_count = 1;
  detect.clear_count = 1;
  program_detect(ctx, detect);

  // A normal set that always covers and a tight set that runs dry
  DampSetup p;
  p.tight_rate = 2;
  p.tight_depth = 8;
  p.length = 6;
  p.length_spread = 7;
  p.delay_spread = 15;
  program_damp(ctx, p);
  sensors.tones[0].amplitude = 30.0;
  if (!ctx.wait_until([&]() { return flags.sets > 0; }, 16 * kBlock * 4)) ctx.fail("site 0 was never flagged");
  ctx.info("site 0 flagged at %lld", static_cast<long long>(flags.rose[0]));

  // Only site 0 selects domains, so that no other site can tighten one
  for (int site = 1; site < kNumSites; ++site) ctx.write_ok(WK_PCU_SITE_MASK(site), 0);

  // Masks written at edges spread over the pulses, each followed by a read of DAMP_TIGHT
  const uint32_t masks[] = {0x01, 0x06, 0x00, 0xFF, 0x81, 0x06, 0x01, 0x00, 0x18, 0x01};
  std::uniform_int_distribution<int> gap(20, 400);
  for (int round = 0; round < 40; ++round) {
    const uint32_t mask = masks[round % 10];
    const int64_t when = ctx.dut_cycle() + 3 + gap(ctx.rng);
    write_at(ctx, when, WK_PCU_SITE_MASK(0), mask);
    ctx.read(WK_PCU_DAMP_TIGHT);
    ctx.step(static_cast<uint64_t>(gap(ctx.rng)));
    ctx.read(WK_PCU_DAMP_TIGHT);
  }

  // Hold each mask long enough for the pulses of the old one to end, then count pulses per domain
  const uint32_t held[] = {0x06, 0x01, 0x00};
  for (const uint32_t mask : held) {
    ctx.write_ok(WK_PCU_SITE_MASK(0), mask);
    ctx.expect_read(WK_PCU_DAMP_TIGHT, mask, 0xFF, "DAMP_TIGHT after the mask write");
    ctx.step(600);
    pulses.fill(0);
    ctx.step(2000);
    std::string line;
    for (int d = 0; d < kNumDomains; ++d) {
      if (cores_in_domain(d) == 0) continue;
      line += " " + std::to_string(pulses[d]);
      const bool tight = (mask >> d) & 1u;
      ctx.check(tight ? pulses[d] > 0 : pulses[d] == 0, "mask 0x%02x: domain %d pulsed on %llu core-cycles", mask, d,
                static_cast<unsigned long long>(pulses[d]));
    }
    ctx.info("mask 0x%02x held: pulse core-cycles per domain%s", mask, line.c_str());
  }
  for (int site = 0; site < kNumSites; ++site)
    if (flags.rose[site] >= 0 || flags.fell[site] >= 0)
      ctx.info("site %d flag last rose at %lld, last fell at %lld", site, static_cast<long long>(flags.rose[site]),
               static_cast<long long>(flags.fell[site]));
  ctx.check(flags.fell[0] < 0, "site 0 flag cleared at %lld", static_cast<long long>(flags.fell[0]));
  ctx.check(depth.over == 0, "%llu credits above their depth", static_cast<unsigned long long>(depth.over));
  sensors.tones[0].amplitude = 0.0;
  ctx.step(4 * kBlock * 4);
}
