// Bucket depth checks

module fv_damp_depth
  import wk_pkg::*;
  import wk_damp_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_enable,
    input credit_t [NUM_BUCKETS-1:0] i_limit,
    input credit_t [NUM_BUCKETS-1:0] i_credit
);

  credit_t [NUM_BUCKETS-1:0] limit_used_r;

  // Keep the depth each update used
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_used_r <= '0;
    end else begin
      limit_used_r <= i_limit;
    end
  end

  // No bucket exceeds its depth, in the one-expression form the proof reads
  for (genvar k = 0; k < NUM_BUCKETS; k++) begin : g_check
    a_depth :
    assert property (@(posedge i_clk) !i_rst_n || (i_credit[k] <= limit_used_r[k]));

    c_full :
    cover property (@(posedge i_clk) i_rst_n && i_enable && (i_credit[k] != '0) &&
        (i_credit[k] == limit_used_r[k]));
  end

endmodule

bind wk_damp_bucket fv_damp_depth u_depth (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_enable(i_enable),
    .i_limit (i_limit),
    .i_credit(credit_r)
);
