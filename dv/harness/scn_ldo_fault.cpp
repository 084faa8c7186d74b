// LDO fault scenarios
#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "ldo_util.h"
#include "loop_util.h"

namespace {

using namespace wk;

constexpr int kSwitch = 12;
constexpr int kHeadroom = 4;
constexpr int kTrim = 8;
constexpr int kLevel = 3;

// Throttle, regulate bit and fault pin of every core, and o_irq, per sample
struct FaultTrace {
  struct Sample {
    uint64_t cycle = 0;
    int64_t dut = 0;
    bool irq = false;
    std::vector<uint8_t> throttle;
    std::vector<bool> regulate;
    std::vector<bool> pin;
  };
  std::vector<Sample> samples;

  void attach(Context& ctx) {
    ctx.after_edge.push_back([this, &ctx](const PortSample& s) {
      Sample x;
      x.cycle = s.cycle;
      x.dut = ctx.mirror.dut_cycle;
      x.irq = s.irq;
      x.throttle = s.core_throttle;
      x.regulate = s.ldo_regulate;
      x.pin = s.ldo_fault;
      samples.push_back(std::move(x));
    });
  }

  // Sample taken at edge `cycle`, or null outside the record
  const Sample* at(int64_t cycle) const {
    if (samples.empty() || cycle < static_cast<int64_t>(samples.front().cycle)) return nullptr;
    const size_t index = static_cast<size_t>(cycle - static_cast<int64_t>(samples.front().cycle));
    return index < samples.size() ? &samples[index] : nullptr;
  }

