// Every-cycle invariants checked by the harness
#include "checks.h"

#include <algorithm>
#include <cstdio>

#include "model_hook.h"

namespace wk {

namespace {

// Last edge after a period strobe at which a pass may show its grants
constexpr int64_t kPassBound = 1000;

}  // namespace

void Checks::fail(const PortSample& s, const std::string& text) {
  ++violations;
  if (messages.size() < 20) {
    char head[48];
    std::snprintf(head, sizeof head, "cycle %llu: ", static_cast<unsigned long long>(s.cycle));
    messages.push_back(head + text);
  }
}

void Checks::note_table(const VfTable& next, const Plants& plants) {
  table = next;
  for (int d = 0; d < kNumDomains; ++d) {
    excused_[d] = !vf_supports(next, plants.vr[d].value, plants.cg[d].value);
    prev_vid_[d] = plants.vr[d].value;
  }
}

// Grants on the port against the package budget of the pass that produced them. A pass starts in
// the cycle after the strobe and uses the budget of that cycle, which the capping model gives
// once the model has taken the strobe edge. Its grants show at one edge at most 1,000 cycles
// after the strobe (edges s + 1 to s + 1,000, counting the strobe edge as s), and until then the
// port still holds the grants of the pass before. A change at edge s + k shows in the sample
// taken when since_strobe_ reads k.
void Checks::check_grant_budget(const PortSample& s, const Mirror& mirror) {
  char text[240];

  // Start of a pass: take its budget
  if (s.rst_n && since_strobe_ == 0) {
    budget_before_ = budget_now_;
    if (model) {
      budget_now_ = model->cap_budget().budget;
    } else {
      fail(s, "the grant check has no reference model to take the pass budget from");
      budget_now_ = 0;
    }
    pass_shown_ = false;
  }

  // The pass's grants show at the edge where the port changes
  const bool window = since_strobe_ >= 1 && since_strobe_ <= kPassBound;
  const bool changed = have_prev_ && prev_.rst_n && s.rst_n && s.core_grant != prev_.core_grant;
  const bool shown = pass_shown_ || (changed && window);

  // A pass whose grants equal the last ones never shows a change, so past the window they are its own
  uint64_t sum = 0;
  for (int c = 0; c < kNumCores; ++c) sum += s.core_grant[c];
  const bool own = shown || since_strobe_ < 0 || since_strobe_ > kPassBound;
  const uint32_t limit = own ? budget_now_ : budget_before_;
  if (s.rst_n && sum > limit) {
    std::snprintf(text, sizeof text, "grants sum to %llu, above the package budget %u of the %s pass",
                  static_cast<unsigned long long>(sum), limit, own ? "last" : "previous");
    fail(s, text);
  }

  // One change per pass, inside its window
  if (changed && window && pass_shown_) fail(s, "grants changed twice after one period strobe");
  if (changed && !window) fail(s, "grants changed outside the 1,000 cycles after a period strobe");
  pass_shown_ = shown;

  // Count cycles from the strobe; a reset drops both passes
  if (!s.rst_n) {
    budget_now_ = budget_before_ = 0;
    pass_shown_ = false;
    since_strobe_ = -1;
    return;
  }
  if (since_strobe_ >= 0) ++since_strobe_;
  if (mirror.strobe) since_strobe_ = 0;
}

// Per-core rule for the cycle that this edge ends. The trim in force is worked out from the
// ports and the settings written, never from the model: the trim a regulating lane's setpoint
// was made from, the trim of its last regulating cycle in the first LDO_SWITCH cycles of a
// bypass, and 0 after them. The core is judged at its lowest voltage in the cycle against the
// ratio in force during it. A core whose fault pin rose is exempt until its bypass has lasted
// LDO_SWITCH cycles.
void Checks::check_core_voltage(const PortSample& s, const Plants& plants) {
  char text[240];
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    // Voltage rises only through bypass, and every bypass lasts LDO_SWITCH cycles
    if (check_ldo && have_prev_ && prev_.rst_n && s.rst_n && s.ldo_regulate[c]) {
      if (prev_.ldo_regulate[c] && s.ldo_vid[c] > prev_.ldo_vid[c]) {
        std::snprintf(text, sizeof text, "core %d raised its setpoint from %d to %d while regulating", c,
                      prev_.ldo_vid[c], s.ldo_vid[c]);
        fail(s, text);
      }
      if (!prev_.ldo_regulate[c] && bypass_[c] < switch_before_) {
        std::snprintf(text, sizeof text, "core %d regulates again after %d bypass cycles, LDO_SWITCH is %d", c,
                      bypass_[c], switch_before_);
        fail(s, text);
      }
    }

    int trim = 0;
    if (s.ldo_regulate[c]) {
      bypass_[c] = 0;
      trim = made_from_[c];
      last_trim_[c] = trim;
    } else {
      bypass_[c] = std::min(bypass_[c] + 1, 1 << 20);
      if (bypass_[c] <= ldo_before_.switch_time) trim = last_trim_[c];
    }
    trim_in_force[c] = trim;
    if (s.ldo_fault[c] && !pin_before_[c]) fault_exempt[c] = true;

    // The model's view of the same cycle, taken before it sees this edge
    if (check_ldo && model && model->has_ldo() && s.rst_n && model->trim_in_force(c) != trim) {
      std::snprintf(text, sizeof text, "core %d trim in force %d, the reference model has %d", c, trim,
                    model->trim_in_force(c));
      fail(s, text);
    }

    const double volts = plants.ldo.low[c];
    if (check_ldo && cycle_table_ && !cycle_excused_[d] && volts >= 0.0) {
      const int need = vf_vid_needed(*cycle_table_, plants.ratio_during[d]);
      const double margin = volts + trim - need;
      if (fault_exempt[c]) {
        ++ldo_exempt;
      } else {
        ++ldo_checked;
        if (trim > 0) ++ldo_trimmed;
        if (need >= 0) ldo_min_margin = std::min(ldo_min_margin, margin);
        if (need >= 0 && margin < 0.0) {
          std::snprintf(text, sizeof text,
                        "core %d at %.2f codes with trim %d in force runs ratio %d, which needs VID "
                        "%d (regulate %d, setpoint %d, rail %d)",
                        c, volts, trim, plants.ratio_during[d], need,
                        static_cast<int>(s.ldo_regulate[c]), s.ldo_vid[c], plants.rail_during[d]);
          fail(s, text);
        }
      }
    }

    // Exemption ends with the cycle in which the bypass has lasted LDO_SWITCH cycles
    if (fault_exempt[c] && !s.ldo_regulate[c] && bypass_[c] >= ldo_before_.switch_time) {
      fault_exempt[c] = false;
    }
    pin_before_[c] = s.ldo_fault[c];
    made_from_[c] = ldo_before_.trim[c];

    // A lane out of reset has served its switch time
    if (!s.rst_n) {
      bypass_[c] = 1 << 20;
      last_trim_[c] = 0;
    }
  }

