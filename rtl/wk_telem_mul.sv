// Pipelined 24 x 16 multiplier

module wk_telem_mul #(
    parameter int A_W = 24,
    parameter int B_W = 16
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [    A_W-1:0] i_a,
    input  logic [    B_W-1:0] i_b,
    output logic [A_W+B_W-1:0] o_product
);

  localparam int HALF_W = A_W / 2;
  localparam int PART_W = HALF_W + B_W;
  localparam int HIGH_W = A_W - HALF_W;

  logic [       A_W-1:0] a_r;
  logic [       B_W-1:0] b_r;
  logic [    PART_W-1:0] low_r;
  logic [HIGH_W+B_W-1:0] high_r;
  logic [   A_W+B_W-1:0] product_r;

  // Register the operands, form two partial products, then add them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_r       <= '0;
      b_r       <= '0;
      low_r     <= '0;
      high_r    <= '0;
      product_r <= '0;
    end else begin
      a_r       <= i_a;
      b_r       <= i_b;
      low_r     <= a_r[HALF_W-1:0] * b_r;
      high_r    <= a_r[A_W-1:HALF_W] * b_r;
      product_r <= (A_W + B_W)'(low_r) + ((A_W + B_W)'(high_r) << HALF_W);
    end
  end

  assign o_product = product_r;

`ifndef SYNTHESIS
  // Product of the operands three edges earlier
  property p_product;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n, 3
    ) |-> (product_r == (A_W + B_W)'($past(
        i_a, 3
    )) * (A_W + B_W)'($past(
        i_b, 3
    )));
  endproperty
  a_product :
  assert property (p_product);
`endif

endmodule
