// Commits and shadow writes at the apply edge
#include "scenario_util.h"

WK_SCENARIO(regs_commit_edges,
            "COMMIT.LOOP at a strobe edge applies one period later; a shadow write at the apply edge "
            "reaches only the shadow",
            40000) {
  using namespace wk;
  Bringup b;
  b.enable = false;
  b.budget = 5000;
  bring_up(ctx, b);
  ctx.step(1100);
  ctx.expect_read(WK_PCU_BUDGET, 5000, WK_PCU_BUDGET_MASK, "BUDGET of the first pass");

  // Commit completing at a strobe edge waits for the next strobe
  ctx.info("COMMIT.LOOP at the strobe edge");
  ctx.write_ok(WK_PCU_BUDGET_CEIL, 6000);
  int64_t strobe = (ctx.dut_cycle() / 4000 + 1) * 4000 + 3999;
  write_at(ctx, strobe, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
  ctx.step(1100);
  ctx.expect_read(WK_PCU_BUDGET, 5000, WK_PCU_BUDGET_MASK, "BUDGET after a commit at the strobe edge");
  ctx.expect_read(WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP, 0xffffffff, "COMMIT still pending");
  ctx.wait_strobe();
  ctx.step(1100);
  ctx.expect_read(WK_PCU_BUDGET, 6000, WK_PCU_BUDGET_MASK, "BUDGET one period later");
  ctx.expect_read(WK_PCU_COMMIT, 0, 0xffffffff, "COMMIT after the apply");

  // Shadow write at the apply edge: the active copy takes the old shadow
  ctx.info("BUDGET_CEIL written at the apply edge");
  ctx.write_ok(WK_PCU_BUDGET_CEIL, 7000);
  commit_loop(ctx);
  strobe = (ctx.dut_cycle() / 4000 + 1) * 4000 + 3999;
  write_at(ctx, strobe, WK_PCU_BUDGET_CEIL, 8000);
  ctx.step(1100);
  ctx.expect_read(WK_PCU_BUDGET, 7000, WK_PCU_BUDGET_MASK, "BUDGET after a shadow write at the apply edge");
  ctx.expect_read(WK_PCU_BUDGET_CEIL, 8000, WK_PCU_BUDGET_MASK, "BUDGET_CEIL shadow");
  commit_loop(ctx);
  ctx.wait_strobe();
  ctx.step(1100);
  ctx.expect_read(WK_PCU_BUDGET, 8000, WK_PCU_BUDGET_MASK, "BUDGET after the next commit");

  // VF table written at its apply edge
  ctx.info("VF_LEVEL written at the VF apply edge");
  VfTable next = b.table;
  next[7].vid = static_cast<uint8_t>(next[7].vid + 3);
  ctx.write_ok(WK_PCU_VF_LEVEL(7), vf_level_word(next[7]));
  ctx.write_ok(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  strobe = (ctx.dut_cycle() / 4000 + 1) * 4000 + 3999;
  VfPoint later = next[7];
  later.vid = static_cast<uint8_t>(later.vid + 2);
  write_at(ctx, strobe, WK_PCU_VF_LEVEL(7), vf_level_word(later));
  ctx.expect_read(WK_PCU_VF_LEVEL(7), vf_level_word(later), 0xffffffff, "VF_LEVEL(7) shadow");
  ctx.expect_read(WK_PCU_DVFS_STATUS, 0, WK_PCU_DVFS_STATUS_VF_PENDING, "VF pending after the apply");
  ctx.check(ctx.mirror.vf_active[7].vid == next[7].vid, "harness mirror lost the applied VID");
}
