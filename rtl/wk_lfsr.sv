// Pseudo-random sequence

module wk_lfsr #(
    parameter int WIDTH = 16,
    parameter logic [WIDTH-1:0] TAPS = 16'h002D,
    parameter logic [WIDTH-1:0] SEED = 16'hACE1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_step,
    output logic [WIDTH-1:0] o_value
);

  logic [WIDTH-1:0] value_r;
  logic             feedback;

  // Shift right and feed the parity of the tapped bits into the top
  assign feedback = ^(value_r & TAPS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r <= SEED;
    end else if (i_step) begin
      value_r <= {feedback, value_r[WIDTH-1:1]};
    end
  end

  assign o_value = value_r;

`ifndef SYNTHESIS
  // A maximal sequence never reaches zero
  assert property (@(posedge i_clk) disable iff (!i_rst_n) value_r != '0)
  else $error("LFSR reached zero");
`endif

endmodule
