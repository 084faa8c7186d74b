// Phase tracker of one site

module wk_phase_lane
  import wk_pkg::*;
  import wk_phase_pkg::*;
#(
    parameter int NUM_BINS = 8
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_enable,
    input  logic                                i_site_enable,
    input  logic                                i_site_fault,
    input  phase_loop_cfg_t                     i_loop,
    input  logic            [PHASE_WIDTH_W-1:0] i_width,
    input  cal_t                                i_sample,
    input  logic            [     NUM_BINS-1:0] i_bin_flag,
    input  logic            [  PHASE_BIN_W-1:0] i_best_bin,
    input  freq_word_t                          i_best_word,
    input  logic            [      DECIM_W-1:0] i_ratio,
    input  logic            [  BLOCK_LOG_W-1:0] i_block_log,
    input  logic                                i_slot,
    input  phase_t                              i_product,
    output logic                                o_seed_pending,
    output phase_t                              o_seed_operand,
    output logic            [      DECIM_W-1:0] o_seed_ratio,
    output logic                                o_request,
    output logic                                o_gained,
    output logic                                o_lost,
    output phase_status_t                       o_status
);

  localparam int MIX_W = PHASE_SAMPLE_W + PHASE_TABLE_W;
  localparam int FILTER_LOW_W = PHASE_FILTER_W / 2;
  localparam int FILTER_HIGH_W = PHASE_FILTER_W - FILTER_LOW_W;
  localparam int COUNT_LOW_W = PHASE_LOCK_W / 2;
  localparam int COUNT_HIGH_W = PHASE_LOCK_W - COUNT_LOW_W;
  localparam int VALUE_W = PHASE_FILTER_W - PHASE_FILTER_FRAC;
  localparam int LOCK_W = VALUE_W + 4;
  localparam int NORM_W = PHASE_FILTER_W + PHASE_ERROR_FRAC;
  localparam int GAIN_SHIFT = PHASE_W - PHASE_ERROR_FRAC;
  localparam int ERROR_GAIN_W = PHASE_ERROR_W + GAIN_SHIFT;
  localparam int INT_GAIN_SHIFT = GAIN_SHIFT + PHASE_FREQ_FRAC;
  localparam int INT_GAIN_W = PHASE_ERROR_W + INT_GAIN_SHIFT;
  localparam int INTEG_W = PHASE_W + PHASE_FREQ_FRAC;
  localparam int SUM_W = INTEG_W + 4;
  localparam int SCALE_W = $clog2(PHASE_SCALE_MAX + 1);
  localparam int DC_LEVEL_W = PHASE_DC_W - 8;
  localparam int FLAGS_W = 1 << PHASE_BIN_W;
  localparam int TAKE_EDGES = PHASE_MUL_LATENCY + 1;
  localparam logic [PHASE_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [PHASE_LOCK_W-1:0] LOCK_MAX = '1;
  localparam logic [PHASE_SHIFT_W-1:0] SHIFT_MAX = '1;
  localparam logic [PHASE_INT_SHIFT_W-1:0] INT_SHIFT_MAX = PHASE_INT_SHIFT_W'(PHASE_INT_SHIFT_MAX);
  localparam logic [PHASE_FREQ_FRAC-1:0] FRAC_ZERO = '0;
  localparam logic [PHASE_FREQ_FRAC-1:0] FRAC_ONES = '1;
  localparam logic signed [DC_LEVEL_W-1:0] LEVEL_HIGH = DC_LEVEL_W'((1 << (PHASE_SAMPLE_W - 1)) - 1);
  localparam logic signed [DC_LEVEL_W-1:0] LEVEL_LOW = -DC_LEVEL_W'(1 << (PHASE_SAMPLE_W - 1));
  localparam logic [PHASE_W-1:0] HALF_TURN = PHASE_W'(1) << (PHASE_W - 1);

  typedef logic signed [PHASE_TABLE_W-1:0] table_value_t;
  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [PHASE_FILTER_W-1:0] filter_t;
  typedef logic [INTEG_W-1:0] integ_t;

  // Effective shift, limited to 31
  function automatic logic [PHASE_SHIFT_W-1:0] limit_shift(input logic [PHASE_SHIFT_W+1:0] total);
    return (total > (PHASE_SHIFT_W + 2)'(SHIFT_MAX)) ? SHIFT_MAX : total[PHASE_SHIFT_W-1:0];
  endfunction

  // Integral shift, limited to 39
  function automatic logic [PHASE_INT_SHIFT_W-1:0] limit_int_shift(
      input logic [PHASE_INT_SHIFT_W:0] total);
    return (total > (PHASE_INT_SHIFT_W + 1)'(INT_SHIFT_MAX)) ? INT_SHIFT_MAX : total[PHASE_INT_SHIFT_W-1:0];
  endfunction

  // Steps of the lock count scale, min(max(K - 6, 0), 8)
  function automatic logic [SCALE_W-1:0] count_scale(input logic [PHASE_SHIFT_W-1:0] base);
    if (base <= PHASE_SHIFT_W'(PHASE_SCALE_BASE)) begin
      return '0;
    end else if (base >= PHASE_SHIFT_W'(PHASE_SCALE_BASE + PHASE_SCALE_MAX)) begin
      return SCALE_W'(PHASE_SCALE_MAX);
    end
    return SCALE_W'(base - PHASE_SHIFT_W'(PHASE_SCALE_BASE));
  endfunction

  // Negate in two halves, the upper one formed with and without the lower carry
  function automatic filter_t negate_halves(input filter_t value);
    logic [FILTER_LOW_W-1:0] low;
    logic [FILTER_HIGH_W-1:0] high_plain;
    logic [FILTER_HIGH_W-1:0] high_carry;
    low = -value[FILTER_LOW_W-1:0];
    high_plain = ~value[PHASE_FILTER_W-1:FILTER_LOW_W];
    high_carry = -value[PHASE_FILTER_W-1:FILTER_LOW_W];
    return {(value[FILTER_LOW_W-1:0] == '0) ? high_carry : high_plain, low};
  endfunction

  // Add 2 to a count in two halves, with the carry out on top
  function automatic logic [PHASE_LOCK_W:0] plus_two(input logic [PHASE_LOCK_W-1:0] value);
    logic [COUNT_LOW_W:0] low;
    logic [COUNT_HIGH_W:0] high_plain;
    logic [COUNT_HIGH_W:0] high_carry;
    low = {1'b0, value[COUNT_LOW_W-1:0]} + (COUNT_LOW_W + 1)'(2);
    high_plain = {1'b0, value[PHASE_LOCK_W-1:COUNT_LOW_W]};
    high_carry = {1'b0, value[PHASE_LOCK_W-1:COUNT_LOW_W]} + (COUNT_HIGH_W + 1)'(1);
    return {low[COUNT_LOW_W] ? high_carry : high_plain, low[COUNT_LOW_W-1:0]};
  endfunction

  // Leading zeros of a word, 31 for zero
  function automatic logic [PHASE_SHIFT_W-1:0] leading_zeros(input phase_t value);
    logic [PHASE_SHIFT_W-1:0] zeros;
    zeros = SHIFT_MAX;
    for (int bit_index = 0; bit_index < PHASE_W; bit_index++) begin
      if (value[bit_index]) begin
        zeros = PHASE_SHIFT_W'(PHASE_W - 1 - bit_index);
      end
    end
    return zeros;
  endfunction

  // Index of the highest set bit, 0 for zero
  function automatic logic [PHASE_SHIFT_W-1:0] highest_bit(input logic [PHASE_FILTER_W-1:0] value);
    logic [PHASE_SHIFT_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < PHASE_FILTER_W; bit_index++) begin
      if (value[bit_index]) begin
        index = PHASE_SHIFT_W'(bit_index);
      end
    end
    return index;
  endfunction

  logic                                 active;
  logic                                 settled;
  logic                                 flagged;
  logic                                 bin_flagged;
  logic         [          FLAGS_W-1:0] flags_padded;

  // DC blocker
  cal_t                                 dc_prev_r;
  logic signed  [       PHASE_DC_W-1:0] dc_state_r;
  logic signed  [       PHASE_DC_W-1:0] dc_state_nxt;
  logic signed  [   PHASE_SAMPLE_W-1:0] dc_out_r;
  logic signed  [   PHASE_SAMPLE_W-1:0] dc_out_nxt;
  logic signed  [     PHASE_SAMPLE_W:0] dc_step;
  logic         [ PHASE_DC_SHIFT_W-1:0] dc_shift_r;
  logic         [   PHASE_DC_SHIFT_W:0] dc_shift_sum;
  logic signed  [       DC_LEVEL_W-1:0] dc_level;
  logic         [    PHASE_COUNT_W-1:0] settle_r;
  logic         [    PHASE_COUNT_W-1:0] settle_nxt;

  // Start, run and stop
  track_state_e                         state_r;
  track_state_e                         state_nxt;
  logic                                 run_on;
  logic                                 load;
  logic                                 issue;
  logic                                 range_issue;
  logic                                 seed_issue;
  seed_issue_e                          issue_r;
  seed_issue_e                          issue_nxt;
  logic         [       TAKE_EDGES-1:0] range_pipe_r;
  logic         [       TAKE_EDGES-1:0] seed_pipe_r;
  logic         [       TAKE_EDGES-1:0] lead_pipe_r;
  logic                                 range_take;
  logic                                 seed_take;
  logic         [      PHASE_BIN_W-1:0] bin_r;
  freq_word_t                           word_r;
  logic         [          DECIM_W-1:0] ratio_r;
  logic         [    PHASE_SHIFT_W-1:0] range_shift;
  phase_t                               range_operand_r;
  phase_t                               range_r;
  logic         [    PHASE_SHIFT_W-1:0] base_r;
  phase_t                               low_r;
  phase_t                               high_r;
  logic         [            PHASE_W:0] seed_high;

  // Lock
  logic                                 lock_r;
  logic                                 lock_nxt;
  logic                                 lock_good;
  logic                                 lock_bad;
  logic                                 lock_reach_r;
  logic                                 unlock_reach_r;
  logic                                 freq_clear;
  logic         [          SCALE_W-1:0] scale;
  logic         [     PHASE_LOCK_W-1:0] lock_limit_r;
  logic         [     PHASE_LOCK_W-1:0] unlock_limit_r;
  logic         [     PHASE_LOCK_W-1:0] count_r;
  logic         [     PHASE_LOCK_W-1:0] count_nxt;
  logic         [     PHASE_LOCK_W-1:0] count_up;
  logic         [       PHASE_LOCK_W:0] count_two;
  logic                                 lock_reach_nxt;
  logic                                 unlock_reach_nxt;
  logic signed  [           LOCK_W-1:0] value_i;
  logic signed  [           LOCK_W-1:0] value_q;
  logic signed  [           LOCK_W-1:0] amp_min;

  // Loop
  logic                                 loop_clear;
  logic                                 loop_run;
  logic         [    PHASE_SHIFT_W-1:0] low_pass_shift;
  logic         [    PHASE_SHIFT_W-1:0] prop_shift;
  logic         [PHASE_INT_SHIFT_W-1:0] int_shift;
  logic         [    PHASE_INDEX_W-1:0] table_index;
  logic         [                  1:0] sin_quadrant;
  logic         [                  1:0] cos_quadrant;
  logic         [    PHASE_INDEX_W-2:0] sin_offset;
  logic         [    PHASE_INDEX_W-2:0] cos_offset;
  logic         [  PHASE_QUARTER_W-1:0] sin_quarter;
  logic         [  PHASE_QUARTER_W-1:0] cos_quarter;
  table_value_t                         cos_nxt;
  table_value_t                         sin_nxt;
  table_value_t                         cos_r;
  table_value_t                         sin_r;
  mix_t                                 mix_i_r;
  mix_t                                 mix_q_r;
  filter_t                              mix_i_scaled;
  filter_t                              mix_q_scaled;
  logic         [   PHASE_FILTER_W-1:0] shift_mask;
  logic                                 borrow_i;
  logic                                 borrow_q;
  filter_t                              filter_i_r;
  filter_t                              filter_q_r;
  filter_t                              filter_i_nxt;
  filter_t                              filter_q_nxt;
  logic signed  [     PHASE_FILTER_W:0] sum_iq;
  logic signed  [     PHASE_FILTER_W:0] diff_iq;
  filter_t                              neg_i;
  filter_t                              neg_q;
  logic         [   PHASE_FILTER_W-1:0] abs_i;
  logic         [   PHASE_FILTER_W-1:0] abs_q;
  logic                                 i_larger;
  logic         [   PHASE_FILTER_W-1:0] norm_r;
  filter_t                              neg_q_r;
  logic                                 zero_r;
  logic         [    PHASE_SHIFT_W-1:0] lead_bit_r;
  filter_t                              error_in_r;
  logic signed  [           NORM_W-1:0] error_scaled;
  logic signed  [    PHASE_ERROR_W-1:0] error_norm;
  logic signed  [    PHASE_ERROR_W-1:0] error_r;
  logic signed  [     ERROR_GAIN_W-1:0] error_gain;
  logic signed  [       INT_GAIN_W-1:0] error_int;
  logic signed  [       INT_GAIN_W-1:0] int_step;
  logic signed  [            SUM_W-1:0] freq_sum;
  integ_t                               freq_low;
  integ_t                               freq_high;
  integ_t                               freq_nxt;
  integ_t                               freq_r;
  phase_t                               freq;
  phase_t                               prop_r;
  phase_t                               step_r;
  phase_t                               theta_r;

  // Request
  phase_t                               lead_r;
  logic         [    PHASE_WIDTH_W-1:0] window_top;
  logic                                 in_window;
  logic                                 request_r;
  logic                                 request_nxt;

  // Qualify the tracker and its flags
  assign active = i_enable && i_site_enable && !i_site_fault;
  assign settled = settle_r >= i_loop.settle;
  assign flags_padded = FLAGS_W'(i_bin_flag);
  assign flagged = |i_bin_flag;
  assign bin_flagged = flags_padded[bin_r];

  // Step the DC blocker
  assign dc_step = $signed({1'b0, i_sample}) - $signed({1'b0, dc_prev_r});
  assign dc_state_nxt = dc_state_r + (PHASE_DC_W'(dc_step) <<< 8) - (dc_state_r >>> dc_shift_r);
  assign dc_level = dc_state_r[PHASE_DC_W-1:8];

  always_comb begin
    if (dc_level > LEVEL_HIGH) begin
      dc_out_nxt = LEVEL_HIGH[PHASE_SAMPLE_W-1:0];
    end else if (dc_level < LEVEL_LOW) begin
      dc_out_nxt = LEVEL_LOW[PHASE_SAMPLE_W-1:0];
    end else begin
      dc_out_nxt = dc_level[PHASE_SAMPLE_W-1:0];
    end
  end

  assign settle_nxt   = (settle_r == COUNT_MAX) ? COUNT_MAX : settle_r + 1'b1;

  // Move the pole towards 1 as the base grows, to hold the blocker's phase lead at low tones
  assign dc_shift_sum = (PHASE_DC_SHIFT_W + 1)'(i_loop.dc_shift) + (PHASE_DC_SHIFT_W + 1)'(scale);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_shift_r <= '0;
    end else begin
      dc_shift_r <= dc_shift_sum[PHASE_DC_SHIFT_W] ? '1 : dc_shift_sum[PHASE_DC_SHIFT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_prev_r  <= '0;
      dc_state_r <= '0;
      dc_out_r   <= '0;
      settle_r   <= '0;
    end else if (!active) begin
      dc_prev_r  <= i_sample;
      dc_state_r <= '0;
      dc_out_r   <= '0;
      settle_r   <= '0;
    end else begin
      dc_prev_r  <= i_sample;
      dc_state_r <= dc_state_nxt;
      dc_out_r   <= dc_out_nxt;
      settle_r   <= settle_nxt;
    end
  end

  // Judge lock on Iv and Qv
  assign value_i = LOCK_W'($signed(filter_i_r[PHASE_FILTER_W-1:PHASE_FILTER_FRAC]));
  assign value_q = LOCK_W'($signed(filter_q_r[PHASE_FILTER_W-1:PHASE_FILTER_FRAC]));
  assign amp_min = $signed({{(LOCK_W - PHASE_AMP_W) {1'b0}}, i_loop.amp});

  // Lock is gained only while F is clear of its clamp edges, inside which it always lies in TRACK
  assign freq_clear = (freq != low_r) && (freq != high_r);

  // Compare Qv and -Qv separately so that no absolute value sits before the compare
  assign lock_good = (value_i > 0) && ((value_q <<< 3) < value_i) && (-(value_q <<< 3) < value_i) &&
      (value_i >= amp_min) && freq_clear;
  assign lock_bad = (value_i <= 0) || ((value_q <<< 2) >= value_i) ||
      (-(value_q <<< 2) >= value_i) || ((value_i <<< 1) < amp_min);

  // Scale the lock counts with the base
  assign scale = count_scale(base_r);

  // Compare the next count with the lock counts a cycle ahead, because the lock bit feeds the
  // enable of every loop register, and hold the scaled counts in registers of their own. The
  // counts change only while the feature is disabled, when the tracker is idle, and the base only
  // at a seed, after which I stays 0 for three edges and lock cannot be good, so the compare is
  // exact in every cycle in which its result is used.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_limit_r   <= '0;
      unlock_limit_r <= '0;
      lock_reach_r   <= 1'b0;
      unlock_reach_r <= 1'b0;
    end else begin
      lock_limit_r   <= PHASE_LOCK_W'(i_loop.lock_count) << scale;
      unlock_limit_r <= PHASE_LOCK_W'(i_loop.unlock_count) << scale;
      lock_reach_r   <= lock_reach_nxt;
      unlock_reach_r <= unlock_reach_nxt;
    end
  end

  // Form the next lock bit and its count. In lock the count leaks down on every cycle that is
  // not bad instead of restarting, because a tone that has moved away beats through the good
  // cone once a beat period and would otherwise never complete a run of bad cycles.
  always_comb begin
    lock_nxt = lock_r;
    if (!active || (state_r != TRACK_RUN)) begin
      lock_nxt = 1'b0;
    end else if (!lock_r && lock_good && lock_reach_r) begin
      lock_nxt = 1'b1;
    end else if (lock_r && lock_bad && unlock_reach_r) begin
      lock_nxt = 1'b0;
    end
  end

  // Take whether the next count plus one reaches each limit from the count
  // itself, for each choice of the next count, so that neither sum waits for
  // the choice.
  assign count_up  = (count_r == LOCK_MAX) ? LOCK_MAX : count_r + 1'b1;
  assign count_two = plus_two(count_r);

  always_comb begin
    if ((lock_nxt != lock_r) || (state_r != TRACK_RUN)) begin
      count_nxt = '0;
      lock_reach_nxt = lock_limit_r <= PHASE_LOCK_W'(1);
      unlock_reach_nxt = unlock_limit_r <= PHASE_LOCK_W'(1);
    end else if ((lock_good && !lock_r) || (lock_bad && lock_r)) begin
      count_nxt = count_up;
      lock_reach_nxt = (count_r == LOCK_MAX) || (count_two >= {1'b0, lock_limit_r});
      unlock_reach_nxt = (count_r == LOCK_MAX) || (count_two >= {1'b0, unlock_limit_r});
    end else if (lock_r && (count_r != '0)) begin
      count_nxt = count_r - 1'b1;
      lock_reach_nxt = count_r >= lock_limit_r;
      unlock_reach_nxt = count_r >= unlock_limit_r;
    end else begin
      count_nxt = '0;
      lock_reach_nxt = lock_limit_r <= PHASE_LOCK_W'(1);
      unlock_reach_nxt = unlock_limit_r <= PHASE_LOCK_W'(1);
    end
  end

  // Start, run on, restart or stop
  assign run_on = active && (state_r != TRACK_IDLE) && (lock_nxt || bin_flagged);

  always_comb begin
    state_nxt = state_r;
    load = 1'b0;
    if (!active) begin
      state_nxt = TRACK_IDLE;
    end else if (state_r == TRACK_IDLE) begin
      if (flagged && settled) begin
        state_nxt = TRACK_SEED;
        load = 1'b1;
      end
    end else if (run_on) begin
      if (seed_take) begin
        state_nxt = TRACK_RUN;
      end
    end else if (flagged) begin
      state_nxt = TRACK_SEED;
      load = 1'b1;
    end else begin
      state_nxt = TRACK_IDLE;
    end
  end

  // Issue in the slot, the range and then the seed while they are owed, and the lead otherwise
  assign o_seed_pending = (state_r == TRACK_SEED) && (issue_r != ISSUE_DONE);
  assign issue = i_slot && o_seed_pending;
  assign range_issue = issue && (issue_r == ISSUE_RANGE);
  assign seed_issue = issue && (issue_r == ISSUE_SEED);

  // A restart at the issue edge wins over the issue, so that the new bin gets its own range and seed
  always_comb begin
    issue_nxt = issue_r;
    if (load) begin
      issue_nxt = ISSUE_RANGE;
    end else if (range_issue) begin
      issue_nxt = ISSUE_SEED;
    end else if (seed_issue) begin
      issue_nxt = ISSUE_DONE;
    end
  end

  // Shift the range so that the seed's product shift leaves RANGE * RECIP(R) >> log2 N. RANGE
  // changes only while the tracker is idle, so the operand is formed once, at the start.
  assign range_shift = PHASE_SHIFT_W'(PHASE_PRODUCT_SHIFT) - PHASE_SHIFT_W'(i_block_log);
  assign o_seed_operand = (issue_r == ISSUE_RANGE) ? range_operand_r : phase_t'(word_r);

  // Take a range or a seed still owed to this run, at the edge after the one that writes its product
  assign range_take = range_pipe_r[TAKE_EDGES-1] && run_on;
  assign seed_take = i_rst_n && seed_pipe_r[TAKE_EDGES-1] && run_on;
  assign seed_high = {1'b0, i_product} + {1'b0, range_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= TRACK_IDLE;
      issue_r         <= ISSUE_RANGE;
      range_pipe_r    <= '0;
      seed_pipe_r     <= '0;
      lead_pipe_r     <= '0;
      bin_r           <= '0;
      word_r          <= '0;
      ratio_r         <= '0;
      range_operand_r <= '0;
      range_r         <= '0;
      base_r          <= '0;
      low_r           <= '0;
      high_r          <= '0;
      lead_r          <= '0;
      lock_r          <= 1'b0;
      count_r         <= '0;
      request_r       <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      issue_r      <= issue_nxt;
      range_pipe_r <= {range_pipe_r[TAKE_EDGES-2:0], range_issue} & {TAKE_EDGES{run_on}};
      seed_pipe_r  <= {seed_pipe_r[TAKE_EDGES-2:0], seed_issue} & {TAKE_EDGES{run_on}};
      lead_pipe_r  <= {lead_pipe_r[TAKE_EDGES-2:0], i_slot && !issue};
      lock_r       <= lock_nxt;
      count_r      <= count_nxt;
      request_r    <= request_nxt;
      if (load) begin
        bin_r           <= i_best_bin;
        word_r          <= i_best_word;
        ratio_r         <= i_ratio;
        range_operand_r <= phase_t'(i_loop.range) << range_shift;
      end
      if (range_take) begin
        range_r <= i_product;
      end
      if (seed_take) begin
        base_r <= leading_zeros(i_product);
        low_r  <= (i_product > range_r) ? i_product - range_r : '0;
        high_r <= seed_high[PHASE_W] ? '1 : seed_high[PHASE_W-1:0];
      end
      if (lead_pipe_r[TAKE_EDGES-1]) begin
        lead_r <= i_product;
      end
    end
  end

  // Effective shifts
  assign low_pass_shift = limit_shift(
      (PHASE_SHIFT_W + 2)'(base_r) + (PHASE_SHIFT_W + 2)'(i_loop.lp_offset)
  );
  assign prop_shift = limit_shift(
      (PHASE_SHIFT_W + 2)'(base_r) + (PHASE_SHIFT_W + 2)'(i_loop.kp_offset)
  );
  assign int_shift = limit_int_shift(
      (PHASE_INT_SHIFT_W + 1)'({base_r, 1'b0}) + (PHASE_INT_SHIFT_W + 1)'(i_loop.ki_offset)
  );

  // Look up COS and SIN by quadrant
  assign table_index = theta_r[PHASE_W-1-:PHASE_INDEX_W];
  assign sin_quadrant = table_index[PHASE_INDEX_W-1-:2];
  assign cos_quadrant = sin_quadrant + 1'b1;
  assign sin_offset = sin_quadrant[0] ? (PHASE_INDEX_W - 1)'(64) - table_index[PHASE_INDEX_W-3:0] :
      {1'b0, table_index[PHASE_INDEX_W-3:0]};
  assign cos_offset = cos_quadrant[0] ? (PHASE_INDEX_W - 1)'(64) - table_index[PHASE_INDEX_W-3:0] :
      {1'b0, table_index[PHASE_INDEX_W-3:0]};

  wk_phase_table u_sin_table (
      .i_index(sin_offset),
      .o_value(sin_quarter)
  );

  wk_phase_table u_cos_table (
      .i_index(cos_offset),
      .o_value(cos_quarter)
  );

  assign sin_nxt = sin_quadrant[1] ? -$signed({1'b0, sin_quarter}) : $signed({1'b0, sin_quarter});
  assign cos_nxt = cos_quadrant[1] ? -$signed({1'b0, cos_quarter}) : $signed({1'b0, cos_quarter});

  // Filter the products into I and Q. The step (M - F) >>> s is formed as
  // (M >>> s) - (F >>> s), less 1 where the bits that the shift drops are
  // lower in M than in F. That keeps the subtraction out of the shifter's
  // input, where its carry chain and the shift missed the clock at 16 sites.
  assign mix_i_scaled = PHASE_FILTER_W'(mix_i_r) <<< PHASE_FILTER_FRAC;
  assign mix_q_scaled = PHASE_FILTER_W'(mix_q_r) <<< PHASE_FILTER_FRAC;
  assign shift_mask = ~({PHASE_FILTER_W{1'b1}} << low_pass_shift);
  assign borrow_i = (mix_i_scaled & shift_mask) < (filter_i_r & shift_mask);
  assign borrow_q = (mix_q_scaled & shift_mask) < (filter_q_r & shift_mask);
  assign filter_i_nxt = filter_i_r + (mix_i_scaled >>> low_pass_shift) -
      (filter_i_r >>> low_pass_shift) - filter_t'(borrow_i);
  assign filter_q_nxt = filter_q_r + (mix_q_scaled >>> low_pass_shift) -
      (filter_q_r >>> low_pass_shift) - filter_t'(borrow_q);

  // Pick the larger of |I| and |Q| from the sum and difference, with no negation before the compare
  assign neg_i = negate_halves(filter_i_r);
  assign neg_q = negate_halves(filter_q_r);
  assign abs_i = filter_i_r[PHASE_FILTER_W-1] ? neg_i : filter_i_r;
  assign abs_q = filter_q_r[PHASE_FILTER_W-1] ? neg_q : filter_q_r;
  assign sum_iq = (PHASE_FILTER_W + 1)'(filter_i_r) + (PHASE_FILTER_W + 1)'(filter_q_r);
  assign diff_iq = (PHASE_FILTER_W + 1)'(filter_i_r) - (PHASE_FILTER_W + 1)'(filter_q_r);

  always_comb begin
    unique case ({
      filter_i_r[PHASE_FILTER_W-1], filter_q_r[PHASE_FILTER_W-1]
    })
      2'b00:   i_larger = diff_iq >= 0;
      2'b01:   i_larger = sum_iq >= 0;
      2'b10:   i_larger = sum_iq <= 0;
      default: i_larger = diff_iq <= 0;
    endcase
  end

  // Normalize -Q by the leading one
  assign error_scaled = $signed({error_in_r, {PHASE_ERROR_FRAC{1'b0}}});
  assign error_norm = PHASE_ERROR_W'(error_scaled >>> lead_bit_r);

  // Scale the error for both gains
  assign error_gain = $signed({error_r, {GAIN_SHIFT{1'b0}}});
  assign error_int = $signed({error_r, {INT_GAIN_SHIFT{1'b0}}});
  assign int_step = error_int >>> int_shift;
  assign freq_sum = $signed({{(SUM_W - INTEG_W) {1'b0}}, freq_r}) + SUM_W'(int_step);

  // Clamp F to the seed's range, keeping the integrator's fraction inside it
  assign freq_low = {low_r, FRAC_ZERO};
  assign freq_high = {high_r, FRAC_ONES};

  always_comb begin
    if (freq_sum < $signed({{(SUM_W - INTEG_W) {1'b0}}, freq_low})) begin
      freq_nxt = freq_low;
    end else if (freq_sum > $signed({{(SUM_W - INTEG_W) {1'b0}}, freq_high})) begin
      freq_nxt = freq_high;
    end else begin
      freq_nxt = freq_sum[INTEG_W-1:0];
    end
  end

  assign freq = freq_r[INTEG_W-1-:PHASE_W];

  // Clear the loop in reset, outside TRACK and at a seed
  assign loop_clear = !i_rst_n || (state_nxt != TRACK_RUN) || seed_take;
  assign loop_run = (state_r == TRACK_RUN) && (state_nxt == TRACK_RUN);

  always_ff @(posedge i_clk) begin
    if (loop_clear) begin
      cos_r      <= '0;
      sin_r      <= '0;
      mix_i_r    <= '0;
      mix_q_r    <= '0;
      filter_i_r <= '0;
      filter_q_r <= '0;
      norm_r     <= '0;
      neg_q_r    <= '0;
      zero_r     <= 1'b0;
      lead_bit_r <= '0;
      error_in_r <= '0;
      error_r    <= '0;
      prop_r     <= '0;
      freq_r     <= seed_take ? {i_product, FRAC_ZERO} : '0;
      step_r     <= '0;
      theta_r    <= '0;
    end else if (loop_run) begin
      cos_r      <= cos_nxt;
      sin_r      <= sin_nxt;
      mix_i_r    <= MIX_W'(dc_out_r * cos_r);
      mix_q_r    <= MIX_W'(dc_out_r * sin_r);
      filter_i_r <= filter_i_nxt;
      filter_q_r <= filter_q_nxt;
      norm_r     <= i_larger ? abs_i : abs_q;
      neg_q_r    <= neg_q;
      zero_r     <= norm_r == '0;
      lead_bit_r <= highest_bit(norm_r);
      error_in_r <= neg_q_r;
      error_r    <= zero_r ? '0 : error_norm;
      prop_r     <= PHASE_W'(error_gain >>> prop_shift);
      freq_r     <= freq_nxt;
      step_r     <= freq + prop_r;
      theta_r    <= theta_r + step_r;
    end
  end

  // Request while the predicted phase is in the window
  assign window_top = PHASE_WIDTH_W'((theta_r + lead_r + {i_width, {(PHASE_W - PHASE_WIDTH_W - 1) {1'b0}}} +
      HALF_TURN) >> (PHASE_W - PHASE_WIDTH_W));
  assign in_window = window_top < i_width;
  assign request_nxt = lock_nxt && (value_i >= amp_min) && in_window;

  assign o_seed_ratio = ratio_r;
  assign o_request = request_r;
  assign o_gained = lock_nxt && !lock_r;
  assign o_lost = !lock_nxt && lock_r;

  always_comb begin
    o_status         = '0;
    o_status.amp     = 32'(value_i);
    o_status.freq    = freq;
    o_status.bin     = bin_r;
    o_status.seeding = state_r == TRACK_SEED;
    o_status.settled = settled;
    o_status.locked  = lock_r;
    o_status.running = state_r != TRACK_IDLE;
  end

  // Assertions in one-expression form, so that a proof reads them too.
  // They are kept out of synthesis but not out of a proof, which defines
  // SYNTHESIS as well as FORMAL.
`ifndef SYNTHESIS
  `define WK_PHASE_LANE_CHECKS
`elsif FORMAL
  `define WK_PHASE_LANE_CHECKS
`endif

`ifdef WK_PHASE_LANE_CHECKS
  localparam logic [PHASE_FILTER_W-1:0] FILTER_BOUND = PHASE_FILTER_W'(2048 * 511 * 1024);
  localparam logic [MIX_W-1:0] MIX_BOUND = MIX_W'(2048 * 511);

  logic                             active_r;
  logic                             ended_r;
  logic signed [        NORM_W-1:0] error_wide;
  logic        [PHASE_FILTER_W-1:0] abs_neg_q;
  logic        [PHASE_FILTER_W-1:0] abs_error_in;
  logic        [         MIX_W-1:0] abs_mix_i;
  logic        [         MIX_W-1:0] abs_mix_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      ended_r  <= 1'b0;
    end else begin
      active_r <= active;
      ended_r  <= o_lost || (state_r != TRACK_IDLE && (load || state_nxt == TRACK_IDLE));
    end
  end

  assign error_wide = error_scaled >>> lead_bit_r;
  assign abs_neg_q = neg_q_r[PHASE_FILTER_W-1] ? -neg_q_r : neg_q_r;
  assign abs_error_in = error_in_r[PHASE_FILTER_W-1] ? -error_in_r : error_in_r;
  assign abs_mix_i = mix_i_r[MIX_W-1] ? -mix_i_r : mix_i_r;
  assign abs_mix_q = mix_q_r[MIX_W-1] ? -mix_q_r : mix_q_r;

  // A request comes only from a locked tracker that was active at its edge
  a_request_locked :
  assert property (@(posedge i_clk) !i_rst_n || !request_r || (lock_r && active_r))
  else $error("request from a tracker that is not locked and active");

  // The normalized error fits its 16 bits, that is -2**15 <= e < 2**15
  a_error_bound :
  assert property (@(posedge i_clk) !i_rst_n || zero_r ||
      ((error_wide >= -(NORM_W'(1) <<< (PHASE_ERROR_W - 1))) &&
       (error_wide < (NORM_W'(1) <<< (PHASE_ERROR_W - 1)))))
  else $error("normalized error outside its 16 bits");

  // No request after a stop, a restart or a lock loss
  a_request_ended :
  assert property (@(posedge i_clk) !i_rst_n || !ended_r || !request_r)
  else $error("request in the cycle after a stop, restart or lock loss");

  // The lock bit is set only in TRACK
  a_lock_track :
  assert property (@(posedge i_clk) !i_rst_n || !lock_r || (state_r == TRACK_RUN))
  else $error("lock bit set outside TRACK");

  // Products and filters stay within the table and sample bounds
  a_mix_bound :
  assert property (@(posedge i_clk) !i_rst_n || ((abs_mix_i <= MIX_BOUND) && (abs_mix_q <= MIX_BOUND)))
  else $error("mixer product beyond 2048 * 511");

  a_filter_bound :
  assert property (@(posedge i_clk) !i_rst_n || ((abs_i <= FILTER_BOUND) && (abs_q <= FILTER_BOUND)))
  else $error("filter beyond 1024 * 2048 * 511");

  // -Q is no larger than the value that normalizes it
  a_norm_covers :
  assert property (@(posedge i_clk) !i_rst_n || (abs_neg_q <= norm_r))
  else $error("-Q above max(|I|, |Q|)");

  a_lead_covers :
  assert property (@(posedge i_clk) !i_rst_n || (zero_r ? (error_in_r == '0) :
      ((abs_error_in >> lead_bit_r) <= PHASE_FILTER_W'(1))))
  else $error("normalized input reaches past its leading one");

  // F stays within the seed's range in TRACK
  a_freq_range :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != TRACK_RUN) ||
      ((freq >= low_r) && (freq <= high_r)))
  else $error("F outside its range");

  // At most one range or seed is owed to the run, and the range is taken before the seed
  a_seed_single :
  assert property (@(posedge i_clk) !i_rst_n || (((seed_pipe_r & (seed_pipe_r - 1'b1)) == '0) &&
      ((range_pipe_r & (range_pipe_r - 1'b1)) == '0)))
  else $error("two ranges or seeds in flight");

  a_range_first :
  assert property (@(posedge i_clk) !i_rst_n ||
      ((range_pipe_r & (seed_pipe_r | (seed_pipe_r - 1'b1))) == '0) || (seed_pipe_r == '0))
  else $error("seed in flight ahead of its range");
`endif

endmodule
