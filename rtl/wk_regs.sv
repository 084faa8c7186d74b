// APB register file

module wk_regs
  import wk_pkg::*;
  import wk_resdet_pkg::*;
  import wk_telem_pkg::*;
  import wk_cap_pkg::*;
  import wk_damp_pkg::*;
  import wk_ldo_pkg::*;
  import wk_phase_pkg::*;
  import wk_share_pkg::*;
#(
    parameter  int     NUM_CORES         = 32,
    parameter  int     NUM_SITES         = 8,
    parameter  int     NUM_BINS          = 8,
    parameter  int     NUM_SOCKETS       = 8,
    parameter  share_t SHARE_FLOOR_RESET = share_t'(1000),
    localparam int     NUM_ENTRIES       = NUM_SITES * NUM_BINS,
    localparam int     BIN_W             = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // Timebase and thermal pin
    input logic                   i_period_strobe,
    input logic [TIMESTAMP_W-1:0] i_timestamp,
    input logic                   i_therm_trip,

    // Sense
    output sense_site_cfg_t  [NUM_SITES-1:0] o_site_cfg,
    output sense_fault_cfg_t                 o_fault_cfg,
    input  site_level_t      [NUM_SITES-1:0] i_site_level,
    input  cal_t             [NUM_SITES-1:0] i_cal_sample,
    input  logic             [NUM_SITES-1:0] i_site_fault,
    input  logic             [NUM_SITES-1:0] i_miss_set,
    input  logic             [NUM_SITES-1:0] i_stuck_set,
    input  logic             [NUM_SITES-1:0] i_fault_enter,

    // Droop
    output domain_mask_t [  NUM_SITES-1:0] o_site_mask,
    output droop_cfg_t                     o_droop_cfg,
    input  throttle_t    [NUM_DOMAINS-1:0] i_domain_level,
    input  logic         [NUM_DOMAINS-1:0] i_escalate,

    // Spectrum
    output logic                            o_spec_commit,
    input  logic                            i_spec_pending,
    input  tag_t                            i_spec_tag,
    input  spec_cfg_t                       i_spec_cfg_active,
    input  logic        [BLOCK_COUNT_W-1:0] i_block_count,
    input  logic                            i_res_valid,
    input  logic        [        BIN_W-1:0] i_res_bin,
    input  bin_result_t [    NUM_SITES-1:0] i_res,
    input  logic                            i_wide_valid,
    input  log_power_t  [    NUM_SITES-1:0] i_wide_power,
    input  logic        [    NUM_SITES-1:0] i_wide_ok,
    input  tag_t                            i_wide_tag,
    output spec_cfg_t                       o_spec_cfg_shadow,
    output freq_word_t  [  NUM_ENTRIES-1:0] o_word_shadow,
    output logic        [  NUM_ENTRIES-1:0] o_enable_shadow,

    // Detection
    output resdet_cfg_t                                   o_resdet_cfg,
    output sweep_cfg_t                                    o_sweep_cfg,
    output logic                                          o_sweep_start,
    input  logic        [    NUM_SITES-1:0]               i_site_flag,
    input  logic        [    NUM_SITES-1:0][NUM_BINS-1:0] i_bin_flag,
    input  log_power_t  [    NUM_SITES-1:0][NUM_BINS-1:0] i_avg,
    input  logic        [    NUM_SITES-1:0]               i_res_set,
    input  logic        [    NUM_SITES-1:0]               i_res_clear,
    input  logic                                          i_sweep_done,
    input  logic        [EVENT_INDEX_W-1:0]               i_sweep_site,
    input  freq_word_t                                    i_sweep_peak_word,
    input  log_power_t                                    i_sweep_peak_power,

    // Damping
    output damp_cfg_t                   o_damp_cfg,
    input  logic      [NUM_DOMAINS-1:0] i_damp_tight,

    // Telemetry
    output telem_cfg_t                            o_telem_cfg,
    input  logic           [PACKAGE_ENERGY_W-1:0] i_package_energy,
    input  logic           [ PERIOD_ENERGY_W-1:0] i_period_energy,
    input  logic           [ PERIOD_ENERGY_W-1:0] i_period_current,
    input  avg_t                                  i_power_short,
    input  avg_t                                  i_power_long,
    input  avg_t                                  i_current_avg,
    input  domain_energy_t [     NUM_DOMAINS-1:0] i_domain_energy,
    input  logic           [                31:0] i_periods,
    input  logic           [     NUM_DOMAINS-1:0] i_domain_hot,
    input  logic                                  i_trip,
    input  logic                                  i_therm_event,

    // Capping
    output cap_cfg_t                    o_cap_cfg,
    input  budget_t                     i_budget,
    input  binding_e                    i_budget_binding,
    input  binding_e                    i_binding,
    input  budget_t  [NUM_LIMITERS-1:0] i_outputs,
    input  budget_t  [NUM_LIMITERS-1:0] i_integral,
    input  logic                        i_limit_event,

    // Allocation, active loop group
    output budget_t                      o_budget_ceil,
    output power_t                       o_boost_quantum,
    output power_t  [     NUM_CORES-1:0] o_core_min,
    output weight_t [     NUM_CORES-1:0] o_core_weight,
    input  power_t  [     NUM_CORES-1:0] i_core_grant,
    input  level_t  [   NUM_DOMAINS-1:0] i_domain_target,
    input  level_t  [   NUM_DOMAINS-1:0] i_domain_req,
    input  logic                         i_alloc_done,
    input  budget_t                      i_grant_sum,
    input  budget_t                      i_alloc_budget,
    input  logic                         i_scaled,
    input  logic    [ALLOC_CYCLES_W-1:0] i_alloc_cycles,

    // DVFS
    output dvfs_cfg_t                             o_dvfs_cfg,
    output vf_entry_t           [ NUM_LEVELS-1:0] o_vf,
    output logic                                  o_vf_pending,
    output logic                [NUM_DOMAINS-1:0] o_fault_clear,
    output logic                                  o_stray_clear,
    input  dvfs_domain_status_t [NUM_DOMAINS-1:0] i_dvfs_status,
    input  logic                                  i_dvfs_active,
    input  logic                [NUM_DOMAINS-1:0] i_dvfs_fault_set,
    input  logic                [  COUNTER_W-1:0] i_stray_count,
    input  logic                                  i_stray_event,

    // LDO
    output ldo_cfg_t                             o_ldo_cfg,
    output ldo_core_cfg_t    [    NUM_CORES-1:0] o_ldo_core_cfg,
    output logic             [    NUM_CORES-1:0] o_ldo_fault_clear,
    input  ldo_core_status_t [    NUM_CORES-1:0] i_ldo_status,
    input  vid_t             [  NUM_DOMAINS-1:0] i_ldo_held_vid,
    input  logic                                 i_ldo_fault_set,
    input  logic                                 i_ldo_event_valid,
    input  logic             [EVENT_INDEX_W-1:0] i_ldo_event_core,
    output logic                                 o_ldo_event_ready,

    // Phase tracking
    output phase_cfg_t                    o_phase_cfg,
    output logic          [NUM_SITES-1:0] o_phase_site_enable,
    input  phase_status_t [NUM_SITES-1:0] i_phase_status,
    input  logic                          i_phase_lost,
    input  logic                          i_phase_event_valid,
    input  log_event_t                    i_phase_event,
    output logic                          o_phase_event_ready,

    // Budget sharing
    input  socket_t                                i_socket_id,
    input  socket_t                                i_socket_count,
    input  logic                                   i_share_strap,
    output logic                                   o_share_enable,
    output logic                                   o_share_enable_reset,
    output logic                                   o_share_start,
    output share_cfg_t                             o_share_cfg,
    input  share_t                                 i_share,
    input  share_t                                 i_share_hold,
    input  share_t                                 i_share_demand,
    input  share_member_status_t                   i_share_member_status,
    input  share_coord_status_t                    i_share_coord_status,
    input  share_counters_t                        i_share_counters,
    input  share_entry_t         [NUM_SOCKETS-1:0] i_share_table,
    input  logic                                   i_share_contact_lost,
    input  logic                                   i_share_floor_mismatch,
    input  logic                                   i_share_event_valid,
    input  socket_t                                i_share_event_index,
    input  logic                 [            2:0] i_share_event_kind,
    output logic                                   o_share_event_ready
);

  localparam int NUM_REGIONS = 16;

  typedef enum logic [3:0] {
    GLOBAL_NONE,
    GLOBAL_ID,
    GLOBAL_BUILD,
    GLOBAL_IRQ_STATUS,
    GLOBAL_IRQ_ENABLE,
    GLOBAL_COMMIT,
    GLOBAL_TIMESTAMP_LO,
    GLOBAL_TIMESTAMP_HI,
    GLOBAL_THERMAL
  } global_reg_e;

  // APB protocol state
  logic        [            3:0]                 addr_region;
  logic        [           11:0]                 addr_offset;
  logic                                          addr_seen_r;
  logic                                          pready_r;
  logic                                          pslverr_r;
  logic                                          pready_nxt;
  logic                                          pslverr_nxt;
  logic                                          access_first;
  logic                                          read_capture;
  logic                                          read_stall;
  logic                                          read_wait_r;
  logic                                          read_done;
  logic                                          write_error;
  logic                                          read_error;
  logic                                          wr_fire;
  logic        [            3:0]                 read_region_r;
  logic                                          read_ok_r;

  // Region blocks
  logic        [NUM_REGIONS-1:0]                 region_sel;
  logic        [NUM_REGIONS-1:0]                 region_write;
  logic        [NUM_REGIONS-1:0]                 region_read;
  logic        [NUM_REGIONS-1:0]                 region_mapped;
  logic        [NUM_REGIONS-1:0]                 region_legal;
  logic        [NUM_REGIONS-1:0][APB_DATA_W-1:0] region_rdata;

  // Global region
  global_reg_e                                   global_sel;
  global_reg_e                                   global_sel_r;
  logic                                          global_legal;
  logic        [ APB_DATA_W-1:0]                 global_value;
  logic        [ APB_DATA_W-1:0]                 build_value;
  logic        [ APB_DATA_W-1:0]                 global_rdata_r;
  logic        [      IRQ_W-1:0]                 irq_status_r;
  logic        [      IRQ_W-1:0]                 irq_enable_r;
  logic        [      IRQ_W-1:0]                 irq_status_nxt;
  logic        [      IRQ_W-1:0]                 irq_enable_nxt;
  logic        [      IRQ_W-1:0]                 irq_set;
  logic        [      IRQ_W-1:0]                 irq_clear;
  logic                                          loop_pending_r;
  logic                                          apply_loop;
  logic        [           31:0]                 timestamp_hi_r;
  logic                                          thermal_r;

  // Event log
  logic                                          log_irq;
  logic                                          log_drop_irq;
  logic                                          no_snapshot_irq;
  log_event_t                                    share_event;

  // ------------------------------------------------------------------
  // APB timing

  assign addr_region = i_paddr[15:12];
  assign addr_offset = {i_paddr[11:2], 2'b00};

  // Complete writes in the first access cycle and reads once their region has
  // the data, one cycle later unless a snapshot read waits for the RAM. An
  // access phase whose setup fell inside reset is answered a cycle late, once
  // the region blocks have registered the address.
  assign access_first = i_psel && i_penable && !pready_r && addr_seen_r && !read_wait_r;
  assign read_capture = access_first && !i_pwrite;
  assign read_done = (read_capture || read_wait_r) && !read_stall;
  assign pready_nxt = (i_psel && !i_penable && i_pwrite) || (access_first && i_pwrite) || read_done;

  // Judge a write from the bus in its setup cycle and a read in its first access cycle
  assign write_error = !region_legal[addr_region] || i_pstrb != '1;
  assign read_error = !region_mapped[addr_region];
  assign pslverr_nxt = pready_nxt && (i_pwrite ? write_error : (read_capture && read_error));
  assign wr_fire = i_psel && i_penable && i_pwrite && pready_r && !pslverr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_seen_r   <= 1'b0;
      pready_r      <= 1'b0;
      pslverr_r     <= 1'b0;
      read_wait_r   <= 1'b0;
      read_region_r <= '0;
      read_ok_r     <= 1'b0;
    end else begin
      addr_seen_r <= i_psel;
      pready_r    <= pready_nxt;
      pslverr_r   <= pslverr_nxt;
      read_wait_r <= (read_capture || read_wait_r) && read_stall;
      read_ok_r   <= read_done && !pslverr_nxt;
      if (read_capture) begin
        read_region_r <= addr_region;
      end
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = read_ok_r ? region_rdata[read_region_r] : '0;

  // Strobe the region blocks
  always_comb begin
    for (int region = 0; region < NUM_REGIONS; region++) begin
      region_sel[region]   = i_psel && 32'(addr_region) == region;
      region_write[region] = wr_fire && 32'(addr_region) == region;
      region_read[region]  = read_capture && 32'(addr_region) == region;
    end
  end

  // ------------------------------------------------------------------
  // Global region

  // Decode the bus offset
  always_comb begin
    unique case (addr_offset)
      REG_ID:           global_sel = GLOBAL_ID;
      REG_BUILD:        global_sel = GLOBAL_BUILD;
      REG_IRQ_STATUS:   global_sel = GLOBAL_IRQ_STATUS;
      REG_IRQ_ENABLE:   global_sel = GLOBAL_IRQ_ENABLE;
      REG_COMMIT:       global_sel = GLOBAL_COMMIT;
      REG_TIMESTAMP_LO: global_sel = GLOBAL_TIMESTAMP_LO;
      REG_TIMESTAMP_HI: global_sel = GLOBAL_TIMESTAMP_HI;
      REG_THERMAL:      global_sel = GLOBAL_THERMAL;
      default:          global_sel = GLOBAL_NONE;
    endcase
  end

  // Refuse a spectrum commit while one is pending
  assign global_legal = (global_sel inside {GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ENABLE}) ||
                        (global_sel == GLOBAL_COMMIT && !(i_pwdata[0] && i_spec_pending));

  assign region_mapped[REGION_GLOBAL] = (global_sel != GLOBAL_NONE);
  assign region_legal[REGION_GLOBAL] = global_legal;
  assign region_rdata[REGION_GLOBAL] = global_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_sel_r <= GLOBAL_NONE;
    end else begin
      global_sel_r <= region_sel[REGION_GLOBAL] ? global_sel : GLOBAL_NONE;
    end
  end

  // Release and build sizes
  assign build_value = {RELEASE_MAJOR, RELEASE_MINOR, 8'(NUM_BINS), 8'(NUM_SITES), 8'(NUM_CORES)};

  // Select the read value
  always_comb begin
    global_value = '0;
    unique case (global_sel_r)
      GLOBAL_ID:           global_value = ID_VALUE;
      GLOBAL_BUILD:        global_value = build_value;
      GLOBAL_IRQ_STATUS:   global_value[IRQ_W-1:0] = irq_status_r;
      GLOBAL_IRQ_ENABLE:   global_value[IRQ_W-1:0] = irq_enable_r;
      GLOBAL_COMMIT:       global_value[1:0] = {loop_pending_r, i_spec_pending};
      GLOBAL_TIMESTAMP_LO: global_value = i_timestamp[31:0];
      GLOBAL_TIMESTAMP_HI: global_value = timestamp_hi_r;
      GLOBAL_THERMAL:      global_value[0] = thermal_r;
      default:             ;
    endcase
  end

  // Merge hardware sets with software clears, set wins
  assign irq_set[IRQ_SENSE_FAULT] = |i_fault_enter;
  assign irq_set[IRQ_DVFS_FAULT] = |i_dvfs_fault_set;
  assign irq_set[IRQ_DROOP_ESCALATE] = |i_escalate;
  assign irq_set[IRQ_PERIOD] = i_alloc_done;
  assign irq_set[IRQ_RESONANCE] = |i_res_set;
  assign irq_set[IRQ_SWEEP_DONE] = i_sweep_done;
  assign irq_set[IRQ_THERMAL] = i_therm_event;
  assign irq_set[IRQ_LIMIT] = i_limit_event;
  assign irq_set[IRQ_LOG] = log_irq;
  assign irq_set[IRQ_LOG_DROP] = log_drop_irq;
  assign irq_set[IRQ_NO_SNAPSHOT] = no_snapshot_irq;
  assign irq_set[IRQ_LDO_FAULT] = i_ldo_fault_set;
  assign irq_set[IRQ_PHASE_LOST] = i_phase_lost;
  assign irq_set[IRQ_SHARE_CONTACT] = i_share_contact_lost;
  assign irq_set[IRQ_SHARE_FLOOR] = i_share_floor_mismatch;

  assign irq_clear = (region_write[REGION_GLOBAL] && global_sel_r == GLOBAL_IRQ_STATUS) ?
      i_pwdata[IRQ_W-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign irq_enable_nxt = (region_write[REGION_GLOBAL] && global_sel_r == GLOBAL_IRQ_ENABLE) ?
      i_pwdata[IRQ_W-1:0] : irq_enable_r;

  // Apply a pending loop commit at the strobe edge; a commit written at that edge waits a period
  assign apply_loop = i_period_strobe && loop_pending_r;
  assign o_spec_commit = region_write[REGION_GLOBAL] && global_sel_r == GLOBAL_COMMIT &&
      i_pwdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_rdata_r <= '0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      loop_pending_r <= 1'b0;
      timestamp_hi_r <= '0;
      thermal_r      <= 1'b0;
    end else begin
      thermal_r    <= i_therm_trip;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;

      if (region_read[REGION_GLOBAL]) begin
        global_rdata_r <= global_value;
      end

      if (region_write[REGION_GLOBAL] && global_sel_r == GLOBAL_COMMIT && i_pwdata[1]) begin
        loop_pending_r <= 1'b1;
      end else if (i_period_strobe) begin
        loop_pending_r <= 1'b0;
      end

      if (region_read[REGION_GLOBAL] && global_sel_r == GLOBAL_TIMESTAMP_LO) begin
        timestamp_hi_r <= i_timestamp[63:32];
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ------------------------------------------------------------------
  // Region blocks

  wk_regs_sense #(
      .NUM_SITES(NUM_SITES)
  ) u_sense (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sel        (region_sel[REGION_SENSE]),
      .i_offset     (addr_offset),
      .i_wdata      (i_pwdata),
      .i_write      (region_write[REGION_SENSE]),
      .i_read       (region_read[REGION_SENSE]),
      .o_mapped     (region_mapped[REGION_SENSE]),
      .o_write_legal(region_legal[REGION_SENSE]),
      .o_rdata      (region_rdata[REGION_SENSE]),
      .o_site_cfg   (o_site_cfg),
      .o_fault_cfg  (o_fault_cfg),
      .i_site_level (i_site_level),
      .i_cal_sample (i_cal_sample),
      .i_site_fault (i_site_fault),
      .i_miss_set   (i_miss_set),
      .i_stuck_set  (i_stuck_set)
  );

  wk_regs_droop #(
      .NUM_SITES(NUM_SITES)
  ) u_droop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sel         (region_sel[REGION_DROOP]),
      .i_offset      (addr_offset),
      .i_wdata       (i_pwdata),
      .i_write       (region_write[REGION_DROOP]),
      .i_read        (region_read[REGION_DROOP]),
      .o_mapped      (region_mapped[REGION_DROOP]),
      .o_write_legal (region_legal[REGION_DROOP]),
      .o_rdata       (region_rdata[REGION_DROOP]),
      .o_site_mask   (o_site_mask),
      .o_droop_cfg   (o_droop_cfg),
      .i_domain_level(i_domain_level),
      .i_escalate    (i_escalate)
  );

  wk_regs_alloc #(
      .NUM_CORES(NUM_CORES)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sel          (region_sel[REGION_ALLOC]),
      .i_offset       (addr_offset),
      .i_wdata        (i_pwdata),
      .i_write        (region_write[REGION_ALLOC]),
      .i_read         (region_read[REGION_ALLOC]),
      .o_mapped       (region_mapped[REGION_ALLOC]),
      .o_write_legal  (region_legal[REGION_ALLOC]),
      .o_rdata        (region_rdata[REGION_ALLOC]),
      .i_apply_loop   (apply_loop),
      .o_budget_ceil  (o_budget_ceil),
      .o_boost_quantum(o_boost_quantum),
      .o_core_min     (o_core_min),
      .o_core_weight  (o_core_weight),
      .i_core_grant   (i_core_grant),
      .i_domain_target(i_domain_target),
      .i_domain_req   (i_domain_req),
      .i_grant_sum    (i_grant_sum),
      .i_alloc_budget (i_alloc_budget),
      .i_scaled       (i_scaled),
      .i_alloc_cycles (i_alloc_cycles)
  );

  wk_regs_dvfs u_dvfs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sel          (region_sel[REGION_DVFS]),
      .i_offset       (addr_offset),
      .i_wdata        (i_pwdata),
      .i_write        (region_write[REGION_DVFS]),
      .i_read         (region_read[REGION_DVFS]),
      .o_mapped       (region_mapped[REGION_DVFS]),
      .o_write_legal  (region_legal[REGION_DVFS]),
      .o_rdata        (region_rdata[REGION_DVFS]),
      .i_period_strobe(i_period_strobe),
      .o_dvfs_cfg     (o_dvfs_cfg),
      .o_vf           (o_vf),
      .o_vf_pending   (o_vf_pending),
      .o_fault_clear  (o_fault_clear),
      .o_stray_clear  (o_stray_clear),
      .i_dvfs_status  (i_dvfs_status),
      .i_dvfs_active  (i_dvfs_active),
      .i_stray_count  (i_stray_count)
  );

  wk_regs_log #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_log (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_sel              (region_sel[REGION_LOG]),
      .i_offset           (addr_offset),
      .i_wdata            (i_pwdata),
      .i_write            (region_write[REGION_LOG]),
      .i_read             (region_read[REGION_LOG]),
      .o_mapped           (region_mapped[REGION_LOG]),
      .o_write_legal      (region_legal[REGION_LOG]),
      .o_rdata            (region_rdata[REGION_LOG]),
      .o_read_wait        (read_stall),
      .i_time             (i_timestamp[31:0]),
      .i_fault_enter      (i_fault_enter),
      .i_miss_set         (i_miss_set),
      .i_stuck_set        (i_stuck_set),
      .i_escalate         (i_escalate),
      .i_res_set          (i_res_set),
      .i_res_clear        (i_res_clear),
      .i_sweep_done       (i_sweep_done),
      .i_sweep_site       (i_sweep_site),
      .i_sweep_peak_power (i_sweep_peak_power),
      .i_dvfs_fault_set   (i_dvfs_fault_set),
      .i_dvfs_status      (i_dvfs_status),
      .i_stray_event      (i_stray_event),
      .i_limit_event      (i_limit_event),
      .i_limit_data       (EVENT_DATA_W'(i_binding)),
      .i_therm_event      (i_therm_event),
      .i_therm_data       (EVENT_DATA_W'({i_trip, i_domain_hot})),
      .i_ldo_event_valid  (i_ldo_event_valid),
      .i_ldo_event_core   (i_ldo_event_core),
      .o_ldo_event_ready  (o_ldo_event_ready),
      .i_phase_event_valid(i_phase_event_valid),
      .i_phase_event      (i_phase_event),
      .o_phase_event_ready(o_phase_event_ready),
      .i_share_event_valid(i_share_event_valid),
      .i_share_event      (share_event),
      .o_share_event_ready(o_share_event_ready),
      .i_avg              (i_avg),
      .o_irq_log          (log_irq),
      .o_irq_drop         (log_drop_irq),
      .o_irq_no_snapshot  (no_snapshot_irq)
  );

  wk_regs_spectrum #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_spectrum (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sel          (region_sel[REGION_SPECTRUM]),
      .i_offset       (addr_offset),
      .i_wdata        (i_pwdata),
      .i_write        (region_write[REGION_SPECTRUM]),
      .i_read         (region_read[REGION_SPECTRUM]),
      .o_mapped       (region_mapped[REGION_SPECTRUM]),
      .o_write_legal  (region_legal[REGION_SPECTRUM]),
      .o_rdata        (region_rdata[REGION_SPECTRUM]),
      .i_pending      (i_spec_pending),
      .i_tag          (i_spec_tag),
      .i_cfg_active   (i_spec_cfg_active),
      .i_block_count  (i_block_count),
      .i_res_valid    (i_res_valid),
      .i_res_bin      (i_res_bin),
      .i_res          (i_res),
      .i_wide_valid   (i_wide_valid),
      .i_wide_power   (i_wide_power),
      .i_wide_ok      (i_wide_ok),
      .i_wide_tag     (i_wide_tag),
      .o_cfg_shadow   (o_spec_cfg_shadow),
      .o_word_shadow  (o_word_shadow),
      .o_enable_shadow(o_enable_shadow)
  );

  wk_regs_detect #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_detect (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sel             (region_sel[REGION_RESDET]),
      .i_offset          (addr_offset),
      .i_wdata           (i_pwdata),
      .i_write           (region_write[REGION_RESDET]),
      .i_read            (region_read[REGION_RESDET]),
      .o_mapped          (region_mapped[REGION_RESDET]),
      .o_write_legal     (region_legal[REGION_RESDET]),
      .o_rdata           (region_rdata[REGION_RESDET]),
      .o_cfg             (o_resdet_cfg),
      .o_sweep_cfg       (o_sweep_cfg),
      .o_sweep_start     (o_sweep_start),
      .i_site_flag       (i_site_flag),
      .i_bin_flag        (i_bin_flag),
      .i_avg             (i_avg),
      .i_sweep_done      (i_sweep_done),
      .i_sweep_peak_word (i_sweep_peak_word),
      .i_sweep_peak_power(i_sweep_peak_power)
  );

  wk_regs_damp u_damp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sel        (region_sel[REGION_DAMP]),
      .i_offset     (addr_offset),
      .i_wdata      (i_pwdata),
      .i_write      (region_write[REGION_DAMP]),
      .i_read       (region_read[REGION_DAMP]),
      .o_mapped     (region_mapped[REGION_DAMP]),
      .o_write_legal(region_legal[REGION_DAMP]),
      .o_rdata      (region_rdata[REGION_DAMP]),
      .o_cfg        (o_damp_cfg),
      .i_tight      (i_damp_tight)
  );

  wk_regs_telem u_telem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sel           (region_sel[REGION_TELEM]),
      .i_offset        (addr_offset),
      .i_wdata         (i_pwdata),
      .i_write         (region_write[REGION_TELEM]),
      .i_read          (region_read[REGION_TELEM]),
      .o_mapped        (region_mapped[REGION_TELEM]),
      .o_write_legal   (region_legal[REGION_TELEM]),
      .o_rdata         (region_rdata[REGION_TELEM]),
      .i_apply_loop    (apply_loop),
      .o_cfg           (o_telem_cfg),
      .i_package_energy(i_package_energy),
      .i_period_energy (i_period_energy),
      .i_period_current(i_period_current),
      .i_power_short   (i_power_short),
      .i_power_long    (i_power_long),
      .i_current_avg   (i_current_avg),
      .i_domain_energy (i_domain_energy),
      .i_periods       (i_periods),
      .i_domain_hot    (i_domain_hot),
      .i_trip          (i_trip)
  );

  wk_regs_cap u_cap (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sel           (region_sel[REGION_CAP]),
      .i_offset        (addr_offset),
      .i_wdata         (i_pwdata),
      .i_write         (region_write[REGION_CAP]),
      .i_read          (region_read[REGION_CAP]),
      .o_mapped        (region_mapped[REGION_CAP]),
      .o_write_legal   (region_legal[REGION_CAP]),
      .o_rdata         (region_rdata[REGION_CAP]),
      .i_apply_loop    (apply_loop),
      .o_cfg           (o_cap_cfg),
      .i_budget        (i_budget),
      .i_budget_binding(i_budget_binding),
      .i_outputs       (i_outputs),
      .i_integral      (i_integral)
  );

  wk_regs_ldo #(
      .NUM_CORES(NUM_CORES)
  ) u_ldo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sel         (region_sel[REGION_LDO]),
      .i_offset      (addr_offset),
      .i_wdata       (i_pwdata),
      .i_write       (region_write[REGION_LDO]),
      .i_read        (region_read[REGION_LDO]),
      .o_mapped      (region_mapped[REGION_LDO]),
      .o_write_legal (region_legal[REGION_LDO]),
      .o_rdata       (region_rdata[REGION_LDO]),
      .o_ldo_cfg     (o_ldo_cfg),
      .o_ldo_core_cfg(o_ldo_core_cfg),
      .o_fault_clear (o_ldo_fault_clear),
      .i_ldo_status  (i_ldo_status),
      .i_held_vid    (i_ldo_held_vid)
  );

  wk_regs_phase #(
      .NUM_SITES(NUM_SITES)
  ) u_phase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sel        (region_sel[REGION_PHASE]),
      .i_offset     (addr_offset),
      .i_wdata      (i_pwdata),
      .i_write      (region_write[REGION_PHASE]),
      .i_read       (region_read[REGION_PHASE]),
      .o_mapped     (region_mapped[REGION_PHASE]),
      .o_write_legal(region_legal[REGION_PHASE]),
      .o_rdata      (region_rdata[REGION_PHASE]),
      .o_cfg        (o_phase_cfg),
      .o_site_enable(o_phase_site_enable),
      .i_status     (i_phase_status)
  );

  wk_regs_share #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .FLOOR_RESET(SHARE_FLOOR_RESET)
  ) u_share (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sel          (region_sel[REGION_SHARE]),
      .i_offset       (addr_offset),
      .i_wdata        (i_pwdata),
      .i_write        (region_write[REGION_SHARE]),
      .i_read         (region_read[REGION_SHARE]),
      .o_mapped       (region_mapped[REGION_SHARE]),
      .o_write_legal  (region_legal[REGION_SHARE]),
      .o_rdata        (region_rdata[REGION_SHARE]),
      .i_socket_id    (i_socket_id),
      .i_socket_count (i_socket_count),
      .i_share_strap  (i_share_strap),
      .o_enable       (o_share_enable),
      .o_enable_reset (o_share_enable_reset),
      .o_start        (o_share_start),
      .o_cfg          (o_share_cfg),
      .i_share        (i_share),
      .i_hold         (i_share_hold),
      .i_demand       (i_share_demand),
      .i_member_status(i_share_member_status),
      .i_coord_status (i_share_coord_status),
      .i_counters     (i_share_counters),
      .i_table        (i_share_table)
  );

  // Offer a sharing event to the log with its socket and kind
  always_comb begin
    share_event       = '0;
    share_event.kind  = EVENT_SHARE;
    share_event.index = EVENT_INDEX_W'(i_share_event_index);
    share_event.data  = EVENT_DATA_W'(i_share_event_kind);
  end

  // Reserve regions 0xE and 0xF
  for (genvar region = 32'(REGION_SHARE) + 1; region < NUM_REGIONS; region++) begin : g_reserved
    assign region_mapped[region] = 1'b0;
    assign region_legal[region]  = 1'b0;
    assign region_rdata[region]  = '0;
  end

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // Address and direction hold through the transfer
  property p_apb_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable && $past(
        i_psel
    ) && $past(
        i_rst_n
    )) |-> ($stable(
        i_paddr
    ) && $stable(
        i_pwrite
    ) && $stable(
        i_pwdata
    ) && $stable(
        i_pstrb
    ));
  endproperty
  a_apb_stable :
  assert property (p_apb_stable);

  // Ready only in an access phase
  property p_ready_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |-> (i_psel && i_penable);
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access);

  // Writes complete without a wait state
  property p_write_no_wait;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable && i_pwrite) |=> o_pready;
  endproperty
  a_write_no_wait :
  assert property (p_write_no_wait);

  // Reads outside the event log take exactly one wait state
  property p_read_one_wait;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable && !i_pwrite && i_paddr[15:12] != REGION_LOG) |=>
        !o_pready ##1 o_pready;
  endproperty
  a_read_one_wait :
  assert property (p_read_one_wait);

  property p_ready_single;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready;
  endproperty
  a_ready_single :
  assert property (p_ready_single);

  property p_error_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready;
  endproperty
  a_error_with_ready :
  assert property (p_error_with_ready);

  property p_rdata_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!o_pready || o_pslverr || i_pwrite) |-> (o_prdata == '0);
  endproperty
  a_rdata_zero :
  assert property (p_rdata_zero);

  // One strobe per transfer reaches the region blocks
  property p_one_region_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        region_write | region_read
    );
  endproperty
  a_one_region_strobe :
  assert property (p_one_region_strobe);

  // Loop group applies only at the strobe edge
  property p_loop_apply_at_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) apply_loop |-> i_period_strobe;
  endproperty
  a_loop_apply_at_strobe :
  assert property (p_loop_apply_at_strobe);

  // Interrupt rises only on a status set or an enable write
  property p_irq_rise_cause;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_irq
    ) |-> $past(
        (irq_set != '0) || (irq_enable_nxt != irq_enable_r)
    );
  endproperty
  a_irq_rise_cause :
  assert property (p_irq_rise_cause);

  // A completed write of 1 to an LDO fault bit clears exactly that core in that cycle
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_ldo_fault_clear
    localparam logic [11:0] FAULT_OFFSET = (core < APB_DATA_W) ? REG_LDO_FAULT : REG_LDO_FAULT_HI;

    property p_ldo_fault_clear;
      @(posedge i_clk) disable iff (!i_rst_n) o_ldo_fault_clear[core] == (wr_fire &&
          i_paddr[15:2] == {REGION_LDO, FAULT_OFFSET[11:2]} && i_pwdata[core%APB_DATA_W]);
    endproperty
    a_ldo_fault_clear :
    assert property (p_ldo_fault_clear);
  end

  // An LDO fault edge sets its status bit at that edge
  property p_ldo_fault_irq;
    @(posedge i_clk) disable iff (!i_rst_n) i_ldo_fault_set |=> irq_status_r[IRQ_LDO_FAULT];
  endproperty
  a_ldo_fault_irq :
  assert property (p_ldo_fault_irq);

  // A lock loss sets its status bit at that edge
  property p_phase_lost_irq;
    @(posedge i_clk) disable iff (!i_rst_n) i_phase_lost |=> irq_status_r[IRQ_PHASE_LOST];
  endproperty
  a_phase_lost_irq :
  assert property (p_phase_lost_irq);

  // A loop setting write while the trackers are enabled completes with an error
  property p_phase_locked_error;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable && i_pwrite && i_paddr[15:12] == REGION_PHASE &&
       i_paddr[11:2] inside {REG_PHASE_LOOP[11:2], REG_PHASE_RANGE[11:2], REG_PHASE_AMP[11:2],
                             REG_PHASE_SETTLE[11:2], REG_PHASE_LOCK[11:2]} &&
       o_phase_cfg.enable) |=> (o_pready && o_pslverr);
  endproperty
  a_phase_locked_error :
  assert property (p_phase_locked_error);

  // A sharing interrupt pulse sets its status bit at that edge
  property p_share_contact_irq;
    @(posedge i_clk) disable iff (!i_rst_n) i_share_contact_lost |=> irq_status_r[IRQ_SHARE_CONTACT];
  endproperty
  a_share_contact_irq :
  assert property (p_share_contact_irq);

  property p_share_floor_irq;
    @(posedge i_clk) disable iff (!i_rst_n) i_share_floor_mismatch |=> irq_status_r[IRQ_SHARE_FLOOR];
  endproperty
  a_share_floor_irq :
  assert property (p_share_floor_irq);

  // A locked sharing setting write while sharing is enabled completes with an error
  property p_share_locked_error;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable && i_pwrite && i_paddr[15:12] == REGION_SHARE &&
       i_paddr[11:2] inside {REG_SHARE_FLOOR[11:2], REG_SHARE_EPOCH[11:2], REG_SHARE_TIMEOUT[11:2],
                             REG_SHARE_RETRY[11:2], REG_SHARE_LOSS[11:2]} &&
       o_share_enable) |=> (o_pready && o_pslverr);
  endproperty
  a_share_locked_error :
  assert property (p_share_locked_error);

  // Nothing completes in the first cycle out of reset
  property p_idle_after_reset;
    @(posedge i_clk) disable iff (!i_rst_n) !$past(
        i_rst_n
    ) |-> (!o_pready && !o_pslverr);
  endproperty
  a_idle_after_reset :
  assert property (p_idle_after_reset);

  // An access phase held over the release completes in its third cycle
  property p_access_over_release;
    @(posedge i_clk) disable iff (!i_rst_n) (!$past(
        i_rst_n
    ) && i_psel && i_penable) |=> !o_pready ##1 (!(i_psel && i_penable) || o_pready);
  endproperty
  a_access_over_release :
  assert property (p_access_over_release);
`endif

endmodule
