// VF commit and enable written back to back
#include "scenario_util.h"

WK_SCENARIO(vf_commit_then_enable,
            "commit and enable at once; the table changes before any command is issued", 60000) {
  using namespace wk;
  const VfTable first = standard_table();
  for (int d = 0; d < kNumDomains; ++d) ctx.plants.set_domain(d, first[0].vid, 0);
  for (int c = 0; c < kNumCores; ++c) ctx.plants.req_level[c] = 2;
  program_alloc(ctx, 200000, 0, {}, {});
  CommandLog log;
  log.attach(ctx);

  // Table, commit and enable in consecutive transfers
  ctx.info("first table: commit and enable back to back");
  program_vf(ctx, first, false);
  ctx.write_ok(WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  set_dvfs_enable(ctx, true);
  ctx.wait_strobe();
  ctx.check(log.entries.empty(), "a command was issued before the first table was applied");
  if (!wait_domains_at(ctx, first, all_levels(2), 8000)) ctx.fail("domains did not reach level 2");
  for (int d = 0; d < kNumDomains; ++d) {
    const auto cmds = log.of(d);
    if (cores_in_domain(d) == 0) continue;
    ctx.check(!cmds.empty() && !cmds[0].voltage && cmds[0].code == first[0].ratio,
              "domain %d: first command is not frequency %d of the applied table", d, first[0].ratio);
  }

  // A second table committed at a strobe edge applies one period later
  ctx.info("second table: commit completes at a strobe edge");
  VfTable second = first;
  for (int l = 0; l < kNumLevels; ++l) {
    second[l].vid = static_cast<uint8_t>(first[l].vid + 4);
    second[l].ratio = static_cast<uint8_t>(first[l].ratio + 2);
  }
  set_dvfs_enable(ctx, false);
  if (!poll(ctx, WK_PCU_DVFS_STATUS, WK_PCU_DVFS_STATUS_ACTIVE, 0, 2000)) {
    ctx.fail("DVFS_STATUS.ACTIVE stayed high after disable");
  }
  program_vf(ctx, second, false);
  const int64_t strobe = (ctx.dut_cycle() / 4000 + 1) * 4000 + 3999;
  const ApbResult commit = write_at(ctx, strobe, WK_PCU_VF_COMMIT, WK_PCU_VF_COMMIT_GO);
  ctx.check(!commit.error, "VF_COMMIT at the strobe edge returned PSLVERR");
  set_dvfs_enable(ctx, true);
  const size_t before = log.entries.size();
  ctx.wait_strobe();
  ctx.check(ctx.dut_cycle() == strobe + 4000, "strobe bookkeeping is off");
  ctx.check(log.entries.size() == before, "a command was issued before the second table was applied");
  if (!wait_domains_at(ctx, second, all_levels(2), 8000)) ctx.fail("domains did not reach the new level 2");
  const auto all = log.entries;
  for (int d = 0; d < kNumDomains; ++d) {
    if (cores_in_domain(d) == 0) continue;
    bool seen = false;
    for (size_t i = before; i < all.size(); ++i) {
      if (all[i].domain != d) continue;
      ctx.check(!all[i].voltage && all[i].code == second[0].ratio,
                "domain %d: first command after the second apply is not frequency %d", d,
                second[0].ratio);
      seen = true;
      break;
    }
    ctx.check(seen, "domain %d issued nothing after the second apply", d);
  }
}