  // First sample from `from` on with the core's pin high after a low one
  int64_t pin_rise(int core, uint64_t from) const {
    for (const Sample& x : samples) {
      if (x.cycle < from || !x.pin[core]) continue;
      const Sample* before = at(static_cast<int64_t>(x.cycle) - 1);
      if (before && !before->pin[core]) return static_cast<int64_t>(x.cycle);
    }
    return -1;
  }
};

// What one fault did, worked out from the trace
struct FaultSeen {
  int64_t rise = -1;        // first sample with the pin high
  int64_t fault_edge = -1;  // edge at which Y is first 1
  int64_t bypass_edge = -1; // edge at which the bypass began, -1 for a served one
  int expected_stall = 0;
  int stall = 0;
};

// Judge the stall, the bypass and o_irq of a fault on one core. Y at an edge is the pin sampled
// two edges earlier, so the fault edge is two edges after the first high sample. The throttle is
// 3 after the fault edge and after every later edge up to the one at which the bypass has lasted
// LDO_SWITCH cycles, and the lane stays in bypass until `hold_to`.
FaultSeen judge_fault(Context& ctx, const FaultTrace& trace, int core, uint64_t from, int switch_time,
                      int base_level, bool irq_rises, int64_t hold_to, const char* what) {
  FaultSeen seen;
  seen.rise = trace.pin_rise(core, from);
  if (seen.rise < 0) {
    ctx.check(false, "%s: core %d fault pin never rose", what, core);
    return seen;
  }
  const int64_t f = seen.rise + 2;
  seen.fault_edge = f;
  const FaultTrace::Sample* before = trace.at(f);
  if (!before || !trace.at(f + switch_time + 2)) {
    ctx.check(false, "%s: core %d trace ends before the stall could end", what, core);
    return seen;
  }

  // Start of the bypass the fault edge falls in
  int64_t start = f;
  if (!before->regulate[core]) {
    int64_t first_low = f;
    while (trace.at(first_low - 1) && !trace.at(first_low - 1)->regulate[core]) --first_low;
    start = trace.at(first_low - 1) ? first_low - 1 : -1;
  }
  seen.bypass_edge = start;
  const int64_t served = start < 0 ? f : std::min<int64_t>(start + switch_time, start + 255);
  seen.expected_stall = static_cast<int>(std::max<int64_t>(0, served - f));
  for (int64_t k = f + 1; trace.at(k) && trace.at(k)->throttle[core] == 3; ++k) ++seen.stall;

  ctx.check(before->throttle[core] != 3, "%s: core %d throttle 3 before its fault edge", what, core);
  for (int64_t k = f + 1; k <= f + seen.expected_stall; ++k) {
    ctx.check(trace.at(k)->throttle[core] == 3, "%s: core %d throttle %d after edge %lld, expected 3 (stall of %d)",
              what, core, trace.at(k)->throttle[core], static_cast<long long>(k - 1), seen.expected_stall);
  }
  const FaultTrace::Sample* after = trace.at(f + seen.expected_stall + 1);
  ctx.check(after->throttle[core] == base_level, "%s: core %d throttle %d after the stall, expected %d", what, core,
            after->throttle[core], base_level);
  for (int64_t k = f + 1; k <= hold_to && trace.at(k); ++k) {
    if (trace.at(k)->regulate[core]) {
      ctx.check(false, "%s: core %d regulates %lld edges after its fault edge with the fault bit set", what, core,
                static_cast<long long>(k - 1 - f));
      break;
    }
  }
  if (irq_rises) {
    ctx.check(!before->irq, "%s: o_irq high before the fault edge", what);
    ctx.check(trace.at(f + 1)->irq, "%s: o_irq low after the fault edge", what);
  }
  ctx.info("%s: core %d pin rose in cycle %lld, fault edge %lld, bypass from edge %lld, stall %d edges (expected %d)",
           what, core, static_cast<long long>(seen.rise), static_cast<long long>(f),
           static_cast<long long>(start), seen.stall, seen.expected_stall);
  ctx.check(seen.stall == seen.expected_stall, "%s: core %d stalled %d edges, expected %d", what, core, seen.stall,
            seen.expected_stall);
  return seen;
}

uint64_t bit_of(int core) { return 1ull << core; }

// Pop the log until it reads empty; returns the LDO entries in log order
std::vector<LogEntry> pop_ldo_entries(Context& ctx) {
  std::vector<LogEntry> out;
  for (int n = 0; n < 200; ++n) {
    const LogEntry e = pop_log(ctx);
    if (e.type == 0) break;
    if (e.type == WK_PCU_EVENT_LDO_FAULT) out.push_back(e);
  }
  return out;
}

// One entry for the core, loaded one edge after its fault edge
void expect_one_entry(Context& ctx, const FaultTrace& trace, const FaultSeen& seen, int core, const char* what) {
  const std::vector<LogEntry> entries = pop_ldo_entries(ctx);
  ctx.check(entries.size() == 1, "%s: %zu LDO log entries, expected 1", what, entries.size());
  if (entries.empty() || seen.fault_edge < 0) return;
  const LogEntry& e = entries.front();
  const int64_t loaded = trace.at(seen.fault_edge + 1)->dut;
  ctx.check(e.index == core && e.data == 0, "%s: LDO entry index %u data %u, expected core %d and 0", what, e.index,
            e.data, core);
  ctx.check(e.time == static_cast<uint32_t>(loaded), "%s: LDO entry TIME %u, expected %lld", what, e.time,
            static_cast<long long>(loaded));
}

void expect_lane(Context& ctx, int core, bool fault, bool regulate, const char* what) {
  const LaneState lane = read_lane(ctx, core);
  ctx.check(lane.fault == fault && lane.regulate == regulate,
            "%s: core %d LDO_CORE_STATE fault %d regulate %d, expected %d and %d", what, core, int(lane.fault),
            int(lane.regulate), int(fault), int(regulate));
}

void expect_fault_bits(Context& ctx, uint64_t want, const char* what) {
  const uint64_t bits = read_fault_bits(ctx);
  ctx.check(bits == want, "%s: LDO_FAULT reads 0x%llx, expected 0x%llx", what, static_cast<unsigned long long>(bits),
            static_cast<unsigned long long>(want));
}

bool wait_regulating(Context& ctx, const std::vector<int>& cores, uint64_t max_cycles) {
  return ctx.wait_until(
      [&]() {
        for (int c : cores)
          if (!ctx.last().ldo_regulate[c]) return false;
        return true;
      },
      max_cycles);
}

void clear_irq(Context& ctx) { ctx.write_ok(WK_PCU_IRQ_STATUS, WK_PCU_IRQ_LDO_FAULT); }

// Sample cycle of the edge that ends DUT cycle `dut`
int64_t sample_of(Context& ctx, int64_t dut) {
  return static_cast<int64_t>(ctx.cycle()) - 1 - ctx.dut_cycle() + dut;
}

}  // namespace

