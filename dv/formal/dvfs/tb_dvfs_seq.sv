// Sequencer plant rule in simulation

module tb_dvfs_seq;
  import wk_pkg::*;
  import wk_ldo_pkg::*;

  localparam int CYCLES = 40000;
  localparam int PHASE = 4000;
  localparam int LANES = 2;
  localparam int LDO_PHASE = 700;

  logic                           clk = 1'b0;
  logic                           rst_n;
  dvfs_cfg_t                      cfg;
  vf_entry_t     [NUM_LEVELS-1:0] vf;
  logic                           vf_pending;
  level_t                         target;
  logic                           fault_clear;
  logic                           vr_cmd_ready;
  logic                           vr_rsp_valid;
  logic                           vr_rsp_error;
  logic                           vr_apply;
  logic                           cg_cmd_ready;
  logic                           cg_rsp_valid;
  logic                           cg_rsp_error;
  logic                           cg_apply;
  vid_t                           start_vid;
  ratio_t                         start_ratio;
  vid_t                           held_vid;
  ldo_cfg_t                       ldo_cfg;
  ldo_core_cfg_t [     LANES-1:0] ldo_core_cfg;
  logic          [     LANES-1:0] ldo_fault_sync;
  logic          [     LANES-1:0] ldo_fault_clear;
  logic          [     LANES-1:0] droop_ok;
  int                             changes;
  int                             entries;
  int                             rises;
  int                             waits;

  fv_dvfs_seq u_seq (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_vf             (vf),
      .i_vf_pending     (vf_pending),
      .i_target         (target),
      .i_fault_clear    (fault_clear),
      .i_vr_cmd_ready   (vr_cmd_ready),
      .i_vr_rsp_valid   (vr_rsp_valid),
      .i_vr_rsp_error   (vr_rsp_error),
      .i_vr_apply       (vr_apply),
      .i_cg_cmd_ready   (cg_cmd_ready),
      .i_cg_rsp_valid   (cg_rsp_valid),
      .i_cg_rsp_error   (cg_rsp_error),
      .i_cg_apply       (cg_apply),
      .i_start_vid      (start_vid),
      .i_start_ratio    (start_ratio),
      .i_held_vid       (held_vid),
      .i_ldo_cfg        (ldo_cfg),
      .i_ldo_core_cfg   (ldo_core_cfg),
      .i_ldo_fault_sync (ldo_fault_sync),
      .i_ldo_fault_clear(ldo_fault_clear),
      .i_droop_ok       (droop_ok)
  );

  always #1 clk = ~clk;

  // Count operating point changes of the plant, so that a run that never moves is caught
  always @(posedge clk) begin
    if (rst_n && (u_seq.plant_vid_nxt != u_seq.plant_vid_r ||
                  u_seq.plant_ratio_nxt != u_seq.plant_ratio_r)) begin
      changes++;
    end
  end

