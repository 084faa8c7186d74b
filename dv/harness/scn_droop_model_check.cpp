// Reference model sensitivity on the droop path
#include <memory>

#include "scenario_util.h"

// A second model sees the DUT's samples with single-cycle faults planted in
// its copy of the outputs. Every planted fault must be reported, and the main
// model, which sees the true samples, must report none.
WK_SCENARIO(droop_model_check, "a second model flags every fault planted in its copy of the outputs", 400000) {
  using namespace wk;
  struct Shadow {
    Model model{1};
    uint64_t planted = 0;
    uint64_t kinds[5] = {0, 0, 0, 0, 0};
  };
  auto shadow = std::make_shared<Shadow>();
  auto rng = std::make_shared<std::mt19937_64>(ctx.opt.seed * 7919 + 1);
  ctx.after_edge.push_back([shadow, rng](const PortSample& s) {
    PortSample copy = s;
    // Plant a fault on one cycle in 50, once the block is out of reset
    if (s.rst_n && s.cycle > 20 && (*rng)() % 50 == 0) {
      const int kind = static_cast<int>((*rng)() % 5);
      const int core = static_cast<int>((*rng)() % kNumCores);
      switch (kind) {
        case 0: copy.core_throttle[core] = static_cast<uint8_t>((copy.core_throttle[core] + 1) & 3); break;
        case 1: copy.clk_stretch[core % kNumDomains] = !copy.clk_stretch[core % kNumDomains]; break;
        case 2: copy.prdata ^= 1u << ((*rng)() % 32); break;
        case 3: copy.pready = !copy.pready; break;
        default: copy.irq = !copy.irq; break;
      }
      ++shadow->planted;
      ++shadow->kinds[kind];
    }
    shadow->model.edge(copy);
  });

  // The second model starts at a reset of its own
  ctx.hold_reset(true);
  ctx.step(2);
  ctx.hold_reset(false);

  // Droop traffic and register reads, with PERIOD left disabled
  const int quiet = 360;
  const int heavy = 250;
  ctx.write_ok(WK_PCU_DVFS_BOOT_VID, 150);
  ctx.write_ok(WK_PCU_DROOP_ESC_TIME, 12);
  ctx.write_ok(WK_PCU_DROOP_HOLD_TIME, 6);
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_DROOP_ESCALATE | WK_PCU_IRQ_SENSE_FAULT);
  for (int site = 0; site < kNumSites; ++site) {
    ctx.write_ok(WK_PCU_SITE_CAL(site), (uint32_t(-640) & WK_PCU_SITE_CAL_OFFSET_MASK) | (0x2800u << 16));
    ctx.write_ok(WK_PCU_SITE_THRESH(site), 80u | (160u << 16));
    ctx.write_ok(WK_PCU_SITE_HYST(site), 16u | (16u << 16));
    ctx.write_ok(WK_PCU_SITE_MASK(site), 1u << (site % kNumDomains));
    ctx.write_ok(WK_PCU_SITE_CTRL(site), WK_PCU_SITE_CTRL_ENABLE | (uint32_t(site % kNumDomains) << 4));
  }
  auto codes = std::make_shared<std::vector<uint16_t>>(kNumSites, quiet);
  ctx.before_edge.push_back([codes](PortSample& s) {
    for (int site = 0; site < kNumSites; ++site) {
      s.sense_code[site] = static_cast<uint16_t>((*codes)[site] + (s.cycle & 1));
      s.sense_valid[site] = true;
    }
  });
  // IRQ_STATUS is left out: a flipped PERIOD bit can pass for the end of a pass
  const uint16_t reads[] = {WK_PCU_DROOP_LEVEL, WK_PCU_SITE_STATUS(0), WK_PCU_FAULT_LIVE, WK_PCU_ID,
                            WK_PCU_DROOP_ESC_STATUS};
  for (int round = 0; round < 400; ++round) {
    for (int site = 0; site < kNumSites; ++site)
      (*codes)[site] = static_cast<uint16_t>(ctx.rng() % 4 == 0 ? heavy : quiet);
    for (int k = 0; k < 6; ++k) ctx.read(reads[ctx.rng() % 5]);
    ctx.step(ctx.rng() % 20);
    if (round % 100 == 99) ctx.info("%d rounds, %llu faults planted, shadow model errors %d", round + 1,
                                    static_cast<unsigned long long>(shadow->planted), shadow->model.errors());
  }

  ctx.info("planted %llu faults (throttle %llu, stretch %llu, prdata %llu, pready %llu, irq %llu); shadow model "
           "errors %d; main model errors %d",
           static_cast<unsigned long long>(shadow->planted), static_cast<unsigned long long>(shadow->kinds[0]),
           static_cast<unsigned long long>(shadow->kinds[1]), static_cast<unsigned long long>(shadow->kinds[2]),
           static_cast<unsigned long long>(shadow->kinds[3]), static_cast<unsigned long long>(shadow->kinds[4]),
           shadow->model.errors(), ctx.model.errors());
  ctx.check(shadow->planted > 50, "only %llu faults planted", static_cast<unsigned long long>(shadow->planted));
  ctx.check(static_cast<uint64_t>(shadow->model.errors()) == shadow->planted,
            "the shadow model reported %d errors for %llu planted faults", shadow->model.errors(),
            static_cast<unsigned long long>(shadow->planted));
}
