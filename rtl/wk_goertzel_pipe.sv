// Goertzel pipeline of four interleaved bins

module wk_goertzel_pipe
  import wk_pkg::*;
#(
    parameter  int LANES  = BINS_PER_PIPE,
    localparam int SLOT_W = $clog2(BINS_PER_PIPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue of one bin of the held sample
    input logic                      i_issue,
    input logic         [SLOT_W-1:0] i_slot,
    input logic                      i_last,
    input spec_sample_t              i_x,
    input coef_t        [ LANES-1:0] i_coef,

    // Last two states of the previous block
    output logic signed [LANES-1:0][GSTATE_W-1:0] o_snap_s1,
    output logic signed [LANES-1:0][GSTATE_W-1:0] o_snap_s2
);

  // The product c * s1 is formed from three 14-bit slices of s1
  localparam int SLICE_W = GSTATE_W / 3;
  localparam int PART_W = COEF_W + SLICE_W + 1;
  localparam int LOW_W = PART_W + SLICE_W + 1;
  localparam int HIGH_W = LOW_W - COEF_FRAC;
  localparam logic signed [LOW_W-1:0] ROUND_HALF = LOW_W'(1) <<< (COEF_FRAC - 1);

  typedef logic signed [GSTATE_W-1:0] state_t;

  // Recursion state per lane
  state_t [LANES-1:0] s1_r;
  state_t [LANES-1:0] s2_r;
  state_t [LANES-1:0] snap_s1_r;
  state_t [LANES-1:0] snap_s2_r;

  // Operands of the issued lane
  state_t issue_s1;
  state_t issue_s2;
  coef_t issue_coef;
  logic issue_live;

  // Stage 1: partial products
  logic stage1_valid_r;
  logic [SLOT_W-1:0] stage1_slot_r;
  logic stage1_last_r;
  logic signed [PART_W-1:0] part0_r;
  logic signed [PART_W-1:0] part1_r;
  logic signed [PART_W-1:0] part2_r;
  state_t stage1_diff_r;

  // Stage 2: low slices summed with the rounding constant
  logic stage2_valid_r;
  logic [SLOT_W-1:0] stage2_slot_r;
  logic stage2_last_r;
  logic signed [HIGH_W-1:0] low_high_r;
  logic signed [PART_W-1:0] stage2_part2_r;
  state_t stage2_diff_r;

  // Stage 3: product scaled back to state units
  logic stage3_valid_r;
  logic [SLOT_W-1:0] stage3_slot_r;
  logic stage3_last_r;
  state_t product_r;
  state_t stage3_diff_r;

  // Stage 4: new state
  state_t state_new;

  // Select the issued lane
  always_comb begin
    issue_s1   = '0;
    issue_s2   = '0;
    issue_coef = '0;
    issue_live = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(i_slot) == lane) begin
        issue_s1   = s1_r[lane];
        issue_s2   = s2_r[lane];
        issue_coef = i_coef[lane];
        issue_live = i_issue;
      end
    end
  end

  // Multiply the coefficient by each slice; the top slice carries the sign
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= issue_live;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_slot_r <= i_slot;
    stage1_last_r <= i_last;
    part0_r <= issue_coef * $signed({1'b0, issue_s1[SLICE_W-1:0]});
    part1_r <= issue_coef * $signed({1'b0, issue_s1[2*SLICE_W-1:SLICE_W]});
    part2_r <= issue_coef * $signed(issue_s1[GSTATE_W-1:2*SLICE_W]);
    stage1_diff_r <= GSTATE_W'(i_x) - issue_s2;
  end

  // Add the two low partial products and the rounding half; the bits below
  // the coefficient fraction cannot carry into the top product, so they go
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
    low_high_r <= HIGH_W'((LOW_W'(part0_r) + (LOW_W'(part1_r) <<< SLICE_W) + ROUND_HALF) >>>
                          COEF_FRAC);
    stage2_part2_r <= part2_r;
    stage2_diff_r <= stage1_diff_r;
  end

  // Add the top partial product. Only the state width is kept, because the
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
    product_r <= GSTATE_W'(low_high_r) + (GSTATE_W'(stage2_part2_r) <<< (2 * SLICE_W - COEF_FRAC));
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
  // Exact recursion of the issued lane, carried beside the pipeline
  localparam int CHECK_W = GSTATE_W + COEF_W + 2;

  logic signed [CHECK_W-1:0] check_exact;
  logic signed [CHECK_W-1:0] check_exact_r[3];
  logic check_fits;
  logic check_fits_r[3];

  assign check_exact = CHECK_W'(i_x) - CHECK_W'(issue_s2) +
      ((CHECK_W'(issue_coef) * CHECK_W'(issue_s1) + (CHECK_W'(1) <<< (COEF_FRAC - 1))) >>>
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

  // No recursion step leaves the state width
  assert property (@(posedge i_clk) !i_rst_n || !stage3_valid_r || check_fits_r[2])
  else $error("Goertzel state overflow in slot %0d", stage3_slot_r);

  // The pipelined multiply-add equals the exact rounded recursion
  assert property (@(posedge i_clk) !i_rst_n || !stage3_valid_r || !check_fits_r[2] ||
                   CHECK_W'(state_new) == check_exact_r[2])
  else $error("Goertzel multiply-add differs from the exact recursion");

  // Slots beyond the lanes are never issued
  assert property (@(posedge i_clk) !i_rst_n || !i_issue || 32'(i_slot) < LANES)
  else $error("issue of an empty slot");
`endif

endmodule
