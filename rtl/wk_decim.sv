// Decimator

module wk_decim
  import wk_pkg::*;
#(
    parameter int NUM_SITES = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  cal_t         [NUM_SITES-1:0] i_sample,
    input  logic         [  DECIM_W-1:0] i_ratio,
    input  logic                         i_restart,
    output logic         [  DECIM_W-1:0] o_ratio,
    output logic                         o_strobe,
    output spec_sample_t [NUM_SITES-1:0] o_sample
);

  localparam int TAPS = 27;
  localparam int NUM_COEFS = (TAPS + 1) / 2;
  localparam int MULTS = 4;
  localparam int STEPS = 4;
  localparam int TAP_W = 18;
  localparam int TAP_FRAC = 17;
  localparam int SHIFT_W = 5;
  localparam int CIC_ORDER = 4;
  localparam int DC_SHIFT = 8;
  localparam int SEED_OUTPUTS = 20;
  localparam int HALF_W = DECIM_W - 1;
  localparam int SEED_W = $clog2(SEED_OUTPUTS + 1);
  localparam int PUSH_DELAY = CIC_ORDER + 3;
  localparam int TERM_DELAY = 5;
  localparam int OUT_DELAY = TERM_DELAY + 3;
  localparam logic [DECIM_W-1:0] RESET_RATIO = DECIM_W'(DECIM_MIN);

  typedef logic [TAP_W-1:0] coef_t;

  // Ratio and coefficient set
  logic  [   DECIM_W-1:0] ratio_r;
  logic                   load_r;
  coef_t [ NUM_COEFS-1:0] table_coef;
  logic  [   SHIFT_W-1:0] table_shift;
  coef_t [ NUM_COEFS-1:0] coef_r;
  logic  [   SHIFT_W-1:0] shift_r;
  logic  [    HALF_W-1:0] half;

  // Shared phase
  logic  [    HALF_W-1:0] count_r;
  logic                   tick;
  logic  [PUSH_DELAY-1:0] tick_r;
  logic                   push;
  logic                   odd_r;
  logic                   start;
  logic                   busy_r;
  logic  [           1:0] step_r;
  logic                   offset;
  coef_t [     MULTS-1:0] pick_r;

  // Stage flags behind the pre-add
  logic  [ OUT_DELAY-1:0] stage_r;
  logic  [TERM_DELAY-1:0] first_r;
  logic  [ OUT_DELAY-1:0] last_r;
  logic  [    SEED_W-1:0] outputs_r;
  logic                   warm;
  logic                   seed_r;
  logic                   strobe_r;

  // Take a new ratio at a restart and load its set one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_r <= RESET_RATIO;
      load_r  <= 1'b1;
    end else if (i_restart) begin
      ratio_r <= i_ratio;
      load_r  <= 1'b1;
    end else begin
      load_r <= 1'b0;
    end
  end

  wk_decim_coef #(
      .NUM_COEFS(NUM_COEFS),
      .TAP_W   (TAP_W),
      .SHIFT_W  (SHIFT_W)
  ) u_coef (
      .i_ratio(ratio_r),
      .o_coef (table_coef),
      .o_shift(table_shift)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r  <= '0;
      shift_r <= '0;
    end else if (load_r) begin
      coef_r  <= table_coef;
      shift_r <= table_shift;
    end
  end

  // Count the CIC phase, one tick every R/2 cycles
  assign half   = ratio_r[DECIM_W-1:1];
  assign tick   = count_r == half - 1'b1;
  assign push   = tick_r[PUSH_DELAY-1];
  assign start  = push && odd_r;

  // Step through the pairs in the cycles after every second push
  assign offset = HALF_W'(step_r) >= half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      count_r <= '0;
      tick_r  <= '0;
      odd_r   <= 1'b0;
      busy_r  <= 1'b0;
      step_r  <= '0;
    end else begin
      count_r <= tick ? '0 : count_r + 1'b1;
      tick_r  <= {tick_r[PUSH_DELAY-2:0], tick};
      if (push) begin
        odd_r <= !odd_r;
      end
      if (start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        busy_r <= step_r != 2'(STEPS - 1);
        step_r <= step_r + 1'b1;
      end
    end
  end

  // Select the coefficient of every multiplier for this step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= '0;
    end else if (busy_r) begin
      for (int j = 0; j < MULTS; j++) begin
        automatic int index = MULTS * int'(step_r) + j;
        pick_r[j] <= (index < NUM_COEFS) ? coef_r[index] : '0;
      end
    end
  end

  // Move the stage flags along with the data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      stage_r <= '0;
      first_r <= '0;
      last_r <= '0;
      outputs_r <= '0;
      strobe_r <= 1'b0;
    end else begin
      stage_r <= {stage_r[OUT_DELAY-2:0], busy_r};
      first_r <= {first_r[TERM_DELAY-2:0], busy_r && (step_r == '0)};
      last_r  <= {last_r[OUT_DELAY-2:0], busy_r && (step_r == 2'(STEPS - 1))};
      if (last_r[OUT_DELAY-1] && warm) begin
        outputs_r <= outputs_r + 1'b1;
      end
      strobe_r <= last_r[OUT_DELAY-1];
    end
  end

  assign warm = outputs_r < SEED_W'(SEED_OUTPUTS);

  // Seed the DC level only in the first warm-up after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_r <= 1'b1;
    end else if (last_r[OUT_DELAY-1] && outputs_r == SEED_W'(SEED_OUTPUTS - 1)) begin
      seed_r <= 1'b0;
    end
  end

  // One lane per site
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    wk_decim_lane #(
        .TAPS     (TAPS),
        .MULTS    (MULTS),
        .TAP_W    (TAP_W),
        .TAP_FRAC (TAP_FRAC),
        .SHIFT_W  (SHIFT_W),
        .CIC_ORDER(CIC_ORDER),
        .DC_SHIFT (DC_SHIFT)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_restart),
        .i_sample     (i_sample[s]),
        .i_comb_step  ({tick_r[CIC_ORDER:0], tick}),
        .i_scale      (tick_r[CIC_ORDER+1]),
        .i_shift      (shift_r),
        .i_push       (push),
        .i_pair_load  (busy_r),
        .i_pair_step  (step_r),
        .i_pair_offset(offset),
        .i_coef       (pick_r),
        .i_acc_step   (stage_r[TERM_DELAY-1]),
        .i_acc_first  (first_r[TERM_DELAY-1]),
        .i_round      (last_r[TERM_DELAY]),
        .i_dc         (last_r[TERM_DELAY+1]),
        .i_warm       (warm),
        .i_seed       (seed_r),
        .i_out        (last_r[OUT_DELAY-1]),
        .o_sample     (o_sample[s])
    );
  end

  assign o_ratio  = ratio_r;
  assign o_strobe = strobe_r;

`ifndef SYNTHESIS
  // A restart names an even ratio from 4 to 64
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart |-> (!i_ratio[0] && i_ratio >= DECIM_W'(DECIM_MIN) && i_ratio <= DECIM_W'(DECIM_MAX)))
  else $error("decimator restarted with an illegal ratio");

  // A computation ends before the next one starts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> (!busy_r || step_r == 2'(STEPS - 1)))
  else $error("decimator filter steps overlap");

  // Count the cycles since the last strobe
  logic [DECIM_W-1:0] gap_r;
  logic               seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      gap_r  <= '0;
      seen_r <= 1'b0;
    end else if (o_strobe) begin
      gap_r  <= DECIM_W'(1);
      seen_r <= 1'b1;
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // Strobes are exactly R cycles apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      (o_strobe && seen_r) |-> (gap_r == ratio_r))
  else $error("decimator strobe spacing");

`endif

endmodule
