// Token buckets of one core

module wk_damp_bucket
  import wk_pkg::*;
  import wk_damp_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  current_t                   i_current,
    input  rate_t    [NUM_BUCKETS-1:0] i_rate,
    input  credit_t  [NUM_BUCKETS-1:0] i_depth,
    input  logic                       i_enable,
    input  credit_t  [NUM_BUCKETS-1:0] i_limit,
    input  margin_t  [NUM_BUCKETS-1:0] i_full_at,
    output logic                       o_request
);

  localparam int SPARE_W = CURRENT_W + 1;

  typedef logic signed [SPARE_W-1:0] spare_t;

  spare_t  [NUM_BUCKETS-1:0] spare_r;
  spare_t  [NUM_BUCKETS-1:0] need_r;
  margin_t [NUM_BUCKETS-1:0] room_r;
  margin_t [NUM_BUCKETS-1:0] credit_wide;
  margin_t [NUM_BUCKETS-1:0] refill;
  logic    [NUM_BUCKETS-1:0] full;
  logic    [NUM_BUCKETS-1:0] covered;
  credit_t [NUM_BUCKETS-1:0] credit_nxt;
  credit_t [NUM_BUCKETS-1:0] credit_r;

  // Prepare the differences with the current a cycle ahead of the update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_r <= '0;
      need_r  <= '0;
      room_r  <= '0;
    end else begin
      for (int k = 0; k < NUM_BUCKETS; k++) begin
        spare_r[k] <= SPARE_W'(i_rate[k]) - SPARE_W'(i_current);
        need_r[k]  <= SPARE_W'(i_current) - SPARE_W'(i_rate[k]);
        room_r[k]  <= margin_t'(i_depth[k]) - margin_t'(i_current);
      end
    end
  end

  // Update each bucket with one add and two selects, the covered test beside them
  always_comb begin
    for (int k = 0; k < NUM_BUCKETS; k++) begin
      credit_wide[k] = margin_t'(credit_r[k]);
      refill[k] = credit_wide[k] + margin_t'(spare_r[k]);
      full[k] = credit_wide[k] >= i_full_at[k];
      covered[k] = (credit_wide[k] >= margin_t'(need_r[k])) && !room_r[k][CREDIT_W];
      if (!i_enable) begin
        credit_nxt[k] = i_limit[k];
      end else if (!covered[k]) begin
        credit_nxt[k] = '0;
      end else if (full[k]) begin
        credit_nxt[k] = room_r[k][CREDIT_W-1:0];
      end else begin
        credit_nxt[k] = refill[k][CREDIT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_nxt;
    end
  end

  assign o_request = i_enable && (covered != '1);

`ifndef SYNTHESIS
  // Keep the depth each update used
  credit_t [NUM_BUCKETS-1:0] limit_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_used_r <= '0;
    end else begin
      limit_used_r <= i_limit;
    end
  end

  // No bucket exceeds its depth
  for (genvar k = 0; k < NUM_BUCKETS; k++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[k] <= limit_used_r[k])
    else $error("bucket %0d above its depth", k);
  end
`endif

endmodule
