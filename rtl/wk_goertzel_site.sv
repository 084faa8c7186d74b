// Goertzel lanes of one site

module wk_goertzel_site
  import wk_pkg::*;
#(
    parameter  int NUM_BINS = 8,
    localparam int BIN_W    = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1,
    localparam int SLOT_W   = $clog2(BINS_PER_PIPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decimated sample and its window value
    input logic                        i_strobe,
    input spec_sample_t                i_sample,
    input logic                        i_last,
    input logic         [WINDOW_W-1:0] i_window_value,

    // Issue schedule shared by every site, one cycle ahead
    input logic                 i_pre_issue,
    input logic  [  SLOT_W-1:0] i_pre_slot,
    input logic                 i_pre_last,
    input coef_t [NUM_BINS-1:0] i_coef,
    input logic                 i_switch,

    // Magnitude engine start and block settings
    input logic                   i_mag_start,
    input logic [BLOCK_LOG_W-1:0] i_block_log,
    input logic                   i_window,

    // Results
    output logic                   o_valid,
    output logic       [BIN_W-1:0] o_index,
    output log_power_t             o_power,
    output logic                   o_wide_valid,
    output log_power_t             o_wide_power
);

  localparam int NUM_PIPES = (NUM_BINS + BINS_PER_PIPE - 1) / BINS_PER_PIPE;
  localparam int PRODUCT_W = SPEC_SAMPLE_W + WINDOW_W + 1;
  localparam int WINDOW_FRAC = WINDOW_W - 1;
  localparam int SQUARE_W = 2 * SPEC_SAMPLE_W;
  localparam logic signed [PRODUCT_W-1:0] WINDOW_HALF = PRODUCT_W'(1) <<< (WINDOW_FRAC - 1);

  typedef logic signed [GSTATE_W-1:0] state_t;
  typedef logic [WIDE_ENERGY_W-1:0] energy_t;

  // Window and square of the sample
  logic                         sample_valid_r;
  logic                         sample_last_r;
  logic signed  [PRODUCT_W-1:0] product_r;
  logic         [ SQUARE_W-1:0] square_r;
  spec_sample_t                 windowed_r;

  // Wideband energy
  energy_t                      energy_r;
  energy_t                      energy_snap_r;
  energy_t                      energy_sum;

  // Snapshot of the block's states and coefficients
  state_t       [ NUM_BINS-1:0] snap_s1;
  state_t       [ NUM_BINS-1:0] snap_s2;
  coef_t        [ NUM_BINS-1:0] snap_coef_r;
  logic         [    BIN_W-1:0] read_index;
  state_t                       read_s1;
  state_t                       read_s2;
  coef_t                        read_coef;

  // Window the sample and square it for the energy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
      sample_last_r  <= 1'b0;
    end else begin
      sample_valid_r <= i_strobe;
      sample_last_r  <= i_strobe && i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= i_sample * $signed({1'b0, i_window_value});
    square_r  <= SQUARE_W'(i_sample * i_sample);
  end

  // Round the windowed sample; it holds for the four issue cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      windowed_r <= '0;
    end else if (sample_valid_r) begin
      windowed_r <= SPEC_SAMPLE_W'((product_r + WINDOW_HALF) >>> WINDOW_FRAC);
    end
  end

  // Sum the energy, and move it to the snapshot with the last sample
  assign energy_sum = energy_r + WIDE_ENERGY_W'(square_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r      <= '0;
      energy_snap_r <= '0;
    end else if (sample_valid_r) begin
      if (sample_last_r) begin
        energy_r      <= '0;
        energy_snap_r <= energy_sum;
      end else begin
        energy_r <= energy_sum;
      end
    end
  end

  // Pipelines of four bins each
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    localparam int FIRST = pipe * BINS_PER_PIPE;
    localparam int LANES = (NUM_BINS - FIRST < BINS_PER_PIPE) ? NUM_BINS - FIRST : BINS_PER_PIPE;

    wk_goertzel_pipe #(
        .LANES(LANES)
    ) u_pipe (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_pre_issue(i_pre_issue),
        .i_pre_slot (i_pre_slot),
        .i_pre_last (i_pre_last),
        .i_coef     (i_coef[FIRST+:LANES]),
        .i_x        (windowed_r),
        .o_snap_s1  (snap_s1[FIRST+:LANES]),
        .o_snap_s2  (snap_s2[FIRST+:LANES])
    );
  end

  // Keep the coefficients the block ran with
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_coef_r <= '0;
    end else if (i_switch) begin
      snap_coef_r <= i_coef;
    end
  end

  // Hand the magnitude engine the bin it asks for
  always_comb begin
    read_s1   = '0;
    read_s2   = '0;
    read_coef = '0;
    for (int bin = 0; bin < NUM_BINS; bin++) begin
      if (32'(read_index) == bin) begin
        read_s1   = snap_s1[bin];
        read_s2   = snap_s2[bin];
        read_coef = snap_coef_r[bin];
      end
    end
  end

  wk_goertzel_mag #(
      .NUM_BINS(NUM_BINS)
  ) u_mag (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_mag_start),
      .o_index     (read_index),
      .i_s1        (read_s1),
      .i_s2        (read_s2),
      .i_coef      (read_coef),
      .i_block_log (i_block_log),
      .i_window    (i_window),
      .i_energy    (energy_snap_r),
      .o_valid     (o_valid),
      .o_index_out (o_index),
      .o_power     (o_power),
      .o_wide_valid(o_wide_valid),
      .o_wide_power(o_wide_power)
  );

`ifndef SYNTHESIS
  // The energy of a block never reaches the top of its accumulator
  assert property (@(posedge i_clk) !i_rst_n || !sample_valid_r || energy_sum >= energy_r)
  else $error("wideband energy overflow");

  // The windowed sample fits the sample width
  assert property (@(posedge i_clk) !i_rst_n || !sample_valid_r ||
                   ((product_r + WINDOW_HALF) >>> WINDOW_FRAC) ==
                   PRODUCT_W'(spec_sample_t'((product_r + WINDOW_HALF) >>> WINDOW_FRAC)))
  else $error("windowed sample out of range");

  // The engine asks only for bins that exist
  assert property (@(posedge i_clk) !i_rst_n || 32'(read_index) < NUM_BINS)
  else $error("magnitude engine index out of range");
`endif

endmodule
