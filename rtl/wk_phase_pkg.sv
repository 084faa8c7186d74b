// Phase tracker types

package wk_phase_pkg;
  import wk_pkg::*;

  localparam int PHASE_W = 32;
  localparam int PHASE_SAMPLE_W = 12;
  localparam int PHASE_TABLE_W = 10;
  localparam int PHASE_INDEX_W = 8;
  localparam int PHASE_FILTER_W = 32;
  localparam int PHASE_ERROR_W = 16;
  localparam int PHASE_SHIFT_W = 5;
  localparam int PHASE_INT_SHIFT_W = 6;
  localparam int PHASE_DC_SHIFT_W = 4;
  localparam int PHASE_RANGE_W = 16;
  localparam int PHASE_COUNT_W = 16;
  localparam int PHASE_LOCK_W = 24;
  localparam int PHASE_AMP_W = 16;
  localparam int PHASE_LEAD_W = 8;
  localparam int PHASE_WIDTH_W = 8;
  localparam int PHASE_SITES_MAX = 16;
  localparam int PHASE_BIN_W = 4;
  localparam int PHASE_DC_W = 24;
  localparam int PHASE_QUARTER_W = 9;
  localparam int PHASE_RECIP_W = 23;

  // Cycles from the code that a phase belongs to until a request formed from it is at the port
  localparam int PHASE_DELAY = 7;

  // Cycles from a multiplier issue to the edge that writes its product register; the
  // tracker takes the product at the edge after that
  localparam int PHASE_MUL_LATENCY = 4;

  // Right shift of the multiplier's product for a range or a seed
  localparam int PHASE_PRODUCT_SHIFT = 16;

  // Fraction bits of the filters, the error and the integrator
  localparam int PHASE_FILTER_FRAC = 10;
  localparam int PHASE_ERROR_FRAC = 14;
  localparam int PHASE_FREQ_FRAC = 8;

  // Largest integral shift, and the base and the largest step of the lock count scale
  localparam int PHASE_INT_SHIFT_MAX = 39;
  localparam int PHASE_SCALE_BASE = 6;
  localparam int PHASE_SCALE_MAX = 8;

  // Phase region offsets
  localparam logic [11:0] REG_PHASE_CTRL = 12'h000;
  localparam logic [11:0] REG_PHASE_SITE_EN = 12'h004;
  localparam logic [11:0] REG_STRETCH_LEAD = 12'h008;
  localparam logic [11:0] REG_STRETCH_WIDTH = 12'h00C;
  localparam logic [11:0] REG_PHASE_LOOP = 12'h010;
  localparam logic [11:0] REG_PHASE_RANGE = 12'h014;
  localparam logic [11:0] REG_PHASE_AMP = 12'h018;
  localparam logic [11:0] REG_PHASE_SETTLE = 12'h01C;
  localparam logic [11:0] REG_PHASE_LOCK = 12'h020;
  localparam logic [11:0] REG_PHASE_SITE = 12'h100;
  localparam int PHASE_SITE_STRIDE = 16;

  // Reset values of the settings
  localparam logic [PHASE_DC_SHIFT_W-1:0] PHASE_DCS_RESET = 4'd8;
  localparam logic [PHASE_SHIFT_W-1:0] PHASE_LPO_RESET = 5'd3;
  localparam logic [PHASE_SHIFT_W-1:0] PHASE_KPO_RESET = 5'd6;
  localparam logic [PHASE_SHIFT_W-1:0] PHASE_KIO_RESET = 5'd11;
  localparam logic [PHASE_RANGE_W-1:0] PHASE_RANGE_RESET = 16'd256;
  localparam logic [PHASE_AMP_W-1:0] PHASE_AMP_RESET = 16'd1024;
  localparam logic [PHASE_COUNT_W-1:0] PHASE_SETTLE_RESET = 16'd2048;
  localparam logic [PHASE_COUNT_W-1:0] PHASE_LOCKN_RESET = 16'd1024;
  localparam logic [PHASE_COUNT_W-1:0] PHASE_UNLOCKN_RESET = 16'd512;
  localparam logic [PHASE_WIDTH_W-1:0] PHASE_WIDTH_RESET = 8'd64;

  typedef logic [PHASE_W-1:0] phase_t;

  // Loop settings, written only while the feature is disabled
  typedef struct packed {
    logic [PHASE_COUNT_W-1:0]    unlock_count;
    logic [PHASE_COUNT_W-1:0]    lock_count;
    logic [PHASE_COUNT_W-1:0]    settle;
    logic [PHASE_AMP_W-1:0]      amp;
    logic [PHASE_RANGE_W-1:0]    range;
    logic [PHASE_SHIFT_W-1:0]    ki_offset;
    logic [PHASE_SHIFT_W-1:0]    kp_offset;
    logic [PHASE_SHIFT_W-1:0]    lp_offset;
    logic [PHASE_DC_SHIFT_W-1:0] dc_shift;
  } phase_loop_cfg_t;

  // Settings of the unit
  typedef struct packed {
    phase_loop_cfg_t          loop;
    logic [PHASE_WIDTH_W-1:0] width;
    logic [PHASE_LEAD_W-1:0]  lead;
    logic                     enable;
  } phase_cfg_t;

  // Tracker states
  typedef enum logic [1:0] {
    TRACK_IDLE = 2'd0,
    TRACK_SEED = 2'd1,
    TRACK_RUN  = 2'd2
  } track_state_e;

  // Multiplier issues owed at a seed
  typedef enum logic [1:0] {
    ISSUE_RANGE = 2'd0,
    ISSUE_SEED  = 2'd1,
    ISSUE_DONE  = 2'd2
  } seed_issue_e;

  // State of one tracker as the registers show it
  typedef struct packed {
    logic signed [31:0] amp;
    phase_t             freq;
    logic [3:0]         bin;
    logic               seeding;
    logic               settled;
    logic               locked;
    logic               running;
  } phase_status_t;

endpackage
