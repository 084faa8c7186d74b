// LDO fault events under a busy arbiter
#include <algorithm>
#include <map>
#include <memory>
#include <vector>

#include "ldo_util.h"
#include "loop_util.h"

namespace {

using namespace wk;

constexpr uint32_t kStuckLimit = 8;
constexpr uint32_t kGoodLimit = 2;
constexpr int kTrim = 8;
constexpr int kStrayGap = 16;

struct LogTally {
  std::vector<LogEntry> ldo;
  int others = 0;
  int interleaved = 0;  // other entries between the first and the last LDO entry
};

LogTally drain(Context& ctx) {
  LogTally tally;
  int others_since_ldo = 0;
  for (int n = 0; n < 300; ++n) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type == WK_PCU_EVENT_LDO_FAULT) {
      if (!tally.ldo.empty()) tally.interleaved += others_since_ldo;
      others_since_ldo = 0;
      tally.ldo.push_back(e);
    } else {
      ++tally.others;
      ++others_since_ldo;
    }
  }
  return tally;
}

uint64_t mask_of(const std::vector<int>& cores) {
  uint64_t mask = 0;
  for (int c : cores) mask |= 1ull << c;
  return mask;
}

std::string indices(const std::vector<LogEntry>& entries) {
  std::string text;
  for (const LogEntry& e : entries) text += " " + std::to_string(e.index);
  return text;
}

// Every core once with data 0, TIME rising, in the order given
void expect_logged(Context& ctx, const LogTally& tally, const std::vector<int>& order, int64_t earliest,
                   const char* what) {
  ctx.info("%s: %zu LDO entries, %d other entries, %d of them between LDO entries; cores%s", what, tally.ldo.size(),
           tally.others, tally.interleaved, indices(tally.ldo).c_str());
  ctx.check(tally.ldo.size() == order.size(), "%s: %zu LDO entries, expected %zu", what, tally.ldo.size(),
            order.size());
  for (size_t i = 0; i < std::min(order.size(), tally.ldo.size()); ++i) {
    const LogEntry& e = tally.ldo[i];
    ctx.check(e.index == order[i] && e.data == 0, "%s: LDO entry %zu is core %u data %u, expected core %d", what, i,
              e.index, e.data, order[i]);
    if (i == 0) {
      ctx.check(static_cast<int64_t>(e.time) >= earliest, "%s: first LDO entry TIME %u before DUT cycle %lld", what,
                e.time, static_cast<long long>(earliest));
    } else {
      ctx.check(e.time > tally.ldo[i - 1].time, "%s: LDO entry %zu TIME %u not after %u", what, i, e.time,
                tally.ldo[i - 1].time);
    }
  }
}

uint32_t log_drop(Context& ctx) { return ctx.read(WK_PCU_LOG_DROP) & 0xFFFF; }

// Clear the bits once the pins are low and wait for the lanes
void recover(Context& ctx, const std::vector<int>& cores) {
  ctx.step(8);
  clear_fault_bits(ctx, mask_of(cores));
  ctx.check(read_fault_bits(ctx) == 0, "LDO_FAULT not clear after the clear");
  ctx.check(ctx.wait_until(
                [&]() {
                  for (int c : cores)
                    if (!ctx.last().ldo_regulate[c]) return false;
                  return true;
                },
                200),
            "the faulted lanes did not regulate again");
}

}  // namespace

