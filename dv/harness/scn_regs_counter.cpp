// DVFS_STRAY counter: count, write, write at an event, saturation
#include "scenario_util.h"

WK_SCENARIO(regs_counter, "the stray counter counts, saturates, and a write loads the events of its cycle",
            120000) {
  using namespace wk;
  Bringup b;
  b.enable = false;
  bring_up(ctx, b);

  // Count a few strays, one per cycle at most
  for (int i = 0; i < 5; ++i) {
    ctx.plants.vr[i % kNumDomains].stray(b.table[1].vid, false);
    ctx.step(4);
  }
  ctx.expect_read(WK_PCU_DVFS_STRAY, 5, 0xffffffff, "DVFS_STRAY after five strays");

  // A write in a quiet cycle loads 0
  ctx.write_ok(WK_PCU_DVFS_STRAY, 0x1234);
  ctx.expect_read(WK_PCU_DVFS_STRAY, 0, 0xffffffff, "DVFS_STRAY after a quiet write");

  // A write in the cycle of a stray loads 1
  ctx.info("write in the cycle of a stray response");
  bool armed = true;
  bool landed = false;
  ctx.before_edge.push_back([&](PortSample& s) {
    if (armed && s.psel && s.penable && s.pwrite && s.paddr == WK_PCU_DVFS_STRAY) {
      s.vr_rsp_valid[3] = true;
      s.vr_rsp_vid[3] = b.table[2].vid;
      s.vr_rsp_error[3] = false;
      armed = false;
      landed = true;
    }
  });
  ctx.write_ok(WK_PCU_DVFS_STRAY, 0);
  ctx.check(landed, "the stray was not placed in the write's access cycle");
  ctx.expect_read(WK_PCU_DVFS_STRAY, 1, 0xffffffff, "DVFS_STRAY after a write with an event");

  // Saturation: one stray per cycle, rotating over the domains
  ctx.info("saturating the counter");
  const int total = 65540;
  for (int i = 0; i < total; ++i) {
    ctx.plants.cg[i % kNumDomains].stray(b.table[0].ratio, false, static_cast<uint32_t>(i));
  }
  ctx.wait_until(
      [&]() {
        for (int d = 0; d < kNumDomains; ++d) {
          if (!ctx.plants.cg[d].idle()) return false;
        }
        return true;
      },
      total + 100);
  ctx.step(10);
  ctx.expect_read(WK_PCU_DVFS_STRAY, 0xffff, 0xffffffff, "DVFS_STRAY saturated");
  ctx.plants.vr[0].stray(b.table[1].vid, false);
  ctx.step(5);
  ctx.expect_read(WK_PCU_DVFS_STRAY, 0xffff, 0xffffffff, "DVFS_STRAY stays saturated");
  ctx.write_ok(WK_PCU_DVFS_STRAY, 0xffffffff);
  ctx.expect_read(WK_PCU_DVFS_STRAY, 0, 0xffffffff, "DVFS_STRAY after clearing");
}
