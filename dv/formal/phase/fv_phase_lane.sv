// Proof wrapper for one phase lane

module fv_phase_lane
  import wk_pkg::*;
  import wk_phase_pkg::*;
#(
    parameter int FV_BINS = 2
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_enable,
    input logic                                i_site_enable,
    input logic                                i_site_fault,
    input phase_loop_cfg_t                     i_loop,
    input logic            [PHASE_WIDTH_W-1:0] i_width,
    input cal_t                                i_sample,
    input logic            [      FV_BINS-1:0] i_bin_flag,
    input logic            [  PHASE_BIN_W-1:0] i_best_bin,
    input freq_word_t                          i_best_word,
    input logic            [      DECIM_W-1:0] i_ratio,
    input logic            [  BLOCK_LOG_W-1:0] i_block_log,
    input logic                                i_slot,
    input phase_t                              i_product
);

  logic                        first_r;
  logic                        seed_pending;
  phase_t                      seed_operand;
  logic          [DECIM_W-1:0] seed_ratio;
  logic                        request;
  logic                        gained;
  logic                        lost;
  phase_status_t               status;

  wk_phase_lane #(
      .NUM_BINS(FV_BINS)
  ) u_lane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_site_enable (i_site_enable),
      .i_site_fault  (i_site_fault),
      .i_loop        (i_loop),
      .i_width       (i_width),
      .i_sample      (i_sample),
      .i_bin_flag    (i_bin_flag),
      .i_best_bin    (i_best_bin),
      .i_best_word   (i_best_word),
      .i_ratio       (i_ratio),
      .i_block_log   (i_block_log),
      .i_slot        (i_slot),
      .i_product     (i_product),
      .o_seed_pending(seed_pending),
      .o_seed_operand(seed_operand),
      .o_seed_ratio  (seed_ratio),
      .o_request     (request),
      .o_gained      (gained),
      .o_lost        (lost),
      .o_status      (status)
  );

  // Start in reset
  initial first_r = 1'b1;

  always @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assume property (@(posedge i_clk) !first_r || !i_rst_n);

endmodule
