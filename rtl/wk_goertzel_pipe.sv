// Goertzel pipeline of four interleaved bins

module wk_goertzel_pipe
  import wk_pkg::*;
#(
    parameter  int LANES  = BINS_PER_PIPE,
    localparam int SLOT_W = $clog2(BINS_PER_PIPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue of one bin in the next cycle
    input logic               i_pre_issue,
    input logic  [SLOT_W-1:0] i_pre_slot,
    input logic               i_pre_last,
    input coef_t [ LANES-1:0] i_coef,

    // Sample held through the four issue cycles
    input spec_sample_t i_x,

    // Last two states of the previous block
    output logic signed [LANES-1:0][GSTATE_W-1:0] o_snap_s1,
    output logic signed [LANES-1:0][GSTATE_W-1:0] o_snap_s2
);

  // The product c * s1 is formed from seven 6-bit slices of s1, the top one
  // signed. Five are summed in stage 2 and the top two in stage 3.
  localparam int SLICE_W = 6;
  localparam int SLICES = GSTATE_W / SLICE_W;
  localparam int LOW_SLICES = 5;
  localparam int TOP_SLICES = SLICES - LOW_SLICES;
  localparam int PART_W = COEF_W + SLICE_W + 1;
  localparam int LOW_W = PART_W + (LOW_SLICES - 1) * SLICE_W + 3;
  localparam int HIGH_W = LOW_W - COEF_FRAC;
  localparam logic signed [LOW_W-1:0] ROUND_HALF = LOW_W'(1) <<< (COEF_FRAC - 1);

  typedef logic signed [GSTATE_W-1:0] state_t;
  typedef logic signed [PART_W-1:0] part_t;

  // Sum of the low partial products and the rounding half above the fraction
  function automatic logic signed [HIGH_W-1:0] low_high(input part_t [LOW_SLICES-1:0] parts);
    logic signed [LOW_W-1:0] sum;
    sum = ROUND_HALF;
    for (int slice = 0; slice < LOW_SLICES; slice++) begin
      sum = sum + (LOW_W'(parts[slice]) <<< (slice * SLICE_W));
    end
    return HIGH_W'(sum >>> COEF_FRAC);
  endfunction

  // Sum of the top partial products in state units, wrapping
  function automatic state_t top_sum(input part_t [TOP_SLICES-1:0] parts);
    state_t sum;
    sum = '0;
    for (int slice = 0; slice < TOP_SLICES; slice++) begin
      sum = sum + (GSTATE_W'(parts[slice]) <<< ((LOW_SLICES + slice) * SLICE_W - COEF_FRAC));
    end
    return sum;
  endfunction

  // Recursion state per lane
  state_t [LANES-1:0] s1_r;
  state_t [LANES-1:0] s2_r;
  state_t [LANES-1:0] snap_s1_r;
  state_t [LANES-1:0] snap_s2_r;

  // Operands of the issued lane
  logic issue_r;
  logic [SLOT_W-1:0] issue_slot_r;
  logic issue_last_r;
  state_t operand_s1_r;
  state_t operand_s2_r;
  coef_t operand_coef_r;
  logic pre_live;
  logic bypass;

  // Stage 1: partial products
  logic stage1_valid_r;
  logic [SLOT_W-1:0] stage1_slot_r;
  logic stage1_last_r;
  part_t [SLICES-1:0] part_r;
  part_t top_positive;
  part_t top_negative;
  state_t stage1_diff_r;

  // Stage 2: low slices summed with the rounding constant
  logic stage2_valid_r;
  logic [SLOT_W-1:0] stage2_slot_r;
  logic stage2_last_r;
  logic signed [HIGH_W-1:0] low_high_r;
  part_t [TOP_SLICES-1:0] stage2_top_r;
  state_t stage2_diff_r;

  // Stage 3: product scaled back to state units
  logic stage3_valid_r;
  logic [SLOT_W-1:0] stage3_slot_r;
  logic stage3_last_r;
  state_t product_r;
  state_t stage3_diff_r;

  // Stage 4: new state
  state_t state_new;

  // Select the operands one cycle ahead of the issue. The lane written back
  // in this cycle is the one issued next whenever samples come every four
  // cycles, so its new state is taken from the adder instead of the store.
  assign pre_live = i_pre_issue && (32'(i_pre_slot) < LANES);
  assign bypass   = stage3_valid_r && (stage3_slot_r == i_pre_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      issue_slot_r <= '0;
      issue_last_r <= 1'b0;
    end else begin
      issue_r <= pre_live;
      issue_slot_r <= i_pre_slot;
      issue_last_r <= i_pre_last;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(i_pre_slot) == lane) begin
        operand_coef_r <= i_coef[lane];
        if (bypass && stage3_last_r) begin
          operand_s1_r <= '0;
          operand_s2_r <= '0;
        end else if (bypass) begin
          operand_s1_r <= state_new;
          operand_s2_r <= s1_r[lane];
        end else begin
          operand_s1_r <= s1_r[lane];
          operand_s2_r <= s2_r[lane];
        end
      end
    end
  end

  // Form the top slice's product for either value of its sign bit and pick
  // one by the sign. Taken into the multiply, the sign's fan-out ahead of the
  // partial products had no margin at 16 sites.
  assign top_positive = operand_coef_r * $signed({1'b0, operand_s1_r[GSTATE_W-2-:SLICE_W-1]});
  assign top_negative = operand_coef_r * $signed({1'b0, operand_s1_r[GSTATE_W-2-:SLICE_W-1]}) -
      (PART_W'(operand_coef_r) <<< (SLICE_W - 1));

  // Multiply the coefficient by each slice; the top slice carries the sign
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= issue_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_slot_r <= issue_slot_r;
    stage1_last_r <= issue_last_r;
    for (int slice = 0; slice < SLICES - 1; slice++) begin
      part_r[slice] <= operand_coef_r * $signed({1'b0, operand_s1_r[slice*SLICE_W+:SLICE_W]});
    end
    part_r[SLICES-1] <= operand_s1_r[GSTATE_W-1] ? top_negative : top_positive;
    stage1_diff_r <= GSTATE_W'(i_x) - operand_s2_r;
  end

  // Add the low partial products and the rounding half; the bits below the
  // coefficient fraction cannot carry into the top products, so they go
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r <= 1'b0;
    end else begin
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage2_slot_r <= stage1_slot_r;
    stage2_last_r <= stage1_last_r;
    low_high_r <= low_high(part_r[LOW_SLICES-1:0]);
    stage2_top_r <= part_r[SLICES-1:LOW_SLICES];
    stage2_diff_r <= stage1_diff_r;
  end

  // Add the top partial products. Only the state width is kept, because the
  // state arithmetic wraps and its true value always fits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_valid_r <= 1'b0;
    end else begin
      stage3_valid_r <= stage2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage3_slot_r <= stage2_slot_r;
    stage3_last_r <= stage2_last_r;
    product_r <= GSTATE_W'(low_high_r) + top_sum(stage2_top_r);
    stage3_diff_r <= stage2_diff_r;
  end

  // Write the new state back; the last sample of a block moves the states to
  // the snapshot and clears the lane for the next block
  assign state_new = product_r + stage3_diff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r <= '0;
      s2_r <= '0;
      snap_s1_r <= '0;
      snap_s2_r <= '0;
    end else if (stage3_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (32'(stage3_slot_r) == lane) begin
          if (stage3_last_r) begin
            snap_s1_r[lane] <= state_new;
            snap_s2_r[lane] <= s1_r[lane];
            s1_r[lane] <= '0;
            s2_r[lane] <= '0;
          end else begin
            s1_r[lane] <= state_new;
            s2_r[lane] <= s1_r[lane];
          end
        end
      end
    end
  end

  assign o_snap_s1 = snap_s1_r;
  assign o_snap_s2 = snap_s2_r;

`ifndef SYNTHESIS
  // Exact recursion of the issued lane, from the lane's own store, carried
  // beside the pipeline
  localparam int CHECK_W = GSTATE_W + COEF_W + 2;

  logic signed [CHECK_W-1:0] check_exact;
  logic signed [CHECK_W-1:0] check_exact_r[3];
  logic check_fits;
  logic check_fits_r[3];
  state_t check_s1;
  state_t check_s2;

  always_comb begin
    check_s1 = '0;
    check_s2 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(issue_slot_r) == lane) begin
        check_s1 = s1_r[lane];
        check_s2 = s2_r[lane];
      end
    end
  end

  assign check_exact = CHECK_W'(i_x) - CHECK_W'(check_s2) +
      ((CHECK_W'(operand_coef_r) * CHECK_W'(check_s1) + (CHECK_W'(1) <<< (COEF_FRAC - 1))) >>>
       COEF_FRAC);
  assign check_fits = (check_exact == CHECK_W'(state_t'(check_exact)));

  always_ff @(posedge i_clk) begin
    check_exact_r[0] <= check_exact;
    check_exact_r[1] <= check_exact_r[0];
    check_exact_r[2] <= check_exact_r[1];
    check_fits_r[0]  <= check_fits;
    check_fits_r[1]  <= check_fits_r[0];
    check_fits_r[2]  <= check_fits_r[1];
  end

  // The bypassed operands equal the lane's store at the issue
  assert property (@(posedge i_clk) !i_rst_n || !issue_r ||
                   (operand_s1_r == check_s1 && operand_s2_r == check_s2))
  else $error("operand bypass differs from the lane store");

  // No recursion step leaves the state width
  assert property (@(posedge i_clk) !i_rst_n || !stage3_valid_r || check_fits_r[2])
  else $error("Goertzel state overflow in slot %0d", stage3_slot_r);

  // The pipelined multiply-add equals the exact rounded recursion
  assert property (@(posedge i_clk) !i_rst_n || !stage3_valid_r || !check_fits_r[2] ||
                   CHECK_W'(state_new) == check_exact_r[2])
  else $error("Goertzel multiply-add differs from the exact recursion");
`endif

endmodule
