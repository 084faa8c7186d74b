// Single-port RAM wrapper

module wk_ram_sp #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  if (DEPTH == 128 && WIDTH == 64) begin : g_macro_128x64

    // Map to the 128 x 64 macro
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else if (DEPTH == 256 && WIDTH == 32) begin : g_macro_256x32

    // Map to the 256 x 32 macro
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write the array, no reset on data
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    // Register read data like the macros
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rdata_r <= '0;
      end else if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end

`ifndef SYNTHESIS
  // Access stays inside the array
  property p_addr_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range);

  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_en, i_we}
    );
  endproperty
  a_control_known :
  assert property (p_control_known);

  property p_addr_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown(
        i_addr
    );
  endproperty
  a_addr_known :
  assert property (p_addr_known);
`endif

endmodule
