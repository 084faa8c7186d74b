// APB register file

module wk_regs
  import wk_pkg::*;
  import wk_regs_pkg::*;
#(
    parameter int NUM_CORES = 32,
    parameter int NUM_SITES = 8,
    parameter int NUM_BINS  = 8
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
    input  logic                [  COUNTER_W-1:0] i_stray_count
);

  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);
  localparam logic [CAL_GAIN_W-1:0] GAIN_RESET = CAL_GAIN_W'(16'h1000);

  // APB protocol state
  logic                               pready_r;
  logic                               pslverr_r;
  logic             [ APB_DATA_W-1:0] prdata_r;
  logic                               pready_nxt;
  logic                               access_error;
  logic                               write_error;
  logic                               read_error;
  logic                               wr_fire;
  logic                               rd_capture;

  // Address decode
  reg_sel_e                           sel;
  logic             [    INDEX_W-1:0] sel_index;
  reg_sel_e                           sel_r;
  logic             [    INDEX_W-1:0] index_r;
  logic                               addr_seen_r;
  logic                               sel_writable;
  logic             [ APB_DATA_W-1:0] rd_value;

  // Global registers
  logic             [      IRQ_W-1:0] irq_status_r;
  logic             [      IRQ_W-1:0] irq_enable_r;
  logic             [      IRQ_W-1:0] irq_status_nxt;
  logic             [      IRQ_W-1:0] irq_enable_nxt;
  logic             [      IRQ_W-1:0] irq_set;
  logic             [      IRQ_W-1:0] irq_clear;
  logic                               loop_pending_r;
  logic                               vf_pending_r;
  logic             [           31:0] timestamp_hi_r;
  logic                               thermal_r;

  // Sense and droop settings
  sense_site_cfg_t  [  NUM_SITES-1:0] site_cfg_r;
  sense_fault_cfg_t                   fault_cfg_r;
  logic             [  NUM_SITES-1:0] miss_status_r;
  logic             [  NUM_SITES-1:0] stuck_status_r;
  domain_mask_t     [  NUM_SITES-1:0] site_mask_r;
  droop_cfg_t                         droop_cfg_r;
  logic             [NUM_DOMAINS-1:0] esc_status_r;
  logic             [  NUM_SITES-1:0] miss_clear;
  logic             [  NUM_SITES-1:0] stuck_clear;
  logic             [NUM_DOMAINS-1:0] esc_clear;

  // Loop group, shadow and active
  budget_t                            budget_ceil_shadow_r;
  budget_t                            budget_ceil_r;
  power_t                             quantum_shadow_r;
  power_t                             quantum_r;
  power_t           [  NUM_CORES-1:0] core_min_shadow_r;
  power_t           [  NUM_CORES-1:0] core_min_r;
  weight_t          [  NUM_CORES-1:0] core_weight_shadow_r;
  weight_t          [  NUM_CORES-1:0] core_weight_r;
  logic                               apply_loop;

  // DVFS settings and VF table, shadow and active
  dvfs_cfg_t                          dvfs_cfg_r;
  vf_entry_t        [ NUM_LEVELS-1:0] vf_shadow_r;
  vf_entry_t        [ NUM_LEVELS-1:0] vf_r;
  logic                               vf_legal;
  logic                               apply_vf;
  logic             [NUM_DOMAINS-1:0] dvfs_busy;

  // ------------------------------------------------------------------
  // Address decode
  wk_regs_decode #(
      .NUM_CORES(NUM_CORES),
      .NUM_SITES(NUM_SITES)
  ) u_decode (
      .i_word_addr(i_paddr[APB_ADDR_W-1:2]),
      .o_sel      (sel),
      .o_index    (sel_index),
      .o_writable (sel_writable)
  );

  // ------------------------------------------------------------------
  // Transfer errors

  // Check that the shadow VF table rises in VID and ratio
  always_comb begin
    vf_legal = 1'b1;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (vf_shadow_r[level].vid < vf_shadow_r[level-1].vid ||
          vf_shadow_r[level].ratio < vf_shadow_r[level-1].ratio) begin
        vf_legal = 1'b0;
      end
    end
  end

  // Judge a write in its setup cycle, from the address on the bus
  always_comb begin
    write_error = 1'b0;
    if (sel == SEL_NONE || !sel_writable || i_pstrb != '1) begin
      write_error = 1'b1;
    end else if ((sel == SEL_VF_LEVEL || sel == SEL_VF_POWER || sel == SEL_VF_COMMIT) &&
                 i_dvfs_active) begin
      write_error = 1'b1;
    end else if (sel == SEL_VF_COMMIT && i_pwdata[0] && !vf_legal) begin
      write_error = 1'b1;
    end
  end

  // Judge a read from the registered select
  assign read_error = (sel_r == SEL_NONE);
  assign access_error = i_pwrite ? write_error : read_error;

  // ------------------------------------------------------------------
  // APB timing

  // Complete writes in the first access cycle and reads in the second. The
  // select is registered from the stable address, so that the register
  // enables and the read mux start from flops. An access phase whose setup
  // fell inside reset is answered once the select has been registered.
  assign pready_nxt = (i_psel && !i_penable && i_pwrite) ||
                      (i_psel && i_penable && !pready_r && addr_seen_r);
  assign rd_capture = pready_nxt && !i_pwrite;
  assign wr_fire = i_psel && i_penable && i_pwrite && pready_r && !pslverr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r       <= SEL_NONE;
      index_r     <= '0;
      addr_seen_r <= 1'b0;
    end else begin
      sel_r       <= sel;
      index_r     <= sel_index;
      addr_seen_r <= i_psel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= pready_nxt;
      pslverr_r <= pready_nxt && access_error;
      prdata_r  <= (rd_capture && !read_error) ? rd_value : '0;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // ------------------------------------------------------------------
  // Read mux

  always_comb begin
    rd_value = '0;
    unique case (sel_r)
      SEL_ID: rd_value = ID_VALUE;
      SEL_BUILD: rd_value = {8'd0, 8'(NUM_BINS), 8'(NUM_SITES), 8'(NUM_CORES)};
      SEL_IRQ_STATUS: rd_value[IRQ_W-1:0] = irq_status_r;
      SEL_IRQ_ENABLE: rd_value[IRQ_W-1:0] = irq_enable_r;
      SEL_COMMIT: rd_value[1] = loop_pending_r;
      SEL_TIMESTAMP_LO: rd_value = i_timestamp[31:0];
      SEL_TIMESTAMP_HI: rd_value = timestamp_hi_r;
      SEL_THERMAL: rd_value[0] = thermal_r;

      SEL_SITE_CTRL, SEL_SITE_CAL, SEL_SITE_THRESH, SEL_SITE_HYST, SEL_SITE_STATUS: begin
        for (int site = 0; site < NUM_SITES; site++) begin
          if (32'(index_r) == site) begin
            unique case (sel_r)
              SEL_SITE_CTRL: begin
                rd_value[0]   = site_cfg_r[site].enable;
                rd_value[6:4] = site_cfg_r[site].home;
              end
              SEL_SITE_CAL: begin
                rd_value[CAL_OFFSET_W-1:0] = site_cfg_r[site].offset;
                rd_value[16+:CAL_GAIN_W]   = site_cfg_r[site].gain;
              end
              SEL_SITE_THRESH: begin
                rd_value[CAL_THRESH_W-1:0] = site_cfg_r[site].thresh1;
                rd_value[16+:CAL_THRESH_W] = site_cfg_r[site].thresh2;
              end
              SEL_SITE_HYST: begin
                rd_value[CAL_THRESH_W-1:0] = site_cfg_r[site].hyst1;
                rd_value[16+:CAL_THRESH_W] = site_cfg_r[site].hyst2;
              end
              default: begin
                rd_value[SITE_LEVEL_W-1:0] = i_site_level[site];
                rd_value[2]                = i_site_fault[site];
                rd_value[4+:CAL_W]         = i_cal_sample[site];
              end
            endcase
          end
        end
      end
      SEL_FAULT_MISS_LIMIT: rd_value[FAULT_CNT_W-1:0] = fault_cfg_r.miss_limit;
      SEL_FAULT_STUCK_LIMIT: rd_value[FAULT_CNT_W-1:0] = fault_cfg_r.stuck_limit;
      SEL_FAULT_GOOD_LIMIT: rd_value[FAULT_CNT_W-1:0] = fault_cfg_r.good_limit;
      SEL_FAULT_MISS_STATUS: rd_value[NUM_SITES-1:0] = miss_status_r;
      SEL_FAULT_STUCK_STATUS: rd_value[NUM_SITES-1:0] = stuck_status_r;
      SEL_FAULT_LIVE: rd_value[NUM_SITES-1:0] = i_site_fault;

      SEL_SITE_MASK: begin
        for (int site = 0; site < NUM_SITES; site++) begin
          if (32'(index_r) == site) begin
            rd_value[NUM_DOMAINS-1:0] = site_mask_r[site];
          end
        end
      end
      SEL_DROOP_ESC_TIME: rd_value[DROOP_TIME_W-1:0] = droop_cfg_r.esc_time;
      SEL_DROOP_HOLD_TIME: rd_value[DROOP_TIME_W-1:0] = droop_cfg_r.hold_time;
      SEL_DROOP_LEVEL: rd_value[NUM_DOMAINS*THROTTLE_W-1:0] = i_domain_level;
      SEL_DROOP_ESC_STATUS: rd_value[NUM_DOMAINS-1:0] = esc_status_r;

      SEL_BUDGET_CEIL:   rd_value[BUDGET_W-1:0] = budget_ceil_shadow_r;
      SEL_BOOST_QUANTUM: rd_value[POWER_W-1:0] = quantum_shadow_r;
      SEL_ALLOC_STATUS: begin
        rd_value[0]                  = i_scaled;
        rd_value[16+:ALLOC_CYCLES_W] = i_alloc_cycles;
      end
      SEL_GRANT_SUM:     rd_value[BUDGET_W-1:0] = i_grant_sum;
      SEL_BUDGET:        rd_value[BUDGET_W-1:0] = i_alloc_budget;
      SEL_CORE_MIN, SEL_CORE_WEIGHT, SEL_CORE_GRANT: begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (32'(index_r) == core) begin
            unique case (sel_r)
              SEL_CORE_MIN:    rd_value[POWER_W-1:0] = core_min_shadow_r[core];
              SEL_CORE_WEIGHT: rd_value[WEIGHT_W-1:0] = core_weight_shadow_r[core];
              default:         rd_value[POWER_W-1:0] = i_core_grant[core];
            endcase
          end
        end
      end
      SEL_DOMAIN_TARGET: begin
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          if (32'(index_r) == domain) begin
            rd_value[LEVEL_W-1:0] = i_domain_target[domain];
            rd_value[4+:LEVEL_W]  = i_domain_req[domain];
          end
        end
      end

      SEL_DVFS_CTRL:             rd_value[0] = dvfs_cfg_r.enable;
      SEL_DVFS_STATUS: begin
        rd_value[NUM_DOMAINS-1:0] = dvfs_busy;
        rd_value[8] = i_dvfs_active;
        rd_value[9] = vf_pending_r;
      end
      SEL_DVFS_FAULT: begin
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          rd_value[domain] = i_dvfs_status[domain].fault;
        end
      end
      SEL_DVFS_STRAY:            rd_value[COUNTER_W-1:0] = i_stray_count;
      SEL_DVFS_ACCEPT_TIMEOUT:   rd_value[DVFS_TIMEOUT_W-1:0] = dvfs_cfg_r.accept_timeout;
      SEL_DVFS_RESPONSE_TIMEOUT: rd_value[DVFS_TIMEOUT_W-1:0] = dvfs_cfg_r.response_timeout;
      SEL_DVFS_BOOT_VID:         rd_value[VID_W-1:0] = dvfs_cfg_r.boot_vid;
      SEL_VF_COMMIT:             rd_value[0] = vf_pending_r;
      SEL_DOMAIN_STATE: begin
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          if (32'(index_r) == domain) begin
            rd_value[VID_W-1:0]        = i_dvfs_status[domain].vid;
            rd_value[8+:RATIO_W]       = i_dvfs_status[domain].ratio;
            rd_value[16]               = i_dvfs_status[domain].v_known;
            rd_value[17]               = i_dvfs_status[domain].f_known;
            rd_value[18]               = i_dvfs_status[domain].fault;
            rd_value[19+:DVFS_CAUSE_W] = i_dvfs_status[domain].cause;
            rd_value[22]               = i_dvfs_status[domain].busy;
            rd_value[24+:LEVEL_W]      = i_dvfs_status[domain].target;
          end
        end
      end
      SEL_VF_LEVEL, SEL_VF_POWER: begin
        for (int level = 0; level < NUM_LEVELS; level++) begin
          if (32'(index_r) == level) begin
            if (sel_r == SEL_VF_LEVEL) begin
              rd_value[VID_W-1:0]  = vf_shadow_r[level].vid;
              rd_value[8+:RATIO_W] = vf_shadow_r[level].ratio;
            end else begin
              rd_value[POWER_W-1:0]        = vf_shadow_r[level].power;
              rd_value[16+:ENERGY_SCALE_W] = vf_shadow_r[level].energy_scale;
            end
          end
        end
      end
      default:                   rd_value = '0;
    endcase
  end

  // ------------------------------------------------------------------
  // Global registers

  // Merge hardware sets with software clears, set wins
  assign irq_set[IRQ_SENSE_FAULT] = |i_fault_enter;
  assign irq_set[IRQ_DVFS_FAULT] = |i_dvfs_fault_set;
  assign irq_set[IRQ_DROOP_ESCALATE] = |i_escalate;
  assign irq_set[IRQ_PERIOD] = i_alloc_done;
  assign irq_clear = (wr_fire && sel_r == SEL_IRQ_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign irq_enable_nxt = (wr_fire && sel_r == SEL_IRQ_ENABLE) ? i_pwdata[IRQ_W-1:0] : irq_enable_r;

  // Apply a pending commit at the strobe edge; a commit written at that edge waits a period
  assign apply_loop = i_period_strobe && loop_pending_r;
  assign apply_vf = i_period_strobe && vf_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      loop_pending_r <= 1'b0;
      vf_pending_r   <= 1'b0;
      timestamp_hi_r <= '0;
      thermal_r      <= 1'b0;
    end else begin
      thermal_r    <= i_therm_trip;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;

      if (wr_fire && sel_r == SEL_COMMIT && i_pwdata[1]) begin
        loop_pending_r <= 1'b1;
      end else if (i_period_strobe) begin
        loop_pending_r <= 1'b0;
      end

      if (wr_fire && sel_r == SEL_VF_COMMIT && i_pwdata[0]) begin
        vf_pending_r <= 1'b1;
      end else if (i_period_strobe) begin
        vf_pending_r <= 1'b0;
      end

      if (rd_capture && sel_r == SEL_TIMESTAMP_LO) begin
        timestamp_hi_r <= i_timestamp[63:32];
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ------------------------------------------------------------------
  // Sense and droop settings

  // Take W1C masks from the completing write
  assign miss_clear = (wr_fire && sel_r == SEL_FAULT_MISS_STATUS) ? i_pwdata[NUM_SITES-1:0] : '0;
  assign stuck_clear = (wr_fire && sel_r == SEL_FAULT_STUCK_STATUS) ? i_pwdata[NUM_SITES-1:0] : '0;
  assign esc_clear = (wr_fire && sel_r == SEL_DROOP_ESC_STATUS) ? i_pwdata[NUM_DOMAINS-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int site = 0; site < NUM_SITES; site++) begin
        site_cfg_r[site]      <= '0;
        site_cfg_r[site].gain <= GAIN_RESET;
        site_mask_r[site]     <= '0;
      end
      fault_cfg_r    <= '0;
      droop_cfg_r    <= '0;
      miss_status_r  <= '0;
      stuck_status_r <= '0;
      esc_status_r   <= '0;
    end else begin
      for (int site = 0; site < NUM_SITES; site++) begin
        if (wr_fire && 32'(index_r) == site) begin
          unique case (sel_r)
            SEL_SITE_CTRL: begin
              site_cfg_r[site].enable <= i_pwdata[0];
              site_cfg_r[site].home   <= i_pwdata[6:4];
            end
            SEL_SITE_CAL: begin
              site_cfg_r[site].offset <= i_pwdata[CAL_OFFSET_W-1:0];
              site_cfg_r[site].gain   <= i_pwdata[16+:CAL_GAIN_W];
            end
            SEL_SITE_THRESH: begin
              site_cfg_r[site].thresh1 <= i_pwdata[CAL_THRESH_W-1:0];
              site_cfg_r[site].thresh2 <= i_pwdata[16+:CAL_THRESH_W];
            end
            SEL_SITE_HYST: begin
              site_cfg_r[site].hyst1 <= i_pwdata[CAL_THRESH_W-1:0];
              site_cfg_r[site].hyst2 <= i_pwdata[16+:CAL_THRESH_W];
            end
            SEL_SITE_MASK: site_mask_r[site] <= i_pwdata[NUM_DOMAINS-1:0];
            default: ;
          endcase
        end
      end

      if (wr_fire) begin
        unique case (sel_r)
          SEL_FAULT_MISS_LIMIT:  fault_cfg_r.miss_limit <= i_pwdata[FAULT_CNT_W-1:0];
          SEL_FAULT_STUCK_LIMIT: fault_cfg_r.stuck_limit <= i_pwdata[FAULT_CNT_W-1:0];
          SEL_FAULT_GOOD_LIMIT:  fault_cfg_r.good_limit <= i_pwdata[FAULT_CNT_W-1:0];
          SEL_DROOP_ESC_TIME:    droop_cfg_r.esc_time <= i_pwdata[DROOP_TIME_W-1:0];
          SEL_DROOP_HOLD_TIME:   droop_cfg_r.hold_time <= i_pwdata[DROOP_TIME_W-1:0];
          default:               ;
        endcase
      end

      // Keep sticky statuses, set wins over clear
      miss_status_r  <= (miss_status_r & ~miss_clear) | i_miss_set;
      stuck_status_r <= (stuck_status_r & ~stuck_clear) | i_stuck_set;
      esc_status_r   <= (esc_status_r & ~esc_clear) | i_escalate;
    end
  end

  assign o_site_cfg  = site_cfg_r;
  assign o_fault_cfg = fault_cfg_r;
  assign o_site_mask = site_mask_r;
  assign o_droop_cfg = droop_cfg_r;

  // ------------------------------------------------------------------
  // Loop group

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_ceil_shadow_r <= '0;
      budget_ceil_r        <= '0;
      quantum_shadow_r     <= '0;
      quantum_r            <= '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        core_min_shadow_r[core]    <= '0;
        core_min_r[core]           <= '0;
        core_weight_shadow_r[core] <= WEIGHT_RESET;
        core_weight_r[core]        <= WEIGHT_RESET;
      end
    end else begin
      // Write the shadows
      if (wr_fire && sel_r == SEL_BUDGET_CEIL) begin
        budget_ceil_shadow_r <= i_pwdata[BUDGET_W-1:0];
      end
      if (wr_fire && sel_r == SEL_BOOST_QUANTUM) begin
        quantum_shadow_r <= i_pwdata[POWER_W-1:0];
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (wr_fire && sel_r == SEL_CORE_MIN && 32'(index_r) == core) begin
          core_min_shadow_r[core] <= i_pwdata[POWER_W-1:0];
        end
        if (wr_fire && sel_r == SEL_CORE_WEIGHT && 32'(index_r) == core) begin
          core_weight_shadow_r[core] <= i_pwdata[WEIGHT_W-1:0];
        end
      end

      // Copy the old shadows at the apply edge
      if (apply_loop) begin
        budget_ceil_r <= budget_ceil_shadow_r;
        quantum_r     <= quantum_shadow_r;
        core_min_r    <= core_min_shadow_r;
        core_weight_r <= core_weight_shadow_r;
      end
    end
  end

  assign o_budget_ceil   = budget_ceil_r;
  assign o_boost_quantum = quantum_r;
  assign o_core_min      = core_min_r;
  assign o_core_weight   = core_weight_r;

  // ------------------------------------------------------------------
  // DVFS settings and VF table

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvfs_cfg_r  <= '0;
      vf_shadow_r <= '0;
      vf_r        <= '0;
    end else begin
      if (wr_fire) begin
        unique case (sel_r)
          SEL_DVFS_CTRL:             dvfs_cfg_r.enable <= i_pwdata[0];
          SEL_DVFS_ACCEPT_TIMEOUT:   dvfs_cfg_r.accept_timeout <= i_pwdata[DVFS_TIMEOUT_W-1:0];
          SEL_DVFS_RESPONSE_TIMEOUT: dvfs_cfg_r.response_timeout <= i_pwdata[DVFS_TIMEOUT_W-1:0];
          SEL_DVFS_BOOT_VID:         dvfs_cfg_r.boot_vid <= i_pwdata[VID_W-1:0];
          default:                   ;
        endcase
      end

      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (wr_fire && 32'(index_r) == level && sel_r == SEL_VF_LEVEL) begin
          vf_shadow_r[level].vid   <= i_pwdata[VID_W-1:0];
          vf_shadow_r[level].ratio <= i_pwdata[8+:RATIO_W];
        end
        if (wr_fire && 32'(index_r) == level && sel_r == SEL_VF_POWER) begin
          vf_shadow_r[level].power        <= i_pwdata[POWER_W-1:0];
          vf_shadow_r[level].energy_scale <= i_pwdata[16+:ENERGY_SCALE_W];
        end
      end

      if (apply_vf) begin
        vf_r <= vf_shadow_r;
      end
    end
  end

  // Gather the outstanding-command bits
  always_comb begin
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      dvfs_busy[domain] = i_dvfs_status[domain].busy;
    end
  end

  assign o_dvfs_cfg    = dvfs_cfg_r;
  assign o_vf          = vf_r;
  assign o_vf_pending  = vf_pending_r;

  // Pulse the sequencer clears in the completing access cycle
  assign o_fault_clear = (wr_fire && sel_r == SEL_DVFS_FAULT) ? i_pwdata[NUM_DOMAINS-1:0] : '0;
  assign o_stray_clear = wr_fire && sel_r == SEL_DVFS_STRAY;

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

  // Reads take exactly one wait state
  property p_read_one_wait;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable && !i_pwrite) |=> !o_pready ##1 o_pready;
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

  // Clear pulses last one cycle
  property p_stray_clear_single;
    @(posedge i_clk) disable iff (!i_rst_n) o_stray_clear |=> !o_stray_clear;
  endproperty
  a_stray_clear_single :
  assert property (p_stray_clear_single);

  property p_fault_clear_single;
    @(posedge i_clk) disable iff (!i_rst_n) (o_fault_clear != '0) |=> (o_fault_clear == '0);
  endproperty
  a_fault_clear_single :
  assert property (p_fault_clear_single);

  // Active copies move only at the strobe edge
  property p_loop_apply_at_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) !i_period_strobe |=> ($stable(
        budget_ceil_r
    ) && $stable(
        quantum_r
    ) && $stable(
        core_min_r
    ) && $stable(
        core_weight_r
    ));
  endproperty
  a_loop_apply_at_strobe :
  assert property (p_loop_apply_at_strobe);

  property p_vf_apply_at_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) !i_period_strobe |=> $stable(
        vf_r
    );
  endproperty
  a_vf_apply_at_strobe :
  assert property (p_vf_apply_at_strobe);

  // Active VF table never changes under a running sequencer
  property p_vf_apply_idle;
    @(posedge i_clk) disable iff (!i_rst_n) apply_vf |-> (dvfs_busy == '0);
  endproperty
  a_vf_apply_idle :
  assert property (p_vf_apply_idle);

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
`endif

endmodule
