// Sweep settings held while a sweep runs

module fv_assume_m027
  import wk_pkg::*;
  import wk_resdet_pkg::*;
(
    input logic       i_clk,
    input sweep_cfg_t i_cfg,
    input logic       o_active
);

  sweep_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  // The register region refuses writes to the sweep settings while a sweep runs
  assume property (@(posedge i_clk) !o_active || (i_cfg == cfg_r));

endmodule

// Invariants of the sweep that the proof needs under that assumption
module fv_helper_m027
  import wk_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_run,
    input logic                     i_active,
    input logic                     i_apply_pending,
    input logic                     i_block_counts,
    input logic [      DWELL_W-1:0] i_blocks_left,
    input logic [SWEEP_COUNT_W-1:0] i_steps_left,
    input logic                     i_dwell_one,
    input logic                     i_dwell_is_one
);

  // A step with no block count running is the last step
  a_counting_or_done :
  assert property (@(posedge i_clk) !i_rst_n || !i_run || i_apply_pending ||
      (i_block_counts && (i_blocks_left != '0)) || (i_steps_left == '0));

  // The registered dwell test matches the settings during a sweep
  a_dwell_copy :
  assert property (@(posedge i_clk) !i_rst_n || !i_active || (i_dwell_one == i_dwell_is_one));

endmodule

bind wk_sweep fv_helper_m027 u_helper_m027 (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_run          (state_r == ST_RUN),
    .i_active       (o_active),
    .i_apply_pending(apply_pending_r),
    .i_block_counts (block_counts_r),
    .i_blocks_left  (blocks_left_r),
    .i_steps_left   (steps_left_r),
    .i_dwell_one    (dwell_one_r),
    .i_dwell_is_one (dwell == dwell_t'(1))
);
