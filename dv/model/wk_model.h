// Controller reference model
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "alloc_ref.h"
#include "cap_ref.h"
#include "damp_ref.h"
#include "dut_probe.h"
#include "ldo_ref.h"
#include "log_ref.h"
#include "phase_ref.h"
#include "resdet_ref.h"
#include "share_ref.h"
#include "spectrum_regs.h"
#include "telem_ref.h"
#include "ports.h"

namespace wk {

class Model {
 public:
  explicit Model(uint64_t seed);

  void edge(const PortSample& s);
  int errors() const { return errors_; }
  const std::vector<std::string>& messages() const { return messages_; }

  // Droop path
  int domain_level(int domain) const { return domains_[domain].level; }
  bool domain_escalated(int domain) const { return domains_[domain].escalated; }
  int site_level(int site) const { return sites_[site].level; }
  bool site_fault(int site) const { return sites_[site].fault; }
  int32_t site_trip(int site, int comparator) const;
  uint8_t nominal_vid(int domain) const;
  int expected_throttle(int core) const;
  bool expected_stretch(int domain) const { return stretch_out_[domain]; }

  // Allocation
  uint16_t expected_grant(int core) const { return result_.grant[core]; }
  bool expected_boost_ack(int core) const { return result_.boost_ack[core]; }
  uint8_t expected_target(int domain) const { return result_.target[domain]; }
  bool pass_pending() const { return pass_.pending; }
  uint32_t passes() const { return passes_; }
  uint32_t pass_budget() const { return result_.budget; }

  // Telemetry and capping
  uint16_t core_current(int core) const { return telem_.core_current(core); }
  const TelemRef& telem() const { return telem_; }
  SpectrumRegs& spectrum() { return spectrum_; }
  const SpectrumRegs& spectrum() const { return spectrum_; }
  const CapRef& cap() const { return cap_; }
  CapBudget cap_budget() const { return cap_.budget(budget_active_, telem_.trip()); }
  bool limit_event() const { return limit_due_; }

  // Detection, damping and the event log, each only where the build has it
  const ResdetRef& resdet() const { return resdet_; }
  const DampRef& damp() const { return damp_; }
  const LogRef& log() const { return log_; }
  bool has_resdet() const { return has_resdet_; }
  bool has_damp() const { return has_damp_; }
  bool has_log() const { return has_log_; }
  uint8_t tight_domains() const;

  // Voltage and frequency
  bool vid_known(int domain) const { return dvfs_[domain].vid_known; }
  bool ratio_known(int domain) const { return dvfs_[domain].ratio_known; }
  uint8_t vid(int domain) const { return dvfs_[domain].vid; }
  uint8_t ratio(int domain) const { return dvfs_[domain].ratio; }
  bool dvfs_fault(int domain) const { return dvfs_[domain].fault; }
  bool command_outstanding(int domain) const { return outstanding(domain); }
  uint32_t commands_seen() const { return commands_seen_; }
  // Sequencer running with its VID known, as the LDO lanes take it
  bool sequencer_ready(int domain) const { return running(domain) && dvfs_[domain].vid_known; }
  // A VID supports a ratio under the active VF table
  bool vid_supports(int vid, int ratio) const;

  // Per-core LDO lanes, each value as it is in the cycle after the last edge
  const LdoRef& ldo() const { return ldo_; }
  bool regulating(int core) const { return ldo_.regulating(core); }
  int setpoint(int core) const { return ldo_.setpoint(core); }
  bool ldo_stalled(int core) const { return ldo_.stalled(core); }
  bool ldo_fault(int core) const { return ldo_.fault(core); }
  bool switch_served(int core) const { return ldo_.switch_served(core); }
  int core_held_vid(int core) const { return ldo_.held(core); }
  int held_vid(int domain) const { return ldo_.held_vid(domain); }
  // Trim in force of the per-core voltage invariant: a core at VID u is sufficient when u plus
  // this trim supports its domain's present ratio
  int trim_in_force(int core) const { return ldo_.trim_in_force(core); }
  // The invariant's exemption, from the edge that samples the fault pin rising until the stall ends
  bool ldo_exempt(int core) const { return ldo_.exempt(core); }
  // Every build of this release has the LDO ports, and the model compares them at every edge
  bool has_ldo() const { return true; }

  // Phase trackers, each value as it is in the cycle after the last edge
  const PhaseRef& phase() const { return phase_; }

  // Sharing member, each value as it is in the cycle after the last edge
  const ShareRef& share() const { return share_; }
  ShareRef& share() { return share_; }

  // Registers and bookkeeping
  bool read_prediction(uint16_t address, uint32_t* value) const;
  uint64_t timestamp() const { return timestamp_; }
  bool in_reset() const { return in_reset_; }
  uint64_t compares() const { return compares_; }

 private:
  enum Port { kVoltage = 0, kFrequency = 1 };

  struct SiteConfig {
    bool enable = false;
    uint8_t home = 0;
    int16_t offset = 0;
    uint16_t gain = 0x1000;
    uint16_t thresh[2] = {0, 0};
    uint16_t hyst[2] = {0, 0};
  };

