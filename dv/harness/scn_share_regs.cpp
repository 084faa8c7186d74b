// Coordinator report registers
#include <cstdio>
#include <random>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

constexpr uint16_t report_hold(int s) { return static_cast<uint16_t>(0xD10C + 32 * s); }
constexpr uint16_t report_demand(int s) { return static_cast<uint16_t>(0xD110 + 32 * s); }
constexpr uint16_t report_floor(int s) { return static_cast<uint16_t>(0xD114 + 32 * s); }

// W, SEQ, ACK, seen and mismatch of SOCK_STATE, bits 26 to 12
constexpr uint32_t kReportFields = 0x07FFF000u;

struct ReportRegs {
  uint32_t hold = 0;
  uint32_t demand = 0;
  uint32_t floor_value = 0;
  uint32_t state = 0;
};

ReportRegs expected_regs(const ShareCoordRef::Entry& e) {
  ReportRegs r;
  if (!e.seen) return r;
  r.hold = e.report.hold;
  r.demand = e.report.demand;
  r.floor_value = e.report.floor_value;
  r.state = (static_cast<uint32_t>(e.report.weight) << 12) | (static_cast<uint32_t>(e.report.seq & 0xF) << 20) |
            (e.report.ack ? 1u << 24 : 0u) | (1u << 25) | (e.mismatch ? 1u << 26 : 0u);
  return r;
}

uint32_t read_checked(Platform& p, uint16_t addr, int& errors) {
  const ApbResult result = p.access(0, false, addr);
  if (result.error || result.aborted) {
    ++errors;
    p.main().check(false, "read of 0x%04x at socket 0 returned PSLVERR", addr);
  }
  return result.rdata;
}

// Reads one socket's report registers at socket 0 while the reference takes no report; returns differences
int compare_reports(ShareBench& b, int s, int& errors, int& matched_fields) {
  Platform& p = b.p();
  ShareCoordRef& ref = b.coord->ref;
  for (int attempt = 0; attempt < 40; ++attempt) {
    const uint64_t taken = ref.reports_taken;
    ReportRegs read;
    read.hold = read_checked(p, report_hold(s), errors);
    read.demand = read_checked(p, report_demand(s), errors);
    read.floor_value = read_checked(p, report_floor(s), errors);
    read.state = read_checked(p, share_reg::socket_state(s), errors) & kReportFields;

    // Read again later when a report came in during the reads
    if (ref.reports_taken != taken) {
      p.step(53);
      continue;
    }
    const ReportRegs want = expected_regs(ref.entry(s));
    int differ = 0;
    if (read.hold != want.hold) ++differ;
    if (read.demand != want.demand) ++differ;
    if (read.floor_value != want.floor_value) ++differ;
    if (read.state != want.state) ++differ;
    matched_fields += 4 - differ;
    p.main().check(differ == 0,
                   "socket %d: SOCK_REPORT_H %u D %u F %u, SOCK_STATE report fields 0x%07x; the coordinator "
                   "reference's last report gives H %u D %u F %u, fields 0x%07x",
                   s, read.hold, read.demand, read.floor_value, read.state, want.hold, want.demand, want.floor_value,
                   want.state);
    return differ;
  }
  p.main().check(false, "socket %d: a report came in during every one of 40 reads of its report registers", s);
  return 1;
}

}  // namespace

// Each socket's last report as the coordinator holds it, against the reference's, over epochs and demand changes
WK_SCENARIO(share_report_regs,
            "SOCK_REPORT_H, SOCK_REPORT_D, SOCK_REPORT_F and the report fields of SOCK_STATE of every socket read "
            "the last report that the coordinator reference took",
            12000000) {
  // Give the last socket a floor of its own, so that its reports carry the mismatch bit
  const auto floors = [&](ShareBench& b) {
    if (ctx.opt.get_int("floor_mismatch", 1) != 0) {
      b.floors.assign(static_cast<size_t>(b.setup.sockets), 0);
      b.floors.back() = 1200;
    }
  };
  run_share_bench(ctx, 3, share_short_timing(), floors, [&](ShareBench& b) {
    Platform& p = b.p();

    // Read before and after demand changes, once the epoch's walk and answers are done
    const int rounds = static_cast<int>(ctx.opt.get_int("rounds", 4));
    std::uniform_int_distribution<int> level(0, kNumLevels - 1);
    int errors = 0, differ = 0, matched = 0;
    for (int round = 0; round < rounds; ++round) {
      b.wait_epochs(1, 2);
      int round_differ = 0;
      for (int s = 0; s < p.count(); ++s) round_differ += compare_reports(b, s, errors, matched);
      differ += round_differ;
      ctx.info("round %d, epoch %llu: %d report registers of %d sockets differ from the reference", round,
               static_cast<unsigned long long>(b.coord->ref.epochs()), round_differ, p.count());
      for (int s = 0; s < p.count(); ++s) {
        const ShareCoordRef::Entry& e = b.coord->ref.entry(s);
        ctx.info("  socket %d: seen %d, H %u D %u F %u W %u SEQ %u ACK %d mismatch %d", s, e.seen ? 1 : 0,
                 e.report.hold, e.report.demand, e.report.floor_value, e.report.weight, e.report.seq,
                 e.report.ack ? 1 : 0, e.mismatch ? 1 : 0);
      }
      const int s = round % p.count();
      set_bench_level(b, s, (b.setup.level[static_cast<size_t>(s)] + 1 + level(ctx.rng)) % kNumLevels);
    }
    ctx.check(b.coord->ref.reports_taken > 0, "the coordinator reference took no report");
    ctx.info("report registers: %d fields matched, %d differ, %d reads with PSLVERR", matched, differ, errors);
  });
}
