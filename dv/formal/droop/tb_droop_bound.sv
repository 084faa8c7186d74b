// Droop bound in simulation

module tb_droop_bound;
  import wk_pkg::*;

  localparam int NUM_SITES = 2;
  localparam int NUM_CORES = 4;
  localparam int CYCLES = 20000;
  localparam int RESETS = 4;

  logic                               clk = 1'b0;
  logic                               rst_n;
  sense_code_t      [  NUM_SITES-1:0] code;
  logic             [  NUM_SITES-1:0] valid;
  sense_site_cfg_t  [  NUM_SITES-1:0] site_cfg;
  sense_fault_cfg_t                   fault_cfg;
  vid_t             [NUM_DOMAINS-1:0] nominal_vid;
  domain_mask_t     [  NUM_SITES-1:0] site_mask;
  droop_cfg_t                         droop_cfg;
  logic             [  NUM_CORES-1:0] damp_pulse;
  logic             [  NUM_CORES-1:0] ldo_allow;
  logic             [  NUM_CORES-1:0] ldo_stall;
  throttle_t                          ldo_droop_level;
  logic             [NUM_DOMAINS-1:0] predict;

  int                                 crossings;
  int                                 bypasses;
  int                                 bound_bypasses;
  int                                 added_stretches;
  int                                 joined_stretches;
  logic             [           31:0] predict_draw;

  fv_droop_bound #(
      .NUM_SITES(NUM_SITES),
      .NUM_CORES(NUM_CORES)
  ) u_bound (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_code           (code),
      .i_valid          (valid),
      .i_site_cfg       (site_cfg),
      .i_fault_cfg      (fault_cfg),
      .i_nominal_vid    (nominal_vid),
      .i_site_mask      (site_mask),
      .i_droop_cfg      (droop_cfg),
      .i_damp_pulse     (damp_pulse),
      .i_ldo_allow      (ldo_allow),
      .i_ldo_stall      (ldo_stall),
      .i_ldo_droop_level(ldo_droop_level),
      .i_predict        (predict)
  );

  always #1 clk = ~clk;

  // Pick one of the four gains the proof takes
  function automatic logic [CAL_GAIN_W-1:0] pick_gain();
    unique case ($urandom_range(
        3
    ))
      0: return 14'h1000;
      1: return 14'h2800;
      2: return 14'h0001;
      default: return 14'h3fff;
    endcase
  endfunction

  // Count the crossings the checker sees, so that a quiet run is caught
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      if (rst_n && u_bound.cross_level[s] != '0) crossings++;
    end
  end

  // Count allowed cores held in bypass by their domain level, so that a run without one is caught
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (rst_n && $past(
              ldo_allow[c]
          ) && u_bound.droop_level_r != '0 && u_bound.level_r[core_domain(
              c, NUM_CORES
          )] >= u_bound.droop_level_r) begin
        bypasses++;
      end
    end
  end

  // Count edges that bypass a regulating core at the last edge of the bound, the proof's cover
  always @(posedge clk) begin
    if (rst_n && u_bound.bypass_seen) bound_bypasses++;
  end

  // Count stretches that the prediction added on its own and that met a level-2 stretch, so that
  // a run that never exercises the OR is caught
  always @(posedge clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rst_n && u_bound.live_r != '0 && u_bound.predict_r[d]) begin
        if (u_bound.level_r[d] >= 2) joined_stretches++;
        else added_stretches++;
      end
    end
  end

  initial begin
    added_stretches = 0;
    joined_stretches = 0;
    crossings = 0;
    bypasses = 0;
    bound_bypasses = 0;
    rst_n = 1'b0;
    code = '0;
    valid = '0;
    damp_pulse = '0;
    ldo_allow = '0;
    ldo_stall = '0;
    ldo_droop_level = '0;
    predict = '0;
    predict_draw = 32'h2545f491;

    // Hold one set of settings for the run, since the bound assumes them still
    for (int s = 0; s < NUM_SITES; s++) begin
      site_cfg[s].enable = (s == 0) || ($urandom_range(7) != 0);
      site_cfg[s].home = DOMAIN_W'($urandom_range(NUM_DOMAINS - 1));
      site_cfg[s].offset = (s == 0) ? '0 : CAL_OFFSET_W'($signed($urandom_range(64)) - 32);
      site_cfg[s].gain = (s == 0) ? 14'h1000 : pick_gain();
      site_cfg[s].thresh1 = CAL_THRESH_W'($urandom_range(40, 160));
      site_cfg[s].thresh2 = site_cfg[s].thresh1 + CAL_THRESH_W'($urandom_range(10, 120));
      site_cfg[s].hyst1 = CAL_THRESH_W'($urandom_range(0, 40));
      site_cfg[s].hyst2 = CAL_THRESH_W'($urandom_range(0, 40));
      site_mask[s] = domain_mask_t'($urandom) | (domain_mask_t'(1) << site_cfg[s].home);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) nominal_vid[d] = vid_t'($urandom_range(40, 56));
    fault_cfg.good_limit = FAULT_CNT_W'($urandom_range(1, 8));
    fault_cfg.stuck_limit = FAULT_CNT_W'($urandom_range(4, 64));
    fault_cfg.miss_limit = FAULT_CNT_W'($urandom_range(2, 16));
    droop_cfg.hold_time = DROOP_TIME_W'($urandom_range(1, 24));
    droop_cfg.esc_time = DROOP_TIME_W'($urandom_range(1, 40));
    $display("tb_droop_bound: gains %h %h, thresholds %0d %0d", site_cfg[0].gain, site_cfg[1].gain,
             site_cfg[0].thresh1, site_cfg[0].thresh2);

    // Drive codes near the trip points, with misses, stuck runs and resets in traffic
    for (int round = 0; round < RESETS; round++) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      for (int cycle = 0; cycle < CYCLES / RESETS; cycle++) begin
        for (int s = 0; s < NUM_SITES; s++) begin
          valid[s] <= ($urandom_range(15) != 0);
          if ($urandom_range(7) != 0) begin
            code[s] <= sense_code_t'(int'(nominal_vid[site_cfg[s].home]) * 16 - 200 +
                                     $urandom_range(260));
          end
        end
        damp_pulse <= NUM_CORES'($urandom);
        ldo_allow  <= NUM_CORES'($urandom) | NUM_CORES'($urandom);
        ldo_stall  <= ($urandom_range(31) == 0) ? NUM_CORES'($urandom) : '0;
        // Drive the prediction in bursts like a request window, and at random on some domains.
        // It draws from a generator of its own to leave the other inputs as they were drawn before.
        predict_draw = predict_draw ^ (predict_draw << 13);
        predict_draw = predict_draw ^ (predict_draw >> 17);
        predict_draw = predict_draw ^ (predict_draw << 5);
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          predict[d] <= ((cycle + 11 * d) % 48 < 12) || (predict_draw[4*d+:4] == '0);
        end
        if ($urandom_range(999) == 0) ldo_droop_level <= throttle_t'($urandom_range(3));
        else if (cycle == 0) ldo_droop_level <= throttle_t'($urandom_range(1, 3));
        @(posedge clk);
      end
      $display("tb_droop_bound: round %0d done, %0d crossings so far", round, crossings);
    end

    if (crossings < CYCLES / 100) $error("tb_droop_bound: only %0d threshold crossings", crossings);
    if (bypasses < CYCLES / 100)
      $error("tb_droop_bound: only %0d cores held in bypass by a droop", bypasses);
    if (bound_bypasses == 0)
      $error("tb_droop_bound: no regulating core was bypassed at the last edge of the bound");
    if (added_stretches < CYCLES / 100)
      $error("tb_droop_bound: only %0d stretches added by the prediction", added_stretches);
    if (joined_stretches < CYCLES / 1000)
      $error("tb_droop_bound: only %0d predictions met a level-2 stretch", joined_stretches);
    $display("tb_droop_bound: %0d predicted stretches alone, %0d beside a level-2 stretch",
             added_stretches, joined_stretches);
    $display("tb_droop_bound: %0d cycles, %0d crossings, %0d droop bypasses of allowed cores",
             CYCLES, crossings, bypasses);
    $display("tb_droop_bound: %0d edges bypassed a regulating core at the last edge of the bound",
             bound_bypasses);
    $finish;
  end

endmodule