  struct Prepared {
    SiteConfig config;
    uint8_t nominal = 0;
  };

  struct Site {
    uint16_t in_code = 0;
    bool in_valid = false;
    bool in_fault = false;
    int64_t cal = 0;
    bool cal_valid = false;
    bool cal_fault = false;
    bool flag[2] = {false, false};
    int level = 0;
    uint32_t miss = 0;
    uint32_t same = 0;
    uint32_t good = 0;
    bool fault = false;
    uint16_t last_code = 0;
    uint16_t spectrum = 0;
  };

  struct Domain {
    int level = 0;
    bool escalated = false;
    int base = 0;
    uint32_t persist = 0;
    uint32_t hold = 0;
  };

  struct VfEntry {
    uint8_t vid = 0;
    uint8_t ratio = 0;
    uint16_t power = 0;
    uint16_t energy_scale = 0;
  };

  struct Decision {
    bool valid = false;
    int port = 0;
    uint8_t code = 0;
    bool operator==(const Decision& o) const {
      return valid == o.valid && (!valid || (port == o.port && code == o.code));
    }
  };

  struct Command {
    bool active = false;
    int port = 0;
    uint8_t code = 0;
    bool transferred = false;
    uint64_t since = 0;
  };

  struct Sequencer {
    uint8_t vid = 0;
    uint8_t ratio = 0;
    bool vid_known = false;
    bool ratio_known = false;
    bool fault = false;
    uint8_t cause = 0;
    bool cause_unsure = false;
    Command command;
    bool nominal_low = false;
    uint8_t nominal_command = 0;
    bool port_valid[2] = {false, false};
    uint8_t port_code[2] = {0, 0};
    bool abandoned[2] = {false, false};
    uint32_t owed[2] = {0, 0};
    uint8_t previous_target = 0;
    uint64_t target_edge = 0;
    bool ready = false;
    Decision ready_decision;
    uint64_t ready_since = 0;
    bool overdue_reported = false;
  };

  struct Results {
    std::vector<uint16_t> grant = std::vector<uint16_t>(kNumCores);
    std::vector<bool> boost_ack = std::vector<bool>(kNumCores);
    std::array<uint8_t, 8> target{};
    std::array<uint8_t, 8> req{};
    uint32_t grant_sum = 0;
    uint32_t budget = 0;
    uint32_t demand_sum = 0;
    bool scaled = false;
  };

  struct Pass {
    bool pending = false;
    bool visible = false;
    uint64_t strobe_edge = 0;
    bool period_cleared = false;
    Results next;
  };

  struct ReadPrediction {
    bool mapped = false;
    uint32_t value = 0;
    uint32_t mask = 0xFFFFFFFFu;
    bool has_alternative = false;
    uint32_t alternative = 0;
    bool alternative_is_pass = false;
    bool alternative_is_period = false;
  };

  // Edge steps
  void reset_state();
  void observe_pass(const PortSample& s);
  void observe_commands(const PortSample& s);
  void check_issue(int domain, int port, uint8_t code, const PortSample& s);
  void compare_outputs(const PortSample& s);
  void step(const PortSample& s);
  void step_sites(const PortSample& s);
  void step_domains();
  void step_dvfs(const PortSample& s);
  void step_readiness();
  void step_ldo(const PortSample& s);
  void step_phase();
  void step_share(const PortSample& s);
  void step_power(const PortSample& s);
  void step_loop(const PortSample& s);
  void finish_loop();
  void bind_loop();
  bool snapshot_wait() const;
  void step_apb(const PortSample& s);
  void apply_write(uint16_t address, uint32_t data);
  void start_pass(const PortSample& s);
  void commit_pass(uint64_t done_edge, bool check_bound, uint64_t cycle);

  // Helpers
  bool write_error(uint16_t address, uint32_t data, uint8_t strobes) const;
  ReadPrediction predict_read(uint16_t address) const;
  uint32_t read_value(uint16_t address, const Results& results, bool* mapped, uint32_t* mask) const;
  Decision decide(int domain, uint8_t target) const;
  bool running(int domain) const;
  bool vf_table_legal() const;
  bool sequencers_active() const;
  bool outstanding(int domain) const;
  void fail(int domain, uint8_t cause);
  void error(uint64_t cycle, const std::string& text);
  static bool domain_empty(int domain);

  uint64_t seed_;
  uint64_t edge_ = 0;
  bool seen_reset_ = false;
  bool in_reset_ = true;
  int errors_ = 0;
  std::vector<std::string> messages_;
  uint64_t compares_ = 0;
  uint32_t commands_seen_ = 0;

