// Spectrum register region

module wk_regs_spectrum
  import wk_pkg::*;
#(
    parameter  int NUM_SITES   = 8,
    parameter  int NUM_BINS    = 8,
    localparam int NUM_ENTRIES = NUM_SITES * NUM_BINS,
    localparam int BIN_W       = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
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

    // Settings in force
    input logic                          i_pending,
    input tag_t                          i_tag,
    input spec_cfg_t                     i_cfg_active,
    input logic      [BLOCK_COUNT_W-1:0] i_block_count,

    // Result stream
    input logic                        i_res_valid,
    input logic        [    BIN_W-1:0] i_res_bin,
    input bin_result_t [NUM_SITES-1:0] i_res,
    input logic                        i_wide_valid,
    input log_power_t  [NUM_SITES-1:0] i_wide_power,
    input logic        [NUM_SITES-1:0] i_wide_ok,
    input tag_t                        i_wide_tag,

    // Shadow settings
    output spec_cfg_t                    o_cfg_shadow,
    output freq_word_t [NUM_ENTRIES-1:0] o_word_shadow,
    output logic       [NUM_ENTRIES-1:0] o_enable_shadow
);

  // Entry index in the address, 16 bins per site
  localparam int ADDR_BIN_W = 4;
  localparam int ADDR_SITE_W = 4;
  localparam int ENTRY_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam int ENABLE_BIT = 31;
  localparam int ARRIVED_BIT = 25;
  localparam int RATIO_LSB = 8;
  localparam int STATUS_TAG_LSB = 8;
  localparam int WINDOW_BIT = 4;
  localparam spec_cfg_t CFG_RESET = '{
      ratio: DECIM_W'(4),
      window: 1'b0,
      block_log: BLOCK_LOG_W'(10)
  };

  // Readout of one result
  typedef struct packed {
    logic       arrived;
    logic       ok;
    tag_t       tag;
    log_power_t power;
  } readout_t;

  typedef enum logic [2:0] {
    SPEC_NONE,
    SPEC_CTRL,
    SPEC_STATUS,
    SPEC_ACTIVE,
    SPEC_BLOCK_COUNT,
    SPEC_BIN_WORD,
    SPEC_BIN_POWER,
    SPEC_WIDE_POWER
  } spec_reg_e;

  typedef logic [ENTRY_W-1:0] entry_t;

  spec_reg_e                    reg_sel;
  entry_t                       reg_entry;
  logic       [ADDR_SITE_W-1:0] addr_site;
  logic       [ ADDR_BIN_W-1:0] addr_bin;
  logic       [            7:0] addr_wide;
  spec_cfg_t                    write_cfg;
  logic                         cfg_legal;
  spec_reg_e                    reg_sel_r;
  entry_t                       entry_r;
  logic       [ APB_DATA_W-1:0] rd_value;
  logic       [ APB_DATA_W-1:0] rdata_r;

  spec_cfg_t                    cfg_shadow_r;
  freq_word_t [NUM_ENTRIES-1:0] word_shadow_r;
  logic       [NUM_ENTRIES-1:0] enable_shadow_r;
  readout_t   [NUM_ENTRIES-1:0] bin_readout_r;
  readout_t   [  NUM_SITES-1:0] wide_readout_r;

  // Decode the bus offset
  assign addr_site = i_offset[2+ADDR_BIN_W+:ADDR_SITE_W];
  assign addr_bin  = i_offset[2+:ADDR_BIN_W];
  assign addr_wide = i_offset[9:2];

  always_comb begin
    reg_sel   = SPEC_NONE;
    reg_entry = '0;
    unique case (i_offset[11:10])
      2'd0: begin
        unique case (i_offset[9:2])
          8'd0: reg_sel = SPEC_CTRL;
          8'd1: reg_sel = SPEC_STATUS;
          8'd2: reg_sel = SPEC_ACTIVE;
          8'd3: reg_sel = SPEC_BLOCK_COUNT;
          default: reg_sel = SPEC_NONE;
        endcase
      end
      2'd1, 2'd2: begin
        if (32'(addr_site) < NUM_SITES && 32'(addr_bin) < NUM_BINS) begin
          reg_sel   = (i_offset[11:10] == 2'd1) ? SPEC_BIN_WORD : SPEC_BIN_POWER;
          reg_entry = entry_t'(32'(addr_site) * NUM_BINS + 32'(addr_bin));
        end
      end
      default: begin
        if (32'(addr_wide) < NUM_SITES) begin
          reg_sel   = SPEC_WIDE_POWER;
          reg_entry = entry_t'(addr_wide);
        end
      end
    endcase
  end

  // Judge a write: shadowed registers are refused while the group is pending
  assign write_cfg = '{
          ratio: i_wdata[RATIO_LSB+:DECIM_W],
          window: i_wdata[WINDOW_BIT],
          block_log: i_wdata[BLOCK_LOG_W-1:0]
      };
  assign cfg_legal = (32'(write_cfg.block_log) >= BLOCK_LOG_MIN) &&
      (32'(write_cfg.block_log) <= BLOCK_LOG_MAX) && !write_cfg.ratio[0] &&
      (32'(write_cfg.ratio) >= DECIM_MIN) && (32'(write_cfg.ratio) <= DECIM_MAX);

  assign o_mapped = (reg_sel != SPEC_NONE);
  assign o_write_legal = !i_pending && ((reg_sel == SPEC_CTRL && cfg_legal) ||
                                        reg_sel == SPEC_BIN_WORD);

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= SPEC_NONE;
      entry_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : SPEC_NONE;
      entry_r   <= reg_entry;
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      SPEC_CTRL: begin
        rd_value[BLOCK_LOG_W-1:0]    = cfg_shadow_r.block_log;
        rd_value[WINDOW_BIT]         = cfg_shadow_r.window;
        rd_value[RATIO_LSB+:DECIM_W] = cfg_shadow_r.ratio;
      end
      SPEC_STATUS: begin
        rd_value[0]                     = i_pending;
        rd_value[STATUS_TAG_LSB+:TAG_W] = i_tag;
      end
      SPEC_ACTIVE: begin
        rd_value[BLOCK_LOG_W-1:0]    = i_cfg_active.block_log;
        rd_value[WINDOW_BIT]         = i_cfg_active.window;
        rd_value[RATIO_LSB+:DECIM_W] = i_cfg_active.ratio;
      end
      SPEC_BLOCK_COUNT: rd_value[BLOCK_COUNT_W-1:0] = i_block_count;
      SPEC_BIN_WORD: begin
        for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
          if (entry_t'(entry) == entry_r) begin
            rd_value[FREQ_WORD_W-1:0] = word_shadow_r[entry];
            rd_value[ENABLE_BIT]      = enable_shadow_r[entry];
          end
        end
      end
      SPEC_BIN_POWER: begin
        for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
          if (entry_t'(entry) == entry_r) begin
            rd_value[ARRIVED_BIT:0] = bin_readout_r[entry];
          end
        end
      end
      SPEC_WIDE_POWER: begin
        for (int site = 0; site < NUM_SITES; site++) begin
          if (entry_t'(site) == entry_r) begin
            rd_value[ARRIVED_BIT:0] = wide_readout_r[site];
          end
        end
      end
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

  assign o_rdata = rdata_r;

  // Write the shadow settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_shadow_r <= CFG_RESET;
      word_shadow_r <= '0;
      enable_shadow_r <= '0;
    end else if (i_write) begin
      if (reg_sel_r == SPEC_CTRL) begin
        cfg_shadow_r <= write_cfg;
      end
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (reg_sel_r == SPEC_BIN_WORD && entry_t'(entry) == entry_r) begin
          word_shadow_r[entry]   <= i_wdata[FREQ_WORD_W-1:0];
          enable_shadow_r[entry] <= i_wdata[ENABLE_BIT];
        end
      end
    end
  end

  // Keep the last result of every bin and site
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_readout_r  <= '0;
      wide_readout_r <= '0;
    end else begin
      for (int site = 0; site < NUM_SITES; site++) begin
        for (int bin = 0; bin < NUM_BINS; bin++) begin
          if (i_res_valid && 32'(i_res_bin) == bin) begin
            bin_readout_r[site*NUM_BINS+bin] <= '{
                arrived: 1'b1,
                ok: i_res[site].ok,
                tag: i_res[site].tag,
                power: i_res[site].power
            };
          end
        end
        if (i_wide_valid) begin
          wide_readout_r[site] <= '{
              arrived: 1'b1,
              ok: i_wide_ok[site],
              tag: i_wide_tag,
              power: i_wide_power[site]
          };
        end
      end
    end
  end

  assign o_cfg_shadow = cfg_shadow_r;
  assign o_word_shadow = word_shadow_r;
  assign o_enable_shadow = enable_shadow_r;

`ifndef SYNTHESIS
  // Writes land only on writable registers, and never while pending
  assert property (@(posedge i_clk) !i_rst_n || !i_write ||
                   ((reg_sel_r == SPEC_CTRL || reg_sel_r == SPEC_BIN_WORD) && !i_pending))
  else $error("spectrum write to a read-only register or while pending");

  // A written control word is a legal encoding
  assert property (@(posedge i_clk) !i_rst_n || !(i_write && reg_sel_r == SPEC_CTRL) || cfg_legal)
  else $error("illegal spectrum control written");

  // Results name an existing bin
  assert property (@(posedge i_clk) !i_rst_n || !i_res_valid || 32'(i_res_bin) < NUM_BINS)
  else $error("result for a bin that does not exist");
`endif

endmodule
