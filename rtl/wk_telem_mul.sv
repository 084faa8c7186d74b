// Pipelined multiplier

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

  // Four partial products of a quarter of A each, added in pairs and then
  // together, so that every stage fits one cycle at the slow corner
  localparam int PARTS = 4;
  localparam int PART_A_W = A_W / PARTS;
  localparam int PART_W = PART_A_W + B_W;
  localparam int PAIR_W = 2 * PART_A_W + B_W;
  localparam int PRODUCT_W = A_W + B_W;

  logic [A_W-1:0] a_r;
  logic [B_W-1:0] b_r;
  logic [PARTS-1:0][PART_W-1:0] part_r;
  logic [PARTS/2-1:0][PAIR_W-1:0] pair_r;
  logic [PRODUCT_W-1:0] product_r;

  // Register the operands, form the partial products, add them in pairs,
  // then add the pairs; the datapath carries no reset because every product
  // is taken at a fixed step after its operands
  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
    for (int part = 0; part < PARTS; part++) begin
      part_r[part] <= a_r[PART_A_W*part+:PART_A_W] * b_r;
    end
    for (int pair = 0; pair < PARTS / 2; pair++) begin
      pair_r[pair] <= PAIR_W'(part_r[2*pair]) + (PAIR_W'(part_r[2*pair+1]) << PART_A_W);
    end
    product_r <= PRODUCT_W'(pair_r[0]) + (PRODUCT_W'(pair_r[1]) << (2 * PART_A_W));
  end

  assign o_product = product_r;

`ifndef SYNTHESIS
  // The parts cover the whole of A
  initial begin
    assert (PARTS * PART_A_W == A_W)
    else $error("wk_telem_mul: A_W must be a multiple of %0d", PARTS);
  end

  // Count four edges from the last reset edge, so that a reset of one edge
  // does not let the check look back at operands from before it
  logic [2:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else if (settled_r != 3'd4) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  // Product of the operands four edges earlier
  property p_product;
    @(posedge i_clk) disable iff (!i_rst_n) (settled_r == 3'd4) |-> (product_r == PRODUCT_W'($past(
        i_a, 4
    )) * PRODUCT_W'($past(
        i_b, 4
    )));
  endproperty
  a_product :
  assert property (p_product);
`endif

endmodule
