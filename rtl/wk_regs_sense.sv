// Sense register region

module wk_regs_sense
  import wk_pkg::*;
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

    // Sense unit
    output sense_site_cfg_t  [NUM_SITES-1:0] o_site_cfg,
    output sense_fault_cfg_t                 o_fault_cfg,
    input  site_level_t      [NUM_SITES-1:0] i_site_level,
    input  cal_t             [NUM_SITES-1:0] i_cal_sample,
    input  logic             [NUM_SITES-1:0] i_site_fault,
    input  logic             [NUM_SITES-1:0] i_miss_set,
    input  logic             [NUM_SITES-1:0] i_stuck_set
);

  localparam int INDEX_W = 6;
  localparam logic [CAL_GAIN_W-1:0] GAIN_RESET = CAL_GAIN_W'(16'h1000);

  typedef enum logic [3:0] {
    SENSE_NONE,
    SENSE_SITE_CTRL,
    SENSE_SITE_CAL,
    SENSE_SITE_THRESH,
    SENSE_SITE_HYST,
    SENSE_SITE_STATUS,
    SENSE_MISS_LIMIT,
    SENSE_STUCK_LIMIT,
    SENSE_GOOD_LIMIT,
    SENSE_MISS_STATUS,
    SENSE_STUCK_STATUS,
    SENSE_LIVE
  } sense_reg_e;

  sense_reg_e                        reg_sel;
  logic             [   INDEX_W-1:0] reg_index;
  sense_reg_e                        reg_sel_r;
  logic             [   INDEX_W-1:0] index_r;
  logic             [APB_DATA_W-1:0] rd_value;
  logic             [APB_DATA_W-1:0] rdata_r;

  sense_site_cfg_t  [ NUM_SITES-1:0] site_cfg_r;
  sense_fault_cfg_t                  fault_cfg_r;
  logic             [ NUM_SITES-1:0] miss_status_r;
  logic             [ NUM_SITES-1:0] stuck_status_r;
  logic             [ NUM_SITES-1:0] miss_clear;
  logic             [ NUM_SITES-1:0] stuck_clear;

  // Decode the bus offset
  always_comb begin
    reg_sel   = SENSE_NONE;
    reg_index = '0;
    if (!i_offset[11]) begin
      reg_index = i_offset[10:5];
      if (32'(reg_index) < NUM_SITES) begin
        unique case (i_offset[4:0])
          REG_SITE_CTRL[4:0]:   reg_sel = SENSE_SITE_CTRL;
          REG_SITE_CAL[4:0]:    reg_sel = SENSE_SITE_CAL;
          REG_SITE_THRESH[4:0]: reg_sel = SENSE_SITE_THRESH;
          REG_SITE_HYST[4:0]:   reg_sel = SENSE_SITE_HYST;
          REG_SITE_STATUS[4:0]: reg_sel = SENSE_SITE_STATUS;
          default:              reg_sel = SENSE_NONE;
        endcase
      end
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        REG_FAULT_MISS_LIMIT:   reg_sel = SENSE_MISS_LIMIT;
        REG_FAULT_STUCK_LIMIT:  reg_sel = SENSE_STUCK_LIMIT;
        REG_FAULT_GOOD_LIMIT:   reg_sel = SENSE_GOOD_LIMIT;
        REG_FAULT_MISS_STATUS:  reg_sel = SENSE_MISS_STATUS;
        REG_FAULT_STUCK_STATUS: reg_sel = SENSE_STUCK_STATUS;
        REG_FAULT_LIVE:         reg_sel = SENSE_LIVE;
        default:                reg_sel = SENSE_NONE;
      endcase
    end
  end

  assign o_mapped = (reg_sel != SENSE_NONE);
  assign o_write_legal = o_mapped && reg_sel != SENSE_SITE_STATUS && reg_sel != SENSE_LIVE;

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= SENSE_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : SENSE_NONE;
      index_r   <= reg_index;
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    for (int site = 0; site < NUM_SITES; site++) begin
      if (32'(index_r) == site) begin
        unique case (reg_sel_r)
          SENSE_SITE_CTRL: begin
            rd_value[0]   = site_cfg_r[site].enable;
            rd_value[6:4] = site_cfg_r[site].home;
          end
          SENSE_SITE_CAL: begin
            rd_value[CAL_OFFSET_W-1:0] = site_cfg_r[site].offset;
            rd_value[16+:CAL_GAIN_W]   = site_cfg_r[site].gain;
          end
          SENSE_SITE_THRESH: begin
            rd_value[CAL_THRESH_W-1:0] = site_cfg_r[site].thresh1;
            rd_value[16+:CAL_THRESH_W] = site_cfg_r[site].thresh2;
          end
          SENSE_SITE_HYST: begin
            rd_value[CAL_THRESH_W-1:0] = site_cfg_r[site].hyst1;
            rd_value[16+:CAL_THRESH_W] = site_cfg_r[site].hyst2;
          end
          SENSE_SITE_STATUS: begin
            rd_value[SITE_LEVEL_W-1:0] = i_site_level[site];
            rd_value[2]                = i_site_fault[site];
            rd_value[4+:CAL_W]         = i_cal_sample[site];
          end
          default: ;
        endcase
      end
    end
    unique case (reg_sel_r)
      SENSE_MISS_LIMIT:   rd_value[FAULT_CNT_W-1:0] = fault_cfg_r.miss_limit;
      SENSE_STUCK_LIMIT:  rd_value[FAULT_CNT_W-1:0] = fault_cfg_r.stuck_limit;
      SENSE_GOOD_LIMIT:   rd_value[FAULT_CNT_W-1:0] = fault_cfg_r.good_limit;
      SENSE_MISS_STATUS:  rd_value[NUM_SITES-1:0] = miss_status_r;
      SENSE_STUCK_STATUS: rd_value[NUM_SITES-1:0] = stuck_status_r;
      SENSE_LIVE:         rd_value[NUM_SITES-1:0] = i_site_fault;
      default:            ;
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

  // Take W1C masks from the completing write
  assign miss_clear = (i_write && reg_sel_r == SENSE_MISS_STATUS) ? i_wdata[NUM_SITES-1:0] : '0;
  assign stuck_clear = (i_write && reg_sel_r == SENSE_STUCK_STATUS) ? i_wdata[NUM_SITES-1:0] : '0;

  // Write the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int site = 0; site < NUM_SITES; site++) begin
        site_cfg_r[site]      <= '0;
        site_cfg_r[site].gain <= GAIN_RESET;
      end
      fault_cfg_r    <= '0;
      miss_status_r  <= '0;
      stuck_status_r <= '0;
    end else begin
      for (int site = 0; site < NUM_SITES; site++) begin
        if (i_write && 32'(index_r) == site) begin
          unique case (reg_sel_r)
            SENSE_SITE_CTRL: begin
              site_cfg_r[site].enable <= i_wdata[0];
              site_cfg_r[site].home   <= i_wdata[6:4];
            end
            SENSE_SITE_CAL: begin
              site_cfg_r[site].offset <= i_wdata[CAL_OFFSET_W-1:0];
              site_cfg_r[site].gain   <= i_wdata[16+:CAL_GAIN_W];
            end
            SENSE_SITE_THRESH: begin
              site_cfg_r[site].thresh1 <= i_wdata[CAL_THRESH_W-1:0];
              site_cfg_r[site].thresh2 <= i_wdata[16+:CAL_THRESH_W];
            end
            SENSE_SITE_HYST: begin
              site_cfg_r[site].hyst1 <= i_wdata[CAL_THRESH_W-1:0];
              site_cfg_r[site].hyst2 <= i_wdata[16+:CAL_THRESH_W];
            end
            default: ;
          endcase
        end
      end

      if (i_write) begin
        unique case (reg_sel_r)
          SENSE_MISS_LIMIT:  fault_cfg_r.miss_limit <= i_wdata[FAULT_CNT_W-1:0];
          SENSE_STUCK_LIMIT: fault_cfg_r.stuck_limit <= i_wdata[FAULT_CNT_W-1:0];
          SENSE_GOOD_LIMIT:  fault_cfg_r.good_limit <= i_wdata[FAULT_CNT_W-1:0];
          default:           ;
        endcase
      end

      // Keep sticky statuses, set wins over clear
      miss_status_r  <= (miss_status_r & ~miss_clear) | i_miss_set;
      stuck_status_r <= (stuck_status_r & ~stuck_clear) | i_stuck_set;
    end
  end

  assign o_site_cfg  = site_cfg_r;
  assign o_fault_cfg = fault_cfg_r;

`ifndef SYNTHESIS
  // Writes land only on mapped, writable registers
  property p_write_mapped;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> (reg_sel_r != SENSE_NONE && reg_sel_r != SENSE_SITE_STATUS && reg_sel_r != SENSE_LIVE);
  endproperty
  a_write_mapped :
  assert property (p_write_mapped);

  // Site selects stay inside the build
  property p_site_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      (reg_sel_r inside {SENSE_SITE_CTRL, SENSE_SITE_CAL, SENSE_SITE_THRESH, SENSE_SITE_HYST,
                         SENSE_SITE_STATUS}) |-> (32'(index_r) < NUM_SITES);
  endproperty
  a_site_index :
  assert property (p_site_index);
`endif

endmodule
