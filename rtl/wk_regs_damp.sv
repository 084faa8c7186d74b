// Damping register region

module wk_regs_damp
  import wk_pkg::*;
  import wk_damp_pkg::*;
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

    // Damping unit
    output damp_cfg_t                   o_cfg,
    input  logic      [NUM_DOMAINS-1:0] i_tight
);

  localparam int SET_INDEX_W = $clog2(NUM_SETS);
  localparam int PEAK_RATE_LSB = 16;
  localparam int SPREAD_LSB = PULSE_LEN_W;
  localparam int DELAY_LSB = 2 * PULSE_LEN_W;

  typedef enum logic [2:0] {
    DAMP_NONE,
    DAMP_CTRL,
    DAMP_PULSE,
    DAMP_TIGHT,
    DAMP_RATE,
    DAMP_MAIN_DEPTH,
    DAMP_PEAK_DEPTH
  } damp_reg_e;

  damp_reg_e                   reg_sel;
  logic      [   DOMAIN_W-1:0] reg_domain;
  logic      [SET_INDEX_W-1:0] reg_set;
  damp_reg_e                   reg_sel_r;
  logic      [   DOMAIN_W-1:0] domain_r;
  logic      [SET_INDEX_W-1:0] set_r;
  damp_set_t                   set_read;
  logic      [ APB_DATA_W-1:0] rd_value;
  logic      [ APB_DATA_W-1:0] rdata_r;
  damp_cfg_t                   cfg_r;

  // Decode the bus offset
  always_comb begin
    reg_sel = DAMP_NONE;
    reg_domain = i_offset[7:5];
    reg_set = i_offset[4];
    if (i_offset[11:8] == REG_DAMP_SET[11:8]) begin
      unique case (i_offset[3:2])
        2'd0: reg_sel = DAMP_RATE;
        2'd1: reg_sel = DAMP_MAIN_DEPTH;
        2'd2: reg_sel = DAMP_PEAK_DEPTH;
        default: reg_sel = DAMP_NONE;
      endcase
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        REG_DAMP_CTRL:  reg_sel = DAMP_CTRL;
        REG_DAMP_PULSE: reg_sel = DAMP_PULSE;
        REG_DAMP_TIGHT: reg_sel = DAMP_TIGHT;
        default:        reg_sel = DAMP_NONE;
      endcase
    end
  end

  assign o_mapped = i_sel && reg_sel != DAMP_NONE;
  assign o_write_legal = o_mapped && reg_sel != DAMP_TIGHT;

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= DAMP_NONE;
      domain_r  <= '0;
      set_r     <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : DAMP_NONE;
      domain_r  <= reg_domain;
      set_r     <= reg_set;
    end
  end

  // Select the read value
  assign set_read = cfg_r.sets[set_r][domain_r];

  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      DAMP_CTRL: rd_value[NUM_DOMAINS-1:0] = cfg_r.enable;
      DAMP_PULSE: begin
        rd_value[PULSE_LEN_W-1:0] = cfg_r.length;
        rd_value[SPREAD_LSB+:PULSE_LEN_W] = cfg_r.length_spread;
        rd_value[DELAY_LSB+:PULSE_LEN_W] = cfg_r.delay_spread;
      end
      DAMP_TIGHT: rd_value[NUM_DOMAINS-1:0] = i_tight;
      DAMP_RATE: begin
        rd_value[CURRENT_W-1:0] = set_read.main_rate;
        rd_value[PEAK_RATE_LSB+:CURRENT_W] = set_read.peak_rate;
      end
      DAMP_MAIN_DEPTH: rd_value[CREDIT_W-1:0] = set_read.main_depth;
      DAMP_PEAK_DEPTH: rd_value[CREDIT_W-1:0] = set_read.peak_depth;
      default: ;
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

  // Write the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.enable <= '0;
      cfg_r.length <= RESET_LENGTH;
      cfg_r.length_spread <= RESET_LENGTH_SPREAD;
      cfg_r.delay_spread <= RESET_DELAY_SPREAD;
      for (int t = 0; t < NUM_SETS; t++) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          cfg_r.sets[t][d].main_rate  <= '1;
          cfg_r.sets[t][d].peak_rate  <= '1;
          cfg_r.sets[t][d].main_depth <= '1;
          cfg_r.sets[t][d].peak_depth <= '1;
        end
      end
    end else if (i_write) begin
      unique case (reg_sel_r)
        DAMP_CTRL: cfg_r.enable <= i_wdata[NUM_DOMAINS-1:0];
        DAMP_PULSE: begin
          cfg_r.length <= i_wdata[PULSE_LEN_W-1:0];
          cfg_r.length_spread <= i_wdata[SPREAD_LSB+:PULSE_LEN_W];
          cfg_r.delay_spread <= i_wdata[DELAY_LSB+:PULSE_LEN_W];
        end
        DAMP_RATE: begin
          cfg_r.sets[set_r][domain_r].main_rate <= i_wdata[CURRENT_W-1:0];
          cfg_r.sets[set_r][domain_r].peak_rate <= i_wdata[PEAK_RATE_LSB+:CURRENT_W];
        end
        DAMP_MAIN_DEPTH: cfg_r.sets[set_r][domain_r].main_depth <= i_wdata[CREDIT_W-1:0];
        DAMP_PEAK_DEPTH: cfg_r.sets[set_r][domain_r].peak_depth <= i_wdata[CREDIT_W-1:0];
        default: ;
      endcase
    end
  end

  assign o_cfg = cfg_r;

`ifndef SYNTHESIS
  // Writes land only on mapped, writable registers
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> (reg_sel_r != DAMP_NONE && reg_sel_r != DAMP_TIGHT))
  else $error("damping region took a write it refuses");
`endif

endmodule
