// Random LDO traffic against the model
#include "ldo_util.h"

namespace {

using namespace wk;

// Every site watches its home domain; a VID step reads as 16 calibrated LSBs
void program_droop_sites(Context& ctx) {
  for (int s = 0; s < kNumSites; ++s) {
    const int home = s % kNumDomains;
    ctx.write_ok(WK_PCU_SITE_CAL(s), (static_cast<uint32_t>(-640) & WK_PCU_SITE_CAL_OFFSET_MASK) |
                                         (0x2800u << WK_PCU_SITE_CAL_GAIN_SHIFT));
    ctx.write_ok(WK_PCU_SITE_THRESH(s), 80u | (160u << WK_PCU_SITE_THRESH2_SHIFT));
    ctx.write_ok(WK_PCU_SITE_HYST(s), 32u | (32u << WK_PCU_SITE_HYST2_SHIFT));
    ctx.write_ok(WK_PCU_SITE_MASK(s), 1u << home);
    ctx.write_ok(WK_PCU_SITE_CTRL(s), WK_PCU_SITE_CTRL_ENABLE | (static_cast<uint32_t>(home) << WK_PCU_SITE_CTRL_HOME_SHIFT));
  }
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, 60);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 30);
}

}  // namespace

WK_SCENARIO(ldo_random, "random trims, enables, settings, droops, fault pins, clears and levels against the model",
            2000000) {
  using namespace wk;
  const int periods = static_cast<int>(ctx.opt.get_int("periods", 12));
  const int plant_switch = static_cast<int>(ctx.opt.get_int("plant_switch", 6));
  const double dropout = 2.0;
  std::uniform_int_distribution<int> percent(0, 99);
  auto chance = [&](int p) { return percent(ctx.rng) < p; };
  auto between = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(ctx.rng); };

  LdoSetup setup;
  setup.headroom = 4;
  setup.switch_time = plant_switch + 4;
  setup.vid_min = 100;
  setup.droop_level = 1;
  std::vector<int> trims(kNumCores);
  for (int c = 0; c < kNumCores; ++c) trims[c] = chance(15) ? -1 : between(0, kLdoTrimMax);
  Bringup b;
  b.level = 3;
  ldo_bring_up(ctx, b, setup, trims, dropout);
  ctx.plants.ldo.switch_cycles = plant_switch;
  if (chance(50)) ctx.plants.ldo.bypass = LdoPlant::Bypass::Ramp;
  program_droop_sites(ctx);
  for (int d = 0; d < kNumDomains; ++d) {
    ctx.plants.vr[d].step_cycles = static_cast<uint32_t>(between(2, 10));
    ctx.plants.vr[d].ready_mode = Responder::ReadyMode::Random;
    ctx.plants.vr[d].ready_probability = 0.5;
  }

  uint64_t pulses = 0, holds = 0, clears = 0, droops = 0, writes = 0;
  std::vector<bool> held(kNumCores);
  for (int period = 0; period < periods; ++period) {
    for (int d = 0; d < kNumDomains; ++d) set_domain_requests(ctx, d, between(0, 7));
    ctx.info("period %d of %d: %llu pulses, %llu held pins, %llu clears, %llu droops, %llu LDO writes", period + 1,
             periods, static_cast<unsigned long long>(pulses), static_cast<unsigned long long>(holds),
             static_cast<unsigned long long>(clears), static_cast<unsigned long long>(droops),
             static_cast<unsigned long long>(writes));

    // Actions spread over the period
    const uint64_t end = ctx.cycle() + 4000;
    while (ctx.cycle() + 150 < end) {
      ctx.step(static_cast<uint64_t>(between(20, 120)));
      const int action = between(0, 9);
      if (action <= 2) {
        const int c = between(0, kNumCores - 1);
        trims[c] = chance(10) ? -1 : between(0, kLdoTrimMax);
        set_lane(ctx, c, trims[c] >= 0, trims[c] >= 0 ? trims[c] : 0);
        ++writes;
      } else if (action == 3) {
        setup.headroom = between(static_cast<int>(dropout), 10);
        setup.switch_time = between(plant_switch, plant_switch + 20);
        setup.vid_min = chance(30) ? 0 : between(100, 150);
        setup.droop_level = between(0, 3);
        setup.enable = !chance(5);
        program_ldo(ctx, setup);
        ++writes;
      } else if (action == 4) {
        std::vector<int> cores;
        const int count = between(1, std::min(kNumCores, 8));
        for (int k = 0; k < count; ++k) cores.push_back(between(0, kNumCores - 1));
        inject_faults(ctx, cores, between(1, 12));
        ++pulses;
      } else if (action == 5) {
        const int c = between(0, kNumCores - 1);
        held[c] = !held[c];
        hold_fault(ctx, c, held[c]);
        ++holds;
      } else if (action == 6) {
        clear_fault_bits(ctx, read_fault_bits(ctx));
        ++clears;
      } else if (action == 7) {
        const int s = between(0, kNumSites - 1);
        ctx.plants.sites[s].extra_droop_codes = chance(50) ? 0 : (chance(50) ? 40 : 80);
        ++droops;
      } else if (action == 8) {
        const int c = between(0, kNumCores - 1);
        read_lane(ctx, c);
        read_held_vid(ctx, domain_of_core(c));
      } else {
        const int d = between(0, kNumDomains - 1);
        set_domain_requests(ctx, d, between(0, 7));
      }
    }
    ctx.wait_strobe();
  }

  // Release everything and settle with every fault cleared
  ctx.info("releasing pins and droops");
  ctx.plants.ldo.release_all();
  for (int s = 0; s < kNumSites; ++s) ctx.plants.sites[s].extra_droop_codes = 0;
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.vr[d].ready_mode = Responder::ReadyMode::Always;
  ctx.step(50);
  clear_fault_bits(ctx, read_fault_bits(ctx));
  ctx.check(read_fault_bits(ctx) == 0, "LDO_FAULT bits stayed set after the pins were released and cleared");
  ctx.check(pulses > 0 && clears > 0 && droops > 0, "the random run missed faults, clears or droops");
  report_core_rule(ctx);
}
