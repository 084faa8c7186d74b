// Goertzel magnitude and log engine

module wk_goertzel_mag
  import wk_pkg::*;
#(
    parameter int NUM_BINS = 8,
    localparam int BIN_W = $clog2(NUM_BINS)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    output logic        [        BIN_W-1:0] o_index,
    input  logic signed [     GSTATE_W-1:0] i_s1,
    input  logic signed [     GSTATE_W-1:0] i_s2,
    input  coef_t                           i_coef,
    input  logic        [  BLOCK_LOG_W-1:0] i_block_log,
    input  logic                            i_window,
    input  logic        [WIDE_ENERGY_W-1:0] i_energy,
    output logic                            o_valid,
    output logic        [        BIN_W-1:0] o_index_out,
    output log_power_t                      o_power,
    output logic                            o_wide_valid,
    output log_power_t                      o_wide_power
);

  // Mantissas and products
  localparam int MANT_W = 24;
  localparam int HALF_W = MANT_W / 2;
  localparam int SHIFT_W = $clog2(GSTATE_W);
  localparam int MANT_EXP = GSTATE_W - MANT_W;
  localparam int SQUARE_W = 2 * MANT_W;
  localparam int SUM_W = SQUARE_W + 1;
  localparam int CROSS_DROP = 20;
  localparam int CROSS_W = SQUARE_W - CROSS_DROP;
  localparam int CROSS_LOW_W = CROSS_W / 2 + 1;
  localparam int POWER_FRAC = COEF_FRAC - CROSS_DROP;
  localparam int SCALED_W = COEF_W + CROSS_W;
  localparam int VALUE_W = SCALED_W - 1;

  // Log conversion
  localparam int NUM_BYTES = (VALUE_W + 7) / 8;
  localparam int PAD_W = 8 * NUM_BYTES;
  localparam int BYTE_POS_W = $clog2(NUM_BYTES);
  localparam int COARSE_W = 8 + 16;
  localparam int TABLE_INDEX_W = 8;
  localparam int TABLE_REST_W = 8;
  localparam int TABLE_BASE_W = 16;
  localparam int TABLE_STEP_W = 9;
  localparam int FRAC_W = TABLE_INDEX_W + TABLE_REST_W;
  localparam int EXP_W = 8;
  localparam int WINDOW_EXP = 2;
  localparam int PIPE_DEPTH = 13;

  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [VALUE_W-1:0] value_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  // Stage tokens
  typedef struct packed {
    logic             valid;
    logic             wide;
    logic [BIN_W-1:0] index;
  } token_t;

  // Read sequencer
  logic                                        busy_r;
  logic                                        wide_pending_r;
  logic        [                    BIN_W-1:0] index_r;
  token_t      [               PIPE_DEPTH-1:0] token_r;

  // Read and normalize
  logic signed [                 GSTATE_W-1:0] s1_r;
  logic signed [                 GSTATE_W-1:0] s2_r;
  coef_t                                       coef_read_r;
  logic        [                 GSTATE_W-2:0] magnitude_bits;
  logic        [                  SHIFT_W-1:0] shift_nxt;
  logic        [                  SHIFT_W-1:0] shift_r;
  logic signed [                 GSTATE_W-1:0] s1_norm_r;
  logic signed [                 GSTATE_W-1:0] s2_norm_r;
  coef_t                                       coef_norm_r;
  mant_t                                       m1_r;
  mant_t                                       m2_r;
  coef_t                                       coef_mant_r;
  logic        [                  SHIFT_W-1:0] shift_mant_r;

  // Products
  logic signed [              MANT_W+HALF_W:0] p11_high_r;
  logic signed [              MANT_W+HALF_W:0] p11_low_r;
  logic signed [              MANT_W+HALF_W:0] p22_high_r;
  logic signed [              MANT_W+HALF_W:0] p22_low_r;
  logic signed [              MANT_W+HALF_W:0] p12_high_r;
  logic signed [              MANT_W+HALF_W:0] p12_low_r;
  coef_t                                       coef_part_r;
  logic        [                  SHIFT_W-1:0] shift_part_r;
  square_t                                     a_r;
  square_t                                     b_r;
  square_t                                     q_r;
  coef_t                                       coef_sum_r;
  logic        [                  SHIFT_W-1:0] shift_sum_r;
  logic signed [                    SUM_W-1:0] ab_r;
  scaled_t                                     cross_high_r;
  scaled_t                                     cross_low_r;
  logic        [                  SHIFT_W-1:0] shift_cross_r;
  logic signed [                    SUM_W-1:0] ab_cross_r;
  scaled_t                                     cross_r;
  logic        [                  SHIFT_W-1:0] shift_power_r;
  scaled_t                                     power_scaled;
  value_t                                      value_r;
  exp_t                                        exp_r;

  // Log conversion
  logic        [                    PAD_W-1:0] padded;
  logic        [               BYTE_POS_W-1:0] byte_nxt;
  logic        [                 COARSE_W-1:0] coarse_r;
  logic        [                          2:0] bit_nxt;
  logic        [                   FRAC_W-1:0] fraction_nxt;
  exp_t                                        exp_lead_r;
  logic                                        zero_lead_r;
  logic        [             TABLE_REST_W-1:0] fraction_rest_r;
  exp_t                                        exp_frac_r;
  logic                                        zero_frac_r;
  logic        [             TABLE_BASE_W-1:0] table_base;
  logic        [             TABLE_STEP_W-1:0] table_step;
  logic        [             TABLE_BASE_W-1:0] table_base_r;
  logic        [             TABLE_STEP_W-1:0] table_step_r;
  logic        [             TABLE_BASE_W-1:0] base_r;
  logic        [TABLE_STEP_W+TABLE_REST_W-1:0] slope_r;
  exp_t                                        exp_table_r;
  logic                                        zero_table_r;
  logic        [               TABLE_BASE_W:0] log_fraction;
  logic        [              TABLE_INDEX_W:0] fraction_rounded_r;
  exp_t                                        exp_round_r;
  logic                                        zero_round_r;
  log_power_t                                  power_r;

  // Energy and block settings of the round
  logic        [              BLOCK_LOG_W-1:0] block_log;
  logic                                        window;

  assign block_log = i_block_log;
  assign window    = i_window;

  // Step the read index over the bins, then the wideband slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      wide_pending_r <= 1'b0;
      index_r        <= '0;
    end else if (i_start) begin
      busy_r         <= 1'b1;
      wide_pending_r <= 1'b0;
      index_r        <= '0;
    end else if (busy_r) begin
      if (index_r == BIN_W'(NUM_BINS - 1)) begin
        busy_r         <= 1'b0;
        wide_pending_r <= 1'b1;
        index_r        <= '0;
      end else begin
        index_r <= index_r + BIN_W'(1);
      end
    end else begin
      wide_pending_r <= 1'b0;
    end
  end

  assign o_index = index_r;

  // Carry each slot's token down the pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r <= '0;
    end else begin
      token_r[0].valid <= busy_r || wide_pending_r;
      token_r[0].wide  <= wide_pending_r;
      token_r[0].index <= index_r;
      for (int stage = 1; stage < PIPE_DEPTH; stage++) begin
        token_r[stage] <= token_r[stage-1];
      end
    end
  end

  // Register the bin states
  always_ff @(posedge i_clk) begin
    s1_r        <= i_s1;
    s2_r        <= i_s2;
    coef_read_r <= i_coef;
  end

  // Find the shift that puts the larger state's top bit just below the sign
  always_comb begin
    magnitude_bits = (s1_r[GSTATE_W-2:0] ^ {(GSTATE_W - 1) {s1_r[GSTATE_W-1]}}) |
        (s2_r[GSTATE_W-2:0] ^ {(GSTATE_W - 1) {s2_r[GSTATE_W-1]}});
    shift_nxt = SHIFT_W'(GSTATE_W - 1);
    for (int bit_index = 0; bit_index < GSTATE_W - 1; bit_index++) begin
      if (magnitude_bits[bit_index]) shift_nxt = SHIFT_W'(GSTATE_W - 2 - bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r     <= shift_nxt;
    s1_norm_r   <= s1_r;
    s2_norm_r   <= s2_r;
    coef_norm_r <= coef_read_r;
  end

  // Take the top 24 bits of both shifted states
  always_ff @(posedge i_clk) begin
    m1_r         <= MANT_W'((s1_norm_r <<< shift_r) >>> (GSTATE_W - MANT_W));
    m2_r         <= MANT_W'((s2_norm_r <<< shift_r) >>> (GSTATE_W - MANT_W));
    coef_mant_r  <= coef_norm_r;
    shift_mant_r <= shift_r;
  end

  // Form half products of the three squares and cross terms
  always_ff @(posedge i_clk) begin
    p11_high_r   <= (MANT_W + HALF_W + 1)'(m1_r * $signed(m1_r[MANT_W-1:HALF_W]));
    p11_low_r    <= (MANT_W + HALF_W + 1)'(m1_r * $signed({1'b0, m1_r[HALF_W-1:0]}));
    p22_high_r   <= (MANT_W + HALF_W + 1)'(m2_r * $signed(m2_r[MANT_W-1:HALF_W]));
    p22_low_r    <= (MANT_W + HALF_W + 1)'(m2_r * $signed({1'b0, m2_r[HALF_W-1:0]}));
    p12_high_r   <= (MANT_W + HALF_W + 1)'(m1_r * $signed(m2_r[MANT_W-1:HALF_W]));
    p12_low_r    <= (MANT_W + HALF_W + 1)'(m1_r * $signed({1'b0, m2_r[HALF_W-1:0]}));
    coef_part_r  <= coef_mant_r;
    shift_part_r <= shift_mant_r;
  end

  // Add the halves
  always_ff @(posedge i_clk) begin
    a_r         <= (square_t'(p11_high_r) <<< HALF_W) + square_t'(p11_low_r);
    b_r         <= (square_t'(p22_high_r) <<< HALF_W) + square_t'(p22_low_r);
    q_r         <= (square_t'(p12_high_r) <<< HALF_W) + square_t'(p12_low_r);
    coef_sum_r  <= coef_part_r;
    shift_sum_r <= shift_part_r;
  end

  // Multiply the cross term by the coefficient in two halves
  always_ff @(posedge i_clk) begin
    logic signed [CROSS_W-1:0] cross_term;
    cross_term = CROSS_W'(q_r >>> CROSS_DROP);
    cross_high_r <= scaled_t'(coef_sum_r * $signed(cross_term[CROSS_W-1:CROSS_LOW_W]));
    cross_low_r <= scaled_t'(coef_sum_r * $signed({1'b0, cross_term[CROSS_LOW_W-1:0]}));
    ab_r <= SUM_W'(a_r) + SUM_W'(b_r);
    shift_cross_r <= shift_sum_r;
  end

  always_ff @(posedge i_clk) begin
    cross_r       <= (cross_high_r <<< CROSS_LOW_W) + cross_low_r;
    ab_cross_r    <= ab_r;
    shift_power_r <= shift_cross_r;
  end

  // Subtract the cross term, or take the wideband energy
  assign power_scaled = (scaled_t'(ab_cross_r) <<< POWER_FRAC) - cross_r;

  always_ff @(posedge i_clk) begin
    if (token_r[6].wide) begin
      value_r <= value_t'(i_energy);
      exp_r   <= -exp_t'(block_log);
    end else begin
      value_r <= (power_scaled > 0) ? value_t'(power_scaled) : '0;
      exp_r <= exp_t'(2 * MANT_EXP - POWER_FRAC) - exp_t'({shift_power_r, 1'b0}) -
          exp_t'({block_log, 1'b0}) +
          (window ? exp_t'(WINDOW_EXP) : exp_t'(0));
    end
  end

  // Shift the leading byte to the top
  always_comb begin
    padded   = PAD_W'(value_r);
    byte_nxt = '0;
    for (int byte_index = 0; byte_index < NUM_BYTES; byte_index++) begin
      if (padded[byte_index*8+:8] != '0) byte_nxt = BYTE_POS_W'(byte_index);
    end
  end

  always_ff @(posedge i_clk) begin
    coarse_r <= COARSE_W'((padded << (8 * (NUM_BYTES - 1 - 32'(byte_nxt)))) >> (PAD_W - COARSE_W));
    exp_lead_r <= exp_r + exp_t'({byte_nxt, 3'b000});
    zero_lead_r <= (value_r == '0);
  end

  // Shift the leading bit to the top and keep the fraction below it
  always_comb begin
    bit_nxt = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (coarse_r[COARSE_W-8+bit_index]) bit_nxt = 3'(bit_index);
    end
  end

  assign fraction_nxt = FRAC_W'((coarse_r << (3'd7 - bit_nxt)) >> (COARSE_W - 1 - FRAC_W));

  // Look up the log of the fraction as it is registered. Looked up from the
  // register, the table's fan-out and the multiply behind it had no margin at
  // 16 sites.
  wk_log2_table u_table (
      .i_index(fraction_nxt[FRAC_W-1-:TABLE_INDEX_W]),
      .o_base (table_base),
      .o_step (table_step)
  );

  always_ff @(posedge i_clk) begin
    fraction_rest_r <= fraction_nxt[TABLE_REST_W-1:0];
    table_base_r    <= table_base;
    table_step_r    <= table_step;
    exp_frac_r      <= exp_lead_r + exp_t'(bit_nxt);
    zero_frac_r     <= zero_lead_r;
  end

  always_ff @(posedge i_clk) begin
    base_r       <= table_base_r;
    slope_r      <= table_step_r * fraction_rest_r;
    exp_table_r  <= exp_frac_r;
    zero_table_r <= zero_frac_r;
  end

  // Interpolate and round to 8 fraction bits
  assign log_fraction = {1'b0, base_r} + (TABLE_BASE_W + 1)'(slope_r >> TABLE_REST_W) +
      (TABLE_BASE_W + 1)'(1 << (TABLE_BASE_W - LOG_POWER_FRAC - 1));

  always_ff @(posedge i_clk) begin
    fraction_rounded_r <= (TABLE_INDEX_W + 1)'(log_fraction >> LOG_POWER_FRAC);
    exp_round_r        <= exp_table_r;
    zero_round_r       <= zero_table_r;
  end

  // Join the exponent and the fraction
  always_ff @(posedge i_clk) begin
    if (zero_round_r) begin
      power_r <= log_power_t'(-32768);
    end else begin
      power_r <= log_power_t'({exp_round_r, LOG_POWER_FRAC'(0)}) + log_power_t'(fraction_rounded_r);
    end
  end

  // Outputs
  assign o_valid      = token_r[PIPE_DEPTH-1].valid && !token_r[PIPE_DEPTH-1].wide;
  assign o_index_out  = token_r[PIPE_DEPTH-1].index;
  assign o_power      = power_r;
  assign o_wide_valid = token_r[PIPE_DEPTH-1].valid && token_r[PIPE_DEPTH-1].wide;
  assign o_wide_power = power_r;

  // Checks
`ifndef SYNTHESIS
  initial begin
    assert (NUM_BINS >= 2)
    else $error("wk_goertzel_mag: at least two bins are needed");
  end

  a_start_idle :
  assert property (@(posedge i_clk) !i_rst_n || !i_start || (!busy_r && !wide_pending_r));

  a_one_output :
  assert property (@(posedge i_clk) !i_rst_n || !(o_valid && o_wide_valid));
`endif

endmodule
