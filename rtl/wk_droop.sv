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
    input  logic         [  NUM_CORES-1:0] i_ldo_allow,
    input  logic         [  NUM_CORES-1:0] i_ldo_stall,
    input  throttle_t                      i_ldo_droop_level,
    input  logic         [NUM_DOMAINS-1:0] i_predict,
    output throttle_t    [  NUM_CORES-1:0] o_core_throttle,
    output logic         [NUM_DOMAINS-1:0] o_clk_stretch,
    output throttle_t    [NUM_DOMAINS-1:0] o_domain_level,
    output logic         [NUM_DOMAINS-1:0] o_escalate,
    output logic         [  NUM_CORES-1:0] o_ldo_regulate
);

  localparam throttle_t STRETCH_LEVEL = throttle_t'(2);
  localparam throttle_t STALL_LEVEL = '1;

  logic      [NUM_DOMAINS-1:0] input_high;
  logic      [NUM_DOMAINS-1:0] input_low;
  logic      [NUM_DOMAINS-1:0] input_top;
  throttle_t [NUM_DOMAINS-1:0] domain_input;
  throttle_t [NUM_DOMAINS-1:0] domain_level;
  throttle_t [  NUM_CORES-1:0] throttle_nxt;
  throttle_t [  NUM_CORES-1:0] throttle_r;
  logic      [NUM_DOMAINS-1:0] stretch_r;
  logic      [NUM_DOMAINS-1:0] droop_clear;
  logic      [  NUM_CORES-1:0] regulate_nxt;
  logic      [  NUM_CORES-1:0] regulate_r;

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

  // Let the LDOs regulate only below the droop level setting
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_droop_clear
    assign droop_clear[d] = (i_ldo_droop_level == '0) || (domain_level[d] < i_ldo_droop_level);
  end

  // Merge each core's domain level with its damping pulse and LDO stall
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    localparam logic [DOMAIN_W-1:0] DOMAIN = core_domain(c, NUM_CORES);
    always_comb begin
      if (i_ldo_stall[c]) begin
        throttle_nxt[c] = STALL_LEVEL;
      end else if (domain_level[DOMAIN] == '0) begin
        throttle_nxt[c] = throttle_t'(i_damp_pulse[c]);
      end else begin
        throttle_nxt[c] = domain_level[DOMAIN];
      end
    end
    assign regulate_nxt[c] = i_ldo_allow[c] && droop_clear[DOMAIN];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      throttle_r <= '0;
      stretch_r  <= '0;
      regulate_r <= '0;
    end else begin
      throttle_r <= throttle_nxt;
      regulate_r <= regulate_nxt;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        stretch_r[d] <= (domain_level[d] >= STRETCH_LEVEL) || i_predict[d];
      end
    end
  end

  assign o_core_throttle = throttle_r;
  assign o_clk_stretch   = stretch_r;
  assign o_domain_level  = domain_level;
  assign o_ldo_regulate  = regulate_r;

`ifndef SYNTHESIS
  // Highest masked site level two edges back, and the lowest throttle now
  throttle_t [NUM_DOMAINS-1:0] check_need_r;
  throttle_t [NUM_DOMAINS-1:0] check_need_late_r;
  throttle_t [NUM_DOMAINS-1:0] check_level_r;
  throttle_t [NUM_DOMAINS-1:0] check_min_throttle;
  throttle_t                   check_droop_level_r;
  logic      [NUM_DOMAINS-1:0] check_predict_r;
  logic      [  NUM_CORES-1:0] check_allow_r;
  logic      [  NUM_CORES-1:0] check_stall_r;
  logic      [NUM_DOMAINS-1:0] check_regulating;
  logic      [NUM_DOMAINS-1:0] check_over_level;
  logic                        check_live_r;
  logic                        check_bound_met;
  logic                        check_follow_met;
  logic                        check_stretch_met;
  logic                        check_widen_met;
  logic                        check_bypass_bound_met;
  logic                        check_bypass_follow_met;
  logic                        check_stall_met;

  always_ff @(posedge i_clk) begin
    check_live_r <= i_rst_n;
    check_level_r <= domain_level;
    check_droop_level_r <= i_ldo_droop_level;
    check_predict_r <= i_predict;
    check_allow_r <= i_ldo_allow;
    check_stall_r <= i_ldo_stall;
    if (!i_rst_n) begin
      check_need_r <= '0;
      check_need_late_r <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check_need_r[d] <= '0;
        for (int s = 0; s < NUM_SITES; s++) begin
          if (i_site_mask[s][d] && throttle_t'(i_site_level[s]) > check_need_r[d]) begin
            check_need_r[d] <= throttle_t'(i_site_level[s]);
          end
        end
      end
      check_need_late_r <= check_need_r;
    end
  end

  // Domain levels of the previous edge at or above the LDO droop level
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_check_over
    assign check_over_level[d] = (check_droop_level_r != '0) &&
        (check_level_r[d] >= check_droop_level_r);
  end

  always_comb begin
    check_min_throttle = '1;
    check_regulating = '0;
    check_follow_met = 1'b1;
    check_stall_met = 1'b1;
    check_bypass_follow_met = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (o_core_throttle[c] < check_min_throttle[core_domain(c, NUM_CORES)]) begin
        check_min_throttle[core_domain(c, NUM_CORES)] = o_core_throttle[c];
      end
      if (o_core_throttle[c] < check_level_r[core_domain(c, NUM_CORES)]) begin
        check_follow_met = 1'b0;
      end
      if (check_stall_r[c] && o_core_throttle[c] != STALL_LEVEL) begin
        check_stall_met = 1'b0;
      end
      if (o_ldo_regulate[c]) begin
        check_regulating[core_domain(c, NUM_CORES)] = 1'b1;
        if (!check_allow_r[c] || check_over_level[core_domain(c, NUM_CORES)]) begin
          check_bypass_follow_met = 1'b0;
        end
      end
    end
    check_bound_met = 1'b1;
    check_stretch_met = 1'b1;
    check_widen_met = 1'b1;
    check_bypass_bound_met = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (check_min_throttle[d] < check_need_late_r[d]) check_bound_met = 1'b0;
      if (o_clk_stretch[d] != ((check_level_r[d] >= STRETCH_LEVEL) || check_predict_r[d])) begin
        check_stretch_met = 1'b0;
      end
      if (check_level_r[d] >= STRETCH_LEVEL && !o_clk_stretch[d]) check_widen_met = 1'b0;
      if (check_regulating[d] && check_droop_level_r != '0 &&
          check_need_late_r[d] >= check_droop_level_r) begin
        check_bypass_bound_met = 1'b0;
      end
    end
  end

  // Every core carries at least its domain level of the previous edge
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || check_follow_met)
  else $error("core throttle below its domain level");

  // A site level reaches every core of its masked domains two edges later
  assert property (@(posedge i_clk) !i_rst_n || check_bound_met)
  else $error("site level missed a masked domain within the bound");

  // A site level at or above the LDO droop level bypasses every core of its masked domains with
  // the throttle
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || check_bypass_bound_met)
  else $error("site level missed an LDO bypass within the bound");

  // A core regulates only when allowed and below the droop level of the previous edge
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || check_bypass_follow_met)
  else $error("LDO regulates at or above the droop level");

  // A stalled core carries the top throttle level
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || check_stall_met)
  else $error("stalled core not at the top throttle level");

  // Stretch follows the domain level with the throttle, ORed with the predicted request
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || check_stretch_met)
  else $error("clock stretch out of step with the domain level and prediction");

  // The predicted term only widens stretch, so level 2 and above always stretch
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || check_widen_met)
  else $error("clock stretch dropped at level 2 or above");

  // Outputs are quiet after a reset edge
  assert property (@(posedge i_clk) !i_rst_n || check_live_r ||
                   (o_core_throttle == '0 && o_clk_stretch == '0 && o_ldo_regulate == '0))
  else $error("droop outputs not cleared by reset");
`endif

endmodule