WK_SCENARIO(ldo_fault_log,
            "LDO faults of many cores at one edge and at staggered edges while sensor faults and strays keep the "
            "arbiter busy, then at a nearly full log: every fault logged once in core order, drops only at the log",
            400000) {
  Bringup bringup;
  bringup.level = 2;
  LdoSetup setup;
  ldo_bring_up(ctx, bringup, setup, std::vector<int>(kNumCores, kTrim));
  FaultSensors sensors;
  sensors.attach(ctx);
  program_fault_sites(ctx, kStuckLimit, kGoodLimit);
  ctx.check(wait_domains_at(ctx, bringup.table, all_levels(2), 20000), "domains did not settle at level 2");
  std::vector<int> cores;
  for (int c = 0; c < kNumCores; ++c)
    if (kNumCores <= 8 || c % 3 != 1) cores.push_back(c);
  const uint64_t mask = mask_of(cores);
  ctx.step(4 * setup.switch_time);
  drain(ctx);

  // Pulse the pins of `wave` cores at the edges that follow each site's fault entry
  struct Waves {
    bool was_fault = false;
    std::vector<std::vector<int>> waves;  // cores pulsed at successive edges
    size_t next = 0;
    bool armed = false;
    int64_t first_pin_dut = -1;
  };
  auto waves = std::make_shared<Waves>();
  ctx.after_edge.push_back([waves, &ctx](const PortSample&) {
    const bool fault = ctx.model.site_fault(0);
    if (waves->armed && fault && !waves->was_fault) {
      waves->next = 0;
      waves->armed = false;
      waves->first_pin_dut = ctx.mirror.dut_cycle + 1;
    }
    if (waves->first_pin_dut >= 0 && waves->next < waves->waves.size()) {
      ctx.plants.ldo.pulse(waves->waves[waves->next], 3);
      ++waves->next;
    }
    waves->was_fault = fault;
  });

  // Sensor fault rounds at every site, with strays on domain 0 between them
  auto busy_rounds = [&](int rounds) {
    for (int k = 1; k <= rounds; ++k) ctx.plants.vr[0].stray(0, false, static_cast<uint32_t>(kStrayGap * k));
    for (int r = 0; r < rounds; ++r) {
      sensors.stuck = (1u << kNumSites) - 1;
      ctx.step(kStuckLimit + 4);
      sensors.stuck = 0;
      ctx.step(kGoodLimit + 6);
    }
  };

  // Every chosen core at one edge, three edges after the sites enter fault
  {
    const char* what = "simultaneous faults";
    const uint32_t drops = log_drop(ctx);
    waves->waves = {cores};
    waves->first_pin_dut = -1;
    waves->next = 0;
    waves->armed = true;
    ctx.info("%s: %zu cores fault beside %d sensor faults per round and strays every %d cycles", what, cores.size(),
             kNumSites, kStrayGap);
    busy_rounds(6);
    ctx.step(2 * static_cast<uint64_t>(cores.size()) + 40);
    ctx.check(waves->first_pin_dut >= 0, "%s: the sites never entered fault", what);
    ctx.check(read_fault_bits(ctx) == mask, "%s: LDO_FAULT reads 0x%llx, expected 0x%llx", what,
              static_cast<unsigned long long>(read_fault_bits(ctx)), static_cast<unsigned long long>(mask));
    const uint32_t dropped = log_drop(ctx) - drops;
    const LogTally tally = drain(ctx);
    expect_logged(ctx, tally, cores, waves->first_pin_dut + 3, what);
    ctx.check(dropped == 0, "%s: LOG_DROP rose by %u with the log never full", what, dropped);
    ctx.check(tally.interleaved > 0, "%s: no other entry came between LDO entries, so the arbiter was not busy", what);
    recover(ctx, cores);
  }

  // Staggered faults from the highest core down while the holding register is full
  {
    const char* what = "staggered faults";
    const uint32_t drops = log_drop(ctx);
    const int count = std::min<int>(8, kNumCores);
    waves->waves.clear();
    std::vector<int> staggered;
    for (int k = 0; k < count; ++k) {
      const int core = kNumCores - 1 - k;
      waves->waves.push_back({core});
      staggered.push_back(core);
    }
    waves->first_pin_dut = -1;
    waves->next = 0;
    waves->armed = true;
    busy_rounds(4);
    ctx.step(60);
    const uint32_t dropped = log_drop(ctx) - drops;
    const LogTally tally = drain(ctx);
    // The order depends on when the holding register frees, which the model follows, so only the set is checked
    std::vector<int> expected = staggered;
    std::vector<int> seen;
    for (const LogEntry& e : tally.ldo) seen.push_back(e.index);
    std::sort(expected.begin(), expected.end());
    std::sort(seen.begin(), seen.end());
    ctx.info("%s: cores %d down to %d one edge apart; logged in the order%s", what, staggered.front(),
             staggered.back(), indices(tally.ldo).c_str());
    ctx.check(seen == expected, "%s: logged cores differ from the faulted ones", what);
    ctx.check(dropped == 0, "%s: LOG_DROP rose by %u with the log never full", what, dropped);
    recover(ctx, staggered);
  }

  // A log three entries short of full: the lowest cores are logged and the rest dropped at the log
  {
    const char* what = "nearly full log";
    waves->waves.clear();
    const int room = std::min<int>(3, static_cast<int>(cores.size()) - 1);
    while ((ctx.read(WK_PCU_LOG_COUNT) & 0xFF) < 128u - room) {
      sensors.stuck = (1u << kNumSites) - 1;
      ctx.step(kStuckLimit + 4);
      sensors.stuck = 0;
      ctx.step(kGoodLimit + 2 * kNumSites + 6);
    }
    while ((ctx.read(WK_PCU_LOG_COUNT) & 0xFF) > 128u - room) pop_log(ctx);
    ctx.step(8);
    const uint32_t drops = log_drop(ctx);
    ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_LOG_DROP);
    ctx.info("%s: %u entries, %zu cores fault at one edge", what, ctx.read(WK_PCU_LOG_COUNT) & 0xFF, cores.size());
    const int64_t pin_dut = ctx.dut_cycle() + 1;
    inject_faults(ctx, cores, 3);
    ctx.step(2 * static_cast<uint64_t>(cores.size()) + 20);
    const uint32_t dropped = log_drop(ctx) - drops;
    ctx.check(dropped == cores.size() - room, "%s: LOG_DROP rose by %u, expected %zu", what, dropped,
              cores.size() - room);
    ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_LOG_DROP, "%s: IRQ_STATUS.LOG_DROP clear", what);
    const LogTally tally = drain(ctx);
    const std::vector<int> lowest(cores.begin(), cores.begin() + room);
    expect_logged(ctx, tally, lowest, pin_dut + 3, what);
    recover(ctx, cores);
  }

  report_core_rule(ctx);
  ctx.info("model errors %d, fault edges %llu, LDO events loaded %llu", ctx.model.errors(),
           static_cast<unsigned long long>(ctx.model.ldo().fault_edge_count()),
           static_cast<unsigned long long>(ctx.model.ldo().events_loaded()));
}
