// Proof wrapper for the damping unit

module fv_damp
  import wk_pkg::*;
  import wk_damp_pkg::*;
#(
    parameter int FV_CORES = 4,
    parameter int FV_SITES = 1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input current_t     [FV_CORES-1:0] i_core_current,
    input logic         [FV_SITES-1:0] i_site_flag,
    input domain_mask_t [FV_SITES-1:0] i_site_mask,
    input damp_cfg_t                   i_cfg
);

  logic                   first_r;
  logic [   FV_CORES-1:0] damp_pulse;
  logic [NUM_DOMAINS-1:0] tight;

  wk_damp #(
      .NUM_CORES(FV_CORES),
      .NUM_SITES(FV_SITES)
  ) u_damp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_core_current(i_core_current),
      .i_site_flag   (i_site_flag),
      .i_site_mask   (i_site_mask),
      .i_cfg         (i_cfg),
      .o_damp_pulse  (damp_pulse),
      .o_tight       (tight)
  );

  // Start in reset
  initial first_r = 1'b1;

  always @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assume property (@(posedge i_clk) !first_r || !i_rst_n);

endmodule
