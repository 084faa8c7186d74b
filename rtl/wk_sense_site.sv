// Sensor site lane

module wk_sense_site
  import wk_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  sense_code_t                        i_code,
    input  logic                               i_valid,
    input  sense_site_cfg_t                    i_cfg,
    input  sense_fault_cfg_t                   i_fault_cfg,
    input  vid_t             [NUM_DOMAINS-1:0] i_nominal_vid,
    output site_level_t                        o_level,
    output cal_t                               o_cal_sample,
    output logic                               o_cal_valid,
    output logic                               o_fault,
    output logic                               o_miss_set,
    output logic                               o_stuck_set,
    output logic                               o_fault_enter
);

  localparam int POINT_W = CAL_THRESH_W + 1;
  localparam int CAL_INT_W = CAL_FULL_W - CAL_GAIN_FRAC;
  localparam int NUM_FLAGS = 2;
  localparam int DIGITS = (SENSE_CODE_W + 1) / 2;
  localparam int MULTIPLE_W = CAL_GAIN_W + 2;
  localparam int GAIN_PARTS = 3;
  localparam int GAIN_PART_W = (CAL_GAIN_W + GAIN_PARTS - 1) / GAIN_PARTS;
  localparam int PART_PRODUCT_W = CAL_OFFSET_W + GAIN_PART_W + 1;
  localparam int NEG_POINT_W = CAL_FULL_W - CAL_GAIN_FRAC;
  localparam logic signed [CAL_FULL_W-1:0] ROUND_HALF = CAL_FULL_W'(1) <<< (CAL_GAIN_FRAC - 1);
  localparam logic [FAULT_CNT_W-1:0] COUNT_MAX = '1;
  localparam cal_t CAL_MAX = '1;

  typedef logic signed [CAL_FULL_W-1:0] full_t;
  typedef logic [POINT_W-1:0] point_t;
  typedef logic [NEG_POINT_W-1:0] neg_point_t;
  typedef logic [FAULT_CNT_W-1:0] count_t;

  // Preparation stages
  logic                                                       enable_early_r;
  logic        [            CAL_GAIN_W-1:0]                   gain_early_r;
  logic signed [        PART_PRODUCT_W-1:0]                   offset_part_r   [GAIN_PARTS];
  point_t      [             NUM_FLAGS-1:0]                   trip_early_r;
  point_t      [             NUM_FLAGS-1:0]                   release_early_r;
  logic                                                       enable_r;
  logic        [            CAL_GAIN_W-1:0]                   gain_r;
  logic        [GAIN_PARTS*GAIN_PART_W-1:0]                   gain_wide;
  logic signed [        PART_PRODUCT_W-1:0]                   offset_part     [GAIN_PARTS];
  logic        [            MULTIPLE_W-1:0]                   gain_triple_r;
  full_t                                                      bias_nxt;
  full_t                                                      bias_r;
  point_t      [             NUM_FLAGS-1:0]                   trip_nxt;
  neg_point_t  [             NUM_FLAGS-1:0]                   trip_r;
  point_t      [             NUM_FLAGS-1:0]                   release_nxt;
  neg_point_t  [             NUM_FLAGS-1:0]                   release_r;
  logic        [          CAL_THRESH_W-1:0]                   reference;
  logic        [             NUM_FLAGS-1:0][CAL_THRESH_W-1:0] thresh;
  logic        [             NUM_FLAGS-1:0][CAL_THRESH_W-1:0] hyst;

  // Input stage and fault counts
  sense_code_t                                                code_r;
  logic                                                       valid_r;
  sense_code_t                                                last_code_nxt;
  sense_code_t                                                last_code_r;
  count_t                                                     miss_nxt;
  count_t                                                     miss_r;
  count_t                                                     same_nxt;
  count_t                                                     same_r;
  count_t                                                     good_nxt;
  count_t                                                     good_r;
  count_t                                                     miss_inc;
  count_t                                                     same_inc;
  count_t                                                     good_inc;
  logic                                                       code_same;
  logic                                                       miss_full;
  logic                                                       same_full;
  logic                                                       held_full;
  logic                                                       good_full;
  count_t                                                     good_target;
  logic                                                       fault_nxt;
  logic                                                       fault_r;
  logic                                                       miss_cond;
  logic                                                       stuck_cond;
  logic                                                       healthy_r;

  // Calibration stage
  logic        [              2*DIGITS-1:0]                   code_digits;
  full_t       [                DIGITS-1:0]                   rows;
  full_t       [                       5:0]                   partial;
  full_t                                                      cal_sum_nxt;
  full_t                                                      cal_carry_nxt;
  full_t                                                      cal_sum_r;
  full_t                                                      cal_carry_r;
  logic                                                       valid_full_r;
  logic                                                       healthy_full_r;

  // Comparator and output stage
  logic        [             NUM_FLAGS-1:0]                   below_trip;
  logic        [             NUM_FLAGS-1:0]                   above_release;
  full_t       [             NUM_FLAGS-1:0]                   trip_sum;
  full_t       [             NUM_FLAGS-1:0]                   trip_carry;
  full_t       [             NUM_FLAGS-1:0]                   release_sum;
  full_t       [             NUM_FLAGS-1:0]                   release_carry;
  full_t       [             NUM_FLAGS-1:0]                   trip_diff;
  full_t       [             NUM_FLAGS-1:0]                   release_diff;
  logic        [             NUM_FLAGS-1:0]                   flags_nxt;
  logic        [             NUM_FLAGS-1:0]                   flags_r;
  logic signed [             CAL_INT_W-1:0]                   cal_int;
  cal_t                                                       cal_nxt;
  cal_t                                                       cal_r;
  logic                                                       cal_valid_r;

  // Prepare the reference, trip and release points
  assign reference = {i_nominal_vid[i_cfg.home], VID_TO_CAL_SHIFT'(0)};
  assign thresh = {i_cfg.thresh2, i_cfg.thresh1};
  assign hyst = {i_cfg.hyst2, i_cfg.hyst1};

  always_comb begin
    for (int k = 0; k < NUM_FLAGS; k++) begin
      trip_nxt[k] = (reference > thresh[k]) ? POINT_W'(reference - thresh[k]) : '0;
      release_nxt[k] = trip_nxt[k] + POINT_W'(hyst[k]);
    end
  end

  // Register the offset products, then fold them and the rounding half into one constant
  // The gain is split in three so that each product is short enough for the
  // path from the register file
  assign gain_wide = (GAIN_PARTS * GAIN_PART_W)'(i_cfg.gain);

  always_comb begin
    for (int part = 0; part < GAIN_PARTS; part++) begin
      offset_part[part] = i_cfg.offset * $signed({1'b0, gain_wide[part*GAIN_PART_W+:GAIN_PART_W]});
    end
    bias_nxt = ROUND_HALF;
    for (int part = 0; part < GAIN_PARTS; part++) begin
      bias_nxt = bias_nxt - (full_t'(offset_part_r[part]) <<< (part * GAIN_PART_W));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_early_r <= 1'b0;
      gain_early_r <= '0;
      offset_part_r <= '{default: '0};
      trip_early_r <= '0;
      release_early_r <= '0;
      enable_r <= 1'b0;
      gain_r <= '0;
      gain_triple_r <= '0;
      bias_r <= '0;
      trip_r <= '0;
      release_r <= '0;
    end else begin
      enable_early_r <= i_cfg.enable;
      gain_early_r <= i_cfg.gain;
      offset_part_r <= offset_part;
      trip_early_r <= trip_nxt;
      release_early_r <= release_nxt;
      enable_r <= enable_early_r;
      gain_r <= gain_early_r;
      gain_triple_r <= MULTIPLE_W'(gain_early_r) + MULTIPLE_W'({gain_early_r, 1'b0});
      bias_r <= bias_nxt;
      for (int k = 0; k < NUM_FLAGS; k++) begin
        trip_r[k] <= -NEG_POINT_W'(trip_early_r[k]);
        release_r[k] <= -NEG_POINT_W'(release_early_r[k]);
      end
    end
  end

  // Step the counts for this cycle
  assign miss_inc  = (miss_r == COUNT_MAX) ? miss_r : miss_r + 1'b1;
  assign same_inc  = (same_r == COUNT_MAX) ? same_r : same_r + 1'b1;
  assign good_inc  = (good_r == COUNT_MAX) ? good_r : good_r + 1'b1;
  assign code_same = i_code == last_code_r;

  always_comb begin
    last_code_nxt = last_code_r;
    miss_nxt = '0;
    same_nxt = '0;
    if (enable_r) begin
      if (i_valid) begin
        last_code_nxt = i_code;
        if (code_same) same_nxt = same_inc;
      end else begin
        miss_nxt = miss_inc;
        same_nxt = same_r;
      end
    end
  end

  // Compare the stepped counts with the limits from registers only, so that the
  // sample's valid bit and code select among finished results late in the cycle
  assign good_target = (i_fault_cfg.good_limit == '0) ? count_t'(1) : i_fault_cfg.good_limit;
  assign miss_full   = (i_fault_cfg.miss_limit != '0) && (miss_inc >= i_fault_cfg.miss_limit);
  assign same_full   = (i_fault_cfg.stuck_limit != '0) && (same_inc >= i_fault_cfg.stuck_limit);
  assign held_full   = (i_fault_cfg.stuck_limit != '0) && (same_r >= i_fault_cfg.stuck_limit);
  assign good_full   = good_inc >= good_target;

  assign miss_cond   = enable_r && !i_valid && miss_full;
  assign stuck_cond  = enable_r && (i_valid ? (code_same && same_full) : held_full);

  // Enter fault on a condition, leave it after enough good samples
  always_comb begin
    good_nxt  = '0;
    fault_nxt = 1'b0;
    if (enable_r) begin
      if (miss_cond || stuck_cond) begin
        fault_nxt = 1'b1;
      end else if (fault_r && i_valid) begin
        if (good_full) begin
          fault_nxt = 1'b0;
        end else begin
          good_nxt  = good_inc;
          fault_nxt = 1'b1;
        end
      end else begin
        fault_nxt = fault_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
      valid_r <= 1'b0;
      last_code_r <= '0;
      miss_r <= '0;
      same_r <= '0;
      good_r <= '0;
      fault_r <= 1'b0;
      healthy_r <= 1'b0;
    end else begin
      code_r <= i_code;
      valid_r <= i_valid;
      last_code_r <= last_code_nxt;
      miss_r <= miss_nxt;
      same_r <= same_nxt;
      good_r <= good_nxt;
      fault_r <= fault_nxt;
      healthy_r <= !fault_nxt;
    end
  end

  // Add three rows into a sum and a carry row
  function automatic void compress(input full_t a, input full_t b, input full_t c,
                                   output full_t sum, output full_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) <<< 1;
  endfunction

  // Calibrate at full precision
  // Select one row of 0, 1, 2 or 3 times the gain per code digit, and add the
  // prepared constant as one more row of the same sum
  assign code_digits = (2 * DIGITS)'(code_r);

  always_comb begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      unique case (code_digits[2*digit+:2])
        2'd0: rows[digit] = '0;
        2'd1: rows[digit] = full_t'(gain_r) <<< (2 * digit);
        2'd2: rows[digit] = full_t'(gain_r) <<< (2 * digit + 1);
        default: rows[digit] = full_t'(gain_triple_r) <<< (2 * digit);
      endcase
    end
  end

  // Keep the sum in carry-save form at this edge, because a carry chain here
  // would not fit the cycle; the comparators resolve it
  always_comb begin
    compress(bias_r, rows[0], rows[1], partial[0], partial[1]);
    compress(rows[2], rows[3], rows[4], partial[2], partial[3]);
    compress(partial[0], partial[1], partial[2], partial[4], partial[5]);
    compress(partial[4], partial[5], partial[3], cal_sum_nxt, cal_carry_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_sum_r <= '0;
      cal_carry_r <= '0;
      valid_full_r <= 1'b0;
      healthy_full_r <= 1'b0;
    end else begin
      cal_sum_r <= cal_sum_nxt;
      cal_carry_r <= cal_carry_nxt;
      valid_full_r <= valid_r;
      healthy_full_r <= healthy_r;
    end
  end

  // Compare against the scaled trip and release points
  // Add the negated point to the carry-save pair and take the sign of one
  // carry chain; the difference always fits the full width
  always_comb begin
    for (int k = 0; k < NUM_FLAGS; k++) begin
      compress(cal_sum_r, cal_carry_r, {trip_r[k], CAL_GAIN_FRAC'(0)}, trip_sum[k], trip_carry[k]);
      compress(cal_sum_r, cal_carry_r, {release_r[k], CAL_GAIN_FRAC'(0)}, release_sum[k],
               release_carry[k]);
      trip_diff[k] = trip_sum[k] + trip_carry[k];
      release_diff[k] = release_sum[k] + release_carry[k];
      below_trip[k] = trip_diff[k][CAL_FULL_W-1];
      above_release[k] = !release_diff[k][CAL_FULL_W-1];
    end
  end

  // Update the comparator flags
  always_comb begin
    flags_nxt = flags_r;
    if (!enable_r || !healthy_full_r) begin
      flags_nxt = '0;
    end else if (valid_full_r) begin
      for (int k = 0; k < NUM_FLAGS; k++) begin
        flags_nxt[k] = flags_r[k] ? !above_release[k] : below_trip[k];
      end
    end
  end

  // Round and saturate for the spectrum path
  assign cal_int = CAL_INT_W'((cal_sum_r + cal_carry_r) >>> CAL_GAIN_FRAC);

  always_comb begin
    if (cal_int < 0) begin
      cal_nxt = '0;
    end else if (cal_int > $signed(CAL_INT_W'(CAL_MAX))) begin
      cal_nxt = CAL_MAX;
    end else begin
      cal_nxt = cal_int[CAL_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
      cal_r <= '0;
      cal_valid_r <= 1'b0;
    end else begin
      flags_r <= flags_nxt;
      cal_valid_r <= valid_full_r;
      if (valid_full_r) begin
        cal_r <= cal_nxt;
      end
    end
  end

  // Drive the outputs
  assign o_level = flags_r[1] ? site_level_t'(2) : site_level_t'(flags_r[0]);
  assign o_cal_sample = cal_r;
  assign o_cal_valid = cal_valid_r;
  assign o_fault = fault_r;
  assign o_miss_set = i_rst_n && miss_cond;
  assign o_stuck_set = i_rst_n && stuck_cond;
  assign o_fault_enter = i_rst_n && !fault_r && fault_nxt;

`ifndef SYNTHESIS
`ifndef FORMAL
  // Reference calibration in the rounded form, for the checks below
  logic signed     [ CAL_FULL_W-1:0] check_cal;
  point_t                            check_trip  [NUM_FLAGS];
  logic            [  NUM_FLAGS-1:0] check_below;
  sense_site_cfg_t                   check_cfg_r;
  vid_t            [NUM_DOMAINS-1:0] check_vid_r;
  logic            [            1:0] cfg_quiet_r;

  always_comb begin
    check_cal = ((CAL_FULL_W'($signed({1'b0, i_code})) - CAL_FULL_W'(i_cfg.offset)) *
                 CAL_FULL_W'($signed({1'b0, i_cfg.gain})) + ROUND_HALF) >>> CAL_GAIN_FRAC;
    for (int k = 0; k < NUM_FLAGS; k++) begin
      check_trip[k] = ({1'b0, reference} > {1'b0, thresh[k]}) ?
          POINT_W'({1'b0, reference} - {1'b0, thresh[k]}) : '0;
      check_below[k] = check_cal < $signed({{(CAL_FULL_W - POINT_W) {1'b0}}, check_trip[k]});
    end
  end

  // Count edges with unchanged settings
  always_ff @(posedge i_clk) begin
    check_cfg_r <= i_cfg;
    check_vid_r <= i_nominal_vid;
    if (!i_rst_n || i_cfg != check_cfg_r || i_nominal_vid != check_vid_r) begin
      cfg_quiet_r <= '0;
    end else if (cfg_quiet_r != '1) begin
      cfg_quiet_r <= cfg_quiet_r + 1'b1;
    end
  end

  // An evaluated sample below trip point k gives level k or more at edge n+2
  for (genvar k = 0; k < NUM_FLAGS; k++) begin : g_bound
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid && i_cfg.enable && check_below[k]) ##1 !o_fault ##1 (cfg_quiet_r == 2'd3)
        |=> (o_level > site_level_t'(k)))
    else $error("site level missed a crossing of trip point %0d", k + 1);
  end

  // A faulted or disabled site shows level 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!enable_r || !healthy_full_r) |=> (o_level == '0))
  else $error("site level not forced to 0");

  // Fault entry is a single pulse that sets the fault
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault_enter |=> o_fault)
  else $error("fault entry did not set the fault");

  // Conditions hold only in fault
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_miss_set || o_stuck_set) |=> o_fault)
  else $error("fault condition without fault");

  // A disabled site has no counts and no fault
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !enable_r |=> (miss_r == '0 && same_r == '0 && good_r == '0 && !fault_r))
  else $error("disabled site kept a count");

  // The level never exceeds 2
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_level != site_level_t'(3))
  else $error("site level out of range");
`endif
`endif

endmodule