`ifdef LDO_LANES
  // Count entries into regulation and frequency rises, so that a run without either is caught
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (u_seq.regulate_r[l] && !u_seq.regulate_last_r[l]) entries++;
      end
      if (u_seq.cg_rise) rises++;
      if (!u_seq.busy && u_seq.status.f_known && u_seq.status.v_known &&
          vf[target].ratio > u_seq.status.ratio && u_seq.status.vid >= vf[target].vid &&
          u_seq.held_vid < vf[target].vid) begin
        waits++;
      end
    end
  end
`endif

  // Answer only owed commands and accept only with room, as the proof assumes
  always_comb begin
    vr_rsp_valid = vr_rsp_valid_draw && (u_seq.vr_count_r != 2'd0);
    cg_rsp_valid = cg_rsp_valid_draw && (u_seq.cg_count_r != 2'd0);
    vr_cmd_ready = vr_ready_draw && ((u_seq.vr_count_r < 2'd2) || vr_rsp_valid);
    cg_cmd_ready = cg_ready_draw && ((u_seq.cg_count_r < 2'd2) || cg_rsp_valid);
  end

  logic vr_rsp_valid_draw;
  logic cg_rsp_valid_draw;
  logic vr_ready_draw;
  logic cg_ready_draw;

  // Build an ordered table with rising codes
  task automatic draw_table();
    int vid;
    int ratio;
    vid   = $urandom_range(20, 40);
    ratio = $urandom_range(4, 12);
    for (int level = 0; level < NUM_LEVELS; level++) begin
      vf[level] = '0;
      vf[level].vid = vid_t'(vid);
      vf[level].ratio = ratio_t'(ratio);
      vf[level].power = power_t'(100 * (level + 1));
      vid = vid + $urandom_range(0, 12);
      ratio = ratio + $urandom_range(0, 6);
      if (ratio > 63) ratio = 63;
    end
  endtask

  // Draw LDO settings around the table's VIDs, with trims that leave headroom or do not
  task automatic draw_ldo();
    ldo_cfg.enable <= ($urandom_range(5) != 0);
    ldo_cfg.headroom <= vid_t'($urandom_range(0, 6));
    ldo_cfg.switch_time <= ldo_switch_t'($urandom_range(0, 24));
    ldo_cfg.vid_min <= vid_t'($urandom_range(10, 36));
    ldo_cfg.droop_level <= '0;
    for (int l = 0; l < LANES; l++) begin
      ldo_core_cfg[l].enable <= ($urandom_range(7) != 0);
      ldo_core_cfg[l].trim   <= ldo_trim_t'($urandom_range(0, 16));
    end
  endtask

  initial begin
    changes = 0;
    entries = 0;
    rises = 0;
    waits = 0;
    held_vid = HELD_NONE;
    draw_ldo();
    ldo_fault_sync = '0;
    ldo_fault_clear = '0;
    droop_ok = '1;
    rst_n = 1'b0;
    draw_table();
    cfg = '0;
    cfg.boot_vid = vf[0].vid;
    vf_pending = 1'b0;
    target = '0;
    fault_clear = 1'b0;
    {vr_rsp_valid_draw, cg_rsp_valid_draw, vr_ready_draw, cg_ready_draw} = '0;
    {vr_rsp_error, cg_rsp_error, vr_apply, cg_apply} = '0;

    // Start the plant at a supported point of the table
    start_vid = vf[level_t'($urandom_range(NUM_LEVELS-1))].vid;
    start_ratio = vf[0].ratio;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Move the target, with slow and fast responders, errors, timeouts and clears
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE == 0) begin
        cfg.enable <= ($urandom_range(7) != 0);
        cfg.accept_timeout <= ($urandom_range(1) != 0) ? '0 : 24'($urandom_range(2, 40));
        cfg.response_timeout <= ($urandom_range(1) != 0) ? '0 : 24'($urandom_range(2, 40));
      end
      if ($urandom_range(63) == 0) target <= level_t'($urandom_range(NUM_LEVELS - 1));
      vr_ready_draw <= ($urandom_range(3) != 0);
      cg_ready_draw <= ($urandom_range(3) != 0);
      vr_rsp_valid_draw <= ($urandom_range(7) == 0);
      cg_rsp_valid_draw <= ($urandom_range(7) == 0);
      vr_rsp_error <= ($urandom_range(99) == 0);
      cg_rsp_error <= ($urandom_range(99) == 0);
      vr_apply <= ($urandom_range(5) == 0);
      cg_apply <= ($urandom_range(5) == 0);
      fault_clear <= ($urandom_range(31) == 0);
      if (cycle % LDO_PHASE == 0) draw_ldo();
      if ($urandom_range(255) == 0) begin
        ldo_core_cfg[$urandom_range(LANES-1)].trim <= ldo_trim_t'($urandom_range(0, 16));
      end
      held_vid <= vid_t'($urandom);
      for (int l = 0; l < LANES; l++) begin
        if ($urandom_range(511) == 0) ldo_fault_sync[l] <= 1'b1;
        else if ($urandom_range(15) == 0) ldo_fault_sync[l] <= 1'b0;
        ldo_fault_clear[l] <= ($urandom_range(63) == 0);
        if ($urandom_range(127) == 0) droop_ok[l] <= 1'b0;
        else if ($urandom_range(7) == 0) droop_ok[l] <= 1'b1;
      end
      rst_n <= (cycle != CYCLES / 2);
      @(posedge clk);
    end

    if (changes < CYCLES / 400) $error("tb_dvfs_seq: the plant moved only %0d times", changes);
`ifdef LDO_LANES
    if (entries < CYCLES / 400)
      $error("tb_dvfs_seq: lanes entered regulation only %0d times", entries);
    if (rises < CYCLES / 1000) $error("tb_dvfs_seq: only %0d frequency rises", rises);
    if (waits == 0) $error("tb_dvfs_seq: the held VID never held back a frequency rise");
    $display("tb_dvfs_seq: %0d entries into regulation, %0d frequency rises, %0d cycles waiting",
             entries, rises, waits);
`endif
    $display("tb_dvfs_seq: %0d cycles, %0d plant changes", CYCLES, changes);
    $finish;
  end

endmodule
