// Controller reference model

#include "wk_model.h"

#include <algorithm>
#include <cstdio>
#include <optional>
#include <sstream>

#include "wk_pcu_regs.h"

namespace wk {

namespace {

constexpr int kMaxMessages = 20;
constexpr uint32_t kReleaseMajor = WK_PCU_BUILD_MAJOR_VALUE;
constexpr uint32_t kReleaseMinor = WK_PCU_BUILD_MINOR_VALUE;
constexpr uint32_t kCountMax = 65535;
constexpr uint64_t kPeriod = 4000;
constexpr uint64_t kPassBound = 1000;
constexpr uint64_t kIssueBound = 4;
constexpr uint32_t kOwedLimit = 15;

// Interrupt status bits
constexpr uint8_t kIrqSenseFault = 1u << 0;
constexpr uint8_t kIrqDvfsFault = 1u << 1;
constexpr uint8_t kIrqDroopEscalate = 1u << 2;
constexpr uint8_t kIrqPeriod = 1u << 3;
constexpr uint16_t kIrqThermal = 1u << 6;
constexpr uint16_t kIrqLimit = 1u << 7;
constexpr uint16_t kIrqMask = 0x7FFF;
constexpr uint16_t kIrqResonance = 1u << 4;
constexpr uint16_t kIrqSweepDone = 1u << 5;

// Fault causes
constexpr uint8_t kCauseAccept[2] = {1, 4};
constexpr uint8_t kCauseResponse[2] = {2, 5};
constexpr uint8_t kCauseError[2] = {3, 6};

int64_t floor_div_4096(int64_t value) {
  return value >= 0 ? value / 4096 : -((-value + 4095) / 4096);
}

uint32_t saturate_count(uint32_t value) { return value >= kCountMax ? kCountMax : value + 1; }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

const char* port_name(int port) { return port == 0 ? "voltage" : "frequency"; }

}  // namespace

Model::Model(uint64_t seed) : seed_(seed) { reset_state(); }

void Model::error(uint64_t cycle, const std::string& text) {
  ++errors_;
  if (static_cast<int>(messages_.size()) < kMaxMessages) {
    messages_.push_back("cycle " + std::to_string(cycle) + ": " + text);
  } else if (static_cast<int>(messages_.size()) == kMaxMessages) {
    messages_.push_back("further mismatches counted but not recorded");
  }
}

bool Model::domain_empty(int domain) {
  for (int core = 0; core < kNumCores; ++core)
    if (domain_of_core(core) == domain) return false;
  return true;
}

int32_t Model::site_trip(int site, int comparator) const {
  const Prepared& p = prepared_[site];
  const int32_t reference = 16 * static_cast<int32_t>(p.nominal);
  return std::max<int32_t>(0, reference - p.config.thresh[comparator]);
}

int Model::expected_throttle(int core) const {
  if (ldo_.stalled(core)) return 3;
  return std::max(throttle_out_[domain_of_core(core)], damp_.pulse(core) ? 1 : 0);
}

uint8_t Model::nominal_vid(int domain) const {
  const Sequencer& q = dvfs_[domain];
  if (!q.vid_known) return boot_vid_;
  if (q.nominal_low) return std::min(q.vid, q.nominal_command);
  return q.vid;
}

// Return every register and pipeline stage to its reset value
void Model::reset_state() {
  in_reset_ = true;
  site_config_.assign(kNumSites, SiteConfig());
  prepared_first_.assign(kNumSites, Prepared());
  prepared_.assign(kNumSites, Prepared());
  sites_.assign(kNumSites, Site());
  site_mask_.assign(kNumSites, 0);
  domains_.fill(Domain());
  miss_limit_ = stuck_limit_ = good_limit_ = 0;
  miss_status_ = stuck_status_ = 0;
  esc_time_ = hold_time_ = 0;
  esc_status_ = 0;
  throttle_out_.fill(0);
  stretch_out_.fill(false);

  irq_status_ = irq_enable_ = 0;
  loop_pending_ = false;
  timestamp_ = 0;
  timestamp_high_ = 0;
  thermal_.fill(false);
  irq_out_ = false;
  period_unsure_ = false;
  period_due_ = false;

  budget_shadow_ = budget_active_ = 0;
  quantum_shadow_ = quantum_active_ = 0;
  min_shadow_.assign(kNumCores, 0);
  min_active_.assign(kNumCores, 0);
  weight_shadow_.assign(kNumCores, 1);
  weight_active_.assign(kNumCores, 1);
  result_ = Results();
  pass_ = Pass();
  passes_ = 0;

  dvfs_enable_ = false;
  accept_timeout_ = response_timeout_ = 0;
  boot_vid_ = 0;
  vf_shadow_.fill(VfEntry());
  vf_active_.fill(VfEntry());
  vf_pending_ = false;
  stray_sum_ = stray_any_ = 0;
  dvfs_.fill(Sequencer());
  telem_.reset();
  resdet_.reset();
  damp_.reset();
  log_.reset();
  ldo_.reset();
  phase_.reset();
  predicted_ = 0;
  result_in_ = ResultInputs();
  held_current_.assign(kNumCores, 0);
  loop_limit_now_ = loop_thermal_now_ = false;
  dvfs_fault_log_ = 0;
  sense_enter_ = 0;
  log_pop_now_ = false;
  tight_seen_ = 0;
  spectrum_.reset();
  cap_.reset();
  binding_ = 0;
  limit_due_ = false;
  limit_changed_ = false;
  limit_due_binding_ = limit_changed_binding_ = 0;

  apb_ = Apb::kIdle;
  apb_error_ = false;
  write_now_ = false;
  pready_out_ = pslverr_out_ = false;
  prdata_out_ = ReadPrediction();
  prdata_out_.mapped = true;
  prdata_out_.value = 0;
}

void Model::edge(const PortSample& s) {
  ++edge_;
  if (!seen_reset_) {
    if (!s.rst_n) {
      seen_reset_ = true;
      reset_state();
    }
    return;
  }

  // Learn what the DUT did at the previous edge, then compare
  observe_pass(s);
  observe_commands(s);
  compare_outputs(s);

  if (!s.rst_n) {
    reset_state();
    share_.reset(s);
    cap_.set_share(share_.in_budget(), share_.share());
    return;
  }
  in_reset_ = false;
  step(s);
}

// Pass results: detect the edge at which the DUT changed them
void Model::observe_pass(const PortSample& s) {
  const uint64_t previous = edge_ - 1;
  auto matches = [&](const Results& r) {
    for (int core = 0; core < kNumCores; ++core)
      if (s.core_grant[core] != r.grant[core] || s.core_boost_ack[core] != r.boost_ack[core]) return false;
    return true;
  };

  if (pass_.pending) {
    if (!matches(result_)) {
      if (!matches(pass_.next)) {
        for (int core = 0; core < kNumCores; ++core) {
          if (s.core_grant[core] != pass_.next.grant[core] || s.core_boost_ack[core] != pass_.next.boost_ack[core]) {
            error(s.cycle, "pass " + std::to_string(passes_) + " core " + std::to_string(core) + " grant " +
                               std::to_string(s.core_grant[core]) + " ack " + std::to_string(s.core_boost_ack[core]) +
                               ", expected grant " + std::to_string(pass_.next.grant[core]) + " ack " +
                               std::to_string(pass_.next.boost_ack[core]));
            break;
          }
        }
      }
      commit_pass(previous, true, s.cycle);
    } else if (previous > pass_.strobe_edge + kPassBound) {
      if (pass_.visible)
        error(s.cycle, "pass results not seen within " + std::to_string(kPassBound) + " cycles of the strobe");
      // The end of a pass the outputs do not show is unknown, so a clear in its window leaves PERIOD open
      const bool cleared = pass_.period_cleared;
      commit_pass(pass_.strobe_edge + 1, false, s.cycle);
      if (cleared) period_unsure_ = true;
    }
    return;
  }

  ++compares_;
  for (int core = 0; core < kNumCores; ++core) {
    if (s.core_grant[core] != result_.grant[core] || s.core_boost_ack[core] != result_.boost_ack[core]) {
      error(s.cycle, "core " + std::to_string(core) + " grant " + std::to_string(s.core_grant[core]) + " ack " +
                         std::to_string(s.core_boost_ack[core]) + " changed outside a pass, expected grant " +
                         std::to_string(result_.grant[core]) + " ack " + std::to_string(result_.boost_ack[core]));
      break;
    }
  }
}

void Model::commit_pass(uint64_t done_edge, bool check_bound, uint64_t cycle) {
  if (check_bound) {
    if (done_edge < pass_.strobe_edge + 1 || done_edge > pass_.strobe_edge + kPassBound)
      error(cycle, "pass results changed " + std::to_string(done_edge - pass_.strobe_edge) +
                       " cycles after the strobe, allowed 1 to " + std::to_string(kPassBound));
  }
  for (int d = 0; d < kNumDomains; ++d) {
    if (pass_.next.target[d] != result_.target[d]) {
      dvfs_[d].previous_target = result_.target[d];
      dvfs_[d].target_edge = done_edge;
    }
  }
  result_ = pass_.next;
  pass_.pending = false;
  ++passes_;
  share_pass_done_ = true;
  share_pass_unsure_ = !check_bound;

  // PERIOD sets at the edge after the results change
  if (done_edge + 1 >= edge_) {
    period_due_ = true;
  } else {
    irq_status_ |= kIrqPeriod;
    irq_out_ = (irq_status_ & irq_enable_) != 0;
  }
}

// Command ports: stability, and each valid rise against the decision rules
void Model::observe_commands(const PortSample& s) {
  for (int d = 0; d < kNumDomains; ++d) {
    Sequencer& q = dvfs_[d];
    for (int port = 0; port < 2; ++port) {
      const bool valid = port == kVoltage ? s.vr_cmd_valid[d] : s.cg_cmd_valid[d];
      const uint8_t code = port == kVoltage ? s.vr_cmd_vid[d] : s.cg_cmd_ratio[d];
      if (q.port_valid[port]) {
        if (!valid || code != q.port_code[port]) {
          error(s.cycle, "domain " + std::to_string(d) + " " + port_name(port) + " command " +
                             std::to_string(q.port_code[port]) + " changed to valid " + std::to_string(valid) +
                             " code " + std::to_string(code) + " before its transfer");
          q.port_valid[port] = valid;
          q.port_code[port] = code;
        }
      } else if (valid) {
        check_issue(d, port, code, s);
      }
    }
  }

  // Overdue commands
  for (int d = 0; d < kNumDomains; ++d) {
    Sequencer& q = dvfs_[d];
    if (!q.ready || q.overdue_reported || q.command.active) continue;
    if (edge_ - 1 < q.ready_since + kIssueBound) continue;
    if (pass_.pending && !(decide(d, pass_.next.target[d]) == q.ready_decision)) continue;
    q.overdue_reported = true;
    error(s.cycle, "domain " + std::to_string(d) + " " + port_name(q.ready_decision.port) + " command " +
                       std::to_string(q.ready_decision.code) + " not issued within " + std::to_string(kIssueBound) +
                       " cycles of its conditions");
  }
}

void Model::check_issue(int d, int port, uint8_t code, const PortSample& s) {
  Sequencer& q = dvfs_[d];
  const uint64_t rise = edge_ - 1;
  ++commands_seen_;
  std::string what = "domain " + std::to_string(d) + " " + port_name(port) + " command " + std::to_string(code);

  if (in_reset_) {
    error(s.cycle, what + " valid after reset");
  } else if (domain_empty(d)) {
    error(s.cycle, what + " issued on an empty domain");
  } else if (!dvfs_enable_) {
    error(s.cycle, what + " issued while ENABLE is 0");
  } else if (vf_pending_) {
    error(s.cycle, what + " issued while the VF table is pending");
  } else if (q.fault) {
    error(s.cycle, what + " issued in fault");
  } else if (outstanding(d)) {
    error(s.cycle, what + " issued with a command outstanding");
  } else if (q.owed[port] >= kOwedLimit) {
    error(s.cycle, what + " issued while the port owes " + std::to_string(q.owed[port]) + " answers");
  } else {
    const Decision now = decide(d, result_.target[d]);
    Decision seen;
    seen.valid = true;
    seen.port = port;
    seen.code = code;
    bool ok = now == seen;
    if (!ok && rise <= q.target_edge + kIssueBound) ok = decide(d, q.previous_target) == seen;
    if (!ok && pass_.pending && decide(d, pass_.next.target[d]) == seen) {
      // The pass ended at or before the rise, so PERIOD may have set at this edge or earlier
      ok = true;
      commit_pass(rise - 1, true, s.cycle);
      period_unsure_ = true;
    }
    if (!ok) {
      std::string expected = now.valid ? std::string(port_name(now.port)) + " command " + std::to_string(now.code)
                                       : std::string("no command");
      error(s.cycle, what + " issued, expected " + expected + " (target " + std::to_string(result_.target[d]) +
                         ", vid " + std::to_string(q.vid) + (q.vid_known ? "" : "?") + ", ratio " +
                         std::to_string(q.ratio) + (q.ratio_known ? "" : "?") + ")");
    }
  }

  // Track the command as the DUT holds it
  q.port_valid[port] = true;
  q.port_code[port] = code;
  q.command.active = true;
  q.command.port = port;
  q.command.code = code;
  q.command.transferred = false;
  q.command.since = rise;
  q.ready = false;
  if (port == kVoltage) {
    q.nominal_low = true;
    q.nominal_command = code;
  }
}

void Model::compare_outputs(const PortSample& s) {
  ++compares_;

  // Throttle and stretch
  for (int core = 0; core < kNumCores; ++core) {
    const int expected = expected_throttle(core);
    if (s.core_throttle[core] != expected) {
      error(s.cycle, "core " + std::to_string(core) + " throttle " + std::to_string(s.core_throttle[core]) +
                         ", expected " + std::to_string(expected) + " (domain " +
                         std::to_string(domain_of_core(core)) + ")");
      break;
    }
  }
  for (int d = 0; d < kNumDomains; ++d) {
    if (s.clk_stretch[d] != stretch_out_[d]) {
      error(s.cycle, "domain " + std::to_string(d) + " stretch " + std::to_string(s.clk_stretch[d]) +
                         ", expected " + std::to_string(stretch_out_[d]));
      break;
    }
  }

  // LDO regulate and setpoint
  for (int core = 0; core < kNumCores; ++core) {
    if (s.ldo_regulate[core] != ldo_.regulating(core) || s.ldo_vid[core] != ldo_.setpoint(core)) {
      error(s.cycle, "core " + std::to_string(core) + " LDO regulate " + std::to_string(s.ldo_regulate[core]) +
                         " VID " + std::to_string(s.ldo_vid[core]) + ", expected regulate " +
                         std::to_string(ldo_.regulating(core)) + " VID " + std::to_string(ldo_.setpoint(core)) +
                         " (domain " + std::to_string(domain_of_core(core)) + ")");
      break;
    }
  }

  // APB response
  if (s.pready != pready_out_ || (pready_out_ && s.pslverr != pslverr_out_)) {
    error(s.cycle, "pready " + std::to_string(s.pready) + " pslverr " + std::to_string(s.pslverr) +
                       ", expected pready " + std::to_string(pready_out_) + " pslverr " +
                       std::to_string(pslverr_out_) + " (address " + hex(apb_address_) + ")");
  } else if (!pready_out_ && s.pslverr) {
    error(s.cycle, "pslverr high while pready is low");
  }
  const ReadPrediction& r = prdata_out_;
  const uint32_t seen = s.prdata & r.mask;
  if (seen != (r.value & r.mask)) {
    if (r.has_alternative && seen == (r.alternative & r.mask)) {
      // The read shows the state of its first access cycle, two edges back
      if (r.alternative_is_pass && pass_.pending) commit_pass(edge_ - 3, false, s.cycle);
      if (r.alternative_is_period) {
        irq_status_ = static_cast<uint16_t>((irq_status_ & ~kIrqPeriod) | (r.alternative & kIrqPeriod));
        period_unsure_ = false;
        irq_out_ = (irq_status_ & irq_enable_) != 0;
      }
    } else {
      error(s.cycle, "prdata " + hex(s.prdata) + ", expected " + hex(r.value) + " under mask " + hex(r.mask) +
                         (r.has_alternative ? " or " + hex(r.alternative) : std::string()) + " (address " +
                         hex(apb_address_) + ")");
    }
  }

  // Interrupt, settling an open PERIOD bit when it decides the level
  if (period_unsure_ && (irq_enable_ & kIrqPeriod) && (irq_status_ & irq_enable_ & ~kIrqPeriod) == 0) {
    irq_status_ = static_cast<uint16_t>((irq_status_ & ~kIrqPeriod) | (s.irq ? kIrqPeriod : 0));
    irq_out_ = s.irq;
    period_unsure_ = false;
  }
  if (s.irq != irq_out_) {
    const bool period_unsure = pass_.pending && !pass_.visible && (irq_enable_ & kIrqPeriod);
    if (period_unsure && s.irq && !irq_out_) {
      commit_pass(edge_ - 2, true, s.cycle);
    } else {
      error(s.cycle, "irq " + std::to_string(s.irq) + ", expected " + std::to_string(irq_out_) + " (status " +
                         hex(irq_status_) + " enable " + hex(irq_enable_) + ")");
    }
  }
}

void Model::step(const PortSample& s) {
  const bool enable_before = dvfs_enable_;
  irq_events_ = 0;
  esc_events_ = 0;
  miss_events_ = stuck_events_ = 0;
  fault_new_ = 0;
  stray_events_ = 0;
  if (period_due_) irq_events_ |= kIrqPeriod;
  period_due_ = false;
  if (telem_.thermal_event()) irq_events_ |= kIrqThermal;
  if (limit_due_) irq_events_ |= kIrqLimit;
  loop_limit_now_ = limit_due_;
  loop_thermal_now_ = telem_.thermal_event();
  loop_thermal_data_ = telem_.thermal_event_data();
  loop_binding_ = limit_due_binding_;
  sense_enter_ = 0;
  limit_due_ = limit_changed_;
  limit_due_binding_ = limit_changed_binding_;
  limit_changed_ = false;

  // Find the units of the build before the first step
  if (!loop_bound_) bind_loop();

  // APB response from the state before the edge
  step_apb(s);

  // LDO lanes from the levels, nominal VIDs and settings before the edge
  step_ldo(s);

  // Phase trackers from the samples, flags and settings before the edge
  predicted_ = phase_.predicted();
  step_phase();

  // Pipeline and domain levels use the state before the edge
  step_domains();
  step_sites(s);

  // Advance the two preparation registers
  prepared_ = prepared_first_;
  for (int site = 0; site < kNumSites; ++site) {
    prepared_first_[site].config = site_config_[site];
    prepared_first_[site].nominal = nominal_vid(site_config_[site].home);
  }

  step_dvfs(s);

  // Start a pass in the cycle after the strobe
  if (timestamp_ != 0 && timestamp_ % kPeriod == 0) start_pass(s);

  // Sharing member, with the budget of this cycle and a region write of this edge
  step_share(s);

  // Telemetry and capping, before the apply at a strobe edge
  step_power(s);

  // Detection, damping and the log, before this edge's register write
  step_loop(s);

  // Apply the shadowed groups at the strobe edge
  if (timestamp_ % kPeriod == kPeriod - 1) {
    if (loop_pending_) {
      budget_active_ = budget_shadow_;
      quantum_active_ = quantum_shadow_;
      min_active_ = min_shadow_;
      weight_active_ = weight_shadow_;
      telem_.apply();
      cap_.apply();
      loop_pending_ = false;
    }
    if (vf_pending_) {
      vf_active_ = vf_shadow_;
      vf_pending_ = false;
    }
  }

  // Spectrum blocks and applies, before a write of this edge; detection takes the settings the
  // ending block ran with
  const int64_t boundary_before = spectrum_.last_boundary();
  std::optional<SpectrumRegs::Settings> ran;
  if (spectrum_.pending()) ran = spectrum_.active();
  spectrum_.edge(static_cast<int64_t>(timestamp_));
  if (spectrum_.last_boundary() != boundary_before) {
    const SpectrumRegs::Settings& settings = ran ? *ran : spectrum_.active();
    resdet_.block_ended(settings.words, settings.enables);
  }

  if (write_now_) apply_write(apb_address_, apb_data_);
  write_now_ = false;

  // S of the next cycle enters the budget
  cap_.set_share(share_.in_budget(), share_.share());

  // A new binding input raises a limit event in the cycle after the first cycle it shows. The event
  // carries the input that raised it, which may have changed again by the time the event is high.
  const uint8_t binding = cap_budget().binding;
  if (binding != binding_) {
    limit_changed_ = true;
    limit_changed_binding_ = binding;
  }
  binding_ = binding;

  // Hardware sets win over clears
  miss_status_ |= miss_events_;
  stuck_status_ |= stuck_events_;
  esc_status_ |= esc_events_;
  irq_status_ |= irq_events_;

  // Known codes clear once a disabled sequencer has nothing outstanding. A write of ENABLE 0 acts
  // on them from the next edge, so they still read 1 in the cycle after the write.
  if (!enable_before) {
    for (int d = 0; d < kNumDomains; ++d) {
      Sequencer& q = dvfs_[d];
      if (!outstanding(d)) {
        q.vid_known = q.ratio_known = false;
        q.nominal_low = false;
      }
    }
  }

  // Timebase and synchronizer
  thermal_[2] = thermal_[1];
  thermal_[1] = thermal_[0];
  thermal_[0] = s.therm_trip;
  finish_loop();
  ++timestamp_;

  irq_out_ = (irq_status_ & irq_enable_) != 0;
  step_readiness();
}

// Domain levels, then the throttle register, from the site levels before the edge
void Model::step_domains() {
  for (int d = 0; d < kNumDomains; ++d) {
    throttle_out_[d] = domains_[d].level;
    stretch_out_[d] = domains_[d].level >= 2 || ((predicted_ >> d) & 1);
  }

  for (int d = 0; d < kNumDomains; ++d) {
    int input = 0;
    for (int site = 0; site < kNumSites; ++site)
      if ((site_mask_[site] >> d) & 1) input = std::max(input, sites_[site].level);

    Domain& m = domains_[d];
    const int floor = m.escalated ? m.base : m.level;
    if (input > m.level) {
      m.level = input;
      m.escalated = false;
      m.persist = 0;
      m.hold = 0;
    } else if (m.level > 0 && input >= floor) {
      m.hold = 0;
      if (m.level < 3 && esc_time_ != 0) {
        m.persist = std::min<uint32_t>(m.persist + 1, 0xFFFF);
        if (m.persist >= esc_time_) {
          if (!m.escalated) {
            m.escalated = true;
            m.base = m.level;
          }
          m.level += 1;
          m.persist = 0;
          if (m.level == 3) {
            esc_events_ |= 1u << d;
            irq_events_ |= kIrqDroopEscalate;
          }
        }
      } else {
        m.persist = 0;
      }
    } else if (m.level > 0) {
      m.persist = 0;
      m.hold = std::min<uint32_t>(m.hold + 1, 0xFFFF);
      if (m.hold >= std::max<uint32_t>(hold_time_, 1)) {
        m.level -= 1;
        m.hold = 0;
        if (m.level <= m.base) m.escalated = false;
      }
    } else {
      m.escalated = false;
      m.base = 0;
      m.persist = 0;
      m.hold = 0;
    }
  }
}

// Sensor front ends: level stage, calibration stage, input register with the fault counts
void Model::step_sites(const PortSample& s) {
  for (int site = 0; site < kNumSites; ++site) {
    Site& t = sites_[site];
    const Prepared& p = prepared_[site];
    const uint32_t bit = 1u << site;

    // Comparators, with the fault state this sample left behind
    if (!p.config.enable) {
      t.flag[0] = t.flag[1] = false;
      t.level = 0;
    } else {
      if (t.cal_fault) {
        t.flag[0] = t.flag[1] = false;
      } else if (t.cal_valid) {
        const int32_t reference = 16 * static_cast<int32_t>(p.nominal);
        for (int k = 0; k < 2; ++k) {
          const int64_t trip = std::max<int32_t>(0, reference - p.config.thresh[k]);
          const int64_t release = trip + p.config.hyst[k];
          if (!t.flag[k] && t.cal < trip) t.flag[k] = true;
          else if (t.flag[k] && t.cal >= release) t.flag[k] = false;
        }
      }
      t.level = t.flag[1] ? 2 : (t.flag[0] ? 1 : 0);
    }

    // Spectrum input
    if (t.cal_valid) t.spectrum = static_cast<uint16_t>(std::clamp<int64_t>(t.cal, 0, 4095));

    // Calibration
    const int64_t gain = p.config.gain;
    const int64_t full = static_cast<int64_t>(t.in_code) * gain + 2048 - static_cast<int64_t>(p.config.offset) * gain;
    t.cal = floor_div_4096(full);
    t.cal_valid = t.in_valid;
    t.cal_fault = t.in_fault;

    // Fault counts of the sample on the port
    const uint16_t code = s.sense_code[site] & 0x3FF;
    const bool valid = s.sense_valid[site];
    if (!p.config.enable) {
      t.miss = t.same = t.good = 0;
      t.fault = false;
    } else {
      if (valid) {
        t.miss = 0;
        t.same = code == t.last_code ? saturate_count(t.same) : 0;
        t.last_code = code;
      } else {
        t.miss = saturate_count(t.miss);
      }
      const bool missing = miss_limit_ != 0 && t.miss >= miss_limit_;
      const bool stuck = stuck_limit_ != 0 && t.same >= stuck_limit_;
      const bool was_fault = t.fault;
      if (missing || stuck) {
        t.fault = true;
        t.good = 0;
      } else if (t.fault) {
        if (valid) {
          t.good += 1;
          if (t.good >= std::max<uint32_t>(good_limit_, 1)) {
            t.fault = false;
            t.good = 0;
          }
        } else {
          t.good = 0;
        }
      }
      if (missing) miss_events_ |= bit;
      if (stuck) stuck_events_ |= bit;
      if (t.fault && !was_fault) irq_events_ |= kIrqSenseFault;
      if (t.fault && !was_fault) {
        sense_enter_ |= bit;
        sense_enter_data_[site] = static_cast<uint8_t>((missing ? 1 : 0) | (stuck ? 2 : 0));
      }
    }

    // Input register
    t.in_code = code;
    t.in_valid = valid;
    t.in_fault = t.fault;
  }
}

// Regulator and clock-generator transfers, responses and timeouts
void Model::step_dvfs(const PortSample& s) {
  for (int d = 0; d < kNumDomains; ++d) {
    Sequencer& q = dvfs_[d];
    const bool ready[2] = {s.vr_cmd_ready[d], s.cg_cmd_ready[d]};
    const bool response[2] = {s.vr_rsp_valid[d], s.cg_rsp_valid[d]};
    const uint8_t response_code[2] = {s.vr_rsp_vid[d], s.cg_rsp_ratio[d]};
    const bool response_error[2] = {s.vr_rsp_error[d], s.cg_rsp_error[d]};
    bool completed = false;

    // Responses, each by the rule of its own port
    for (int port = 0; port < 2; ++port) {
      if (!response[port]) continue;
      Command& c = q.command;
      if (q.owed[port] > 0) {
        q.owed[port] -= 1;
        ++stray_events_;
      } else if (c.active && c.port == port && c.transferred) {
        if (response_error[port]) {
          fail(d, kCauseError[port]);
          completed = true;
        } else if (response_code[port] == c.code) {
          c.active = false;
          completed = true;
          if (port == kVoltage) {
            q.vid = c.code;
            q.vid_known = true;
            q.nominal_low = false;
          } else {
            q.ratio = c.code;
            q.ratio_known = true;
          }
        } else {
          ++stray_events_;
        }
      } else {
        ++stray_events_;
      }
    }

    // Transfers
    bool transferred_now[2] = {false, false};
    for (int port = 0; port < 2; ++port) {
      if (!(q.port_valid[port] && ready[port])) continue;
      q.port_valid[port] = false;
      transferred_now[port] = true;
      if (q.abandoned[port]) {
        q.abandoned[port] = false;
        q.owed[port] += 1;
      } else if (q.command.active && q.command.port == port && !q.command.transferred) {
        q.command.transferred = true;
        q.command.since = edge_;
      }
    }

    // Timeouts
    Command& c = q.command;
    if (c.active && !completed) {
      if (!c.transferred && accept_timeout_ != 0 && !transferred_now[c.port] &&
          edge_ - c.since >= accept_timeout_) {
        const int port = c.port;
        fail(d, kCauseAccept[port]);
        q.abandoned[port] = true;
      } else if (c.transferred && !transferred_now[c.port] && response_timeout_ != 0 &&
                 edge_ - c.since >= response_timeout_) {
        const int port = c.port;
        fail(d, kCauseResponse[port]);
        q.owed[port] += 1;
      }
    }
  }

  stray_sum_ = std::min<uint32_t>(stray_sum_ + stray_events_, kCountMax);
  stray_any_ = std::min<uint32_t>(stray_any_ + (stray_events_ ? 1 : 0), kCountMax);
}

void Model::fail(int d, uint8_t cause) {
  Sequencer& q = dvfs_[d];
  q.command.active = false;
  q.fault = true;
  q.cause = cause;
  q.cause_unsure = false;
  fault_new_ |= 1u << d;
  irq_events_ |= kIrqDvfsFault;
}

bool Model::running(int d) const {
  return dvfs_enable_ && !vf_pending_ && !domain_empty(d) && !dvfs_[d].fault;
}

Model::Decision Model::decide(int d, uint8_t target) const {
  const Sequencer& q = dvfs_[d];
  const uint8_t tv = vf_active_[target & 7].vid;
  const uint8_t tr = vf_active_[target & 7].ratio;
  Decision out;
  out.valid = true;
  if (!q.ratio_known) {
    out.port = kFrequency;
    out.code = vf_active_[0].ratio;
  } else if (!q.vid_known) {
    out.port = kVoltage;
    out.code = tv;
  } else if (tr > q.ratio) {
    // The cores must hold the target VID too before the frequency rises
    if (q.vid >= tv && ldo_.held_vid(d) < tv) {
      out.valid = false;
    } else {
      out.port = q.vid >= tv ? kFrequency : kVoltage;
      out.code = q.vid >= tv ? tr : tv;
    }
  } else if (tr < q.ratio) {
    out.port = kFrequency;
    out.code = tr;
  } else if (q.vid != tv) {
    out.port = kVoltage;
    out.code = tv;
  } else {
    out.valid = false;
  }
  return out;
}

bool Model::vid_supports(int vid, int ratio) const {
  if (ratio <= vf_active_[0].ratio) return true;
  for (const VfEntry& e : vf_active_)
    if (e.vid <= vid && e.ratio >= ratio) return true;
  return false;
}

// LDO lanes: a write of this edge clears a fault bit here, every other setting after the edge
void Model::step_ldo(const PortSample& s) {
  LdoRef::Inputs in;
  for (int d = 0; d < kNumDomains; ++d) {
    in.nominal[d] = nominal_vid(d);
    in.ready[d] = sequencer_ready(d);
    in.level[d] = domains_[d].level;
  }
  for (int core = 0; core < kNumCores; ++core) in.pin[core] = s.ldo_fault[core];
  if (write_now_ && (apb_address_ >> 12) == 0xB) LdoRef::clear_bits(apb_address_ & 0xFFF, apb_data_, &in.clear);
  in.event_ready = !has_log_ || log_.free_at_edge(LogRef::source_ldo(), log_pop_now_);
  ldo_.edge(in);
  if (ldo_.any_fault_edge()) irq_events_ |= LdoRef::kIrqFault;
}

// Phase trackers: bin flags and averages as detection holds them, the words of the results on
// detection's inputs, and the ratio and block length in force
void Model::step_phase() {
  PhaseRef::Inputs in;
  for (int site = 0; site < kNumSites; ++site) {
    in.sample[site] = sites_[site].spectrum;
    in.fault[site] = sites_[site].fault;
    in.mask[site] = site_mask_[site];
    for (int bin = 0; bin < kNumBins; ++bin) {
      const int entry = site * kNumBins + bin;
      in.flag[entry] = has_resdet_ && resdet_.bin_flag(site, bin);
      in.average[entry] = resdet_.average(site, bin);
    }
    in.res_word[site] = result_in_.word[site];
  }
  in.ratio = spectrum_.active().ratio;
  in.block_log = spectrum_.active().block_log;
  in.res_valid = has_resdet_ && result_in_.res_valid;
  in.res_bin = result_in_.res_bin;
  in.event_ready = !has_log_ || log_.free_at_edge(LogRef::source_phase(), log_pop_now_);
  phase_.edge(in);
  if (phase_.lost()) irq_events_ |= PhaseRef::kIrqLost;
}

void Model::step_share(const PortSample& s) {
  ShareRef::Inputs in;
  in.cycle = timestamp_;
  in.strobe = timestamp_ % kPeriod == kPeriod - 1;
  in.pass_start = timestamp_ != 0 && timestamp_ % kPeriod == 0;
  in.local_budget = cap_.local_budget(budget_active_, telem_.trip()).budget;
  in.hold_budgets = std::max(result_.budget, pass_.pending ? pass_.next.budget : 0u);
  in.demand_sum = result_.demand_sum;
  in.end_unseen = pass_.pending && !pass_.visible;
  in.hold_budgets_ended = pass_.next.budget;
  in.demand_sum_ended = pass_.next.demand_sum;
  in.pass_done = share_pass_done_;
  in.pass_done_unsure = share_pass_unsure_;
  share_pass_done_ = share_pass_unsure_ = false;

  // Socket 0's member takes the grants its coordinator issued at the edge before
  if (coord_probe_.bound && share_.socket_id() == 0) {
    if (coord_probe_.next_valid) {
      const uint64_t g = coord_probe_.next_grant;
      if (((g >> 54) & 0xF) == 0) {
        ShareGrant grant;
        grant.seq = static_cast<uint8_t>(g & 0xF);
        grant.timeout = static_cast<uint8_t>((g >> 4) & 0x3F);
        grant.floor_value = static_cast<uint32_t>((g >> 10) & 0x3FFFFF);
        grant.value = static_cast<uint32_t>((g >> 32) & 0x3FFFFF);
        share_.loop_grant(grant);
      }
    }
    share_.coord_events(coord_probe_.next_events);
  } else if (!coord_probe_.bound && share_.socket_id() == 0 && share_.enabled() && !coord_probe_.reported &&
             timestamp_ >= share_.start_cycle() + ShareRef::kStartQuiet) {
    coord_probe_.reported = true;
    error(s.cycle, "sharing: socket 0's member cannot be checked past the start quiet time, because neither a "
                   "coordinator reference nor the coordinator's public issue ports are present");
  }
  in.event_ready = !has_log_ || log_.free_at_edge(LogRef::source_share(), log_pop_now_);
  in.write = write_now_ && (apb_address_ >> 12) == 0xD;
  in.write_offset = apb_address_ & 0xFFF;
  in.write_data = apb_data_;
  share_.edge(s, in);
  irq_events_ |= share_.irq_events();
  for (const std::string& text : share_.take_messages()) error(s.cycle, "sharing: " + text);
}

// When a command becomes due, note the edge for the issue bound
void Model::step_readiness() {
  for (int d = 0; d < kNumDomains; ++d) {
    Sequencer& q = dvfs_[d];
    Decision next;
    bool ready = running(d) && !q.command.active && !q.port_valid[0] && !q.port_valid[1] && q.owed[0] == 0 &&
                 q.owed[1] == 0;
    if (ready) {
      next = decide(d, result_.target[d]);
      ready = next.valid;
    }
    if (ready && (!q.ready || !(next == q.ready_decision))) {
      q.ready_since = edge_;
      q.overdue_reported = false;
    }
    q.ready = ready;
    q.ready_decision = next;
  }
}

// Run capping before telemetry, because capping takes the trip of the cycle before the edge
void Model::step_power(const PortSample& s) {
  // Grants on the port within the budget of the pass that set them
  uint64_t granted = 0;
  for (int core = 0; core < kNumCores; ++core) granted += s.core_grant[core];
  if (granted > result_.budget)
    error(s.cycle, "grants sum to " + std::to_string(granted) + ", above the pass budget " +
                       std::to_string(result_.budget));

  std::array<uint32_t, kLimiters> averages{};
  for (int j = 0; j < kLimiters; ++j) averages[j] = telem_.average(j);
  cap_.edge(timestamp_, averages, budget_active_, telem_.trip());

  TelemEdge in;
  in.cycle = timestamp_;
  // The trip takes the synchronizer output, which THERMAL shows one edge later
  in.sync_pin = thermal_[1];
  for (int d = 0; d < kNumDomains; ++d) in.scale[d] = vf_active_[result_.target[d] & 7].energy_scale;
  telem_.edge(s, in);
}

// Find the detection unit's inputs and the presence of damping and the log in the build
void Model::bind_loop() {
  loop_bound_ = true;
  has_resdet_ = result_probe_.bind();
  has_damp_ = damp_probe_.bind("u_damp.o_damp_pulse");
  has_log_ = log_probe_.bind("u_regs.u_log.o_read_wait");
  bind_coord_probe();
}

// Find the coordinator by its public issue and event ports, wherever the hierarchy places it
void Model::bind_coord_probe() {
  const VerilatedScopeNameMap* scopes = Verilated::threadContextp()->scopeNameMap();
  if (!scopes) return;
  for (const auto& entry : *scopes) {
    const VerilatedScope* scope = entry.second;
    VerilatedVar* valid = scope->varFind("o_grant_valid");
    VerilatedVar* grant = scope->varFind("o_grant");
    VerilatedVar* left = scope->varFind("o_left");
    VerilatedVar* reclaimed = scope->varFind("o_reclaimed");
    VerilatedVar* mismatch = scope->varFind("o_mismatch");
    if (!valid || !grant || !left || !reclaimed || !mismatch) continue;
    coord_probe_.grant_valid = static_cast<const uint8_t*>(valid->datap());
    coord_probe_.grant = static_cast<const uint64_t*>(grant->datap());
    coord_probe_.left = static_cast<const uint8_t*>(left->datap());
    coord_probe_.reclaimed = static_cast<const uint8_t*>(reclaimed->datap());
    coord_probe_.mismatch = static_cast<const uint8_t*>(mismatch->datap());
    coord_probe_.bound = true;
    share_.loop_fed = true;
    return;
  }
}

uint8_t Model::tight_domains() const {
  uint8_t tight = 0;
  for (int site = 0; site < kNumSites; ++site)
    if (resdet_.site_flag(site)) tight |= site_mask_[site];
  return tight;
}

bool Model::snapshot_wait() const {
  return has_log_ && apb_address_ >= 0xA400 && apb_address_ < 0xA800 && log_.copy_writes_now();
}

// Damping takes the flags and masks of this cycle, then detection and the log move on
void Model::step_loop(const PortSample& s) {
  (void)s;
  if (!loop_bound_) bind_loop();
  // The buckets take the flags and masks as damping sampled them at the edge before
  if (has_damp_) damp_.edge(timestamp_, held_current_, tight_seen_);
  tight_seen_ = tight_domains();

  // Detection on the results of this cycle; the log copies the averages before this edge
  std::vector<LogRef::Event> events;
  uint16_t log_irq = 0;
  if (has_log_) {
    // Snapshot copies see the averages before detection's updates at this edge
    const LogRef& before = log_;
    (void)before;
  }
  std::vector<int16_t> averages(static_cast<size_t>(kNumSites * kNumBins));
  for (int site = 0; site < kNumSites; ++site)
    for (int bin = 0; bin < kNumBins; ++bin) averages[site * kNumBins + bin] = resdet_.average(site, bin);
  if (has_resdet_) {
    resdet_.edge(result_in_, timestamp_);
    for (const std::string& text : resdet_.take_messages()) error(s.cycle, "detection: " + text);
    if (resdet_.set_events()) irq_events_ |= kIrqResonance;
    if (resdet_.sweep_done()) irq_events_ |= kIrqSweepDone;
  }

  if (has_log_) {
    for (int site = 0; site < kNumSites; ++site)
      if ((sense_enter_ >> site) & 1) events.push_back({LogRef::source_sense(site), 1, uint8_t(site), sense_enter_data_[site]});
    for (int d = 0; d < kNumDomains; ++d)
      if ((esc_events_ >> d) & 1) events.push_back({LogRef::source_escalate(d), 2, uint8_t(d), 0});
    for (int site = 0; site < kNumSites; ++site) {
      if ((resdet_.set_events() >> site) & 1) events.push_back({LogRef::source_res_set(site), 3, uint8_t(site), 0});
      if ((resdet_.clear_events() >> site) & 1) events.push_back({LogRef::source_res_clear(site), 4, uint8_t(site), 0});
    }
    if (resdet_.sweep_done())
      events.push_back({LogRef::source_sweep(), 5, uint8_t(resdet_.sweep_site()),
                        static_cast<uint16_t>(resdet_.sweep_peak_power())});
    for (int d = 0; d < kNumDomains; ++d)
      if ((dvfs_fault_log_ >> d) & 1) events.push_back({LogRef::source_dvfs_fault(d), 6, uint8_t(d), dvfs_fault_cause_[d]});
    if (stray_events_) events.push_back({LogRef::source_stray(), 7, 0, 0});
    if (loop_limit_now_) events.push_back({LogRef::source_limit(), 8, 0, loop_binding_});
    if (loop_thermal_now_) events.push_back({LogRef::source_thermal(), 9, 0, loop_thermal_data_});
    if (ldo_.event_core() >= 0)
      events.push_back({LogRef::source_ldo(), LdoRef::kEventType, uint8_t(ldo_.event_core()), 0});
    if (phase_.event())
      events.push_back({LogRef::source_phase(), PhaseRef::kEventType, uint8_t(phase_.event()->site),
                        phase_.event()->data});
    if (share_.event())
      events.push_back({LogRef::source_share(), ShareRef::kEventType, share_.event()->index, share_.event()->kind});
    log_irq = log_.edge(timestamp_, events, log_pop_now_,
                        [&averages](int site, int bin) { return averages[site * kNumBins + bin]; });
    for (const std::string& text : log_.take_messages()) error(s.cycle, "log: " + text);
    irq_events_ |= log_irq;
  }
  log_pop_now_ = false;

  // A DVFS fault enters the log one edge after its status bit
  dvfs_fault_log_ = fault_new_;
  for (int d = 0; d < kNumDomains; ++d) dvfs_fault_cause_[d] = dvfs_[d].cause;
}

// Inputs of the next edge: the current estimates held after this edge and the bin results
void Model::finish_loop() {
  for (int core = 0; core < kNumCores; ++core) held_current_[core] = telem_.core_current(core);
  if (has_resdet_) result_probe_.read(result_in_);
  if (coord_probe_.bound) {
    coord_probe_.next_valid = *coord_probe_.grant_valid & 1;
    coord_probe_.next_grant = *coord_probe_.grant;
    coord_probe_.next_events.left = *coord_probe_.left;
    coord_probe_.next_events.reclaimed = *coord_probe_.reclaimed;
    coord_probe_.next_events.mismatch = *coord_probe_.mismatch;
  }
}

void Model::start_pass(const PortSample& s) {
  AllocInput in;
  in.budget = cap_budget().budget;
  in.quantum = quantum_active_;
  in.min = min_active_;
  in.weight = weight_active_;
  for (int level = 0; level < 8; ++level) in.power[level] = vf_active_[level].power;
  in.req_level.resize(kNumCores);
  in.boost_req.resize(kNumCores);
  for (int core = 0; core < kNumCores; ++core) {
    in.req_level[core] = s.core_req_level[core] & 7;
    in.boost_req[core] = s.core_boost_req[core];
  }
  in.pass_index = passes_;
  in.num_cores = kNumCores;

  const AllocResult out = alloc_ref(in);
  Results& next = pass_.next;
  next.grant = out.grant;
  next.boost_ack = out.boost_ack;
  next.target = out.target;
  next.req = out.req;
  next.grant_sum = out.grant_sum;
  next.budget = in.budget;
  next.scaled = out.scaled;
  next.demand_sum = 0;
  for (int core = 0; core < kNumCores; ++core)
    next.demand_sum += vf_active_[out.req[domain_of_core(core)] & 7].power;

  if (pass_.pending) error(s.cycle, "previous pass still pending at the next pass");
  pass_.pending = true;
  pass_.strobe_edge = edge_ - 1;
  pass_.visible = false;
  pass_.period_cleared = false;
  for (int core = 0; core < kNumCores; ++core)
    if (next.grant[core] != result_.grant[core] || next.boost_ack[core] != result_.boost_ack[core])
      pass_.visible = true;
}

bool Model::sequencers_active() const {
  if (dvfs_enable_) return true;
  for (int d = 0; d < kNumDomains; ++d)
    if (outstanding(d)) return true;
  return false;
}

// A command whose accept timed out stays outstanding until it transfers
bool Model::outstanding(int d) const {
  const Sequencer& q = dvfs_[d];
  return q.command.active || q.abandoned[0] || q.abandoned[1];
}

bool Model::vf_table_legal() const {
  for (int level = 0; level + 1 < 8; ++level) {
    if (vf_shadow_[level].vid > vf_shadow_[level + 1].vid) return false;
    if (vf_shadow_[level].ratio > vf_shadow_[level + 1].ratio) return false;
  }
  return true;
}

// APB slave: write response at setup, read data after one wait state
void Model::step_apb(const PortSample& s) {
  const bool setup = s.psel && !s.penable;
  const bool access = s.psel && s.penable;
  const uint16_t address = s.paddr & 0xFFFC;

  bool next_ready = false;
  bool next_error = false;
  ReadPrediction next_data;
  next_data.mapped = true;
  next_data.value = 0;

  // Write judged in this cycle, complete in the next
  auto take_write = [&]() {
    apb_address_ = address;
    apb_data_ = s.pwdata;
    apb_error_ = write_error(address, s.pwdata, s.pstrb);
    apb_ = Apb::kWriteAccess;
    next_ready = true;
    next_error = apb_error_;
  };

  // Read judged in this cycle, data in the next
  auto judge_read = [&]() {
    if (has_log_ && apb_address_ == 0xA000) log_pop_now_ = true;
    const ReadPrediction r = predict_read(apb_address_);
    next_ready = true;
    next_error = !r.mapped;
    if (r.mapped) next_data = r;
    if (r.mapped && apb_address_ == 0x0018) timestamp_high_ = static_cast<uint32_t>(timestamp_ >> 32);
    if (r.mapped && apb_address_ == 0x6018) telem_.latch_high();
    apb_ = Apb::kReadDone;
  };

  if (setup) {
    if (s.pwrite) {
      take_write();
    } else {
      apb_address_ = address;
      apb_data_ = s.pwdata;
      apb_ = Apb::kReadWait;
    }
  } else if (access && apb_ == Apb::kIdle && timestamp_ == 0) {
    // An access phase held over the release waits in cycle 0 and is judged in cycle 1
    apb_ = Apb::kHeld;
  } else if (access && apb_ == Apb::kHeld) {
    if (s.pwrite) {
      take_write();
    } else {
      apb_address_ = address;
      judge_read();
    }
  } else if (access && apb_ == Apb::kWriteAccess) {
    write_now_ = !apb_error_;
    apb_ = Apb::kIdle;
  } else if (access && apb_ == Apb::kReadWait && snapshot_wait()) {
    // A snapshot read waits while a copy word is written
  } else if (access && apb_ == Apb::kReadWait) {
    judge_read();
  } else {
    apb_ = Apb::kIdle;
  }

  pready_out_ = next_ready;
  pslverr_out_ = next_error;
  prdata_out_ = next_data;
}

bool Model::write_error(uint16_t address, uint32_t data, uint8_t strobes) const {
  bool mapped = false;
  uint32_t mask = 0;
  read_value(address, result_, &mapped, &mask);
  if (!mapped) return true;
  if (strobes != 0xF) return true;

  const int region = address >> 12;
  const uint16_t offset = address & 0xFFF;
  switch (region) {
    case 0x0:
      if (offset == 0x010 && (data & 1) && spectrum_.pending()) return true;
      return !(offset == 0x008 || offset == 0x00C || offset == 0x010);
    case 0x3:
      return spectrum_.write_error(offset, data);
    case 0x1:
      if (offset >= 0x800) return offset == 0x818;
      return (offset & 0x1F) == 0x010;
    case 0x2:
      return offset == 0x108;
    case 0x6:
      return !telem_.writable(offset);
    case 0x7:
      return !cap_.writable(offset);
    case 0x8:
      return offset == 0x008 || offset == 0x00C || offset == 0x010 || offset >= 0x300;
    case 0x4:
      return !resdet_.write_legal(offset, data);
    case 0x5:
      return !damp_.write_legal(offset);
    case 0xA:
      return !log_.write_legal(offset, data);
    case 0xB:
      return !ldo_.write_legal(offset);
    case 0xC:
      return !phase_.write_legal(offset);
    case 0xD:
      return share_.write_error(offset, data);
    case 0x9:
      if (offset == 0x004 || (offset >= 0x020 && offset < 0x040)) return true;
      if (offset >= 0x100 || offset == 0x01C) {
        if (sequencers_active()) return true;
        if (offset == 0x01C && (data & 1) && !vf_table_legal()) return true;
      }
      return false;
    default:
      return true;
  }
}

void Model::apply_write(uint16_t address, uint32_t data) {
  const int region = address >> 12;
  const uint16_t offset = address & 0xFFF;
  switch (region) {
    case 0x0:
      if (offset == 0x008) {
        irq_status_ &= ~(data & kIrqMask);
        if (data & kIrqPeriod) {
          period_unsure_ = false;
          if (pass_.pending && !pass_.visible) pass_.period_cleared = true;
        }
      }
      if (offset == 0x00C) irq_enable_ = data & kIrqMask;
      if (offset == 0x010 && (data & 2)) loop_pending_ = true;
      if (offset == 0x010 && (data & 1)) spectrum_.commit(static_cast<int64_t>(timestamp_));
      break;
    case 0x1:
      if (offset < 0x800) {
        SiteConfig& c = site_config_[offset / 32];
        switch (offset & 0x1F) {
          case 0x00:
            c.enable = data & 1;
            c.home = (data >> 4) & 7;
            break;
          case 0x04:
            c.offset = static_cast<int16_t>((data & 0x7FF) << 5) >> 5;
            c.gain = (data >> 16) & 0x3FFF;
            break;
          case 0x08:
            c.thresh[0] = data & 0xFFF;
            c.thresh[1] = (data >> 16) & 0xFFF;
            break;
          case 0x0C:
            c.hyst[0] = data & 0xFFF;
            c.hyst[1] = (data >> 16) & 0xFFF;
            break;
        }
      } else if (offset == 0x800) {
        miss_limit_ = data & 0xFFFF;
      } else if (offset == 0x804) {
        stuck_limit_ = data & 0xFFFF;
      } else if (offset == 0x808) {
        good_limit_ = data & 0xFFFF;
      } else if (offset == 0x810) {
        miss_status_ &= ~data;
      } else if (offset == 0x814) {
        stuck_status_ &= ~data;
      }
      break;
    case 0x2:
      if (offset < 0x100) site_mask_[offset / 4] = data & 0xFF;
      if (offset == 0x100) esc_time_ = data & 0xFFFF;
      if (offset == 0x104) hold_time_ = data & 0xFFFF;
      if (offset == 0x10C) esc_status_ &= ~(data & 0xFF);
      break;
    case 0x3:
      spectrum_.write(offset, data);
      break;
    case 0x6:
      telem_.write(offset, data);
      break;
    case 0x7:
      cap_.write(offset, data);
      break;
    case 0x8:
      if (offset == 0x000) budget_shadow_ = data & 0x3FFFFF;
      if (offset == 0x004) quantum_shadow_ = data & 0xFFFF;
      if (offset >= 0x100 && offset < 0x200) min_shadow_[(offset - 0x100) / 4] = data & 0xFFFF;
      if (offset >= 0x200 && offset < 0x300) weight_shadow_[(offset - 0x200) / 4] = data & 0xFF;
      break;
    case 0x4:
      resdet_.write(offset, data, timestamp_);
      break;
    case 0x5:
      damp_.write(offset, data);
      break;
    case 0xA:
      log_.write(offset, data);
      break;
    case 0xB:
      ldo_.write(offset, data);
      break;
    case 0xC:
      phase_.write(offset, data);
      break;
    case 0x9:
      if (offset == 0x000) dvfs_enable_ = data & 1;
      if (offset == 0x008) {
        for (int d = 0; d < kNumDomains; ++d) {
          Sequencer& q = dvfs_[d];
          if (!((data >> d) & 1) || !q.fault || ((fault_new_ >> d) & 1)) continue;
          q.fault = false;
          q.vid_known = q.ratio_known = false;
          q.nominal_low = false;
          q.cause_unsure = true;
        }
      }
      if (offset == 0x00C) {
        stray_sum_ = stray_events_;
        stray_any_ = stray_events_ ? 1 : 0;
      }
      if (offset == 0x010) accept_timeout_ = data & 0xFFFFFF;
      if (offset == 0x014) response_timeout_ = data & 0xFFFFFF;
      if (offset == 0x018) boot_vid_ = data & 0xFF;
      if (offset == 0x01C && (data & 1)) vf_pending_ = true;
      if (offset >= 0x100) {
        VfEntry& e = vf_shadow_[(offset - 0x100) / 8];
        if ((offset & 4) == 0) {
          e.vid = data & 0xFF;
          e.ratio = (data >> 8) & 0x3F;
        } else {
          e.power = data & 0xFFFF;
          e.energy_scale = (data >> 16) & 0xFFFF;
        }
      }
      break;
  }
}

bool Model::read_prediction(uint16_t address, uint32_t* value) const {
  const ReadPrediction r = predict_read(address & 0xFFFC);
  if (value) *value = r.value;
  return r.mapped;
}

Model::ReadPrediction Model::predict_read(uint16_t address) const {
  ReadPrediction r;
  r.value = read_value(address, result_, &r.mapped, &r.mask);
  if (!r.mapped) {
    r.value = 0;
    r.mask = 0xFFFFFFFFu;
    return r;
  }

  // Results of a pass whose end the outputs do not show
  if (pass_.pending && !pass_.visible) {
    const int region = address >> 12;
    const uint16_t offset = address & 0xFFF;
    uint32_t alternative = r.value;
    if (region == 0x0 && offset == 0x008) alternative = r.value | kIrqPeriod;
    if (region == 0x8 || (region == 0x9 && offset >= 0x020 && offset < 0x040)) {
      bool mapped = false;
      uint32_t mask = 0;
      alternative = read_value(address, pass_.next, &mapped, &mask);
    }
    if (alternative != r.value) {
      r.has_alternative = true;
      r.alternative = alternative;
      r.alternative_is_pass = true;
    }
  }

  if (address == 0x0008 && period_unsure_) {
    r.has_alternative = true;
    r.alternative = r.value ^ kIrqPeriod;
    r.alternative_is_pass = false;
    r.alternative_is_period = true;
  }

  // Hold and demand of the member, one cycle apart
  if ((address >> 12) == 0xD) {
    uint32_t care = 0;
    uint32_t alternative = 0;
    bool has_alternative = false;
    share_.read(address & 0xFFF, &care, &alternative, &has_alternative);
    if (has_alternative) {
      r.has_alternative = true;
      r.alternative = alternative;
      r.alternative_is_pass = false;
    }
  }

  // Stray counter: one per response, or one per cycle with any
  if (address == 0x900C && stray_any_ != stray_sum_) {
    r.has_alternative = true;
    r.alternative = stray_any_;
    r.alternative_is_pass = false;
  }
  return r;
}

uint32_t Model::read_value(uint16_t address, const Results& results, bool* mapped, uint32_t* mask) const {
  const int region = address >> 12;
  const uint16_t offset = address & 0xFFF;
  *mapped = true;
  *mask = 0xFFFFFFFFu;

  switch (region) {
    case 0x0:
      switch (offset) {
        case 0x000: return 0x574B5043u;
        case 0x004: return kNumCores | (kNumSites << 8) | (kNumBins << 16) | (kReleaseMinor << 24) | (kReleaseMajor << 28);
        case 0x008: return irq_status_;
        case 0x00C: return irq_enable_;
        case 0x010: return (loop_pending_ ? 2u : 0u) | (spectrum_.pending() ? 1u : 0u);
        case 0x018: return static_cast<uint32_t>(timestamp_);
        case 0x01C: return timestamp_high_;
        case 0x020: return thermal_[2] ? 1u : 0u;
      }
      break;

    case 0x1:
      if (offset < 0x800) {
        const int site = offset / 32;
        if (site >= kNumSites) break;
        const SiteConfig& c = site_config_[site];
        const Site& t = sites_[site];
        switch (offset & 0x1F) {
          case 0x00: return (c.enable ? 1u : 0u) | (static_cast<uint32_t>(c.home) << 4);
          case 0x04: return (static_cast<uint32_t>(c.offset) & 0x7FF) | (static_cast<uint32_t>(c.gain) << 16);
          case 0x08: return c.thresh[0] | (static_cast<uint32_t>(c.thresh[1]) << 16);
          case 0x0C: return c.hyst[0] | (static_cast<uint32_t>(c.hyst[1]) << 16);
          case 0x10:
            return static_cast<uint32_t>(t.level) | (t.fault ? 4u : 0u) | (static_cast<uint32_t>(t.spectrum) << 4);
        }
        break;
      }
      switch (offset) {
        case 0x800: return miss_limit_;
        case 0x804: return stuck_limit_;
        case 0x808: return good_limit_;
        case 0x810: return miss_status_;
        case 0x814: return stuck_status_;
        case 0x818: {
          uint32_t live = 0;
          for (int site = 0; site < kNumSites; ++site)
            if (sites_[site].fault) live |= 1u << site;
          return live;
        }
      }
      break;

    case 0x2:
      if (offset < 0x100) {
        if (offset / 4 < kNumSites) return site_mask_[offset / 4];
        break;
      }
      switch (offset) {
        case 0x100: return esc_time_;
        case 0x104: return hold_time_;
        case 0x108: {
          uint32_t levels = 0;
          for (int d = 0; d < kNumDomains; ++d) levels |= static_cast<uint32_t>(domains_[d].level) << (2 * d);
          return levels;
        }
        case 0x10C: return esc_status_;
      }
      break;

    case 0x3: {
      bool spectrum_mapped = false;
      const uint32_t value = spectrum_.read(offset, &spectrum_mapped, mask);
      if (spectrum_mapped) return value;
      break;
    }

    case 0x6: {
      uint32_t value = 0;
      if (telem_.read(offset, &value)) return value;
      break;
    }
    case 0x7: {
      uint32_t value = 0;
      if (cap_.read(offset, budget_active_, telem_.trip(), &value)) return value;
      break;
    }

    case 0x8:
      if (offset >= 0x100 && offset < 0x500) {
        const int index = (offset & 0xFF) / 4;
        switch (offset & 0xF00) {
          case 0x100: if (index < kNumCores) return min_shadow_[index]; break;
          case 0x200: if (index < kNumCores) return weight_shadow_[index]; break;
          case 0x300: if (index < kNumCores) return results.grant[index]; break;
          case 0x400:
            if (index < kNumDomains)
              return results.target[index] | (static_cast<uint32_t>(results.req[index]) << 4);
            break;
        }
        break;
      }
      switch (offset) {
        case 0x000: return budget_shadow_;
        case 0x004: return quantum_shadow_;
        case 0x008:
          *mask = 0x1;
          return results.scaled ? 1u : 0u;
        case 0x00C: return results.grant_sum;
        case 0x010: return results.budget;
      }
      break;

    case 0x4:
      if (has_resdet_ && resdet_.mapped(offset)) return resdet_.read(offset);
      break;

    case 0x5:
      if (has_damp_ && damp_.mapped(offset)) return damp_.read(offset, tight_seen_);
      break;

    case 0xA:
      if (has_log_ && log_.mapped(offset)) return log_.read(offset, mask);
      break;

    case 0xB:
      if (ldo_.mapped(offset)) return ldo_.read(offset);
      break;

    case 0xC:
      if (phase_.mapped(offset)) return phase_.read(offset);
      break;

    case 0xD:
      if (share_.mapped(offset)) {
        uint32_t alternative = 0;
        bool has_alternative = false;
        return share_.read(offset, mask, &alternative, &has_alternative);
      }
      break;

    case 0x9:
      if (offset >= 0x020 && offset < 0x040) {
        const int d = (offset - 0x020) / 4;
        const Sequencer& q = dvfs_[d];
        uint32_t care = 0xFFFFFFFFu;
        if (!q.vid_known) care &= ~0xFFu;
        if (!q.ratio_known) care &= ~0x3F00u;
        if (q.cause_unsure) care &= ~(7u << 19);
        *mask = care;
        return q.vid | (static_cast<uint32_t>(q.ratio) << 8) | (q.vid_known ? 1u << 16 : 0) |
               (q.ratio_known ? 1u << 17 : 0) | (q.fault ? 1u << 18 : 0) |
               (static_cast<uint32_t>(q.cause) << 19) | (outstanding(d) ? 1u << 22 : 0) |
               (static_cast<uint32_t>(results.target[d] & 7) << 24);
      }
      if (offset >= 0x100 && offset < 0x140) {
        const VfEntry& e = vf_shadow_[(offset - 0x100) / 8];
        if ((offset & 4) == 0) return e.vid | (static_cast<uint32_t>(e.ratio) << 8);
        return e.power | (static_cast<uint32_t>(e.energy_scale) << 16);
      }
      switch (offset) {
        case 0x000: return dvfs_enable_ ? 1u : 0u;
        case 0x004: {
          uint32_t status = 0;
          for (int d = 0; d < kNumDomains; ++d)
            if (outstanding(d)) status |= 1u << d;
          if (sequencers_active()) status |= 1u << 8;
          if (vf_pending_) status |= 1u << 9;
          return status;
        }
        case 0x008: {
          uint32_t faults = 0;
          for (int d = 0; d < kNumDomains; ++d)
            if (dvfs_[d].fault) faults |= 1u << d;
          return faults;
        }
        case 0x00C: return stray_sum_;
        case 0x010: return accept_timeout_;
        case 0x014: return response_timeout_;
        case 0x018: return boot_vid_;
        case 0x01C: return vf_pending_ ? 1u : 0u;
      }
      break;
  }

  *mapped = false;
  return 0;
}

}  // namespace wk
