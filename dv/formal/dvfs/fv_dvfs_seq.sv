// Proof wrapper for one DVFS sequencer

module fv_dvfs_seq
  import wk_pkg::*;
  import wk_ldo_pkg::*;
#(
    parameter int LANES = 2
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input dvfs_cfg_t                      i_cfg,
    input vf_entry_t     [NUM_LEVELS-1:0] i_vf,
    input logic                           i_vf_pending,
    input level_t                         i_target,
    input logic                           i_fault_clear,
    input logic                           i_vr_cmd_ready,
    input logic                           i_vr_rsp_valid,
    input logic                           i_vr_rsp_error,
    input logic                           i_vr_apply,
    input logic                           i_cg_cmd_ready,
    input logic                           i_cg_rsp_valid,
    input logic                           i_cg_rsp_error,
    input logic                           i_cg_apply,
    input vid_t                           i_start_vid,
    input ratio_t                         i_start_ratio,
    input vid_t                           i_held_vid,
    input ldo_cfg_t                       i_ldo_cfg,
    input ldo_core_cfg_t [     LANES-1:0] i_ldo_core_cfg,
    input logic          [     LANES-1:0] i_ldo_fault_sync,
    input logic          [     LANES-1:0] i_ldo_fault_clear,
    input logic          [     LANES-1:0] i_droop_ok
);

  // Owed answers per port, oldest first
`ifdef QUEUE_DEEP
  localparam int QUEUE_DEPTH = 3;
`else
  localparam int QUEUE_DEPTH = 2;
`endif

  logic first_r;
  vid_t plant_vid_r;
  ratio_t plant_ratio_r;
  vid_t [QUEUE_DEPTH-1:0] vr_queue_r;
  ratio_t [QUEUE_DEPTH-1:0] cg_queue_r;
  logic [1:0] vr_count_r;
  logic [1:0] cg_count_r;

  logic vr_cmd_valid;
  vid_t vr_cmd_vid;
  logic cg_cmd_valid;
  ratio_t cg_cmd_ratio;
  vid_t vr_rsp_vid;
  ratio_t cg_rsp_ratio;
  vid_t nominal_vid;
  dvfs_domain_status_t status;
  logic busy;
  logic fault_set;
  logic vr_stray;
  logic cg_stray;
  logic ready;
  vid_t held_vid;

  logic vr_transfer;
  logic cg_transfer;
  logic vr_answer;
  logic cg_answer;
  vid_t vr_head;
  ratio_t cg_head;
  vid_t plant_vid_nxt;
  ratio_t plant_ratio_nxt;
  logic table_ordered;
  logic plant_safe;
  logic table_free;

  wk_dvfs_seq #(
      .HAS_CORES(1'b1)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_vf          (i_vf),
      .i_vf_pending  (i_vf_pending),
      .i_target      (i_target),
      .i_fault_clear (i_fault_clear),
      .i_held_vid    (held_vid),
      .o_ready       (ready),
      .o_vr_cmd_valid(vr_cmd_valid),
      .o_vr_cmd_vid  (vr_cmd_vid),
      .i_vr_cmd_ready(i_vr_cmd_ready),
      .i_vr_rsp_valid(i_vr_rsp_valid),
      .i_vr_rsp_vid  (vr_rsp_vid),
      .i_vr_rsp_error(i_vr_rsp_error),
      .o_cg_cmd_valid(cg_cmd_valid),
      .o_cg_cmd_ratio(cg_cmd_ratio),
      .i_cg_cmd_ready(i_cg_cmd_ready),
      .i_cg_rsp_valid(i_cg_rsp_valid),
      .i_cg_rsp_ratio(cg_rsp_ratio),
      .i_cg_rsp_error(i_cg_rsp_error),
      .o_nominal_vid (nominal_vid),
      .o_status      (status),
      .o_busy        (busy),
      .o_fault_set   (fault_set),
      .o_vr_stray    (vr_stray),
      .o_cg_stray    (cg_stray)
  );

`ifdef LDO_LANES
  // Two lanes of the domain, with the regulate register of the droop unit
  logic [LANES-1:0] allow;
  logic [LANES-1:0] stall;
  vid_t [LANES-1:0] lane_vid;
  vid_t [LANES-1:0] lane_held;
  logic [LANES-1:0] switched;
  logic [LANES-1:0] lane_fault;
  logic [LANES-1:0] lane_fault_set;
  logic [LANES-1:0] regulate_nxt;
  logic [LANES-1:0] regulate_r;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    wk_ldo_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (i_ldo_cfg),
        .i_core_cfg   (i_ldo_core_cfg[l]),
        .i_nominal_vid(nominal_vid),
        .i_ready      (ready),
        .i_fault_sync (i_ldo_fault_sync[l]),
        .i_fault_clear(i_ldo_fault_clear[l]),
        .i_regulate   (regulate_r[l]),
        .o_allow      (allow[l]),
        .o_stall      (stall[l]),
        .o_vid        (lane_vid[l]),
        .o_held       (lane_held[l]),
        .o_switched   (switched[l]),
        .o_fault      (lane_fault[l]),
        .o_fault_set  (lane_fault_set[l])
    );
  end

  assign regulate_nxt = allow & i_droop_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regulate_r <= '0;
    end else begin
      regulate_r <= regulate_nxt;
    end
  end

  // Take the lowest held value, as the LDO unit does for a domain
  always_comb begin
    held_vid = HELD_NONE;
    for (int l = 0; l < LANES; l++) begin
      if (lane_held[l] < held_vid) held_vid = lane_held[l];
    end
  end