WK_SCENARIO(ldo_fault,
            "LDO faults: the stall edges, the bypass, the sticky bit, the event and the interrupt; clears while the "
            "pin is high, at its fall and at the fault edge; faults in short and served bypasses",
            400000) {
  Bringup bringup;
  bringup.level = kLevel;
  LdoSetup setup;
  setup.headroom = kHeadroom;
  setup.switch_time = kSwitch;
  ldo_bring_up(ctx, bringup, setup, std::vector<int>(kNumCores, kTrim));
  ctx.plants.ldo.fault_sag = 1.0;
  std::vector<int> all(kNumCores);
  for (int c = 0; c < kNumCores; ++c) all[c] = c;
  ctx.check(wait_domains_at(ctx, bringup.table, all_levels(kLevel), 20000), "domains did not settle at level %d",
            kLevel);
  ctx.check(wait_regulating(ctx, all, 2000), "the lanes did not all regulate");
  ctx.write_ok(WK_PCU_IRQ_ENABLE, WK_PCU_IRQ_LDO_FAULT);
  pop_ldo_entries(ctx);
  auto trace = std::make_shared<FaultTrace>();
  trace->attach(ctx);
  const int high = kNumCores - 1;
  const int low = kNumCores / 2 - 1;
  ctx.info("cores %d and %d, LDO_SWITCH %d, trim %d, rail VID %d", high, low, kSwitch, kTrim,
           bringup.table[kLevel].vid);

  // Fault on a regulating core, then a clear after the pin fell
  for (int round = 0; round < 2; ++round) {
    const char* what = round == 0 ? "regulating core" : "second fault after a clear";
    clear_irq(ctx);
    const uint64_t from = ctx.cycle();
    inject_faults(ctx, {high}, 3);
    ctx.step(kSwitch + 40);
    const FaultSeen seen = judge_fault(ctx, *trace, high, from, kSwitch, 0, true, static_cast<int64_t>(ctx.cycle()),
                                       what);
    expect_fault_bits(ctx, bit_of(high), what);
    expect_lane(ctx, high, true, false, what);
    ctx.check(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_LDO_FAULT, "%s: IRQ_STATUS.LDO_FAULT clear", what);
    expect_one_entry(ctx, *trace, seen, high, what);
    clear_fault_bits(ctx, bit_of(high));
    expect_fault_bits(ctx, 0, "after the clear");
    ctx.check(wait_regulating(ctx, {high}, 8), "%s: core %d did not regulate again after the clear", what, high);
    ctx.check(pop_ldo_entries(ctx).empty(), "%s: the clear raised an LDO entry", what);
  }

  // Pin held high: the clear does nothing, and the edge after the fall still sees Y high
  {
    const char* what = "pin held";
    clear_irq(ctx);
    const uint64_t from = ctx.cycle();
    hold_fault(ctx, low, true);
    ctx.step(kSwitch + 30);
    const FaultSeen seen = judge_fault(ctx, *trace, low, from, kSwitch, 0, true, static_cast<int64_t>(ctx.cycle()),
                                       what);
    expect_one_entry(ctx, *trace, seen, low, what);
    clear_irq(ctx);
    clear_fault_bits(ctx, bit_of(low));
    ctx.step(20);
    expect_fault_bits(ctx, bit_of(low), "clear with the pin high");
    expect_lane(ctx, low, true, false, "clear with the pin high");
    ctx.check(!(ctx.read(WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_LDO_FAULT), "clear with the pin high set the interrupt");
    ctx.check(pop_ldo_entries(ctx).empty(), "clear with the pin high raised an LDO entry");

    // Release after DUT cycle D; Y is still 1 at the edge that ends D + 2
    const int64_t last_high = ctx.dut_cycle();
    hold_fault(ctx, low, false);
    write_at(ctx, last_high + 2, WK_PCU_LDO_FAULT + (low >= 32 ? 4 : 0), 1u << (low % 32));
    const FaultTrace::Sample* fall = trace->at(sample_of(ctx, last_high + 1));
    ctx.check(fall && !fall->pin[low] && trace->at(sample_of(ctx, last_high))->pin[low],
              "the pin did not fall after DUT cycle %lld", static_cast<long long>(last_high));
    expect_fault_bits(ctx, bit_of(low), "clear one edge after the fall");
    clear_fault_bits(ctx, bit_of(low));
    expect_fault_bits(ctx, 0, "clear after the fall");
    ctx.check(wait_regulating(ctx, {low}, 8), "core %d did not regulate after the clear", low);
    ctx.check(pop_ldo_entries(ctx).empty(), "a clear raised an LDO entry");
  }

  // Clear at the first edge that sees Y low
  {
    const char* what = "clear at the fall";
    clear_irq(ctx);
    const uint64_t from = ctx.cycle();
    hold_fault(ctx, high, true);
    ctx.step(kSwitch + 10);
    const int64_t last_high = ctx.dut_cycle();
    hold_fault(ctx, high, false);
    write_at(ctx, last_high + 3, WK_PCU_LDO_FAULT + (high >= 32 ? 4 : 0), 1u << (high % 32));
    ctx.step(kSwitch + 4);
    const FaultSeen seen = judge_fault(ctx, *trace, high, from, kSwitch, 0, true, sample_of(ctx, last_high + 3), what);
    expect_fault_bits(ctx, 0, what);
    ctx.check(wait_regulating(ctx, {high}, 4), "%s: core %d did not regulate again", what, high);
    expect_one_entry(ctx, *trace, seen, high, what);
  }

  // Fault edge and a clear of the same bit at one edge: the bit sets
  {
    const char* what = "clear at the fault edge";
    clear_irq(ctx);
    const uint64_t from = ctx.cycle();
    const int64_t now = ctx.dut_cycle();
    inject_faults(ctx, {low}, 2);
    write_at(ctx, now + 3, WK_PCU_LDO_FAULT + (low >= 32 ? 4 : 0), 1u << (low % 32));
    ctx.step(kSwitch + 8);
    const FaultSeen seen = judge_fault(ctx, *trace, low, from, kSwitch, 0, true, static_cast<int64_t>(ctx.cycle()),
                                       what);
    ctx.check(seen.fault_edge == sample_of(ctx, now + 3), "%s: the fault edge was not the write's edge", what);
    expect_fault_bits(ctx, bit_of(low), what);
    expect_one_entry(ctx, *trace, seen, low, what);
    clear_fault_bits(ctx, bit_of(low));
    ctx.check(wait_regulating(ctx, {low}, 8), "%s: core %d did not regulate after the clear", what, low);
  }

  // Faults at edge b of a bypass that a trim decrease began
  const int offsets[] = {2, 4, kSwitch - 1, kSwitch, kSwitch + 3};
  for (int b : offsets) {
    const std::string what = "fault " + std::to_string(b) + " edges into a bypass";
    clear_irq(ctx);
    const uint64_t from = ctx.cycle();
    const int64_t written = ctx.dut_cycle() + 2;
    write_at(ctx, written, WK_PCU_LDO_CORE(high), ldo_core_word(true, kTrim - 2));
    ctx.step(static_cast<uint64_t>(b - 2));
    inject_faults(ctx, {high}, 2);
    ctx.step(kSwitch + 10);
    const FaultSeen seen = judge_fault(ctx, *trace, high, from, kSwitch, 0, true, static_cast<int64_t>(ctx.cycle()),
                                       what.c_str());
    // Past the switch time the lane regulates again, so the fault starts a bypass of its own
    const int64_t began = b > kSwitch ? seen.fault_edge : sample_of(ctx, written) + 1;
    ctx.check(seen.bypass_edge == began && seen.fault_edge - sample_of(ctx, written) - 1 == b,
              "%s: bypass from edge %lld and fault edge %lld, expected %lld and %d edges after the trim took effect",
              what.c_str(), static_cast<long long>(seen.bypass_edge), static_cast<long long>(seen.fault_edge),
              static_cast<long long>(began), b);
    expect_fault_bits(ctx, bit_of(high), what.c_str());
    expect_one_entry(ctx, *trace, seen, high, what.c_str());
    set_lane(ctx, high, true, kTrim);
    clear_fault_bits(ctx, bit_of(high));
    ctx.check(wait_regulating(ctx, {high}, 8), "%s: core %d did not regulate after the clear", what.c_str(), high);
  }

  // Fault on a disabled lane whose bypass has long been served
  {
    const char* what = "served bypass";
    set_lane(ctx, low, false, kTrim);
    ctx.step(2 * kSwitch);
    clear_irq(ctx);
    const uint64_t from = ctx.cycle();
    inject_faults(ctx, {low}, 4);
    ctx.step(kSwitch + 10);
    const FaultSeen seen = judge_fault(ctx, *trace, low, from, kSwitch, 0, true, static_cast<int64_t>(ctx.cycle()),
                                       what);
    ctx.check(seen.expected_stall == 0, "%s: the bypass was not served at the fault edge", what);
    expect_fault_bits(ctx, bit_of(low), what);
    expect_lane(ctx, low, true, false, what);
    expect_one_entry(ctx, *trace, seen, low, what);
    clear_fault_bits(ctx, bit_of(low));
    set_lane(ctx, low, true, kTrim);
    ctx.check(wait_regulating(ctx, {low}, 8), "%s: core %d did not regulate after the enable", what, low);
  }

  // LDO_SWITCH 0: a fault bypasses without a stall
  {
    const char* what = "LDO_SWITCH 0";
    ctx.plants.ldo.switch_cycles = 0;
    ctx.write_ok(WK_PCU_LDO_SWITCH, 0);
    clear_irq(ctx);
    const uint64_t from = ctx.cycle();
    inject_faults(ctx, {high}, 3);
    ctx.step(16);
    const FaultSeen seen = judge_fault(ctx, *trace, high, from, 0, 0, true, static_cast<int64_t>(ctx.cycle()), what);
    expect_fault_bits(ctx, bit_of(high), what);
    expect_one_entry(ctx, *trace, seen, high, what);
    clear_fault_bits(ctx, bit_of(high));
    ctx.check(wait_regulating(ctx, {high}, 4), "%s: core %d did not regulate after the clear", what, high);
    ctx.write_ok(WK_PCU_LDO_SWITCH, kSwitch);
    ctx.plants.ldo.switch_cycles = kSwitch;
  }

  ctx.step(40);
  report_core_rule(ctx);
  ctx.check(ctx.checks.ldo_exempt > 0, "no core cycle was exempt, so no fault sagged a core");
  ctx.info("model errors %d, fault edges in the model %llu", ctx.model.errors(),
           static_cast<unsigned long long>(ctx.model.ldo().fault_edge_count()));
}
