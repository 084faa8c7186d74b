// Phase lane checks

module fv_phase_checks
  import wk_pkg::*;
  import wk_phase_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_enable,
    input logic                             i_site_enable,
    input logic                             i_site_fault,
    input logic                             i_request,
    input logic                             i_locked,
    input logic                             i_run,
    input logic                             i_zero,
    input logic signed [PHASE_FILTER_W-1:0] i_q2,
    input logic        [ PHASE_SHIFT_W-1:0] i_k2,
    input logic signed [ PHASE_ERROR_W-1:0] i_error
);

  localparam int EXACT_W = PHASE_FILTER_W + PHASE_ERROR_FRAC + 2;
  localparam logic signed [EXACT_W-1:0] ERROR_LIMIT = EXACT_W'(1) <<< (PHASE_ERROR_W - 1);

  logic                      active_r;
  logic                      run_r;
  logic signed [EXACT_W-1:0] exact;
  logic signed [EXACT_W-1:0] exact_r;

  // Form e = (q2 * 2**14) >> k2 at full width, 0 when m1 was 0
  logic signed [EXACT_W-1:0] scaled;

  assign scaled = EXACT_W'(i_q2) <<< PHASE_ERROR_FRAC;
  assign exact  = i_zero ? EXACT_W'(0) : (scaled >>> i_k2);

  // Keep what the edge saw
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      run_r <= 1'b0;
      exact_r <= '0;
    end else begin
      active_r <= i_enable && i_site_enable && !i_site_fault;
      run_r <= i_run;
      exact_r <= exact;
    end
  end

  // A request only from a tracker locked at its edge and active before it
  a_request_active :
  assert property (@(posedge i_clk) !i_rst_n || !i_request || (i_locked && active_r));

  // The exact error stays within -2**15 to 2**15 - 1, and e holds it untruncated
  a_error_range :
  assert property (@(posedge i_clk) !i_rst_n || ((exact >= -ERROR_LIMIT) && (exact < ERROR_LIMIT)));
  a_error_exact :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || (EXACT_W'(i_error) == exact_r));

  // Reach a request, an error at each end of its range, and -2**15 itself
  c_request :
  cover property (@(posedge i_clk) i_rst_n && i_request);
  c_error_high :
  cover property (@(posedge i_clk) i_rst_n && (exact > (ERROR_LIMIT >>> 1)));
  c_error_low :
  cover property (@(posedge i_clk) i_rst_n && (exact < -(ERROR_LIMIT >>> 1)));
  c_error_floor :
  cover property (@(posedge i_clk) i_rst_n && (exact == -ERROR_LIMIT));

endmodule

bind wk_phase_lane fv_phase_checks u_checks (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_enable     (i_enable),
    .i_site_enable(i_site_enable),
    .i_site_fault (i_site_fault),
    .i_request    (o_request),
    .i_locked     (o_status.locked),
    .i_run        (loop_run && !loop_clear),
    .i_zero       (zero_r),
    .i_q2         (error_in_r),
    .i_k2         (lead_bit_r),
    .i_error      (error_r)
);