`else
  assign held_vid = i_held_vid;
`endif

  // Decode the responders
  assign vr_transfer = i_rst_n && vr_cmd_valid && i_vr_cmd_ready;
  assign cg_transfer = i_rst_n && cg_cmd_valid && i_cg_cmd_ready;
  assign vr_answer = i_vr_rsp_valid && (vr_count_r != 2'd0);
  assign cg_answer = i_cg_rsp_valid && (cg_count_r != 2'd0);
  assign vr_head = vr_queue_r[0];
  assign cg_head = cg_queue_r[0];

  // Apply a command early, or at a clean answer
  always_comb begin
    plant_vid_nxt = plant_vid_r;
    if ((vr_count_r != 2'd0) && (i_vr_apply || (vr_answer && !i_vr_rsp_error))) begin
      plant_vid_nxt = vr_head;
    end
    plant_ratio_nxt = plant_ratio_r;
    if ((cg_count_r != 2'd0) && (i_cg_apply || (cg_answer && !i_cg_rsp_error))) begin
      plant_ratio_nxt = cg_head;
    end
  end

  // Answer with the code in force
  assign vr_rsp_vid   = plant_vid_nxt;
  assign cg_rsp_ratio = plant_ratio_nxt;

  // Reset the responders with the unit, as the integration rule asks, while the plant
  // keeps the voltage and frequency in force
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      plant_vid_r <= i_start_vid;
      plant_ratio_r <= i_start_ratio;
      vr_count_r <= 2'd0;
      cg_count_r <= 2'd0;
    end else if (!i_rst_n) begin
      vr_count_r <= 2'd0;
      cg_count_r <= 2'd0;
    end else begin
      plant_vid_r   <= plant_vid_nxt;
      plant_ratio_r <= plant_ratio_nxt;
      if (vr_answer) begin
        for (int slot = 0; slot < QUEUE_DEPTH - 1; slot++) begin
          vr_queue_r[slot] <= vr_queue_r[slot+1];
        end
      end
      if (vr_transfer) begin
        vr_queue_r[vr_count_r-2'(vr_answer)] <= vr_cmd_vid;
      end
      vr_count_r <= vr_count_r + 2'(vr_transfer) - 2'(vr_answer);
      if (cg_answer) begin
        for (int slot = 0; slot < QUEUE_DEPTH - 1; slot++) begin
          cg_queue_r[slot] <= cg_queue_r[slot+1];
        end
      end
      if (cg_transfer) begin
        cg_queue_r[cg_count_r-2'(cg_answer)] <= cg_cmd_ratio;
      end
      cg_count_r <= cg_count_r + 2'(cg_transfer) - 2'(cg_answer);
    end
  end

  initial first_r = 1'b1;

  always_comb begin
    table_ordered = 1'b1;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if ((i_vf[level].vid < i_vf[level-1].vid) || (i_vf[level].ratio < i_vf[level-1].ratio)) begin
        table_ordered = 1'b0;
      end
    end
  end

  assign plant_safe = vf_supports(i_vf, plant_vid_r, plant_ratio_r);
  assign table_free = i_vf_pending && !busy && !status.v_known && !status.f_known;

  // Start in reset from a supported operating point of a fixed, ordered table
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  assume property (@(posedge i_clk) !first_r || vf_supports(i_vf, i_start_vid, i_start_ratio));
  assume property (@(posedge i_clk) !first_r || (i_start_vid >= i_vf[0].vid));
  assume property (@(posedge i_clk) table_ordered);

`ifdef PLANT_CHECK
  // Hold the table, since a new table may leave the plant unsupported until resynchronized
  assume property (@(posedge i_clk) first_r || (i_vf == $past(i_vf)));
`else
  // Change the table only while pending, idle and with both codes unknown
  assume property (@(posedge i_clk) first_r || (i_vf == $past(i_vf)) || $past(table_free));
`endif

  // Answer only owed commands, in order, never past the queue
  assume property (@(posedge i_clk) !i_vr_rsp_valid || (vr_count_r != 2'd0));
  assume property (@(posedge i_clk) !i_cg_rsp_valid || (cg_count_r != 2'd0));
  assume property (@(posedge i_clk) !i_vr_cmd_ready || (vr_count_r < 2'(QUEUE_DEPTH)) ||
                   i_vr_rsp_valid);
  assume property (@(posedge i_clk) !i_cg_cmd_ready || (cg_count_r < 2'(QUEUE_DEPTH)) ||
                   i_cg_rsp_valid);

`ifdef PLANT_CHECK
  // Keep every frequency in force supported by the voltage in force
  assert property (@(posedge i_clk) first_r || plant_safe);

  // Codes that the plant holds or may still apply, oldest command last
  vid_t   [QUEUE_DEPTH:0] vid_reach;
  ratio_t [QUEUE_DEPTH:0] ratio_reach;
  logic   [QUEUE_DEPTH:0] vid_live;
  logic   [QUEUE_DEPTH:0] ratio_live;
  logic                   pairs_safe;
  logic                   vr_offer_safe;
  logic                   cg_offer_safe;
  logic                   ratios_known;
  logic                   vids_known;
  logic                   vr_tail_awaited;
  logic                   cg_tail_awaited;

  always_comb begin
    vid_reach[0] = plant_vid_r;
    ratio_reach[0] = plant_ratio_r;
    vid_live[0] = 1'b1;
    ratio_live[0] = 1'b1;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      vid_reach[slot+1] = vr_queue_r[slot];
      ratio_reach[slot+1] = cg_queue_r[slot];
      vid_live[slot+1] = (32'(vr_count_r) > slot);
      ratio_live[slot+1] = (32'(cg_count_r) > slot);
    end
  end

  // Check every pair of reachable codes, and each command on offer against them
  always_comb begin
    pairs_safe = 1'b1;
    vr_offer_safe = 1'b1;
    cg_offer_safe = 1'b1;
    ratios_known = 1'b1;
    vids_known = 1'b1;
    for (int v = 0; v <= QUEUE_DEPTH; v++) begin
      for (int r = 0; r <= QUEUE_DEPTH; r++) begin
        if (vid_live[v] && ratio_live[r] && !vf_supports(i_vf, vid_reach[v], ratio_reach[r])) begin
          pairs_safe = 1'b0;
        end
      end
      if (ratio_live[v] && !vf_supports(i_vf, vr_cmd_vid, ratio_reach[v])) vr_offer_safe = 1'b0;
      if (vid_live[v] && !vf_supports(i_vf, vid_reach[v], cg_cmd_ratio)) cg_offer_safe = 1'b0;
      if (ratio_live[v] && ratio_reach[v] > u_seq.ratio_r) ratios_known = 1'b0;
      if (vid_live[v] && vid_reach[v] < u_seq.vid_r) vids_known = 1'b0;
    end
  end

  // The awaited command is the newest one the responder owes
  assign vr_tail_awaited = (vr_count_r != 2'd0) && (vr_queue_r[vr_count_r-2'd1] == u_seq.vr_vid_r);
  assign cg_tail_awaited = (cg_count_r != 2'd0) && (cg_queue_r[cg_count_r-2'd1] == u_seq.cg_ratio_r);

  // Invariants that carry the plant rule through k-induction
  a_vr_owed_count :
  assert property (@(posedge i_clk) first_r || !i_rst_n ||
      ((u_seq.vr_owed_r == 4'(vr_count_r)) && (vr_count_r <= 2'(QUEUE_DEPTH))));

  a_cg_owed_count :
  assert property (@(posedge i_clk) first_r || !i_rst_n ||
      ((u_seq.cg_owed_r == 4'(cg_count_r)) && (cg_count_r <= 2'(QUEUE_DEPTH))));

  a_vr_awaited :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !u_seq.vr_wait_r || vr_tail_awaited);

  a_cg_awaited :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !u_seq.cg_wait_r || cg_tail_awaited);

  a_failed_on_offer :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !u_seq.offer_failed_r || vr_cmd_valid ||
      cg_cmd_valid);

  a_offer_failed :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !u_seq.offer_failed_r || u_seq.fault_r ||
      (!u_seq.v_known_r && !u_seq.f_known_r));

  a_pairs_safe :
  assert property (@(posedge i_clk) first_r || pairs_safe);

  a_vr_offer_safe :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !vr_cmd_valid || vr_offer_safe);

  a_cg_offer_safe :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !cg_cmd_valid || cg_offer_safe);

  a_ratios_known :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !u_seq.f_known_r || u_seq.fault_r ||
      u_seq.cg_live || ratios_known);

  a_vids_known :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !u_seq.v_known_r || u_seq.fault_r ||
      u_seq.vr_live || vids_known);
