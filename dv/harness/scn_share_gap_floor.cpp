// Sharing with a member floor below the coordinator's
#include <cstdio>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

constexpr uint32_t kCoordinatorFloor = 1000;
constexpr uint32_t kMemberFloor = 800;

// Set the member's floor below the coordinator's
void low_member_floor(ShareBench& b) {
  b.floors.assign(static_cast<size_t>(b.p().count()), 0);
  b.floors.back() = kMemberFloor;
}

}  // namespace

WK_SCENARIO(share_gap_low_floor, "a member floor below the coordinator's: mismatch, fall to its own F, reclaim at "
                                 "the coordinator's F",
            10000000) {
  run_share_bench(ctx, 2, share_short_timing(), low_member_floor, [&](ShareBench& b) {
    Platform& p = b.p();
    const int m = p.count() - 1;
    b.wait_epochs(1, 2);

    // Check the mismatch at socket 0
    const uint32_t irq = p.read(0, WK_PCU_IRQ_STATUS);
    ctx.check((irq & WK_PCU_IRQ_SHARE_FLOOR) != 0, "IRQ_STATUS 0x%08x lacks the floor bit", irq);
    const uint32_t coord = p.read(0, share_reg::kCoord);
    ctx.check((coord & 2) != 0, "SHARE_COORD 0x%08x lacks the mismatch bit", coord);
    const SockState state = read_sock_state(b, m);
    ctx.check(state.mismatch(), "SOCK_STATE(%d) 0x%08x lacks the mismatch of its last report", m, state.word);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference with a low member floor");

    // Cut both ways; S falls to the lower floor at the timeout, and H after the next pass
    p.fabric.cut(m, true, true);
    ctx.check(wait_member_state(b, m, ShareRef::kLost, (b.timing.timeout + 2) * kSharePeriod),
              "socket %d did not fall", m);
    p.step(10);
    const uint32_t share = p.read(m, share_reg::kShare) & kShareMax;
    ctx.info("socket %d fell to S %u with F %u and a granted F %u", m, share, kMemberFloor, kCoordinatorFloor);
    ctx.check(share == kMemberFloor, "socket %d fell to S %u, expected the lower floor %u", m, share, kMemberFloor);
    p.step(kSharePeriod + 1000);
    const uint32_t hold = p.read(m, share_reg::kHold) & kShareMax;
    ctx.check(hold == kMemberFloor, "socket %d H %u a period and a pass after its fall, expected %u", m, hold,
              kMemberFloor);

    // Check the reclaim at the higher floor
    ctx.check(wait_coord_state(b, m, ShareCoordRef::kOut, (b.timing.loss + b.timing.timeout + 12) * kSharePeriod),
              "socket %d not reclaimed", m);
    p.step(10);
    const uint32_t committed = p.read(0, share_reg::socket_c(m)) & kShareMax;
    ctx.check(committed == kCoordinatorFloor, "socket %d reclaimed at C %u, expected the coordinator's floor %u", m,
              committed, kCoordinatorFloor);
    b.coord->compare_registers(false);

    // Heal and wait for the return
    p.fabric.cut(m, false, false);
    ctx.check(b.wait_contact(m, (3 * b.timing.epoch + 4) * kSharePeriod), "socket %d did not return", m);
    b.wait_epochs(2, 2);
    b.coord->compare_registers(true);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference after the return");
  });
}