  // Settings in force in the next cycle; reset clears them
  switch_before_ = ldo_before_.switch_time;
  if (!s.rst_n) ldo_regs.reset();
  ldo_before_ = ldo_regs;
}

void Checks::edge(const PortSample& s, const Plants& plants, const Mirror& mirror) {
  char text[240];

  // Outputs mean nothing before the first reset edge
  if (!seen_reset_) {
    seen_reset_ = !s.rst_n;
    return;
  }

  // Physical ratio within what the physical voltage supports
  if (check_vf && table) {
    ++vf_edges;
    for (int d = 0; d < kNumDomains; ++d) {
      const int vid = plants.vr[d].value;
      const int ratio = plants.cg[d].value;
      max_ratio[d] = std::max(max_ratio[d], ratio);
      const bool supported = vf_supports(*table, vid, ratio);
      if (supported) {
        excused_[d] = false;
      } else if (!excused_[d]) {
        std::snprintf(text, sizeof text,
                      "domain %d runs ratio %d on VID %d, which the VF table does not support", d,
                      ratio, vid);
        fail(s, text);
      } else if (vid < prev_vid_[d]) {
        std::snprintf(text, sizeof text,
                      "domain %d voltage lowered to VID %d before its frequency was brought into "
                      "the new table",
                      d, vid);
        fail(s, text);
      }
      prev_vid_[d] = vid;
    }
  }

  if (check_grants) check_grant_budget(s, mirror);
  check_core_voltage(s, plants);

  // Outputs after a reset edge
  if (check_reset_outputs && have_prev_ && !prev_.rst_n) {
    bool quiet = !s.pready && !s.pslverr && !s.irq;
    for (int d = 0; d < kNumDomains; ++d) {
      quiet = quiet && !s.vr_cmd_valid[d] && !s.cg_cmd_valid[d] && !s.clk_stretch[d];
    }
    for (int c = 0; c < kNumCores; ++c) {
      quiet = quiet && !s.core_throttle[c] && !s.core_boost_ack[c] && !s.core_grant[c];
    }
    if (!quiet) fail(s, "an output that must be low after a reset edge is high");
  }

  // Command handshakes
  if (check_handshake) {
    for (int d = 0; d < kNumDomains; ++d) {
      if (s.rst_n && s.vr_cmd_valid[d] && s.cg_cmd_valid[d]) {
        std::snprintf(text, sizeof text, "domain %d has regulator and clock commands valid at once",
                      d);
        fail(s, text);
      }
      if (check_empty_domains && cores_in_domain(d) == 0 && s.rst_n &&
          (s.vr_cmd_valid[d] || s.cg_cmd_valid[d])) {
        std::snprintf(text, sizeof text, "empty domain %d issues a command", d);
        fail(s, text);
      }
      if (!have_prev_ || !prev_.rst_n) continue;
      if (prev_.vr_cmd_valid[d] && !prev_.vr_cmd_ready[d] &&
          (!s.vr_cmd_valid[d] || s.vr_cmd_vid[d] != prev_.vr_cmd_vid[d])) {
        std::snprintf(text, sizeof text,
                      "domain %d regulator command changed before ready (valid %d, VID %d to %d)", d,
                      static_cast<int>(s.vr_cmd_valid[d]), prev_.vr_cmd_vid[d], s.vr_cmd_vid[d]);
        fail(s, text);
      }
      if (prev_.cg_cmd_valid[d] && !prev_.cg_cmd_ready[d] &&
          (!s.cg_cmd_valid[d] || s.cg_cmd_ratio[d] != prev_.cg_cmd_ratio[d])) {
        std::snprintf(text, sizeof text,
                      "domain %d clock command changed before ready (valid %d, ratio %d to %d)", d,
                      static_cast<int>(s.cg_cmd_valid[d]), prev_.cg_cmd_ratio[d],
                      s.cg_cmd_ratio[d]);
        fail(s, text);
      }
    }
  }

  // APB outputs
  if (check_apb && s.rst_n) {
    if (s.pslverr && !s.pready) fail(s, "PSLVERR high while PREADY is low");
    if ((!s.pready || s.pslverr) && s.prdata != 0) {
      fail(s, "PRDATA is not 0 while PREADY is low or PSLVERR is high");
    }
  }

  // Table and excuses in force in the next cycle, for the per-core rule
  cycle_table_ = table;
  cycle_excused_ = excused_;

  prev_ = s;
  have_prev_ = true;
}

}  // namespace wk
