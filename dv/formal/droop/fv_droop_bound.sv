// Droop response bound

module fv_droop_bound
  import wk_pkg::*;
#(
    parameter int NUM_SITES = 2,
    parameter int NUM_CORES = 4
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input sense_code_t      [  NUM_SITES-1:0] i_code,
    input logic             [  NUM_SITES-1:0] i_valid,
    input sense_site_cfg_t  [  NUM_SITES-1:0] i_site_cfg,
    input sense_fault_cfg_t                   i_fault_cfg,
    input vid_t             [NUM_DOMAINS-1:0] i_nominal_vid,
    input domain_mask_t     [  NUM_SITES-1:0] i_site_mask,
    input droop_cfg_t                         i_droop_cfg,
    input logic             [  NUM_CORES-1:0] i_damp_pulse,
    input logic             [  NUM_CORES-1:0] i_ldo_allow,
    input logic             [  NUM_CORES-1:0] i_ldo_stall,
    input throttle_t                          i_ldo_droop_level,
    input logic             [NUM_DOMAINS-1:0] i_predict
);

  localparam int NUM_FLAGS = 2;
  localparam int CHECK_W = CAL_FULL_W + 2;
  localparam int STAGES = 3;
  localparam logic [CAL_GAIN_W-1:0] GAIN_UNIT = 14'h1000;
  localparam logic [CAL_GAIN_W-1:0] GAIN_PLANT = 14'h2800;
  localparam logic [CAL_GAIN_W-1:0] GAIN_LEAST = 14'h0001;
  localparam logic [CAL_GAIN_W-1:0] GAIN_MOST = 14'h3fff;
  localparam throttle_t STRETCH_LEVEL = throttle_t'(2);

  typedef logic signed [CHECK_W-1:0] check_t;

  site_level_t [  NUM_SITES-1:0] site_level;
  cal_t        [  NUM_SITES-1:0] cal_sample;
  logic        [  NUM_SITES-1:0] cal_valid;
  logic        [  NUM_SITES-1:0] site_fault;
  logic        [  NUM_SITES-1:0] miss_set;
  logic        [  NUM_SITES-1:0] stuck_set;
  logic        [  NUM_SITES-1:0] fault_enter;
  throttle_t   [  NUM_CORES-1:0] core_throttle;
  logic        [NUM_DOMAINS-1:0] clk_stretch;
  throttle_t   [NUM_DOMAINS-1:0] domain_level;
  logic        [NUM_DOMAINS-1:0] escalate;
  logic        [  NUM_CORES-1:0] ldo_regulate;

  // Units under proof, connected as in the top level
  wk_sense #(
      .NUM_SITES(NUM_SITES)
  ) u_sense (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_code       (i_code),
      .i_valid      (i_valid),
      .i_site_cfg   (i_site_cfg),
      .i_fault_cfg  (i_fault_cfg),
      .i_nominal_vid(i_nominal_vid),
      .o_site_level (site_level),
      .o_cal_sample (cal_sample),
      .o_cal_valid  (cal_valid),
      .o_site_fault (site_fault),
      .o_miss_set   (miss_set),
      .o_stuck_set  (stuck_set),
      .o_fault_enter(fault_enter)
  );

  wk_droop #(
      .NUM_SITES(NUM_SITES),
      .NUM_CORES(NUM_CORES)
  ) u_droop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_site_level     (site_level),
      .i_site_mask      (i_site_mask),
      .i_cfg            (i_droop_cfg),
      .i_damp_pulse     (i_damp_pulse),
      .i_ldo_allow      (i_ldo_allow),
      .i_ldo_stall      (i_ldo_stall),
      .i_ldo_droop_level(i_ldo_droop_level),
      .i_predict        (i_predict),
      .o_core_throttle  (core_throttle),
      .o_clk_stretch    (clk_stretch),
      .o_domain_level   (domain_level),
      .o_escalate       (escalate),
      .o_ldo_regulate   (ldo_regulate)
  );

  // Calibrate in the rounded form and find the crossing level of each site
  site_level_t [NUM_SITES-1:0] cross_level;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      check_t calibrated;
      check_t reference;
      check_t trip;
      calibrated = ((check_t'($signed({1'b0, i_code[s]})) - check_t'(i_site_cfg[s].offset)) *
                    check_t'($signed({1'b0, i_site_cfg[s].gain})) + check_t'(2048)) >>>
          CAL_GAIN_FRAC;
      reference = check_t'({i_nominal_vid[i_site_cfg[s].home], 4'b0000});
      cross_level[s] = '0;
      for (int k = 0; k < NUM_FLAGS; k++) begin
        trip = reference - check_t'(k == 0 ? i_site_cfg[s].thresh1 : i_site_cfg[s].thresh2);
        if (trip < 0) trip = '0;
        if (i_valid[s] && i_site_cfg[s].enable && calibrated < trip) begin
          cross_level[s] = site_level_t'(k + 1);
        end
      end
    end
  end

  // Count edges since reset, because the prepared settings take two edges to load
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else if (live_r != '1) begin
      live_r <= live_r + 1'b1;
    end
  end

  // Remember each crossing until edge n+4, dropping sites in fault after the sample
  site_level_t [     STAGES-1:0][NUM_SITES-1:0] cross_r;
  throttle_t   [NUM_DOMAINS-1:0]                need_nxt;
  throttle_t   [NUM_DOMAINS-1:0]                need_r;
  throttle_t   [NUM_DOMAINS-1:0]                need_late_r;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      need_nxt[d] = '0;
      for (int s = 0; s < NUM_SITES; s++) begin
        if (i_site_mask[s][d] && cross_r[2][s] > need_nxt[d]) need_nxt[d] = cross_r[2][s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cross_r <= '0;
      need_r <= '0;
      need_late_r <= '0;
    end else begin
      cross_r[0] <= (live_r != '0) ? cross_level : '0;
      for (int s = 0; s < NUM_SITES; s++) begin
        cross_r[1][s] <= site_fault[s] ? site_level_t'(0) : cross_r[0][s];
      end
      cross_r[2] <= cross_r[1];
      need_r <= need_nxt;
      need_late_r <= need_r;
    end
  end

  // Every core of a crossed domain reaches the crossing level after edge n+4
  logic bound_met;

  always_comb begin
    bound_met = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_throttle[c] < need_late_r[core_domain(c, NUM_CORES)]) bound_met = 1'b0;
    end
  end

  // Bypass every core of a domain whose level reached the droop level, with the throttle
  throttle_t                   droop_level_r;
  throttle_t [NUM_DOMAINS-1:0] level_r;
  logic                        bypass_met;
  logic                        bypass_bound_met;

  always_ff @(posedge i_clk) begin
    droop_level_r <= i_ldo_droop_level;
    level_r <= domain_level;
  end

  always_comb begin
    bypass_met = 1'b1;
    bypass_bound_met = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (ldo_regulate[c] && droop_level_r != '0) begin
        if (level_r[core_domain(c, NUM_CORES)] >= droop_level_r) bypass_met = 1'b0;
        if (need_late_r[core_domain(c, NUM_CORES)] >= droop_level_r) bypass_bound_met = 1'b0;
      end
    end
  end

  // Stretch every domain crossed at level 2 after edge n+4, and OR the prediction of the
  // previous edge into the domain level's stretch once an edge has passed since reset
  logic [NUM_DOMAINS-1:0] predict_r;
  logic                   stretch_bound_met;
  logic                   stretch_added_met;

  always_ff @(posedge i_clk) begin
    predict_r <= i_predict;
  end

  always_comb begin
    stretch_bound_met = 1'b1;
    stretch_added_met = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (need_late_r[d] >= STRETCH_LEVEL && !clk_stretch[d]) stretch_bound_met = 1'b0;
      if (live_r != '0 && clk_stretch[d] != (level_r[d] >= STRETCH_LEVEL || predict_r[d])) begin
        stretch_added_met = 1'b0;
      end
    end
  end

  // Find a regulating core that a crossing bypasses at the last edge the bound allows, with its
  // allowance still set, so that the bypass checks are shown to fire from reset
  logic [NUM_CORES-1:0] allow_r;
  logic [NUM_CORES-1:0] regulate_r;
  logic                 bypass_seen;

  always_ff @(posedge i_clk) begin
    allow_r <= i_ldo_allow;
    regulate_r <= ldo_regulate;
  end

  always_comb begin
    bypass_seen = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      throttle_t need;
      need = need_late_r[core_domain(c, NUM_CORES)];
      if (regulate_r[c] && allow_r[c] && droop_level_r != '0 && need >= droop_level_r) begin
        bypass_seen = 1'b1;
      end
    end
  end

  // Hold the site settings steady and start in reset
  sense_site_cfg_t [  NUM_SITES-1:0] site_cfg_r;
  vid_t            [NUM_DOMAINS-1:0] nominal_vid_r;
  logic                              started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    site_cfg_r <= i_site_cfg;
    nominal_vid_r <= i_nominal_vid;
    started_r <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_site_cfg == site_cfg_r && i_nominal_vid == nominal_vid_r);
    for (int s = 0; s < NUM_SITES; s++) begin
      assume (i_site_cfg[s].gain == GAIN_UNIT || i_site_cfg[s].gain == GAIN_PLANT ||
              i_site_cfg[s].gain == GAIN_LEAST || i_site_cfg[s].gain == GAIN_MOST);
    end
  end

  a_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || bound_met);
  a_stretch_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || stretch_bound_met);
  a_stretch_added :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || stretch_added_met);
  a_bypass_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || bypass_bound_met);
  a_bypass_level :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || bypass_met);
  c_bypass :
  cover property (@(posedge i_clk) started_r && i_rst_n && bypass_seen);
`else
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_met)
  else $error("droop bound missed");
  a_stretch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stretch_bound_met)
  else $error("stretch bound missed");
  a_stretch_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stretch_added_met)
  else $error("stretch is not the domain level's stretch ORed with the prediction");
  a_bypass_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_bound_met)
  else $error("LDO bypass bound missed");
  a_bypass_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_met)
  else $error("LDO regulates with its domain at the droop level");
  c_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bypass_seen);
`endif

endmodule
