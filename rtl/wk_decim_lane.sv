// Decimator lane of one site

module wk_decim_lane
  import wk_pkg::*;
#(
    parameter int TAPS = 27,
    parameter int MULTS = 4,
    parameter int TAP_W = 18,
    parameter int TAP_FRAC = 17,
    parameter int SHIFT_W = 5,
    parameter int CIC_ORDER = 4,
    parameter int DC_SHIFT = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_clear,
    input  cal_t                                    i_sample,
    input  logic         [CIC_ORDER+1:0]            i_comb_step,
    input  logic                                    i_scale,
    input  logic         [  SHIFT_W-1:0]            i_shift,
    input  logic                                    i_push,
    input  logic                                    i_pair_load,
    input  logic         [          1:0]            i_pair_step,
    input  logic                                    i_pair_offset,
    input  logic         [    MULTS-1:0][TAP_W-1:0] i_coef,
    input  logic                                    i_acc_step,
    input  logic                                    i_acc_first,
    input  logic                                    i_round,
    input  logic                                    i_dc,
    input  logic                                    i_warm,
    input  logic                                    i_seed,
    input  logic                                    i_out,
    output spec_sample_t                            o_sample
);

  localparam int CENTER = (TAPS - 1) / 2;
  localparam int LINE_LEN = TAPS + 1;
  localparam int PRE_W = CAL_W + 1;
  localparam int DATA_W = 18;
  localparam int DATA_FRAC = 5;
  localparam int SUM_W = DATA_W + 1;
  localparam int PRODUCT_W = SUM_W + TAP_W;
  localparam int TAP_LOW_W = TAP_W / 2;
  localparam int TAP_HIGH_W = TAP_W - TAP_LOW_W;
  localparam int PART_LOW_W = SUM_W + TAP_LOW_W + 1;
  localparam int PART_HIGH_W = SUM_W + TAP_HIGH_W;
  localparam int HALF_W = CIC_W / 2;
  localparam int PRODUCT_DROP = TAP_FRAC - DATA_FRAC;
  localparam int TERM_W = PRODUCT_W - PRODUCT_DROP;
  localparam int PAIR_W = TERM_W + 1;
  localparam int QUAD_W = TERM_W + 2;
  localparam int ACC_W = TERM_W + 3;
  localparam int FILTER_W = 20;
  localparam int DC_W = FILTER_W + DC_SHIFT + 1;
  localparam int DIFF_W = FILTER_W + 1;
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (DATA_FRAC - 1);
  localparam logic signed [DIFF_W-1:0] OUT_MAX = DIFF_W'({1'b0, {(SPEC_SAMPLE_W - 1) {1'b1}}});
  localparam logic signed [DIFF_W-1:0] OUT_MIN = -OUT_MAX - 1'b1;

  typedef logic signed [CIC_W-1:0] cic_t;
  typedef logic signed [DATA_W-1:0] data_t;

  // Input filter and integrators
  logic signed  [      CAL_W-1:0]             centered;
  logic signed  [      CAL_W-1:0]             last_r;
  logic signed  [      PRE_W-1:0]             pre_r;
  logic                                       pre_sign_r;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] integ_low_r;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] integ_high_r;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] integ_low_in;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] integ_high_in;
  logic         [  CIC_ORDER-1:0][  HALF_W:0] low_sum;
  logic         [  CIC_ORDER-1:0]             carry_r;
  logic         [     HALF_W-1:0]             tap_low_r;

  // Combs and scaling
  logic         [     HALF_W-1:0]             tap_high_r;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] comb_low_in;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] comb_high_in;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] comb_low_delay_r;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] comb_high_delay_r;
  logic         [  CIC_ORDER-1:0][  HALF_W:0] comb_low_diff;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] comb_low_r;
  logic         [  CIC_ORDER-1:0][HALF_W-1:0] comb_high_r;
  logic         [  CIC_ORDER-1:0]             borrow_r;
  cic_t                                       comb_out;
  data_t                                      scaled;
  data_t                                      scaled_r;

  // Compensating filter
  data_t        [   LINE_LEN-1:0]             line_r;
  logic signed  [      SUM_W-1:0]             sum_nxt           [MULTS];
  logic signed  [      SUM_W-1:0]             sum_r             [MULTS];
  logic signed  [ PART_LOW_W-1:0]             part_low_r        [MULTS];
  logic signed  [PART_HIGH_W-1:0]             part_high_r       [MULTS];
  logic signed  [  PRODUCT_W-1:0]             product           [MULTS];
  logic signed  [     TERM_W-1:0]             term_r            [MULTS];
  logic signed  [     PAIR_W-1:0]             pair_r            [    2];
  logic signed  [     QUAD_W-1:0]             quad_r;
  logic signed  [      ACC_W-1:0]             acc_r;
  logic signed  [      ACC_W-1:0]             rounded;
  logic signed  [   FILTER_W-1:0]             filter_r;

  // DC blocker and output
  logic signed  [       DC_W-1:0]             level_r;
  logic signed  [     DIFF_W-1:0]             diff_nxt;
  logic signed  [     DIFF_W-1:0]             diff_r;
  spec_sample_t                               sample_r;

  // Center the input and apply the 2-tap filter
  assign centered = {~i_sample[CAL_W-1], i_sample[CAL_W-2:0]};

  // Integrate in two halves; the upper half runs one cycle behind the lower
  // one and takes its registered carry, so that no carry chain spans the width
  always_comb begin
    integ_low_in[0]  = HALF_W'(pre_r);
    integ_high_in[0] = {HALF_W{pre_sign_r}};
    for (int k = 1; k < CIC_ORDER; k++) begin
      integ_low_in[k]  = integ_low_r[k-1];
      integ_high_in[k] = integ_high_r[k-1];
    end
    for (int k = 0; k < CIC_ORDER; k++) begin
      low_sum[k] = (HALF_W + 1)'(integ_low_r[k]) + (HALF_W + 1)'(integ_low_in[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      last_r       <= '0;
      pre_r        <= '0;
      pre_sign_r   <= 1'b0;
      integ_low_r  <= '0;
      integ_high_r <= '0;
      carry_r      <= '0;
      tap_low_r    <= '0;
    end else begin
      last_r     <= centered;
      pre_r      <= PRE_W'(centered) + PRE_W'(last_r);
      pre_sign_r <= pre_r[PRE_W-1];
      for (int k = 0; k < CIC_ORDER; k++) begin
        carry_r[k] <= low_sum[k][HALF_W];
        integ_low_r[k] <= low_sum[k][HALF_W-1:0];
        integ_high_r[k] <= integ_high_r[k] + integ_high_in[k] + HALF_W'(carry_r[k]);
      end
      if (i_comb_step[0]) begin
        tap_low_r <= integ_low_r[CIC_ORDER-1];
      end
    end
  end

  // Run each comb one cycle after the one before it, also in two halves, the
  // upper half one cycle behind with the registered borrow
  always_comb begin
    comb_low_in[0]  = tap_low_r;
    comb_high_in[0] = tap_high_r;
    for (int k = 1; k < CIC_ORDER; k++) begin
      comb_low_in[k]  = comb_low_r[k-1];
      comb_high_in[k] = comb_high_r[k-1];
    end
    for (int k = 0; k < CIC_ORDER; k++) begin
      comb_low_diff[k] = (HALF_W + 1)'(comb_low_in[k]) - (HALF_W + 1)'(comb_low_delay_r[k]);
    end
  end

  // Scale by the coarse shift; the residual gain is in the coefficients
  assign comb_out = {comb_high_r[CIC_ORDER-1], comb_low_r[CIC_ORDER-1]};
  assign scaled   = data_t'(comb_out >>> i_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tap_high_r <= '0;
      comb_low_delay_r <= '0;
      comb_high_delay_r <= '0;
      comb_low_r <= '0;
      comb_high_r <= '0;
      borrow_r <= '0;
      scaled_r <= '0;
      line_r <= '0;
    end else begin
      if (i_comb_step[1]) begin
        tap_high_r <= integ_high_r[CIC_ORDER-1];
      end
      for (int k = 0; k < CIC_ORDER; k++) begin
        if (i_comb_step[k+1]) begin
          comb_low_delay_r[k] <= comb_low_in[k];
          comb_low_r[k] <= comb_low_diff[k][HALF_W-1:0];
          borrow_r[k] <= comb_low_diff[k][HALF_W];
        end
        if (i_comb_step[k+2]) begin
          comb_high_delay_r[k] <= comb_high_in[k];
          comb_high_r[k] <= comb_high_in[k] - comb_high_delay_r[k] - HALF_W'(borrow_r[k]);
        end
      end
      if (i_scale) begin
        scaled_r <= scaled;
      end
      if (i_push) begin
        line_r <= {line_r[LINE_LEN-2:0], scaled_r};
      end
    end
  end

  // Pre-add the symmetric taps of this step; after a push during the
  // computation every tap sits one place further down the line
  always_comb begin
    for (int j = 0; j < MULTS; j++) begin
      automatic int pair = MULTS * int'(i_pair_step) + j;
      automatic int shift = int'(i_pair_offset);
      if (pair < CENTER) begin
        sum_nxt[j] = SUM_W'(line_r[pair+shift]) + SUM_W'(line_r[TAPS-1-pair+shift]);
      end else if (pair == CENTER) begin
        sum_nxt[j] = SUM_W'(line_r[CENTER+shift]);
      end else begin
        sum_nxt[j] = '0;
      end
      product[j] = (PRODUCT_W'(part_high_r[j]) <<< TAP_LOW_W) + PRODUCT_W'(part_low_r[j]);
    end
  end

  // Multiply by the two halves of the coefficient, join the partial products,
  // add the four products, accumulate over the steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sum_r <= '{default: '0};
      part_low_r <= '{default: '0};
      part_high_r <= '{default: '0};
      term_r <= '{default: '0};
      pair_r <= '{default: '0};
      quad_r <= '0;
      acc_r <= '0;
    end else begin
      if (i_pair_load) begin
        sum_r <= sum_nxt;
      end
      for (int j = 0; j < MULTS; j++) begin
        part_low_r[j] <= PART_LOW_W'(sum_r[j]) * PART_LOW_W'($signed(
            {1'b0, i_coef[j][TAP_LOW_W-1:0]}
        ));
        part_high_r[j] <= PART_HIGH_W'(sum_r[j]) * PART_HIGH_W'($signed(
            i_coef[j][TAP_W-1:TAP_LOW_W]
        ));
        term_r[j] <= product[j][PRODUCT_W-1:PRODUCT_DROP];
      end
      pair_r[0] <= PAIR_W'(term_r[0]) + PAIR_W'(term_r[1]);
      pair_r[1] <= PAIR_W'(term_r[2]) + PAIR_W'(term_r[3]);
      quad_r <= QUAD_W'(pair_r[0]) + QUAD_W'(pair_r[1]);
      if (i_acc_step) begin
        acc_r <= (i_acc_first ? '0 : acc_r) + ACC_W'(quad_r);
      end
    end
  end

  // Round the filter output
  assign rounded  = (acc_r + ROUND_HALF) >>> DATA_FRAC;

  // Remove the level; while the filters warm up the output is 0, and the level
  // follows the filter output only after reset, since a restart keeps it
  assign diff_nxt = i_warm ? '0 : DIFF_W'(filter_r) - DIFF_W'(level_r >>> DC_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else if (i_dc && i_warm && i_seed) begin
      level_r <= DC_W'(filter_r) <<< DC_SHIFT;
    end else if (i_out) begin
      level_r <= level_r + DC_W'(diff_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      filter_r <= '0;
      diff_r   <= '0;
      sample_r <= '0;
    end else begin
      if (i_round) begin
        filter_r <= rounded[FILTER_W-1:0];
      end
      if (i_dc) begin
        diff_r <= diff_nxt;
      end
      if (i_out) begin
        if (diff_r > OUT_MAX) begin
          sample_r <= OUT_MAX[SPEC_SAMPLE_W-1:0];
        end else if (diff_r < OUT_MIN) begin
          sample_r <= OUT_MIN[SPEC_SAMPLE_W-1:0];
        end else begin
          sample_r <= diff_r[SPEC_SAMPLE_W-1:0];
        end
      end
    end
  end

  assign o_sample = sample_r;

`ifndef SYNTHESIS
  // The filter output fits its width before rounding drops the fraction
  logic signed [FILTER_W-1:0] rounded_low;
  assign rounded_low = rounded[FILTER_W-1:0];

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_round |-> (rounded == ACC_W'(rounded_low)))
  else $error("decimator filter output out of range");

  // The level register is never loaded and stepped in one edge
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_dc && i_out))
  else $error("decimator level loaded and stepped together");
`endif

endmodule
