// Software-visible state the harness keeps for its own checks
#include "mirror.h"

#include "../../sw/wk_pcu_regs.h"

namespace wk {

void Mirror::reset() {
  budget_shadow = 0;
  budget_active = 0;
  loop_pending = false;
  vf_shadow = VfTable{};
  vf_active = VfTable{};
  vf_pending = false;
  dvfs_enable = false;
}

void Mirror::edge(const PortSample& s) {
  vf_applied = false;
  strobe = false;
  if (!s.rst_n) {
    reset();
    dut_cycle = -1;
    return;
  }
  ++dut_cycle;
  strobe = dut_cycle % 4000 == 3999;
  if (!strobe) return;

  // Apply the pending groups at the strobe edge
  ++strobes;
  if (loop_pending) {
    budget_active = budget_shadow;
    loop_pending = false;
  }
  if (vf_pending) {
    vf_active = vf_shadow;
    vf_pending = false;
    vf_applied = true;
  }
}

void Mirror::write(const ApbResult& result) {
  // A write completing in the first reset cycle is lost to the reset at its end
  if (!result.write || result.error || result.aborted || result.in_reset) return;
  const uint32_t a = result.addr & 0xfffc;
  const uint32_t v = result.wdata;
  if (a == WK_PCU_BUDGET_CEIL) budget_shadow = v & WK_PCU_BUDGET_MASK;
  if (a == WK_PCU_COMMIT && (v & WK_PCU_COMMIT_LOOP)) loop_pending = true;
  if (a == WK_PCU_DVFS_CTRL) dvfs_enable = v & WK_PCU_DVFS_CTRL_ENABLE;
  if (a == WK_PCU_VF_COMMIT && (v & WK_PCU_VF_COMMIT_GO)) vf_pending = true;
  for (int l = 0; l < kNumLevels; ++l) {
    if (a == WK_PCU_VF_LEVEL(l)) {
      vf_shadow[l].vid = static_cast<uint8_t>(v & 0xff);
      vf_shadow[l].ratio = static_cast<uint8_t>((v >> 8) & 0x3f);
    }
    if (a == WK_PCU_VF_POWER(l)) {
      vf_shadow[l].power = static_cast<uint16_t>(v & 0xffff);
      vf_shadow[l].scale = static_cast<uint16_t>(v >> 16);
    }
  }
}

}  // namespace wk