`endif

`ifdef LDO_LANES
  // Bypass cycles counted apart from the lanes, and the values before each edge
  ldo_switch_t [LANES-1:0] bypass_r;
  logic        [LANES-1:0] served_r;
  logic        [LANES-1:0] regulate_last_r;
  vid_t                    nominal_last_r;
  vid_t        [LANES-1:0] held_last_r;
  logic                    cg_valid_last_r;
  logic                    cg_new;
  logic                    cg_rise;

  always_ff @(posedge i_clk) begin
    nominal_last_r <= nominal_vid;
    held_last_r <= lane_held;
    if (!i_rst_n) begin
      bypass_r <= {LANES{BYPASS_MAX}};
      served_r <= '1;
      regulate_last_r <= '0;
      cg_valid_last_r <= 1'b0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        served_r[l] <= bypass_r[l] >= i_ldo_cfg.switch_time;
        if (regulate_nxt[l]) begin
          bypass_r[l] <= '0;
        end else if (bypass_r[l] != BYPASS_MAX) begin
          bypass_r[l] <= bypass_r[l] + 1'b1;
        end
      end
      regulate_last_r <= regulate_r;
      cg_valid_last_r <= cg_cmd_valid;
    end
  end

  // A new frequency command above the ratio in force
  assign cg_new  = cg_cmd_valid && !cg_valid_last_r;
  assign cg_rise = cg_new && status.f_known && (cg_cmd_ratio > status.ratio);

  // The frequency rises only to a ratio that the held VID supports
  a_rise_held :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !cg_rise || vf_supports(
      i_vf, held_vid, cg_cmd_ratio
  ));

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    // Regulation starts only after the switch time in bypass
    a_enter_served :
    assert property (@(posedge i_clk) first_r || !i_rst_n ||
        !(regulate_r[l] && !regulate_last_r[l]) || served_r[l]);

    // The domain's held VID is never above a lane's
    a_held_min :
    assert property (@(posedge i_clk) first_r || !i_rst_n || (held_vid <= lane_held[l]));

    // A regulating lane holds no more than the nominal VID its setpoint was made from
    a_held_nominal :
    assert property (@(posedge i_clk) first_r || !i_rst_n || !regulate_r[l] ||
        (lane_held[l] <= nominal_last_r));

    // Within the switch time a bypassing lane's held value never rises above what it held or N
    a_held_bypass :
    assert property (@(posedge i_clk) first_r || !i_rst_n || regulate_r[l] || served_r[l] ||
        ((lane_held[l] <= held_last_r[l]) && (lane_held[l] <= nominal_last_r)));

    // Tie the lane's bypass count to the independent one, for induction
    a_bypass_count :
    assert property (@(posedge i_clk) first_r || !i_rst_n ||
        (bypass_r[l] == (regulate_r[l] ? '0 : g_lane[l].u_lane.count_r)));
  end
`endif

endmodule