  // Sense and droop
  std::vector<SiteConfig> site_config_ = std::vector<SiteConfig>(kNumSites);
  std::vector<Prepared> prepared_first_ = std::vector<Prepared>(kNumSites);
  std::vector<Prepared> prepared_ = std::vector<Prepared>(kNumSites);
  std::vector<Site> sites_ = std::vector<Site>(kNumSites);
  std::vector<uint8_t> site_mask_ = std::vector<uint8_t>(kNumSites);
  std::array<Domain, 8> domains_{};
  uint16_t miss_limit_ = 0;
  uint16_t stuck_limit_ = 0;
  uint16_t good_limit_ = 0;
  uint32_t miss_status_ = 0;
  uint32_t stuck_status_ = 0;
  uint16_t esc_time_ = 0;
  uint16_t hold_time_ = 0;
  uint8_t esc_status_ = 0;
  std::array<int, 8> throttle_out_{};
  std::array<bool, 8> stretch_out_{};

  // Global registers
  uint16_t irq_status_ = 0;
  uint16_t irq_enable_ = 0;
  bool loop_pending_ = false;
  uint64_t timestamp_ = 0;
  uint32_t timestamp_high_ = 0;
  std::array<bool, 3> thermal_{};
  bool irq_out_ = false;
  bool period_unsure_ = false;
  bool period_due_ = false;

  // Allocation registers
  uint32_t budget_shadow_ = 0, budget_active_ = 0;
  uint16_t quantum_shadow_ = 0, quantum_active_ = 0;
  std::vector<uint16_t> min_shadow_ = std::vector<uint16_t>(kNumCores);
  std::vector<uint16_t> min_active_ = std::vector<uint16_t>(kNumCores);
  std::vector<uint8_t> weight_shadow_ = std::vector<uint8_t>(kNumCores, 1);
  std::vector<uint8_t> weight_active_ = std::vector<uint8_t>(kNumCores, 1);
  Results result_;
  Pass pass_;
  uint32_t passes_ = 0;

  // Voltage and frequency registers
  bool dvfs_enable_ = false;
  uint32_t accept_timeout_ = 0;
  uint32_t response_timeout_ = 0;
  uint8_t boot_vid_ = 0;
  std::array<VfEntry, 8> vf_shadow_{};
  std::array<VfEntry, 8> vf_active_{};
  bool vf_pending_ = false;
  uint32_t stray_sum_ = 0;
  uint32_t stray_any_ = 0;
  std::array<Sequencer, 8> dvfs_{};
  uint8_t fault_new_ = 0;
  uint32_t stray_events_ = 0;

  // APB slave
  enum class Apb { kIdle, kHeld, kWriteAccess, kReadWait, kReadDone };
  Apb apb_ = Apb::kIdle;
  uint16_t apb_address_ = 0;
  uint32_t apb_data_ = 0;
  bool apb_error_ = false;
  bool write_now_ = false;
  bool pready_out_ = false;
  bool pslverr_out_ = false;
  ReadPrediction prdata_out_;

  // Telemetry and capping
  TelemRef telem_;

  // Detection, damping and the event log
  ResdetRef resdet_;
  DampRef damp_;
  LogRef log_;
  ResultProbe result_probe_;
  ResultInputs result_in_;
  DutProbe damp_probe_;
  DutProbe log_probe_;
  LdoRef ldo_;
  PhaseRef phase_;
  uint8_t predicted_ = 0;
  bool loop_bound_ = false;
  bool has_resdet_ = false;
  bool has_damp_ = false;
  bool has_log_ = false;
  std::vector<uint16_t> held_current_ = std::vector<uint16_t>(kNumCores);
  bool loop_limit_now_ = false;
  bool loop_thermal_now_ = false;
  uint16_t loop_thermal_data_ = 0;
  uint8_t loop_binding_ = 0;
  uint8_t dvfs_fault_log_ = 0;
  std::array<uint8_t, 8> dvfs_fault_cause_{};
  uint32_t sense_enter_ = 0;
  std::vector<uint8_t> sense_enter_data_ = std::vector<uint8_t>(kNumSites);
  bool log_pop_now_ = false;
  uint8_t tight_seen_ = 0;

  SpectrumRegs spectrum_;
  CapRef cap_;
  ShareRef share_;
  bool share_pass_done_ = false;
  bool share_pass_unsure_ = false;
  // The coordinator's issue and event ports at socket 0, read in place of a coordinator reference
  struct CoordProbe {
    bool bound = false;
    const uint8_t* grant_valid = nullptr;
    const uint64_t* grant = nullptr;
    const uint8_t* left = nullptr;
    const uint8_t* reclaimed = nullptr;
    const uint8_t* mismatch = nullptr;
    bool next_valid = false;
    uint64_t next_grant = 0;
    ShareCoordEvents next_events;
    bool reported = false;
  } coord_probe_;
  void bind_coord_probe();
  uint8_t binding_ = 0;
  bool limit_due_ = false;
  bool limit_changed_ = false;
  uint8_t limit_due_binding_ = 0;
  uint8_t limit_changed_binding_ = 0;

  // Events of the edge in progress
  uint16_t irq_events_ = 0;
  uint8_t esc_events_ = 0;
  uint32_t miss_events_ = 0;
  uint32_t stuck_events_ = 0;
};

}  // namespace wk
