// Damping types

package wk_damp_pkg;
  import wk_pkg::*;

  localparam int NUM_SETS = 2;
  localparam int NUM_BUCKETS = 2;
  localparam int BUCKET_MAIN = 0;
  localparam int BUCKET_PEAK = 1;
  localparam int PULSE_W = PULSE_LEN_W + 1;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'h002D;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam logic [LFSR_W-1:0] LFSR_SEED_STEP = 16'h0101;

  // Damping region offsets
  localparam logic [11:0] REG_DAMP_CTRL = 12'h000;
  localparam logic [11:0] REG_DAMP_PULSE = 12'h004;
  localparam logic [11:0] REG_DAMP_TIGHT = 12'h008;
  localparam logic [11:0] REG_DAMP_SET = 12'h100;

  // Reset values
  localparam logic [PULSE_LEN_W-1:0] RESET_LENGTH = 8'd16;
  localparam logic [PULSE_LEN_W-1:0] RESET_LENGTH_SPREAD = 8'h0F;
  localparam logic [PULSE_LEN_W-1:0] RESET_DELAY_SPREAD = 8'h3F;

  typedef logic [CURRENT_W-1:0] rate_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic signed [CREDIT_W:0] margin_t;

  // One parameter set of a domain
  typedef struct packed {
    credit_t peak_depth;
    credit_t main_depth;
    rate_t   peak_rate;
    rate_t   main_rate;
  } damp_set_t;

  // Damping settings, sets indexed by set then domain
  typedef struct packed {
    logic [PULSE_LEN_W-1:0]                    delay_spread;
    logic [PULSE_LEN_W-1:0]                    length_spread;
    logic [PULSE_LEN_W-1:0]                    length;
    logic [NUM_DOMAINS-1:0]                    enable;
    damp_set_t [NUM_SETS-1:0][NUM_DOMAINS-1:0] sets;
  } damp_cfg_t;

  // Reset seed of the LFSR of a core
  function automatic logic [LFSR_W-1:0] lfsr_seed(input logic [LFSR_W-1:0] core);
    return LFSR_SEED ^ (LFSR_SEED_STEP * core);
  endfunction

endpackage
