// Telemetry period work

module wk_telem_period
  import wk_pkg::*;
  import wk_telem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Closed period
    input logic                                                  i_start,
    input domain_energy_t [ NUM_DOMAINS-1:0]                     i_raw,
    input logic           [ NUM_DOMAINS-1:0][ENERGY_SCALE_W-1:0] i_scale,
    input logic           [NUM_AVERAGES-1:0][  WINDOW_SEL_W-1:0] i_window,

    // Results, changed together at the last step
    output logic           [PACKAGE_ENERGY_W-1:0] o_package_energy,
    output avg_t                                  o_power_short,
    output avg_t                                  o_power_long,
    output avg_t                                  o_current_avg,
    output logic           [ PERIOD_ENERGY_W-1:0] o_period_energy,
    output logic           [ PERIOD_ENERGY_W-1:0] o_period_current,
    output domain_energy_t [     NUM_DOMAINS-1:0] o_domain_energy,
    output logic           [                31:0] o_periods,
    output logic                                  o_done
);

  // Step plan: scale products issued in steps 0 to 7 and summed in 4 to 11,
  // differences in 12, average products issued in 13 to 18, each average's
  // state updated three and four steps after its second product, results at
  // step 39
  localparam int STEP_W = 6;
  localparam int MUL_A_W = 24;
  localparam int MUL_B_W = 16;
  localparam int MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int MUL_LATENCY = 4;
  localparam int SCALE_SHIFT = 12;
  localparam int CURRENT_SHIFT = 4;
  localparam int INPUT_W = AVG_STATE_W - AVG_FRAC;
  localparam int FULL_W = AVG_STATE_W + MUL_B_W;
  localparam int JOIN_LOW_W = MUL_P_W - MUL_A_W;
  localparam int JOIN_HIGH_W = MUL_P_W - JOIN_LOW_W;
  localparam int STATE_LOW_W = AVG_STATE_W / 2;
  localparam int STATE_HIGH_W = AVG_STATE_W - STATE_LOW_W;
  localparam int SUM_W = DOMAIN_ENERGY_W + 3;
  localparam logic [STEP_W-1:0] STEP_SCALE_LAST = STEP_W'(NUM_DOMAINS - 1);
  localparam logic [STEP_W-1:0] STEP_SUM_FIRST = STEP_W'(MUL_LATENCY);
  localparam logic [STEP_W-1:0] STEP_SUM_LAST = STEP_W'(NUM_DOMAINS - 1 + MUL_LATENCY);
  localparam logic [STEP_W-1:0] STEP_DIFF = STEP_W'(NUM_DOMAINS + MUL_LATENCY);
  localparam logic [STEP_W-1:0] STEP_AVG_FIRST = STEP_DIFF + 1'b1;
  localparam logic [STEP_W-1:0] STEP_AVG_LAST = STEP_AVG_FIRST + STEP_W'(2 * NUM_AVERAGES - 1);
  localparam logic [STEP_W-1:0] STEP_LOW_FIRST = STEP_AVG_FIRST + STEP_W'(MUL_LATENCY);
  localparam logic [STEP_W-1:0] STEP_LOW_LAST = STEP_AVG_LAST + STEP_W'(MUL_LATENCY);
  localparam logic [STEP_W-1:0] STEP_CARRY_LOW = STEP_DIFF + 1'b1;
  localparam logic [STEP_W-1:0] STEP_CARRY_HIGH = STEP_DIFF + STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(39);
  localparam int HALF_W = 16;

  logic           [          STEP_W-1:0]                  step_r;
  logic           [          STEP_W-1:0]                  step;
  logic                                                   running;
  logic           [          STEP_W-1:0]                  step_nxt;
  logic                                                   low_parity;
  logic                                                   at_raw_r;
  logic                                                   at_raw_first_r;
  domain_energy_t                                         raw_pick_r;
  logic                                                   at_sum_first_r;
  logic                                                   at_sum_r;
  logic                                                   at_diff_r;
  logic                                                   at_carry_low_r;
  logic                                                   at_carry_high_r;
  logic                                                   at_low_r;
  logic                                                   at_high_r;
  logic                                                   at_last_r;

  logic           [         MUL_A_W-1:0]                  mul_a;
  logic           [         MUL_B_W-1:0]                  mul_b;
  logic           [         MUL_P_W-1:0]                  product;

  logic           [ PERIOD_ENERGY_W-1:0]                  energy_sum_r;
  logic           [           SUM_W-1:0]                  raw_sum_r;
  logic           [         INPUT_W-1:0]                  period_current;
  logic           [   PERIOD_ENERGY_W:0]                  energy_low_r;
  logic           [            HALF_W:0]                  energy_high_low_r;
  logic           [          HALF_W-1:0]                  energy_high_high_r;
  logic           [            HALF_W:0]                  periods_low_r;
  logic           [          HALF_W-1:0]                  periods_high_r;

  logic           [    NUM_AVERAGES-1:0][AVG_STATE_W-1:0] state_r;
  logic           [    NUM_AVERAGES-1:0][AVG_STATE_W-1:0] up_r;
  logic           [    NUM_AVERAGES-1:0][AVG_STATE_W-1:0] down_r;
  logic           [    NUM_AVERAGES-1:0][AVG_STATE_W-1:0] magnitude;
  logic           [    NUM_AVERAGES-1:0]                  negative_r;
  logic           [    NUM_AVERAGES-1:0][    MUL_B_W-1:0] coef_r;
  logic           [    NUM_AVERAGES-1:0][            4:0] shift_r;
  logic           [    NUM_AVERAGES-1:0][    MUL_B_W-1:0] coef_table;
  logic           [    NUM_AVERAGES-1:0][            4:0] shift_table;
  logic           [                 4:0]                  full_shift_r;

  logic           [         MUL_P_W-1:0]                  low_product_r;
  logic           [          FULL_W-1:0]                  full_r;
  logic           [                 1:0]                  full_index_r;
  logic                                                   full_valid_r;
  logic           [        JOIN_LOW_W:0]                  join_low_r;
  logic           [     JOIN_HIGH_W-1:0]                  join_high_r;
  logic           [         MUL_A_W-1:0]                  join_base_r;
  logic           [                 1:0]                  join_index_r;
  logic                                                   join_valid_r;
  logic                                                   high_valid_r;
  logic           [                 1:0]                  high_index_r;
  logic           [    STATE_HIGH_W-1:0]                  high_delta_r;
  logic                                                   state_carry_r;
  logic           [     AVG_STATE_W-1:0]                  delta_r;
  logic           [                 1:0]                  delta_index_r;
  logic                                                   delta_valid_r;

  logic           [PACKAGE_ENERGY_W-1:0]                  package_energy_r;
  logic           [    NUM_AVERAGES-1:0][      AVG_W-1:0] average_r;
  logic           [ PERIOD_ENERGY_W-1:0]                  period_energy_r;
  logic           [ PERIOD_ENERGY_W-1:0]                  period_current_r;
  domain_energy_t [     NUM_DOMAINS-1:0]                  domain_energy_r;
  logic           [                31:0]                  periods_r;
  logic                                                   done_r;

  // Step counter, 0 in the start cycle
  assign step    = step_r;
  assign running = i_start || (step_r != '0);
  assign step_nxt = (running && (step_r != STEP_LAST)) ? step_r + 1'b1 : '0;
  assign low_parity = step_nxt[0] ^ STEP_LOW_FIRST[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= step_nxt;
    end
  end

  // Decode the phases a step ahead, so that every enable comes from a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_raw_first_r  <= 1'b0;
      at_raw_r        <= 1'b0;
      at_sum_first_r  <= 1'b0;
      at_sum_r        <= 1'b0;
      at_diff_r       <= 1'b0;
      at_carry_low_r  <= 1'b0;
      at_carry_high_r <= 1'b0;
      at_low_r        <= 1'b0;
      at_high_r       <= 1'b0;
      at_last_r       <= 1'b0;
    end else begin
      at_raw_first_r <= step_nxt == STEP_W'(1);
      at_raw_r <= (step_nxt > STEP_W'(1)) && (step_nxt <= STEP_SCALE_LAST + 1'b1);
      at_sum_first_r <= step_nxt == STEP_SUM_FIRST;
      at_sum_r <= (step_nxt > STEP_SUM_FIRST) && (step_nxt <= STEP_SUM_LAST);
      at_diff_r <= step_nxt == STEP_DIFF;
      at_carry_low_r <= step_nxt == STEP_CARRY_LOW;
      at_carry_high_r <= step_nxt == STEP_CARRY_HIGH;
      at_low_r <= (step_nxt >= STEP_LOW_FIRST) && (step_nxt <= STEP_LOW_LAST) && !low_parity;
      at_high_r <= (step_nxt >= STEP_LOW_FIRST) && (step_nxt <= STEP_LOW_LAST) && low_parity;
      at_last_r <= step_nxt == STEP_LAST;
    end
  end

  // ------------------------------------------------------------------
  // Shared multiplier

  // Look up each window's coefficient and register it, since the settings
  // only move at the strobe edge, well ahead of their use
  for (genvar average = 0; average < NUM_AVERAGES; average++) begin : g_coef
    wk_avg_coef u_coef (
        .i_window(i_window[average]),
        .o_coef  (coef_table[average]),
        .o_shift (shift_table[average])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r  <= '0;
      shift_r <= '0;
    end else begin
      coef_r  <= coef_table;
      shift_r <= shift_table;
    end
  end

  // Take the magnitude of each difference
  always_comb begin
    for (int average = 0; average < NUM_AVERAGES; average++) begin
      magnitude[average] = negative_r[average] ? down_r[average] : up_r[average];
    end
  end

  // Choose the operands of each step
  always_comb begin
    logic [2:0] offset;
    logic [1:0] index;
    mul_a  = '0;
    mul_b  = '0;
    offset = 3'(step - STEP_AVG_FIRST);
    index  = offset[2:1];
    if (running && (step <= STEP_SCALE_LAST)) begin
      mul_a = MUL_A_W'(i_raw[step[2:0]]);
      mul_b = i_scale[step[2:0]];
    end else if ((step >= STEP_AVG_FIRST) && (step <= STEP_AVG_LAST)) begin
      mul_a = offset[0] ? MUL_A_W'(magnitude[index][AVG_STATE_W-1:MUL_A_W]) :
          magnitude[index][MUL_A_W-1:0];
      mul_b = coef_r[index];
    end
  end

  wk_telem_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_product(product)
  );

  // ------------------------------------------------------------------
  // Period energy and current

  assign period_current = INPUT_W'(raw_sum_r >> CURRENT_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_sum_r       <= '0;
      raw_sum_r          <= '0;
      raw_pick_r         <= '0;
      energy_low_r       <= '0;
      energy_high_low_r  <= '0;
      energy_high_high_r <= '0;
      periods_low_r      <= '0;
      periods_high_r     <= '0;
    end else begin
      // Sum the raw energies for the current
      if (running && (step <= STEP_SCALE_LAST)) begin
        raw_pick_r <= i_raw[step[2:0]];
      end
      if (at_raw_first_r) begin
        raw_sum_r <= SUM_W'(raw_pick_r);
      end else if (at_raw_r) begin
        raw_sum_r <= raw_sum_r + SUM_W'(raw_pick_r);
      end

      // Sum the scaled domain energies
      if (at_sum_first_r) begin
        energy_sum_r <= PERIOD_ENERGY_W'(product >> SCALE_SHIFT);
      end else if (at_sum_r) begin
        energy_sum_r <= energy_sum_r + PERIOD_ENERGY_W'(product >> SCALE_SHIFT);
      end

      // Add the low word to the package energy ahead of the result step, then
      // carry into the high word and count the period a half word at a time
      if (at_diff_r) begin
        energy_low_r <= {1'b0, package_energy_r[PERIOD_ENERGY_W-1:0]} + {1'b0, energy_sum_r};
      end
      if (at_carry_low_r) begin
        energy_high_low_r <= {1'b0, package_energy_r[PERIOD_ENERGY_W+:HALF_W]} +
            (HALF_W + 1)'(energy_low_r[PERIOD_ENERGY_W]);
        periods_low_r <= {1'b0, periods_r[HALF_W-1:0]} + 1'b1;
      end
      if (at_carry_high_r) begin
        energy_high_high_r <= package_energy_r[PACKAGE_ENERGY_W-1-:HALF_W] +
            HALF_W'(energy_high_low_r[HALF_W]);
        periods_high_r <= periods_r[31:HALF_W] + HALF_W'(periods_low_r[HALF_W]);
      end
    end
  end

  // ------------------------------------------------------------------
  // Running averages

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= '0;
      up_r          <= '0;
      down_r        <= '0;
      negative_r    <= '0;
      low_product_r <= '0;
      full_r        <= '0;
      full_index_r  <= '0;
      full_shift_r  <= '0;
      full_valid_r  <= 1'b0;
      join_low_r    <= '0;
      join_high_r   <= '0;
      join_base_r   <= '0;
      join_index_r  <= '0;
      join_valid_r  <= 1'b0;
      high_valid_r  <= 1'b0;
      high_index_r  <= '0;
      high_delta_r  <= '0;
      state_carry_r <= 1'b0;
      delta_r       <= '0;
      delta_index_r <= '0;
      delta_valid_r <= 1'b0;
    end else begin
      // Form D both ways round and keep both, so that no adder feeds a mux
      // within the cycle. The operand select takes |D| from them.
      if (at_diff_r) begin
        for (int average = 0; average < NUM_AVERAGES; average++) begin
          logic [AVG_STATE_W-1:0] target;
          logic [  AVG_STATE_W:0] up;
          logic [AVG_STATE_W-1:0] down;
          target = (average == AVG_CURRENT) ? {period_current, AVG_FRAC'(0)} :
              {energy_sum_r[INPUT_W-1:0], AVG_FRAC'(0)};
          up = {1'b0, target} - {1'b0, state_r[average]};
          down = state_r[average] - target;
          negative_r[average] <= up[AVG_STATE_W];
          up_r[average]       <= up[AVG_STATE_W-1:0];
          down_r[average]     <= down;
        end
      end

      // Join the two partial products of an average over two steps, with
      // the carry between the halves registered, to keep each add short
      join_valid_r <= 1'b0;
      full_valid_r <= join_valid_r;
      if (at_low_r) begin
        low_product_r <= product;
      end
      if (at_high_r) begin
        join_low_r   <= {1'b0, product[JOIN_LOW_W-1:0]} + {1'b0, low_product_r[MUL_P_W-1:MUL_A_W]};
        join_high_r  <= product[MUL_P_W-1:JOIN_LOW_W];
        join_base_r  <= low_product_r[MUL_A_W-1:0];
        join_index_r <= 2'((step - STEP_LOW_FIRST) >> 1);
        join_valid_r <= 1'b1;
      end
      if (join_valid_r) begin
        full_r <= FULL_W'({
          join_high_r + JOIN_HIGH_W'(join_low_r[JOIN_LOW_W]),
          join_low_r[JOIN_LOW_W-1:0],
          join_base_r
        });
        full_index_r <= join_index_r;
        full_shift_r <= shift_r[join_index_r];
      end

      // Scale by the window shift
      delta_valid_r <= full_valid_r;
      if (full_valid_r) begin
        delta_r       <= AVG_STATE_W'(full_r >> (MUL_B_W + int'(full_shift_r)));
        delta_index_r <= full_index_r;
      end

      // Step the state toward its input, the low half and its carry first
      high_valid_r <= delta_valid_r;
      if (delta_valid_r) begin
        high_index_r <= delta_index_r;
        high_delta_r <= delta_r[AVG_STATE_W-1:STATE_LOW_W];
      end
      for (int average = 0; average < NUM_AVERAGES; average++) begin
        if (delta_valid_r && (delta_index_r == 2'(average))) begin
          logic [STATE_LOW_W:0] low_sum;
          low_sum = {1'b0, state_r[average][STATE_LOW_W-1:0]} +
              {1'b0, delta_r[STATE_LOW_W-1:0] ^ {STATE_LOW_W{negative_r[average]}}} +
              (STATE_LOW_W + 1)'(negative_r[average]);
          state_r[average][STATE_LOW_W-1:0] <= low_sum[STATE_LOW_W-1:0];
          state_carry_r <= low_sum[STATE_LOW_W];
        end
        if (high_valid_r && (high_index_r == 2'(average))) begin
          state_r[average][AVG_STATE_W-1:STATE_LOW_W] <= state_r[average][AVG_STATE_W-1:STATE_LOW_W] +
              (high_delta_r ^ {STATE_HIGH_W{negative_r[average]}}) + STATE_HIGH_W'(state_carry_r);
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Results

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      package_energy_r <= '0;
      average_r        <= '0;
      period_energy_r  <= '0;
      period_current_r <= '0;
      domain_energy_r  <= '0;
      periods_r        <= '0;
      done_r           <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (at_last_r) begin
        package_energy_r <= {
          energy_high_high_r, energy_high_low_r[HALF_W-1:0], energy_low_r[PERIOD_ENERGY_W-1:0]
        };
        for (int average = 0; average < NUM_AVERAGES; average++) begin
          average_r[average] <= AVG_W'(state_r[average][AVG_STATE_W-1:AVG_FRAC]);
        end
        period_energy_r  <= energy_sum_r;
        period_current_r <= PERIOD_ENERGY_W'(period_current);
        domain_energy_r  <= i_raw;
        periods_r        <= {periods_high_r, periods_low_r[HALF_W-1:0]};
        done_r           <= 1'b1;
      end
    end
  end

  assign o_package_energy = package_energy_r;
  assign o_power_short    = average_r[AVG_SHORT];
  assign o_power_long     = average_r[AVG_LONG];
  assign o_current_avg    = average_r[AVG_CURRENT];
  assign o_period_energy  = period_energy_r;
  assign o_period_current = period_current_r;
  assign o_domain_energy  = domain_energy_r;
  assign o_periods        = periods_r;
  assign o_done           = done_r;

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // A new period never starts while the last one is in work
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (step_r == '0);
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  // The period energy stays within its input width
  property p_energy_width;
    @(posedge i_clk) disable iff (!i_rst_n) energy_sum_r[PERIOD_ENERGY_W-1:INPUT_W] == '0;
  endproperty
  a_energy_width :
  assert property (p_energy_width);

  // An average step never passes its input
  property p_delta_bound;
    @(posedge i_clk) disable iff (!i_rst_n) delta_valid_r |-> (delta_r <= magnitude[delta_index_r]);
  endproperty
  a_delta_bound :
  assert property (p_delta_bound);

  property p_done_single;
    @(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r;
  endproperty
  a_done_single :
  assert property (p_done_single);
`endif

endmodule
