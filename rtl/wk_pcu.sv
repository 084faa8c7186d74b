// Winkler-PCU top level

module wk_pcu
  import wk_pkg::*;
  import wk_resdet_pkg::*;
  import wk_telem_pkg::*;
  import wk_cap_pkg::*;
  import wk_damp_pkg::*;
  import wk_ldo_pkg::*;
  import wk_phase_pkg::*;
  import wk_share_pkg::*;
#(
    parameter  int NUM_CORES         = 32,
    parameter  int NUM_SITES         = 8,
    parameter  int NUM_BINS          = 8,
    parameter  int NUM_SOCKETS       = 8,
    parameter  int SHARE_FLOOR_RESET = 1000,
    localparam int NUM_ENTRIES       = NUM_SITES * NUM_BINS,
    localparam int SITE_W            = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1,
    localparam int BIN_W             = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sensors
    input sense_code_t [NUM_SITES-1:0] i_sense_code,
    input logic        [NUM_SITES-1:0] i_sense_valid,

    // Cores
    input  core_events_t [NUM_CORES-1:0] i_core_events,
    input  level_t       [NUM_CORES-1:0] i_core_req_level,
    input  logic         [NUM_CORES-1:0] i_core_boost_req,
    output logic         [NUM_CORES-1:0] o_core_boost_ack,
    output throttle_t    [NUM_CORES-1:0] o_core_throttle,
    output power_t       [NUM_CORES-1:0] o_core_grant,

    // Thermal
    input logic [NUM_DOMAINS-1:0][TEMP_W-1:0] i_domain_temp,
    input logic                               i_therm_trip,

    // Clock stretch
    output logic [NUM_DOMAINS-1:0] o_clk_stretch,

    // LDOs
    output logic [NUM_CORES-1:0] o_ldo_regulate,
    output vid_t [NUM_CORES-1:0] o_ldo_vid,
    input  logic [NUM_CORES-1:0] i_ldo_fault,

    // Regulators
    output logic [NUM_DOMAINS-1:0] o_vr_cmd_valid,
    output vid_t [NUM_DOMAINS-1:0] o_vr_cmd_vid,
    input  logic [NUM_DOMAINS-1:0] i_vr_cmd_ready,
    input  logic [NUM_DOMAINS-1:0] i_vr_rsp_valid,
    input  vid_t [NUM_DOMAINS-1:0] i_vr_rsp_vid,
    input  logic [NUM_DOMAINS-1:0] i_vr_rsp_error,

    // Clock generator
    output logic   [NUM_DOMAINS-1:0] o_cg_cmd_valid,
    output ratio_t [NUM_DOMAINS-1:0] o_cg_cmd_ratio,
    input  logic   [NUM_DOMAINS-1:0] i_cg_cmd_ready,
    input  logic   [NUM_DOMAINS-1:0] i_cg_rsp_valid,
    input  ratio_t [NUM_DOMAINS-1:0] i_cg_rsp_ratio,
    input  logic   [NUM_DOMAINS-1:0] i_cg_rsp_error,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Interrupt
    output logic o_irq,

    // Straps
    input socket_t i_socket_id,
    input socket_t i_socket_count,
    input logic    i_share_strap,

    // Sideband link
    output logic       o_link_tx_valid,
    output logic       o_link_tx_sof,
    output link_beat_t o_link_tx_data,
    input  logic       i_link_tx_ready,
    input  logic       i_link_rx_valid,
    input  logic       i_link_rx_sof,
    input  link_beat_t i_link_rx_data
);

  // Timebase
  logic                                                      period_strobe;
  logic                 [     TIMESTAMP_W-1:0]               timestamp;
  logic                                                      alloc_start_r;

  // Thermal pin
  logic                                                      therm_trip_sync;

  // Sense
  sense_site_cfg_t      [       NUM_SITES-1:0]               site_cfg;
  sense_fault_cfg_t                                          fault_cfg;
  site_level_t          [       NUM_SITES-1:0]               site_level;
  cal_t                 [       NUM_SITES-1:0]               cal_sample;
  logic                 [       NUM_SITES-1:0]               cal_valid;
  logic                 [       NUM_SITES-1:0]               site_fault;
  logic                 [       NUM_SITES-1:0]               miss_set;
  logic                 [       NUM_SITES-1:0]               stuck_set;
  logic                 [       NUM_SITES-1:0]               fault_enter;

  // Droop
  domain_mask_t         [       NUM_SITES-1:0]               site_mask;
  droop_cfg_t                                                droop_cfg;
  throttle_t            [     NUM_DOMAINS-1:0]               domain_level;
  logic                 [     NUM_DOMAINS-1:0]               escalate;

  // Allocation
  budget_t                                                   budget_ceil;
  power_t                                                    boost_quantum;
  power_t               [       NUM_CORES-1:0]               core_min;
  weight_t              [       NUM_CORES-1:0]               core_weight;
  level_t               [     NUM_DOMAINS-1:0]               domain_target;
  level_t               [     NUM_DOMAINS-1:0]               domain_req;
  logic                                                      alloc_done;
  logic                                                      alloc_busy;
  budget_t                                                   grant_sum;
  budget_t                                                   alloc_budget;
  budget_t                                                   pass_budget;
  budget_t                                                   demand_sum;
  logic                                                      alloc_scaled;
  logic                 [  ALLOC_CYCLES_W-1:0]               alloc_cycles;

  // DVFS
  dvfs_cfg_t                                                 dvfs_cfg;
  vf_entry_t            [      NUM_LEVELS-1:0]               vf;
  logic                                                      vf_pending;
  logic                 [     NUM_DOMAINS-1:0]               fault_clear;
  logic                                                      stray_clear;
  vid_t                 [     NUM_DOMAINS-1:0]               nominal_vid;
  dvfs_domain_status_t  [     NUM_DOMAINS-1:0]               dvfs_status;
  logic                                                      dvfs_active;
  logic                 [     NUM_DOMAINS-1:0]               dvfs_fault_set;
  logic                 [       COUNTER_W-1:0]               stray_count;
  logic                                                      stray_event;
  logic                 [     NUM_DOMAINS-1:0]               dvfs_ready;

  // LDO control
  ldo_cfg_t                                                  ldo_cfg;
  ldo_core_cfg_t        [       NUM_CORES-1:0]               ldo_core_cfg;
  logic                 [       NUM_CORES-1:0]               ldo_fault_sync;
  logic                 [       NUM_CORES-1:0]               ldo_fault_clear;
  logic                 [       NUM_CORES-1:0]               ldo_allow;
  logic                 [       NUM_CORES-1:0]               ldo_stall;
  logic                 [       NUM_CORES-1:0]               ldo_fault;
  vid_t                 [     NUM_DOMAINS-1:0]               ldo_held_vid;
  ldo_core_status_t     [       NUM_CORES-1:0]               ldo_status;
  logic                                                      ldo_fault_set;
  logic                                                      ldo_event_valid;
  logic                 [   EVENT_INDEX_W-1:0]               ldo_event_core;
  logic                                                      ldo_event_ready;

  // Phase tracking
  phase_cfg_t                                                phase_cfg;
  logic                 [       NUM_SITES-1:0]               phase_site_enable;
  phase_status_t        [       NUM_SITES-1:0]               phase_status;
  logic                 [     NUM_DOMAINS-1:0]               phase_predict;
  logic                                                      phase_lost;
  logic                                                      phase_event_valid;
  log_event_t                                                phase_event;
  logic                                                      phase_event_ready;
  logic                 [         DECIM_W-1:0]               decim_ratio_used;

  // Spectrum path
  logic                                                      spec_commit;
  logic                                                      spec_pending;
  tag_t                                                      spec_tag;
  spec_cfg_t                                                 spec_cfg_active;
  spec_cfg_t                                                 spec_cfg_shadow;
  freq_word_t           [     NUM_ENTRIES-1:0]               word_shadow;
  logic                 [     NUM_ENTRIES-1:0]               enable_shadow;
  logic                 [         DECIM_W-1:0]               decim_ratio;
  logic                                                      decim_restart;
  logic                                                      decim_strobe;
  spec_sample_t         [       NUM_SITES-1:0]               decim_sample;
  logic                                                      boundary;
  logic                 [   BLOCK_COUNT_W-1:0]               block_count;
  logic                                                      res_valid;
  logic                 [           BIN_W-1:0]               res_bin;
  bin_result_t          [       NUM_SITES-1:0]               res;
  logic                 [       NUM_SITES-1:0]               res_changed;
  logic                                                      wide_valid;
  log_power_t           [       NUM_SITES-1:0]               wide_power;
  logic                 [       NUM_SITES-1:0]               wide_ok;
  tag_t                                                      wide_tag;

  // Detection and sweep
  resdet_cfg_t                                               resdet_cfg;
  sweep_cfg_t                                                sweep_cfg;
  logic                                                      sweep_start;
  logic                 [       NUM_SITES-1:0]               site_flag;
  logic                 [       NUM_SITES-1:0][NUM_BINS-1:0] bin_flag;
  log_power_t           [       NUM_SITES-1:0][NUM_BINS-1:0] bin_avg;
  logic                 [       NUM_SITES-1:0]               res_set;
  logic                 [       NUM_SITES-1:0]               res_clear;
  logic                                                      sweep_load;
  logic                 [          SITE_W-1:0]               sweep_site;
  logic                 [           BIN_W-1:0]               sweep_bin;
  freq_word_t                                                sweep_word;
  logic                                                      sweep_active;
  logic                                                      sweep_done;
  freq_word_t                                                sweep_peak_word;
  log_power_t                                                sweep_peak_power;

  // Telemetry
  telem_cfg_t                                                telem_cfg;
  current_t             [       NUM_CORES-1:0]               core_current;
  logic                 [PACKAGE_ENERGY_W-1:0]               package_energy;
  avg_t                                                      power_short;
  avg_t                                                      power_long;
  avg_t                                                      current_avg;
  logic                 [ PERIOD_ENERGY_W-1:0]               period_energy;
  logic                 [ PERIOD_ENERGY_W-1:0]               period_current;
  domain_energy_t       [     NUM_DOMAINS-1:0]               domain_energy;
  logic                 [                31:0]               periods;
  logic                                                      telem_done;
  logic                                                      trip;
  logic                 [     NUM_DOMAINS-1:0]               domain_hot;
  logic                                                      therm_event;

  // Damping
  damp_cfg_t                                                 damp_cfg;
  logic                 [       NUM_CORES-1:0]               damp_pulse;
  logic                 [     NUM_DOMAINS-1:0]               damp_tight;

  // Capping
  cap_cfg_t                                                  cap_cfg;
  budget_t                                                   budget;
  binding_e                                                  budget_binding;
  budget_t                                                   local_budget;
  logic                                                      cap_done;
  binding_e                                                  binding;
  logic                                                      limit_event;
  budget_t              [    NUM_LIMITERS-1:0]               limit_outputs;
  budget_t              [    NUM_LIMITERS-1:0]               limit_integral;

  // Budget sharing
  logic                                                      share_enable_setting;
  logic                                                      share_enable_reset;
  logic                                                      share_start;
  share_cfg_t                                                share_cfg;
  share_t                                                    share;
  logic                                                      share_enable;
  share_t                                                    share_hold;
  share_t                                                    share_demand;
  share_member_status_t                                      share_member_status;
  share_coord_status_t                                       share_coord_status;
  share_counters_t                                           share_counters;
  share_entry_t         [     NUM_SOCKETS-1:0]               share_table;
  logic                                                      share_event_valid;
  socket_t                                                   share_event_index;
  logic                 [                 2:0]               share_event_kind;
  logic                                                      share_event_ready;
  logic                                                      share_contact_lost;
  logic                                                      share_floor_mismatch;

  // ------------------------------------------------------------------
  // Shared pieces

  wk_timebase u_timebase (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_period_strobe(period_strobe),
      .o_timestamp    (timestamp)
  );

  // Start the allocation pass one cycle after the apply edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_start_r <= 1'b0;
    end else begin
      alloc_start_r <= period_strobe;
    end
  end

  wk_sync u_therm_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_therm_trip),
      .o_sync (therm_trip_sync)
  );

  // ------------------------------------------------------------------
  // First-droop path

  wk_sense #(
      .NUM_SITES(NUM_SITES)
  ) u_sense (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_code       (i_sense_code),
      .i_valid      (i_sense_valid),
      .i_site_cfg   (site_cfg),
      .i_fault_cfg  (fault_cfg),
      .i_nominal_vid(nominal_vid),
      .o_site_level (site_level),
      .o_cal_sample (cal_sample),
      .o_cal_valid  (cal_valid),
      .o_site_fault (site_fault),
      .o_miss_set   (miss_set),
      .o_stuck_set  (stuck_set),
      .o_fault_enter(fault_enter)
  );

  wk_droop #(
      .NUM_SITES(NUM_SITES),
      .NUM_CORES(NUM_CORES)
  ) u_droop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_site_level     (site_level),
      .i_site_mask      (site_mask),
      .i_cfg            (droop_cfg),
      .i_damp_pulse     (damp_pulse),
      .o_core_throttle  (o_core_throttle),
      .i_ldo_allow      (ldo_allow),
      .i_ldo_stall      (ldo_stall),
      .i_ldo_droop_level(ldo_cfg.droop_level),
      .i_predict        (phase_predict),
      .o_clk_stretch    (o_clk_stretch),
      .o_domain_level   (domain_level),
      .o_escalate       (escalate),
      .o_ldo_regulate   (o_ldo_regulate)
  );

  // ------------------------------------------------------------------
  // Spectrum path

  wk_decim #(
      .NUM_SITES(NUM_SITES)
  ) u_decim (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_sample (cal_sample),
      .i_ratio  (decim_ratio),
      .i_restart(decim_restart),
      .o_ratio  (decim_ratio_used),
      .o_strobe (decim_strobe),
      .o_sample (decim_sample)
  );

  wk_goertzel #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_goertzel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_strobe       (decim_strobe),
      .i_sample       (decim_sample),
      .i_site_fault   (site_fault),
      .i_cfg_shadow   (spec_cfg_shadow),
      .i_word_shadow  (word_shadow),
      .i_enable_shadow(enable_shadow),
      .i_commit       (spec_commit),
      .i_sweep_load   (sweep_load),
      .i_sweep_site   (sweep_site),
      .i_sweep_bin    (sweep_bin),
      .i_sweep_word   (sweep_word),
      .i_sweep_active (sweep_active),
      .o_pending      (spec_pending),
      .o_tag          (spec_tag),
      .o_cfg_active   (spec_cfg_active),
      .o_decim_ratio  (decim_ratio),
      .o_decim_restart(decim_restart),
      .o_boundary     (boundary),
      .o_block_count  (block_count),
      .o_res_valid    (res_valid),
      .o_res_bin      (res_bin),
      .o_res          (res),
      .o_res_changed  (res_changed),
      .o_wide_valid   (wide_valid),
      .o_wide_power   (wide_power),
      .o_wide_ok      (wide_ok),
      .o_wide_tag     (wide_tag)
  );

  wk_resdet #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_resdet (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_res_valid       (res_valid),
      .i_res_bin         (res_bin),
      .i_res             (res),
      .i_res_changed     (res_changed),
      .i_wide_valid      (wide_valid),
      .i_wide_power      (wide_power),
      .i_wide_ok         (wide_ok),
      .i_wide_tag        (wide_tag),
      .i_site_fault      (site_fault),
      .i_boundary        (boundary),
      .i_cfg             (resdet_cfg),
      .i_sweep_cfg       (sweep_cfg),
      .i_sweep_start     (sweep_start),
      .o_site_flag       (site_flag),
      .o_bin_flag        (bin_flag),
      .o_avg             (bin_avg),
      .o_set_event       (res_set),
      .o_clear_event     (res_clear),
      .o_sweep_load      (sweep_load),
      .o_sweep_site      (sweep_site),
      .o_sweep_bin       (sweep_bin),
      .o_sweep_word      (sweep_word),
      .o_sweep_active    (sweep_active),
      .o_sweep_done      (sweep_done),
      .o_sweep_peak_word (sweep_peak_word),
      .o_sweep_peak_power(sweep_peak_power)
  );

  // ------------------------------------------------------------------
  // Phase tracking

  wk_phase #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_phase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (phase_cfg),
      .i_site_enable(phase_site_enable),
      .i_cal_sample (cal_sample),
      .i_site_fault (site_fault),
      .i_bin_flag   (bin_flag),
      .i_bin_avg    (bin_avg),
      .i_res_valid  (res_valid),
      .i_res_bin    (res_bin),
      .i_res        (res),
      .i_ratio      (decim_ratio_used),
      .i_block_log  (spec_cfg_active.block_log),
      .i_site_mask  (site_mask),
      .i_event_ready(phase_event_ready),
      .o_predict    (phase_predict),
      .o_status     (phase_status),
      .o_lost       (phase_lost),
      .o_event_valid(phase_event_valid),
      .o_event      (phase_event)
  );

  // ------------------------------------------------------------------
  // Telemetry and capping

  wk_telem #(
      .NUM_CORES(NUM_CORES)
  ) u_telem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_core_events   (i_core_events),
      .i_domain_temp   (i_domain_temp),
      .i_therm_trip    (therm_trip_sync),
      .i_period_strobe (period_strobe),
      .i_domain_level  (domain_target),
      .i_vf            (vf),
      .i_cfg           (telem_cfg),
      .o_core_current  (core_current),
      .o_package_energy(package_energy),
      .o_power_short   (power_short),
      .o_power_long    (power_long),
      .o_current_avg   (current_avg),
      .o_period_energy (period_energy),
      .o_period_current(period_current),
      .o_domain_energy (domain_energy),
      .o_periods       (periods),
      .o_done          (telem_done),
      .o_trip          (trip),
      .o_domain_hot    (domain_hot),
      .o_therm_event   (therm_event)
  );

  wk_damp #(
      .NUM_CORES(NUM_CORES),
      .NUM_SITES(NUM_SITES)
  ) u_damp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_core_current(core_current),
      .i_site_flag   (site_flag),
      .i_site_mask   (site_mask),
      .i_cfg         (damp_cfg),
      .o_damp_pulse  (damp_pulse),
      .o_tight       (damp_tight)
  );

  wk_cap u_cap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (telem_done),
      .i_power_short (power_short),
      .i_power_long  (power_long),
      .i_current_avg (current_avg),
      .i_trip        (trip),
      .i_ceiling     (budget_ceil),
      .i_cfg         (cap_cfg),
      .i_share       (share),
      .i_share_enable(share_enable),
      .o_budget        (budget),
      .o_budget_binding(budget_binding),
      .o_local_budget  (local_budget),
      .o_done          (cap_done),
      .o_binding       (binding),
      .o_limit_event   (limit_event),
      .o_outputs       (limit_outputs),
      .o_integral      (limit_integral)
  );

  // ------------------------------------------------------------------
  // Allocation and sequencing

  // The capping unit gives the budget from registers, so a ceiling applied at a strobe edge
  // reaches the pass that starts in the next cycle
  wk_alloc #(
      .NUM_CORES(NUM_CORES)
  ) u_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sample        (alloc_start_r),
      .i_start         (alloc_start_r),
      .i_budget        (budget),
      .i_quantum       (boost_quantum),
      .i_core_min      (core_min),
      .i_core_weight   (core_weight),
      .i_vf            (vf),
      .i_core_req_level(i_core_req_level),
      .i_core_boost_req(i_core_boost_req),
      .o_core_grant    (o_core_grant),
      .o_core_boost_ack(o_core_boost_ack),
      .o_domain_target (domain_target),
      .o_domain_req    (domain_req),
      .o_done          (alloc_done),
      .o_busy          (alloc_busy),
      .o_grant_sum     (grant_sum),
      .o_budget        (alloc_budget),
      .o_pass_budget   (pass_budget),
      .o_demand_sum    (demand_sum),
      .o_scaled        (alloc_scaled),
      .o_cycles        (alloc_cycles)
  );

  wk_dvfs #(
      .NUM_CORES(NUM_CORES)
  ) u_dvfs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (dvfs_cfg),
      .i_vf           (vf),
      .i_vf_pending   (vf_pending),
      .i_domain_target(domain_target),
      .i_fault_clear  (fault_clear),
      .i_stray_clear  (stray_clear),
      .i_held_vid     (ldo_held_vid),
      .o_vr_cmd_valid (o_vr_cmd_valid),
      .o_vr_cmd_vid   (o_vr_cmd_vid),
      .i_vr_cmd_ready (i_vr_cmd_ready),
      .i_vr_rsp_valid (i_vr_rsp_valid),
      .i_vr_rsp_vid   (i_vr_rsp_vid),
      .i_vr_rsp_error (i_vr_rsp_error),
      .o_cg_cmd_valid (o_cg_cmd_valid),
      .o_cg_cmd_ratio (o_cg_cmd_ratio),
      .i_cg_cmd_ready (i_cg_cmd_ready),
      .i_cg_rsp_valid (i_cg_rsp_valid),
      .i_cg_rsp_ratio (i_cg_rsp_ratio),
      .i_cg_rsp_error (i_cg_rsp_error),
      .o_nominal_vid  (nominal_vid),
      .o_ready        (dvfs_ready),
      .o_status       (dvfs_status),
      .o_active       (dvfs_active),
      .o_fault_set    (dvfs_fault_set),
      .o_stray_count  (stray_count),
      .o_stray_event  (stray_event)
  );

  // ------------------------------------------------------------------
  // Budget sharing

  // The pass samples its budget in the cycle after the strobe, and the share
  // takes its hold from that cycle
  wk_share #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .FLOOR_RESET(share_t'(SHARE_FLOOR_RESET))
  ) u_share (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_socket_id     (i_socket_id),
      .i_socket_count  (i_socket_count),
      .i_enable        (share_enable_setting),
      .i_enable_reset  (share_enable_reset),
      .i_start         (share_start),
      .i_cfg           (share_cfg),
      .i_period_strobe (period_strobe),
      .i_pass_start    (alloc_start_r),
      .i_pass_done     (alloc_done),
      .i_pass_budget   (pass_budget),
      .i_force_budget  (alloc_budget),
      .i_demand_sum    (demand_sum),
      .i_local_budget  (local_budget),
      .i_event_ready   (share_event_ready),
      .o_share         (share),
      .o_share_enable  (share_enable),
      .o_hold          (share_hold),
      .o_demand        (share_demand),
      .o_member_status (share_member_status),
      .o_coord_status  (share_coord_status),
      .o_counters      (share_counters),
      .o_table         (share_table),
      .o_event_valid   (share_event_valid),
      .o_event_index   (share_event_index),
      .o_event_kind    (share_event_kind),
      .o_contact_lost  (share_contact_lost),
      .o_floor_mismatch(share_floor_mismatch),
      .o_link_tx_valid (o_link_tx_valid),
      .o_link_tx_sof   (o_link_tx_sof),
      .o_link_tx_data  (o_link_tx_data),
      .i_link_tx_ready (i_link_tx_ready),
      .i_link_rx_valid (i_link_rx_valid),
      .i_link_rx_sof   (i_link_rx_sof),
      .i_link_rx_data  (i_link_rx_data)
  );

  // ------------------------------------------------------------------
  // LDO control

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_ldo_sync
    wk_sync u_ldo_fault_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_async(i_ldo_fault[c]),
        .o_sync (ldo_fault_sync[c])
    );
  end

  wk_ldo #(
      .NUM_CORES(NUM_CORES)
  ) u_ldo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (ldo_cfg),
      .i_core_cfg   (ldo_core_cfg),
      .i_nominal_vid(nominal_vid),
      .i_ready      (dvfs_ready),
      .i_fault_sync (ldo_fault_sync),
      .i_fault_clear(ldo_fault_clear),
      .i_regulate   (o_ldo_regulate),
      .i_event_ready(ldo_event_ready),
      .o_allow      (ldo_allow),
      .o_stall      (ldo_stall),
      .o_vid        (o_ldo_vid),
      .o_held_vid   (ldo_held_vid),
      .o_status     (ldo_status),
      .o_fault      (ldo_fault),
      .o_fault_set  (ldo_fault_set),
      .o_event_valid(ldo_event_valid),
      .o_event_core (ldo_event_core)
  );

  // ------------------------------------------------------------------
  // Registers

  wk_regs #(
      .NUM_CORES        (NUM_CORES),
      .NUM_SITES        (NUM_SITES),
      .NUM_BINS         (NUM_BINS),
      .NUM_SOCKETS      (NUM_SOCKETS),
      .SHARE_FLOOR_RESET(share_t'(SHARE_FLOOR_RESET))
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_psel                (i_psel),
      .i_penable             (i_penable),
      .i_pwrite              (i_pwrite),
      .i_paddr               (i_paddr),
      .i_pwdata              (i_pwdata),
      .i_pstrb               (i_pstrb),
      .o_prdata              (o_prdata),
      .o_pready              (o_pready),
      .o_pslverr             (o_pslverr),
      .o_irq                 (o_irq),
      .i_period_strobe       (period_strobe),
      .i_timestamp           (timestamp),
      .i_therm_trip          (therm_trip_sync),
      .o_site_cfg            (site_cfg),
      .o_fault_cfg           (fault_cfg),
      .i_site_level          (site_level),
      .i_cal_sample          (cal_sample),
      .i_site_fault          (site_fault),
      .i_miss_set            (miss_set),
      .i_stuck_set           (stuck_set),
      .i_fault_enter         (fault_enter),
      .o_site_mask           (site_mask),
      .o_droop_cfg           (droop_cfg),
      .i_domain_level        (domain_level),
      .i_escalate            (escalate),
      .o_spec_commit         (spec_commit),
      .i_spec_pending        (spec_pending),
      .i_spec_tag            (spec_tag),
      .i_spec_cfg_active     (spec_cfg_active),
      .i_block_count         (block_count),
      .i_res_valid           (res_valid),
      .i_res_bin             (res_bin),
      .i_res                 (res),
      .i_wide_valid          (wide_valid),
      .i_wide_power          (wide_power),
      .i_wide_ok             (wide_ok),
      .i_wide_tag            (wide_tag),
      .o_spec_cfg_shadow     (spec_cfg_shadow),
      .o_word_shadow         (word_shadow),
      .o_enable_shadow       (enable_shadow),
      .o_resdet_cfg          (resdet_cfg),
      .o_sweep_cfg           (sweep_cfg),
      .o_sweep_start         (sweep_start),
      .i_site_flag           (site_flag),
      .i_bin_flag            (bin_flag),
      .i_avg                 (bin_avg),
      .i_res_set             (res_set),
      .i_res_clear           (res_clear),
      .i_sweep_done          (sweep_done),
      .i_sweep_site          (EVENT_INDEX_W'(sweep_site)),
      .i_sweep_peak_word     (sweep_peak_word),
      .i_sweep_peak_power    (sweep_peak_power),
      .o_damp_cfg            (damp_cfg),
      .i_damp_tight          (damp_tight),
      .o_telem_cfg           (telem_cfg),
      .i_package_energy      (package_energy),
      .i_period_energy       (period_energy),
      .i_period_current      (period_current),
      .i_power_short         (power_short),
      .i_power_long          (power_long),
      .i_current_avg         (current_avg),
      .i_domain_energy       (domain_energy),
      .i_periods             (periods),
      .i_domain_hot          (domain_hot),
      .i_trip                (trip),
      .i_therm_event         (therm_event),
      .o_cap_cfg             (cap_cfg),
      .i_budget              (budget),
      .i_budget_binding      (budget_binding),
      .i_binding             (binding),
      .i_outputs             (limit_outputs),
      .i_integral            (limit_integral),
      .i_limit_event         (limit_event),
      .o_budget_ceil         (budget_ceil),
      .o_boost_quantum       (boost_quantum),
      .o_core_min            (core_min),
      .o_core_weight         (core_weight),
      .i_core_grant          (o_core_grant),
      .i_domain_target       (domain_target),
      .i_domain_req          (domain_req),
      .i_alloc_done          (alloc_done),
      .i_grant_sum           (grant_sum),
      .i_alloc_budget        (alloc_budget),
      .i_scaled              (alloc_scaled),
      .i_alloc_cycles        (alloc_cycles),
      .o_dvfs_cfg            (dvfs_cfg),
      .o_vf                  (vf),
      .o_vf_pending          (vf_pending),
      .o_fault_clear         (fault_clear),
      .o_stray_clear         (stray_clear),
      .i_dvfs_status         (dvfs_status),
      .i_dvfs_active         (dvfs_active),
      .i_dvfs_fault_set      (dvfs_fault_set),
      .i_stray_count         (stray_count),
      .i_stray_event         (stray_event),
      .o_ldo_cfg             (ldo_cfg),
      .o_ldo_core_cfg        (ldo_core_cfg),
      .o_ldo_fault_clear     (ldo_fault_clear),
      .i_ldo_status          (ldo_status),
      .i_ldo_held_vid        (ldo_held_vid),
      .i_ldo_fault_set       (ldo_fault_set),
      .i_ldo_event_valid     (ldo_event_valid),
      .i_ldo_event_core      (ldo_event_core),
      .o_ldo_event_ready     (ldo_event_ready),
      .o_phase_cfg           (phase_cfg),
      .o_phase_site_enable   (phase_site_enable),
      .i_phase_status        (phase_status),
      .i_phase_lost          (phase_lost),
      .i_phase_event_valid   (phase_event_valid),
      .i_phase_event         (phase_event),
      .o_phase_event_ready   (phase_event_ready),
      .i_socket_id           (i_socket_id),
      .i_socket_count        (i_socket_count),
      .i_share_strap         (i_share_strap),
      .o_share_enable        (share_enable_setting),
      .o_share_enable_reset  (share_enable_reset),
      .o_share_start         (share_start),
      .o_share_cfg           (share_cfg),
      .i_share               (share),
      .i_share_hold          (share_hold),
      .i_share_demand        (share_demand),
      .i_share_member_status (share_member_status),
      .i_share_coord_status  (share_coord_status),
      .i_share_counters      (share_counters),
      .i_share_table         (share_table),
      .i_share_contact_lost  (share_contact_lost),
      .i_share_floor_mismatch(share_floor_mismatch),
      .i_share_event_valid   (share_event_valid),
      .i_share_event_index   (share_event_index),
      .i_share_event_kind    (share_event_kind),
      .o_share_event_ready   (share_event_ready)
  );

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // Allocation starts in the cycle after each strobe
  property p_alloc_after_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) period_strobe |=> alloc_start_r;
  endproperty
  a_alloc_after_strobe :
  assert property (p_alloc_after_strobe);

  // Active VF table holds while any command is outstanding
  property p_vf_stable_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) dvfs_active && !vf_pending |=> $stable(
        vf
    );
  endproperty
  a_vf_stable_when_busy :
  assert property (p_vf_stable_when_busy);

  // Granted sum never exceeds the budget of its pass
  property p_grant_within_budget;
    @(posedge i_clk) disable iff (!i_rst_n) alloc_done |=> (grant_sum <= alloc_budget);
  endproperty
  a_grant_within_budget :
  assert property (p_grant_within_budget);

  // Control outputs are known out of reset
  property p_outputs_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {
          o_pready,
          o_pslverr,
          o_irq,
          o_vr_cmd_valid,
          o_cg_cmd_valid,
          o_clk_stretch,
          o_core_throttle,
          o_core_boost_ack,
          o_ldo_regulate,
          o_ldo_vid,
          o_link_tx_valid,
          o_link_tx_sof
        }
    );
  endproperty
  a_outputs_known :
  assert property (p_outputs_known);

  // A core with a latched LDO fault is in bypass
  property p_ldo_fault_bypass;
    @(posedge i_clk) disable iff (!i_rst_n) (ldo_fault & o_ldo_regulate) == '0;
  endproperty
  a_ldo_fault_bypass :
  assert property (p_ldo_fault_bypass);

  // No domain gets a predicted request two edges after the feature is off
  property p_phase_off_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        !phase_cfg.enable, 2
    ) |-> (phase_predict == '0);
  endproperty
  a_phase_off_quiet :
  assert property (p_phase_off_quiet);

  // The budget never exceeds the share while sharing is enabled
  property p_budget_within_share;
    @(posedge i_clk) disable iff (!i_rst_n) share_enable |-> (budget <= share);
  endproperty
  a_budget_within_share :
  assert property (p_budget_within_share);

  // The share binds only while sharing is enabled, and with it disabled the budget is the local one
  property p_share_binding_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) (binding == BIND_SHARE) |-> $past(
        share_enable
    );
  endproperty
  a_share_binding_enabled :
  assert property (p_share_binding_enabled);

  property p_budget_local;
    @(posedge i_clk) disable iff (!i_rst_n) !share_enable |-> (budget == local_budget);
  endproperty
  a_budget_local :
  assert property (p_budget_local);

  // Sweep settings hold while a sweep runs
  property p_sweep_cfg_hold;
    @(posedge i_clk) disable iff (!i_rst_n) sweep_active |-> $stable(
        sweep_cfg
    );
  endproperty
  a_sweep_cfg_hold :
  assert property (p_sweep_cfg_hold);
`endif

endmodule
