// Droop register region

module wk_regs_droop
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

    // Droop unit
    output domain_mask_t [  NUM_SITES-1:0] o_site_mask,
    output droop_cfg_t                     o_droop_cfg,
    input  throttle_t    [NUM_DOMAINS-1:0] i_domain_level,
    input  logic         [NUM_DOMAINS-1:0] i_escalate
);

  localparam int INDEX_W = 6;

  typedef enum logic [2:0] {
    DROOP_NONE,
    DROOP_SITE_MASK,
    DROOP_ESC_TIME,
    DROOP_HOLD_TIME,
    DROOP_LEVEL,
    DROOP_ESC_STATUS
  } droop_reg_e;

  droop_reg_e                     reg_sel;
  logic         [    INDEX_W-1:0] reg_index;
  droop_reg_e                     reg_sel_r;
  logic         [    INDEX_W-1:0] index_r;
  logic         [ APB_DATA_W-1:0] rd_value;
  logic         [ APB_DATA_W-1:0] rdata_r;

  domain_mask_t [  NUM_SITES-1:0] site_mask_r;
  droop_cfg_t                     droop_cfg_r;
  logic         [NUM_DOMAINS-1:0] esc_status_r;
  logic         [NUM_DOMAINS-1:0] esc_clear;

  // Decode the bus offset
  always_comb begin
    reg_sel   = DROOP_NONE;
    reg_index = '0;
    if (i_offset[11:8] == REG_SITE_MASK[11:8]) begin
      reg_index = i_offset[7:2];
      if (32'(reg_index) < NUM_SITES) begin
        reg_sel = DROOP_SITE_MASK;
      end
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        REG_DROOP_ESC_TIME:   reg_sel = DROOP_ESC_TIME;
        REG_DROOP_HOLD_TIME:  reg_sel = DROOP_HOLD_TIME;
        REG_DROOP_LEVEL:      reg_sel = DROOP_LEVEL;
        REG_DROOP_ESC_STATUS: reg_sel = DROOP_ESC_STATUS;
        default:              reg_sel = DROOP_NONE;
      endcase
    end
  end

  assign o_mapped = (reg_sel != DROOP_NONE);
  assign o_write_legal = o_mapped && reg_sel != DROOP_LEVEL;

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= DROOP_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : DROOP_NONE;
      index_r   <= reg_index;
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      DROOP_SITE_MASK: begin
        for (int site = 0; site < NUM_SITES; site++) begin
          if (32'(index_r) == site) begin
            rd_value[NUM_DOMAINS-1:0] = site_mask_r[site];
          end
        end
      end
      DROOP_ESC_TIME:   rd_value[DROOP_TIME_W-1:0] = droop_cfg_r.esc_time;
      DROOP_HOLD_TIME:  rd_value[DROOP_TIME_W-1:0] = droop_cfg_r.hold_time;
      DROOP_LEVEL:      rd_value[NUM_DOMAINS*THROTTLE_W-1:0] = i_domain_level;
      DROOP_ESC_STATUS: rd_value[NUM_DOMAINS-1:0] = esc_status_r;
      default:          ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_read) begin
      rdata_r <= rd_value;
    end
  end

  assign o_rdata   = rdata_r;

  // Take the W1C mask from the completing write
  assign esc_clear = (i_write && reg_sel_r == DROOP_ESC_STATUS) ? i_wdata[NUM_DOMAINS-1:0] : '0;

  // Write the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      site_mask_r  <= '0;
      droop_cfg_r  <= '0;
      esc_status_r <= '0;
    end else begin
      for (int site = 0; site < NUM_SITES; site++) begin
        if (i_write && reg_sel_r == DROOP_SITE_MASK && 32'(index_r) == site) begin
          site_mask_r[site] <= i_wdata[NUM_DOMAINS-1:0];
        end
      end

      if (i_write) begin
        unique case (reg_sel_r)
          DROOP_ESC_TIME:  droop_cfg_r.esc_time <= i_wdata[DROOP_TIME_W-1:0];
          DROOP_HOLD_TIME: droop_cfg_r.hold_time <= i_wdata[DROOP_TIME_W-1:0];
          default:         ;
        endcase
      end

      // Keep the sticky status, set wins over clear
      esc_status_r <= (esc_status_r & ~esc_clear) | i_escalate;
    end
  end

  assign o_site_mask = site_mask_r;
  assign o_droop_cfg = droop_cfg_r;

`ifndef SYNTHESIS
  // Writes land only on mapped, writable registers
  property p_write_mapped;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> (reg_sel_r != DROOP_NONE && reg_sel_r != DROOP_LEVEL);
  endproperty
  a_write_mapped :
  assert property (p_write_mapped);
`endif

endmodule
