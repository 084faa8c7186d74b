// Cycle timestamp and control period

module wk_timebase
  import wk_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic                   o_period_strobe,
    output logic [TIMESTAMP_W-1:0] o_timestamp
);

  localparam logic [PERIOD_CNT_W-1:0] PERIOD_LAST = PERIOD_CNT_W'(PERIOD_CYCLES - 1);
  localparam logic [PERIOD_CNT_W-1:0] STROBE_NEXT = PERIOD_CNT_W'(PERIOD_CYCLES - 2);
  localparam int SEGMENT_W = 16;
  localparam int SEGMENTS = TIMESTAMP_W / SEGMENT_W;

  // Each 16-bit segment above the lowest steps on a carry registered one cycle
  // ahead, so no carry chain is longer than a segment
  localparam logic [SEGMENT_W-1:0] LOW_BEFORE_WRAP = {{(SEGMENT_W - 1) {1'b1}}, 1'b0};

  logic [PERIOD_CNT_W-1:0]                period_count_r;
  logic [PERIOD_CNT_W-1:0]                period_count_nxt;
  logic                                   strobe_r;
  logic [    SEGMENTS-1:0][SEGMENT_W-1:0] segment_r;
  logic [    SEGMENTS-1:1]                carry_r;
  logic [    SEGMENTS-1:1]                carry_nxt;

  // Count cycles within the period
  always_comb begin
    if (period_count_r == PERIOD_LAST) begin
      period_count_nxt = '0;
    end else begin
      period_count_nxt = period_count_r + 1'b1;
    end
  end

  // Raise a segment's carry in the cycle before the segments below it are all ones
  always_comb begin
    logic below_wrap;
    below_wrap = (segment_r[0] == LOW_BEFORE_WRAP);
    for (int segment = 1; segment < SEGMENTS; segment++) begin
      carry_nxt[segment] = below_wrap;
      below_wrap = below_wrap && (segment_r[segment] == '1);
    end
  end

  // Register the strobe one cycle ahead of the last count, and count the timestamp
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_count_r <= '0;
      strobe_r       <= 1'b0;
      segment_r      <= '0;
      carry_r        <= '0;
    end else begin
      period_count_r <= period_count_nxt;
      strobe_r       <= (period_count_r == STROBE_NEXT);
      segment_r[0]   <= segment_r[0] + 1'b1;
      for (int segment = 1; segment < SEGMENTS; segment++) begin
        segment_r[segment] <= segment_r[segment] + SEGMENT_W'(carry_r[segment]);
      end
      carry_r <= carry_nxt;
    end
  end

  assign o_period_strobe = strobe_r;
  assign o_timestamp     = segment_r;

`ifndef SYNTHESIS
  // Strobe marks the last cycle of each period
  property p_strobe_at_last;
    @(posedge i_clk) disable iff (!i_rst_n) strobe_r == (period_count_r == PERIOD_LAST);
  endproperty
  a_strobe_at_last :
  assert property (p_strobe_at_last);

  // Each registered carry matches the segments below it at their wrap
  for (genvar segment = 1; segment < SEGMENTS; segment++) begin : g_check_carry
    a_carry_at_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        carry_r[segment] == (o_timestamp[segment*SEGMENT_W-1:0] == '1));
  end

  // The timestamp steps by one every cycle
  property p_timestamp_step;
    @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_timestamp == $past(
        o_timestamp
    ) + 1'b1;
  endproperty
  a_timestamp_step :
  assert property (p_timestamp_step);

  property p_strobe_single;
    @(posedge i_clk) disable iff (!i_rst_n) strobe_r |=> !strobe_r;
  endproperty
  a_strobe_single :
  assert property (p_strobe_single);
`endif

endmodule
