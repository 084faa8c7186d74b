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
  localparam int HALF_W = TIMESTAMP_W / 2;

  // The upper half steps on a carry registered one cycle ahead, to keep the
  // 64-bit increment off one path
  localparam logic [HALF_W-1:0] LOW_BEFORE_WRAP = {{(HALF_W - 1) {1'b1}}, 1'b0};

  logic [PERIOD_CNT_W-1:0] period_count_r;
  logic [PERIOD_CNT_W-1:0] period_count_nxt;
  logic                    strobe_r;
  logic [ TIMESTAMP_W-1:0] timestamp_r;
  logic                    low_carry_r;

  // Count cycles within the period
  always_comb begin
    if (period_count_r == PERIOD_LAST) begin
      period_count_nxt = '0;
    end else begin
      period_count_nxt = period_count_r + 1'b1;
    end
  end

  // Register the strobe one cycle ahead of the last count, and count the timestamp
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_count_r <= '0;
      strobe_r       <= 1'b0;
      timestamp_r    <= '0;
      low_carry_r    <= 1'b0;
    end else begin
      period_count_r                    <= period_count_nxt;
      strobe_r                          <= (period_count_r == STROBE_NEXT);
      timestamp_r[HALF_W-1:0]           <= timestamp_r[HALF_W-1:0] + 1'b1;
      timestamp_r[TIMESTAMP_W-1:HALF_W] <= timestamp_r[TIMESTAMP_W-1:HALF_W] + low_carry_r;
      low_carry_r                       <= (timestamp_r[HALF_W-1:0] == LOW_BEFORE_WRAP);
    end
  end

  assign o_period_strobe = strobe_r;
  assign o_timestamp     = timestamp_r;

`ifndef SYNTHESIS
  // Strobe marks the last cycle of each period
  property p_strobe_at_last;
    @(posedge i_clk) disable iff (!i_rst_n) strobe_r == (period_count_r == PERIOD_LAST);
  endproperty
  a_strobe_at_last :
  assert property (p_strobe_at_last);

  // Registered carry matches the low half at its wrap
  property p_carry_at_wrap;
    @(posedge i_clk) disable iff (!i_rst_n) low_carry_r == (timestamp_r[HALF_W-1:0] == '1);
  endproperty
  a_carry_at_wrap :
  assert property (p_carry_at_wrap);

  property p_strobe_single;
    @(posedge i_clk) disable iff (!i_rst_n) strobe_r |=> !strobe_r;
  endproperty
  a_strobe_single :
  assert property (p_strobe_single);
`endif

endmodule
