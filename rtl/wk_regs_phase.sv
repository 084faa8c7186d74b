// Phase register region

module wk_regs_phase
  import wk_pkg::*;
  import wk_phase_pkg::*;
#(
    parameter int NUM_SITES = 8
) (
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

    // Phase unit
    output phase_cfg_t                    o_cfg,
    output logic          [NUM_SITES-1:0] o_site_enable,
    input  phase_status_t [NUM_SITES-1:0] i_status
);

  localparam int SITE_INDEX_W = $clog2(PHASE_SITES_MAX);
  localparam int STRIDE_LOG = $clog2(PHASE_SITE_STRIDE);
  localparam int LPO_LSB = 8;
  localparam int KPO_LSB = 16;
  localparam int KIO_LSB = 24;
  localparam int UNLOCK_LSB = 16;
  localparam int RUNNING_BIT = 0;
  localparam int LOCKED_BIT = 1;
  localparam int SETTLED_BIT = 2;
  localparam int SEEDING_BIT = 3;
  localparam int BIN_LSB = 8;
  localparam int BIN_FIELD_W = 4;

  typedef enum logic [3:0] {
    PHASE_NONE,
    PHASE_CTRL,
    PHASE_SITE_EN,
    PHASE_STRETCH_LEAD,
    PHASE_STRETCH_WIDTH,
    PHASE_LOOP,
    PHASE_RANGE,
    PHASE_AMP,
    PHASE_SETTLE,
    PHASE_LOCK,
    PHASE_STATE,
    PHASE_FREQ,
    PHASE_AMP_I
  } phase_reg_e;

  phase_reg_e                       reg_sel;
  phase_reg_e                       reg_sel_r;
  logic          [SITE_INDEX_W-1:0] reg_index;
  logic          [SITE_INDEX_W-1:0] index_r;
  logic                             reg_locked;
  logic          [  APB_DATA_W-1:0] rd_value;
  logic          [  APB_DATA_W-1:0] rdata_r;
  phase_status_t                    status_read;

  phase_cfg_t                       cfg_r;
  logic          [   NUM_SITES-1:0] site_enable_r;

  // Decode the bus offset
  always_comb begin
    reg_sel   = PHASE_NONE;
    reg_index = i_offset[STRIDE_LOG+:SITE_INDEX_W];
    unique case (i_offset[11:8])
      REG_PHASE_CTRL[11:8]: begin
        unique case ({
          i_offset[7:2], 2'b00
        })
          REG_PHASE_CTRL[7:0]:    reg_sel = PHASE_CTRL;
          REG_PHASE_SITE_EN[7:0]: reg_sel = PHASE_SITE_EN;
          REG_STRETCH_LEAD[7:0]:  reg_sel = PHASE_STRETCH_LEAD;
          REG_STRETCH_WIDTH[7:0]: reg_sel = PHASE_STRETCH_WIDTH;
          REG_PHASE_LOOP[7:0]:    reg_sel = PHASE_LOOP;
          REG_PHASE_RANGE[7:0]:   reg_sel = PHASE_RANGE;
          REG_PHASE_AMP[7:0]:     reg_sel = PHASE_AMP;
          REG_PHASE_SETTLE[7:0]:  reg_sel = PHASE_SETTLE;
          REG_PHASE_LOCK[7:0]:    reg_sel = PHASE_LOCK;
          default:                reg_sel = PHASE_NONE;
        endcase
      end
      REG_PHASE_SITE[11:8]: begin
        if (32'(reg_index) < NUM_SITES) begin
          unique case (i_offset[STRIDE_LOG-1:2])
            2'd0:    reg_sel = PHASE_STATE;
            2'd1:    reg_sel = PHASE_FREQ;
            2'd2:    reg_sel = PHASE_AMP_I;
            default: reg_sel = PHASE_NONE;
          endcase
        end
      end
      default: reg_sel = PHASE_NONE;
    endcase
  end

  // Refuse a loop setting write while the trackers are enabled
  assign reg_locked = reg_sel inside {PHASE_LOOP, PHASE_RANGE, PHASE_AMP, PHASE_SETTLE, PHASE_LOCK};
  assign o_mapped = (reg_sel != PHASE_NONE);
  assign o_write_legal = (reg_sel inside {PHASE_CTRL, PHASE_SITE_EN, PHASE_STRETCH_LEAD,
                                          PHASE_STRETCH_WIDTH}) || (reg_locked && !cfg_r.enable);

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= PHASE_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : PHASE_NONE;
      index_r   <= reg_index;
    end
  end

  // Pick the addressed tracker with an AND-OR select
  always_comb begin
    status_read = '0;
    for (int site = 0; site < NUM_SITES; site++) begin
      if (32'(index_r) == site) begin
        status_read = status_read | i_status[site];
      end
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      PHASE_CTRL:          rd_value[0] = cfg_r.enable;
      PHASE_SITE_EN:       rd_value[NUM_SITES-1:0] = site_enable_r;
      PHASE_STRETCH_LEAD:  rd_value[PHASE_LEAD_W-1:0] = cfg_r.lead;
      PHASE_STRETCH_WIDTH: rd_value[PHASE_WIDTH_W-1:0] = cfg_r.width;
      PHASE_LOOP: begin
        rd_value[PHASE_DC_SHIFT_W-1:0]   = cfg_r.loop.dc_shift;
        rd_value[LPO_LSB+:PHASE_SHIFT_W] = cfg_r.loop.lp_offset;
        rd_value[KPO_LSB+:PHASE_SHIFT_W] = cfg_r.loop.kp_offset;
        rd_value[KIO_LSB+:PHASE_SHIFT_W] = cfg_r.loop.ki_offset;
      end
      PHASE_RANGE:         rd_value[PHASE_RANGE_W-1:0] = cfg_r.loop.range;
      PHASE_AMP:           rd_value[PHASE_AMP_W-1:0] = cfg_r.loop.amp;
      PHASE_SETTLE:        rd_value[PHASE_COUNT_W-1:0] = cfg_r.loop.settle;
      PHASE_LOCK: begin
        rd_value[PHASE_COUNT_W-1:0]         = cfg_r.loop.lock_count;
        rd_value[UNLOCK_LSB+:PHASE_COUNT_W] = cfg_r.loop.unlock_count;
      end
      PHASE_STATE: begin
        rd_value[RUNNING_BIT]          = status_read.running;
        rd_value[LOCKED_BIT]           = status_read.locked;
        rd_value[SETTLED_BIT]          = status_read.settled;
        rd_value[SEEDING_BIT]          = status_read.seeding;
        rd_value[BIN_LSB+:BIN_FIELD_W] = status_read.bin;
      end
      PHASE_FREQ:          rd_value = status_read.freq;
      PHASE_AMP_I:         rd_value = status_read.amp;
      default:             ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_read) begin
      rdata_r <= rd_value;
    end
  end

  assign o_rdata = rdata_r;

  // Write the settings at the edge of the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.enable            <= 1'b0;
      cfg_r.lead              <= '0;
      cfg_r.width             <= PHASE_WIDTH_RESET;
      cfg_r.loop.dc_shift     <= PHASE_DCS_RESET;
      cfg_r.loop.lp_offset    <= PHASE_LPO_RESET;
      cfg_r.loop.kp_offset    <= PHASE_KPO_RESET;
      cfg_r.loop.ki_offset    <= PHASE_KIO_RESET;
      cfg_r.loop.range        <= PHASE_RANGE_RESET;
      cfg_r.loop.amp          <= PHASE_AMP_RESET;
      cfg_r.loop.settle       <= PHASE_SETTLE_RESET;
      cfg_r.loop.lock_count   <= PHASE_LOCKN_RESET;
      cfg_r.loop.unlock_count <= PHASE_UNLOCKN_RESET;
      site_enable_r           <= '0;
    end else if (i_write) begin
      unique case (reg_sel_r)
        PHASE_CTRL:          cfg_r.enable <= i_wdata[0];
        PHASE_SITE_EN:       site_enable_r <= i_wdata[NUM_SITES-1:0];
        PHASE_STRETCH_LEAD:  cfg_r.lead <= i_wdata[PHASE_LEAD_W-1:0];
        PHASE_STRETCH_WIDTH: cfg_r.width <= i_wdata[PHASE_WIDTH_W-1:0];
        PHASE_LOOP: begin
          cfg_r.loop.dc_shift  <= i_wdata[PHASE_DC_SHIFT_W-1:0];
          cfg_r.loop.lp_offset <= i_wdata[LPO_LSB+:PHASE_SHIFT_W];
          cfg_r.loop.kp_offset <= i_wdata[KPO_LSB+:PHASE_SHIFT_W];
          cfg_r.loop.ki_offset <= i_wdata[KIO_LSB+:PHASE_SHIFT_W];
        end
        PHASE_RANGE:         cfg_r.loop.range <= i_wdata[PHASE_RANGE_W-1:0];
        PHASE_AMP:           cfg_r.loop.amp <= i_wdata[PHASE_AMP_W-1:0];
        PHASE_SETTLE:        cfg_r.loop.settle <= i_wdata[PHASE_COUNT_W-1:0];
        PHASE_LOCK: begin
          cfg_r.loop.lock_count   <= i_wdata[PHASE_COUNT_W-1:0];
          cfg_r.loop.unlock_count <= i_wdata[UNLOCK_LSB+:PHASE_COUNT_W];
        end
        default:             ;
      endcase
    end
  end

  assign o_cfg         = cfg_r;
  assign o_site_enable = site_enable_r;

`ifndef SYNTHESIS
  // A locked register write while enabled is never legal
  property p_locked_refused;
    @(posedge i_clk) disable iff (!i_rst_n) (reg_locked && cfg_r.enable) |-> !o_write_legal;
  endproperty
  a_locked_refused :
  assert property (p_locked_refused);

  // Writes land only on writable registers, and on a locked one only while disabled
  property p_write_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> ((reg_sel_r inside {PHASE_CTRL, PHASE_SITE_EN, PHASE_STRETCH_LEAD,
                                      PHASE_STRETCH_WIDTH}) ||
                   (reg_sel_r inside {PHASE_LOOP, PHASE_RANGE, PHASE_AMP, PHASE_SETTLE,
                                      PHASE_LOCK} && !cfg_r.enable));
  endproperty
  a_write_legal :
  assert property (p_write_legal);

  // The loop settings never change under enabled trackers
  property p_loop_stable;
    @(posedge i_clk) disable iff (!i_rst_n) cfg_r.enable |=> $stable(
        cfg_r.loop
    );
  endproperty
  a_loop_stable :
  assert property (p_loop_stable);

  // The mapped answer follows the offset alone
  property p_mapped_offset;
    @(posedge i_clk) disable iff (!i_rst_n) $stable(
        i_offset
    ) |-> $stable(
        o_mapped
    );
  endproperty
  a_mapped_offset :
  assert property (p_mapped_offset);

  // Tracker selects stay inside the build
  property p_site_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      (reg_sel_r inside {PHASE_STATE, PHASE_FREQ, PHASE_AMP_I}) |-> (32'(index_r) < NUM_SITES);
  endproperty
  a_site_index :
  assert property (p_site_index);
`endif

endmodule
