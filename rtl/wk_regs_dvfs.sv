// DVFS register region

module wk_regs_dvfs
  import wk_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_sel,
    input  logic [          11:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic                  i_write,
    input  logic                  i_read,
    output logic                  o_mapped,
    output logic                  o_write_legal,
    output logic [APB_DATA_W-1:0] o_rdata,
    input  logic                  i_period_strobe,

    // DVFS unit
    output dvfs_cfg_t                             o_dvfs_cfg,
    output vf_entry_t           [ NUM_LEVELS-1:0] o_vf,
    output logic                                  o_vf_pending,
    output logic                [NUM_DOMAINS-1:0] o_fault_clear,
    output logic                                  o_stray_clear,
    input  dvfs_domain_status_t [NUM_DOMAINS-1:0] i_dvfs_status,
    input  logic                                  i_dvfs_active,
    input  logic                [  COUNTER_W-1:0] i_stray_count
);

  localparam int INDEX_W = 3;

  typedef enum logic [3:0] {
    DVFS_NONE,
    DVFS_CTRL,
    DVFS_STATUS,
    DVFS_FAULT,
    DVFS_STRAY,
    DVFS_ACCEPT_TIMEOUT,
    DVFS_RESPONSE_TIMEOUT,
    DVFS_BOOT_VID,
    DVFS_VF_COMMIT,
    DVFS_DOMAIN_STATE,
    DVFS_VF_LEVEL,
    DVFS_VF_POWER
  } dvfs_reg_e;

  dvfs_reg_e                   reg_sel;
  logic      [    INDEX_W-1:0] reg_index;
  dvfs_reg_e                   reg_sel_r;
  logic      [    INDEX_W-1:0] index_r;
  logic      [ APB_DATA_W-1:0] rd_value;
  logic      [ APB_DATA_W-1:0] rdata_r;

  dvfs_cfg_t                   dvfs_cfg_r;
  vf_entry_t [ NUM_LEVELS-1:0] vf_shadow_r;
  vf_entry_t [ NUM_LEVELS-1:0] vf_r;
  logic                        vf_pending_r;
  logic                        vf_legal;
  logic                        apply_vf;
  logic      [NUM_DOMAINS-1:0] dvfs_busy;

  // Decode the bus offset
  always_comb begin
    reg_sel   = DVFS_NONE;
    reg_index = '0;
    if (i_offset[11:5] == REG_DOMAIN_STATE[11:5]) begin
      reg_index = i_offset[4:2];
      reg_sel   = DVFS_DOMAIN_STATE;
    end else if (i_offset[11:6] == REG_VF_ENTRY[11:6]) begin
      reg_index = i_offset[5:3];
      reg_sel   = i_offset[2] ? DVFS_VF_POWER : DVFS_VF_LEVEL;
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        REG_DVFS_CTRL:             reg_sel = DVFS_CTRL;
        REG_DVFS_STATUS:           reg_sel = DVFS_STATUS;
        REG_DVFS_FAULT:            reg_sel = DVFS_FAULT;
        REG_DVFS_STRAY:            reg_sel = DVFS_STRAY;
        REG_DVFS_ACCEPT_TIMEOUT:   reg_sel = DVFS_ACCEPT_TIMEOUT;
        REG_DVFS_RESPONSE_TIMEOUT: reg_sel = DVFS_RESPONSE_TIMEOUT;
        REG_DVFS_BOOT_VID:         reg_sel = DVFS_BOOT_VID;
        REG_VF_COMMIT:             reg_sel = DVFS_VF_COMMIT;
        default:                   reg_sel = DVFS_NONE;
      endcase
    end
  end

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

  // Refuse VF-table writes unless the sequencers are disabled
  always_comb begin
    o_write_legal = 1'b1;
    if (reg_sel inside {DVFS_NONE, DVFS_STATUS, DVFS_DOMAIN_STATE}) begin
      o_write_legal = 1'b0;
    end else if (reg_sel inside {DVFS_VF_LEVEL, DVFS_VF_POWER, DVFS_VF_COMMIT} && i_dvfs_active) begin
      o_write_legal = 1'b0;
    end else if (reg_sel == DVFS_VF_COMMIT && i_wdata[0] && !vf_legal) begin
      o_write_legal = 1'b0;
    end
  end

  assign o_mapped = (reg_sel != DVFS_NONE);

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= DVFS_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : DVFS_NONE;
      index_r   <= reg_index;
    end
  end

  // Gather the outstanding-command bits
  always_comb begin
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      dvfs_busy[domain] = i_dvfs_status[domain].busy;
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      DVFS_CTRL:             rd_value[0] = dvfs_cfg_r.enable;
      DVFS_STATUS: begin
        rd_value[NUM_DOMAINS-1:0] = dvfs_busy;
        rd_value[8]               = i_dvfs_active;
        rd_value[9]               = vf_pending_r;
      end
      DVFS_FAULT: begin
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          rd_value[domain] = i_dvfs_status[domain].fault;
        end
      end
      DVFS_STRAY:            rd_value[COUNTER_W-1:0] = i_stray_count;
      DVFS_ACCEPT_TIMEOUT:   rd_value[DVFS_TIMEOUT_W-1:0] = dvfs_cfg_r.accept_timeout;
      DVFS_RESPONSE_TIMEOUT: rd_value[DVFS_TIMEOUT_W-1:0] = dvfs_cfg_r.response_timeout;
      DVFS_BOOT_VID:         rd_value[VID_W-1:0] = dvfs_cfg_r.boot_vid;
      DVFS_VF_COMMIT:        rd_value[0] = vf_pending_r;
      DVFS_DOMAIN_STATE: begin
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
      DVFS_VF_LEVEL, DVFS_VF_POWER: begin
        for (int level = 0; level < NUM_LEVELS; level++) begin
          if (32'(index_r) == level) begin
            if (reg_sel_r == DVFS_VF_LEVEL) begin
              rd_value[VID_W-1:0]  = vf_shadow_r[level].vid;
              rd_value[8+:RATIO_W] = vf_shadow_r[level].ratio;
            end else begin
              rd_value[POWER_W-1:0]        = vf_shadow_r[level].power;
              rd_value[16+:ENERGY_SCALE_W] = vf_shadow_r[level].energy_scale;
            end
          end
        end
      end
      default:               ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_read) begin
      rdata_r <= rd_value;
    end
  end

  assign o_rdata  = rdata_r;

  // Apply a pending VF table at the strobe edge; a commit written at that edge waits a period
  assign apply_vf = i_period_strobe && vf_pending_r;

  // Write the settings and the VF table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvfs_cfg_r   <= '0;
      vf_shadow_r  <= '0;
      vf_r         <= '0;
      vf_pending_r <= 1'b0;
    end else begin
      if (i_write) begin
        unique case (reg_sel_r)
          DVFS_CTRL:             dvfs_cfg_r.enable <= i_wdata[0];
          DVFS_ACCEPT_TIMEOUT:   dvfs_cfg_r.accept_timeout <= i_wdata[DVFS_TIMEOUT_W-1:0];
          DVFS_RESPONSE_TIMEOUT: dvfs_cfg_r.response_timeout <= i_wdata[DVFS_TIMEOUT_W-1:0];
          DVFS_BOOT_VID:         dvfs_cfg_r.boot_vid <= i_wdata[VID_W-1:0];
          default:               ;
        endcase
      end

      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (i_write && 32'(index_r) == level && reg_sel_r == DVFS_VF_LEVEL) begin
          vf_shadow_r[level].vid   <= i_wdata[VID_W-1:0];
          vf_shadow_r[level].ratio <= i_wdata[8+:RATIO_W];
        end
        if (i_write && 32'(index_r) == level && reg_sel_r == DVFS_VF_POWER) begin
          vf_shadow_r[level].power        <= i_wdata[POWER_W-1:0];
          vf_shadow_r[level].energy_scale <= i_wdata[16+:ENERGY_SCALE_W];
        end
      end

      if (i_write && reg_sel_r == DVFS_VF_COMMIT && i_wdata[0]) begin
        vf_pending_r <= 1'b1;
      end else if (i_period_strobe) begin
        vf_pending_r <= 1'b0;
      end

      if (apply_vf) begin
        vf_r <= vf_shadow_r;
      end
    end
  end

  assign o_dvfs_cfg    = dvfs_cfg_r;
  assign o_vf          = vf_r;
  assign o_vf_pending  = vf_pending_r;

  // Pulse the sequencer clears in the completing access cycle
  assign o_fault_clear = (i_write && reg_sel_r == DVFS_FAULT) ? i_wdata[NUM_DOMAINS-1:0] : '0;
  assign o_stray_clear = i_write && reg_sel_r == DVFS_STRAY;

`ifndef SYNTHESIS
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

  // The active table moves only at the strobe edge, and never under a running sequencer
  property p_vf_apply_at_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) !i_period_strobe |=> $stable(
        vf_r
    );
  endproperty
  a_vf_apply_at_strobe :
  assert property (p_vf_apply_at_strobe);

  property p_vf_apply_idle;
    @(posedge i_clk) disable iff (!i_rst_n) apply_vf |-> (dvfs_busy == '0);
  endproperty
  a_vf_apply_idle :
  assert property (p_vf_apply_idle);
`endif

endmodule
