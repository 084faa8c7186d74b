// Detection register region

module wk_regs_detect
  import wk_pkg::*;
  import wk_resdet_pkg::*;
#(
    parameter int NUM_SITES = 8,
    parameter int NUM_BINS  = 8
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

    // Detection unit
    output resdet_cfg_t                               o_cfg,
    output sweep_cfg_t                                o_sweep_cfg,
    output logic                                      o_sweep_start,
    input  logic        [NUM_SITES-1:0]               i_site_flag,
    input  logic        [NUM_SITES-1:0][NUM_BINS-1:0] i_bin_flag,
    input  log_power_t  [NUM_SITES-1:0][NUM_BINS-1:0] i_avg,
    input  logic                                      i_sweep_done,
    input  freq_word_t                                i_sweep_peak_word,
    input  log_power_t                                i_sweep_peak_power
);

  // Offsets
  localparam logic [11:0] REG_RES_CTRL = 12'h000;
  localparam logic [11:0] REG_RES_SET = 12'h004;
  localparam logic [11:0] REG_RES_CLEAR = 12'h008;
  localparam logic [11:0] REG_RES_FLAGS = 12'h00C;
  localparam logic [11:0] REG_SWEEP_CTRL = 12'h010;
  localparam logic [11:0] REG_SWEEP_START = 12'h014;
  localparam logic [11:0] REG_SWEEP_STEP = 12'h018;
  localparam logic [11:0] REG_SWEEP_COUNT = 12'h01C;
  localparam logic [11:0] REG_SWEEP_CMD = 12'h020;
  localparam logic [11:0] REG_SWEEP_PEAK_WORD = 12'h024;
  localparam logic [11:0] REG_SWEEP_PEAK_POWER = 12'h028;
  localparam logic [11:0] REG_RES_FLOOR = 12'h02C;
  localparam logic [3:0] PAGE_BIN_FLAGS = 4'h1;
  localparam logic [1:0] QUARTER_AVG = 2'b01;

  // Fields
  localparam int ADDR_INDEX_W = 4;
  localparam int COUNT_LSB = 16;
  localparam int SWEEP_BIN_LSB = 4;
  localparam int SWEEP_DWELL_LSB = 8;
  localparam int AVG_FLAG_BIT = 16;

  // Reset values
  localparam resdet_cfg_t CFG_RESET = '{
      shift: EWMA_SHIFT_W'(2),
      set_thresh: log_power_t'(32767),
      set_count: PERSIST_W'(4),
      clear_thresh: log_power_t'(-32768),
      clear_count: PERSIST_W'(4),
      floor: log_power_t'(2560)
  };
  localparam sweep_cfg_t SWEEP_RESET = '{
      site: '0,
      bin: '0,
      dwell: DWELL_W'(1),
      start: '0,
      step: '0,
      count: SWEEP_COUNT_W'(1)
  };

  typedef enum logic [3:0] {
    DETECT_NONE,
    DETECT_CTRL,
    DETECT_SET,
    DETECT_CLEAR,
    DETECT_FLAGS,
    DETECT_SWEEP_CTRL,
    DETECT_SWEEP_START,
    DETECT_SWEEP_STEP,
    DETECT_SWEEP_COUNT,
    DETECT_SWEEP_CMD,
    DETECT_PEAK_WORD,
    DETECT_PEAK_POWER,
    DETECT_FLOOR,
    DETECT_BIN_FLAGS,
    DETECT_AVG
  } detect_reg_e;

  detect_reg_e                    reg_sel;
  logic        [ADDR_INDEX_W-1:0] reg_site;
  logic        [ADDR_INDEX_W-1:0] reg_bin;
  detect_reg_e                    reg_sel_r;
  logic        [ADDR_INDEX_W-1:0] site_r;
  logic        [ADDR_INDEX_W-1:0] bin_r;
  logic        [  APB_DATA_W-1:0] rd_value;
  logic        [  APB_DATA_W-1:0] rdata_r;
  logic                           sweep_setting;
  logic                           sweep_legal;

  resdet_cfg_t                    cfg_r;
  sweep_cfg_t                     sweep_cfg_r;
  logic                           busy_r;
  logic                           start;

  // Decode the bus offset
  always_comb begin
    reg_sel  = DETECT_NONE;
    reg_site = '0;
    reg_bin  = '0;
    if (i_offset[11:10] == QUARTER_AVG) begin
      reg_site = i_offset[9:6];
      reg_bin  = i_offset[5:2];
      if ((32'(reg_site) < NUM_SITES) && (32'(reg_bin) < NUM_BINS)) begin
        reg_sel = DETECT_AVG;
      end
    end else if (i_offset[11:8] == PAGE_BIN_FLAGS) begin
      reg_site = i_offset[5:2];
      if ((i_offset[7:6] == 2'b00) && (32'(reg_site) < NUM_SITES)) begin
        reg_sel = DETECT_BIN_FLAGS;
      end
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        REG_RES_CTRL:         reg_sel = DETECT_CTRL;
        REG_RES_SET:          reg_sel = DETECT_SET;
        REG_RES_CLEAR:        reg_sel = DETECT_CLEAR;
        REG_RES_FLAGS:        reg_sel = DETECT_FLAGS;
        REG_SWEEP_CTRL:       reg_sel = DETECT_SWEEP_CTRL;
        REG_SWEEP_START:      reg_sel = DETECT_SWEEP_START;
        REG_SWEEP_STEP:       reg_sel = DETECT_SWEEP_STEP;
        REG_SWEEP_COUNT:      reg_sel = DETECT_SWEEP_COUNT;
        REG_SWEEP_CMD:        reg_sel = DETECT_SWEEP_CMD;
        REG_SWEEP_PEAK_WORD:  reg_sel = DETECT_PEAK_WORD;
        REG_SWEEP_PEAK_POWER: reg_sel = DETECT_PEAK_POWER;
        REG_RES_FLOOR:        reg_sel = DETECT_FLOOR;
        default:              reg_sel = DETECT_NONE;
      endcase
    end
  end

  // Refuse sweep settings while a sweep runs, and a site or bin past the build
  assign sweep_setting = (reg_sel == DETECT_SWEEP_CTRL) || (reg_sel == DETECT_SWEEP_START) ||
      (reg_sel == DETECT_SWEEP_STEP) || (reg_sel == DETECT_SWEEP_COUNT);
  assign sweep_legal = (reg_sel != DETECT_SWEEP_CTRL) ||
      ((32'(i_wdata[ADDR_INDEX_W-1:0]) < NUM_SITES) &&
       (32'(i_wdata[SWEEP_BIN_LSB+:ADDR_INDEX_W]) < NUM_BINS));

  assign o_mapped = (reg_sel != DETECT_NONE);
  assign o_write_legal = o_mapped && (reg_sel != DETECT_FLAGS) && (reg_sel != DETECT_PEAK_WORD) &&
      (reg_sel != DETECT_PEAK_POWER) && (reg_sel != DETECT_BIN_FLAGS) && (reg_sel != DETECT_AVG) &&
      !(sweep_setting && busy_r) && sweep_legal;

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= DETECT_NONE;
      site_r    <= '0;
      bin_r     <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : DETECT_NONE;
      site_r    <= reg_site;
      bin_r     <= reg_bin;
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      DETECT_CTRL: rd_value[EWMA_SHIFT_W-1:0] = cfg_r.shift;
      DETECT_SET: begin
        rd_value[LOG_POWER_W-1:0] = cfg_r.set_thresh;
        rd_value[COUNT_LSB+:PERSIST_W] = cfg_r.set_count;
      end
      DETECT_CLEAR: begin
        rd_value[LOG_POWER_W-1:0] = cfg_r.clear_thresh;
        rd_value[COUNT_LSB+:PERSIST_W] = cfg_r.clear_count;
      end
      DETECT_FLAGS: rd_value[NUM_SITES-1:0] = i_site_flag;
      DETECT_SWEEP_CTRL: begin
        rd_value[ADDR_INDEX_W-1:0] = sweep_cfg_r.site;
        rd_value[SWEEP_BIN_LSB+:ADDR_INDEX_W] = sweep_cfg_r.bin;
        rd_value[SWEEP_DWELL_LSB+:DWELL_W] = sweep_cfg_r.dwell;
      end
      DETECT_SWEEP_START: rd_value[FREQ_WORD_W-1:0] = sweep_cfg_r.start;
      DETECT_SWEEP_STEP: rd_value[FREQ_WORD_W-1:0] = sweep_cfg_r.step;
      DETECT_SWEEP_COUNT: rd_value[SWEEP_COUNT_W-1:0] = sweep_cfg_r.count;
      DETECT_SWEEP_CMD: rd_value[0] = busy_r;
      DETECT_PEAK_WORD: rd_value[FREQ_WORD_W-1:0] = i_sweep_peak_word;
      DETECT_PEAK_POWER: rd_value[LOG_POWER_W-1:0] = i_sweep_peak_power;
      DETECT_FLOOR: rd_value[LOG_POWER_W-1:0] = cfg_r.floor;
      DETECT_BIN_FLAGS: begin
        for (int site = 0; site < NUM_SITES; site++) begin
          if (32'(site_r) == site) rd_value[NUM_BINS-1:0] = i_bin_flag[site];
        end
      end
      DETECT_AVG: begin
        for (int site = 0; site < NUM_SITES; site++) begin
          for (int bin = 0; bin < NUM_BINS; bin++) begin
            if ((32'(site_r) == site) && (32'(bin_r) == bin)) begin
              rd_value[LOG_POWER_W-1:0] = i_avg[site][bin];
              rd_value[AVG_FLAG_BIT] = i_bin_flag[site][bin];
            end
          end
        end
      end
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

  // Start a sweep on a write of 1 while none runs
  assign start   = i_write && (reg_sel_r == DETECT_SWEEP_CMD) && i_wdata[0] && !busy_r;

  // Write the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r       <= CFG_RESET;
      sweep_cfg_r <= SWEEP_RESET;
      busy_r      <= 1'b0;
    end else begin
      if (i_write) begin
        unique case (reg_sel_r)
          DETECT_CTRL:        cfg_r.shift <= i_wdata[EWMA_SHIFT_W-1:0];
          DETECT_SET: begin
            cfg_r.set_thresh <= i_wdata[LOG_POWER_W-1:0];
            cfg_r.set_count  <= i_wdata[COUNT_LSB+:PERSIST_W];
          end
          DETECT_CLEAR: begin
            cfg_r.clear_thresh <= i_wdata[LOG_POWER_W-1:0];
            cfg_r.clear_count  <= i_wdata[COUNT_LSB+:PERSIST_W];
          end
          DETECT_SWEEP_CTRL: begin
            sweep_cfg_r.site  <= i_wdata[ADDR_INDEX_W-1:0];
            sweep_cfg_r.bin   <= i_wdata[SWEEP_BIN_LSB+:ADDR_INDEX_W];
            sweep_cfg_r.dwell <= i_wdata[SWEEP_DWELL_LSB+:DWELL_W];
          end
          DETECT_SWEEP_START: sweep_cfg_r.start <= i_wdata[FREQ_WORD_W-1:0];
          DETECT_SWEEP_STEP:  sweep_cfg_r.step <= i_wdata[FREQ_WORD_W-1:0];
          DETECT_SWEEP_COUNT: sweep_cfg_r.count <= i_wdata[SWEEP_COUNT_W-1:0];
          DETECT_FLOOR:       cfg_r.floor <= i_wdata[LOG_POWER_W-1:0];
          default:            ;
        endcase
      end

      if (start) begin
        busy_r <= 1'b1;
      end else if (i_sweep_done) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_cfg         = cfg_r;
  assign o_sweep_cfg   = sweep_cfg_r;
  assign o_sweep_start = start;

  // Checks
`ifndef SYNTHESIS
  a_write_mapped :
  assert property (@(posedge i_clk) !i_rst_n || !i_write ||
      ((reg_sel_r != DETECT_NONE) && (reg_sel_r != DETECT_FLAGS) &&
       (reg_sel_r != DETECT_PEAK_WORD) && (reg_sel_r != DETECT_PEAK_POWER) &&
       (reg_sel_r != DETECT_BIN_FLAGS) && (reg_sel_r != DETECT_AVG)));

  a_done_while_busy :
  assert property (@(posedge i_clk) !i_rst_n || !i_sweep_done || busy_r);

  a_sweep_cfg_still :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r || !$past(
      busy_r
  ) || (sweep_cfg_r == $past(
      sweep_cfg_r
  )));
`endif

endmodule
