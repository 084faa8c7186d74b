// Proof wrapper for one core's token buckets

module fv_damp_bucket
  import wk_pkg::*;
  import wk_damp_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input current_t  i_current,
    input damp_set_t i_set,
    input logic      i_enable
);

  logic                      first_r;
  logic                      enable_r;
  credit_t [NUM_BUCKETS-1:0] limit_r;
  margin_t [NUM_BUCKETS-1:0] full_at_r;
  logic                      request;

  // Prepare the depths and full points a cycle ahead, as wk_damp does for each domain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      limit_r   <= '0;
      full_at_r <= '0;
    end else begin
      enable_r <= i_enable;
      limit_r[BUCKET_MAIN] <= i_set.main_depth;
      limit_r[BUCKET_PEAK] <= i_set.peak_depth;
      full_at_r[BUCKET_MAIN] <= margin_t'(i_set.main_depth) - margin_t'(i_set.main_rate);
      full_at_r[BUCKET_PEAK] <= margin_t'(i_set.peak_depth) - margin_t'(i_set.peak_rate);
    end
  end

  wk_damp_bucket u_bucket (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_current(i_current),
      .i_rate   ({i_set.peak_rate, i_set.main_rate}),
      .i_depth  ({i_set.peak_depth, i_set.main_depth}),
      .i_enable (enable_r),
      .i_limit  (limit_r),
      .i_full_at(full_at_r),
      .o_request(request)
  );

  // Start in reset
  initial first_r = 1'b1;

  always @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assume property (@(posedge i_clk) !first_r || !i_rst_n);

endmodule
