// Droop response

module wk_droop
  import wk_pkg::*;
#(
    parameter int NUM_SITES = 8,
    parameter int NUM_CORES = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  site_level_t  [  NUM_SITES-1:0] i_site_level,
    input  domain_mask_t [  NUM_SITES-1:0] i_site_mask,
    input  droop_cfg_t                     i_cfg,
    input  logic         [  NUM_CORES-1:0] i_damp_pulse,
    output throttle_t    [  NUM_CORES-1:0] o_core_throttle,
    output logic         [NUM_DOMAINS-1:0] o_clk_stretch,
    output throttle_t    [NUM_DOMAINS-1:0] o_domain_level,
    output logic         [NUM_DOMAINS-1:0] o_escalate
);

  localparam throttle_t STRETCH_LEVEL = throttle_t'(2);

  logic      [NUM_DOMAINS-1:0] input_high;
  logic      [NUM_DOMAINS-1:0] input_low;
  logic      [NUM_DOMAINS-1:0] input_top;
  throttle_t [NUM_DOMAINS-1:0] domain_input;
  throttle_t [NUM_DOMAINS-1:0] domain_level;
  throttle_t [  NUM_CORES-1:0] throttle_nxt;
  throttle_t [  NUM_CORES-1:0] throttle_r;
  logic      [NUM_DOMAINS-1:0] stretch_r;

  // Take the highest level over the sites of each domain
  always_comb begin
    input_high = '0;
    input_low  = '0;
    input_top  = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        if (i_site_mask[s][d]) begin
          input_high[d] = input_high[d] | i_site_level[s][1];
          input_low[d]  = input_low[d] | i_site_level[s][0];
          input_top[d]  = input_top[d] | (i_site_level[s][1] & i_site_level[s][0]);
        end
      end
      domain_input[d] = {input_high[d], input_high[d] ? input_top[d] : input_low[d]};
    end
  end

  // One level state per domain
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    wk_droop_domain u_domain (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_level   (domain_input[d]),
        .i_cfg     (i_cfg),
        .o_level   (domain_level[d]),
        .o_escalate(o_escalate[d])
    );
  end

  // Merge each core's domain level with its damping pulse
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    localparam logic [DOMAIN_W-1:0] DOMAIN = core_domain(c, NUM_CORES);
    assign throttle_nxt[c] = (domain_level[DOMAIN] == '0) ? throttle_t'(i_damp_pulse[c]) :
        domain_level[DOMAIN];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      throttle_r <= '0;
      stretch_r  <= '0;
    end else begin
      throttle_r <= throttle_nxt;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        stretch_r[d] <= domain_level[d] >= STRETCH_LEVEL;
      end
    end
  end

  assign o_core_throttle = throttle_r;
  assign o_clk_stretch   = stretch_r;
  assign o_domain_level  = domain_level;

`ifndef SYNTHESIS
  // Lowest throttle over the cores of each domain
  throttle_t [NUM_DOMAINS-1:0] check_min_throttle;
  logic      [NUM_DOMAINS-1:0] check_has_core;

  always_comb begin
    check_min_throttle = '1;
    check_has_core = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      check_has_core[core_domain(c, NUM_CORES)] = 1'b1;
      if (o_core_throttle[c] < check_min_throttle[core_domain(c, NUM_CORES)]) begin
        check_min_throttle[core_domain(c, NUM_CORES)] = o_core_throttle[c];
      end
    end
  end

  // Every core follows its domain level one edge later
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_check
    localparam logic [DOMAIN_W-1:0] DOMAIN = core_domain(c, NUM_CORES);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
        i_rst_n
    ) || o_core_throttle[c] >= $past(
        o_domain_level[DOMAIN]
    ))
    else $error("core %0d throttle below its domain level", c);
  end

  // A site level reaches every core of its masked domains two edges later
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site_check
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_site_mask[s][d] && i_site_level[s] != '0 && check_has_core[d])
          |-> ##2 (check_min_throttle[d] >= $past(
          i_site_level[s], 2
      )))
      else $error("site %0d level missed domain %0d within the bound", s, d);
    end
  end

  // Stretch follows the domain level with the throttle
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_stretch_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
        i_rst_n
    ) || o_clk_stretch[d] == ($past(
        o_domain_level[d]
    ) >= STRETCH_LEVEL))
    else $error("clock stretch of domain %0d out of step", d);
  end

  // Outputs are quiet in the cycle after reset
  assert property (@(posedge i_clk) !i_rst_n |=> (o_core_throttle == '0 && o_clk_stretch == '0))
  else $error("droop outputs not cleared by reset");
`endif

endmodule
