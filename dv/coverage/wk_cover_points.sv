// Test-plan cover points

// Sensor site levels and fault causes
module wk_cover_sense_site (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] level,
    input logic       miss_set,
    input logic       stuck_set,
    input logic       fault_enter,
    input logic       fault
);

  logic fault_prev_r;

  always_ff @(posedge i_clk) begin
    fault_prev_r <= i_rst_n && fault;
  end

  site_level_0 :
  cover property (@(posedge i_clk) i_rst_n && level == 2'd0);
  site_level_1 :
  cover property (@(posedge i_clk) i_rst_n && level == 2'd1);
  site_level_2 :
  cover property (@(posedge i_clk) i_rst_n && level == 2'd2);
  site_fault_missing :
  cover property (@(posedge i_clk) miss_set);
  site_fault_stuck :
  cover property (@(posedge i_clk) stuck_set);
  site_fault_entry :
  cover property (@(posedge i_clk) fault_enter);
  site_fault_recovery :
  cover property (@(posedge i_clk) i_rst_n && fault_prev_r && !fault);

endmodule

// Domain levels, escalation and release
module wk_cover_droop_domain (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] level,
    input logic [1:0] level_next,
    input logic [1:0] base,
    input logic       escalated,
    input logic       escalate
);

  logic released;

  assign released = i_rst_n && level_next < level;

  domain_level_0 :
  cover property (@(posedge i_clk) i_rst_n && level == 2'd0);
  domain_level_1 :
  cover property (@(posedge i_clk) i_rst_n && level == 2'd1);
  domain_level_2 :
  cover property (@(posedge i_clk) i_rst_n && level == 2'd2);
  domain_level_3 :
  cover property (@(posedge i_clk) i_rst_n && level == 2'd3);
  escalate_1_to_2 :
  cover property (@(posedge i_clk) i_rst_n && escalate && level == 2'd1);
  escalate_to_3_from_1 :
  cover property (@(posedge i_clk) i_rst_n && escalate && level == 2'd2 && escalated && base == 2'd1);
  escalate_to_3_from_2 :
  cover property (@(posedge i_clk) i_rst_n && escalate && level == 2'd2 && !escalated);
  release_from_1 :
  cover property (@(posedge i_clk) released && level == 2'd1);
  release_from_2 :
  cover property (@(posedge i_clk) released && level == 2'd2);
  release_from_3 :
  cover property (@(posedge i_clk) released && level == 2'd3);

endmodule

// Sequencer decision rules, retargets and fault causes
module wk_cover_dvfs_seq (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       running,
    input logic       idle,
    input logic       f_known,
    input logic       v_known,
    input logic       ratio_up,
    input logic       ratio_down,
    input logic       vid_enough,
    input logic       vid_differs,
    input logic       held_short,
    input logic       vr_want,
    input logic       cg_want,
    input logic       vr_issue,
    input logic       cg_issue,
    input logic       vr_busy,
    input logic       cg_busy,
    input logic [2:0] target,
    input logic       fault_enter,
    input logic [2:0] cause_next,
    input logic       fault_clear,
    input logic       vr_stray,
    input logic       cg_stray
);

  logic       decide;
  logic [2:0] target_prev_r;
  logic       live_r;
  logic       retarget;

  assign decide = i_rst_n && running && idle;

  always_ff @(posedge i_clk) begin
    target_prev_r <= target;
    live_r <= i_rst_n;
  end

  assign retarget = i_rst_n && live_r && target != target_prev_r;

  rule_resync_ratio :
  cover property (@(posedge i_clk) decide && !f_known && cg_issue);
  rule_resync_vid :
  cover property (@(posedge i_clk) decide && f_known && !v_known && vr_issue);
  rule_raise_ratio_first :
  cover property (@(posedge i_clk) decide && f_known && v_known && ratio_up && vid_enough &&
                  cg_issue);
  rule_raise_vid_first :
  cover property (@(posedge i_clk) decide && f_known && v_known && ratio_up && !vid_enough &&
                  vr_issue);
  rule_wait_held_vid :
  cover property (@(posedge i_clk) decide && f_known && v_known && ratio_up && vid_enough &&
                  held_short && !cg_want);
  rule_lower_ratio_first :
  cover property (@(posedge i_clk) decide && f_known && v_known && ratio_down && cg_issue);
  rule_vid_only :
  cover property (@(posedge i_clk) decide && f_known && v_known && !ratio_up && !ratio_down &&
                  vid_differs && vr_issue);
  rule_at_target :
  cover property (@(posedge i_clk) decide && f_known && v_known && !ratio_up && !ratio_down &&
                  !vid_differs);
  rule_held_by_owed_answers :
  cover property (@(posedge i_clk) i_rst_n && ((vr_want && !vr_issue) || (cg_want && !cg_issue)));
  retarget_vr_in_flight :
  cover property (@(posedge i_clk) retarget && vr_busy);
  retarget_cg_in_flight :
  cover property (@(posedge i_clk) retarget && cg_busy);
  fault_vr_accept :
  cover property (@(posedge i_clk) fault_enter && cause_next == 3'd1);
  fault_vr_response :
  cover property (@(posedge i_clk) fault_enter && cause_next == 3'd2);
  fault_vr_error :
  cover property (@(posedge i_clk) fault_enter && cause_next == 3'd3);
  fault_cg_accept :
  cover property (@(posedge i_clk) fault_enter && cause_next == 3'd4);
  fault_cg_response :
  cover property (@(posedge i_clk) fault_enter && cause_next == 3'd5);
  fault_cg_error :
  cover property (@(posedge i_clk) fault_enter && cause_next == 3'd6);
  fault_cleared :
  cover property (@(posedge i_clk) i_rst_n && fault_clear);
  stray_vr_response :
  cover property (@(posedge i_clk) i_rst_n && vr_stray);
  stray_cg_response :
  cover property (@(posedge i_clk) i_rst_n && cg_stray);

endmodule

// LDO lane bypass causes and returns to regulation
module wk_cover_ldo_lane (
    input logic i_clk,
    input logic i_rst_n,
    input logic regulate,
    input logic enable,
    input logic core_enable,
    input logic headroom_ok,
    input logic ready,
    input logic fault,
    input logic rise,
    input logic clipped
);

  localparam logic [2:0] CAUSE_NONE = 3'd0;
  localparam logic [2:0] CAUSE_RISE = 3'd1;
  localparam logic [2:0] CAUSE_DROOP = 3'd2;
  localparam logic [2:0] CAUSE_FAULT = 3'd3;
  localparam logic [2:0] CAUSE_DISABLE = 3'd4;
  localparam logic [2:0] CAUSE_HEADROOM = 3'd5;
  localparam logic [2:0] CAUSE_NOT_READY = 3'd6;

  logic       regulating;
  logic       regulating_r;
  logic       returned;
  logic [2:0] cause;
  logic [2:0] cause_r;

  assign regulating = i_rst_n && regulate;
  assign returned   = regulating && !regulating_r;

  // Name what would end regulation at the next edge
  // A lane with no cause of its own that still leaves regulation was taken out by the droop
  // level, which only the droop unit sees.
  always_comb begin
    if (fault) begin
      cause = CAUSE_FAULT;
    end else if (!enable || !core_enable) begin
      cause = CAUSE_DISABLE;
    end else if (!headroom_ok) begin
      cause = CAUSE_HEADROOM;
    end else if (!ready) begin
      cause = CAUSE_NOT_READY;
    end else if (rise) begin
      cause = CAUSE_RISE;
    end else begin
      cause = CAUSE_DROOP;
    end
  end

  // Keep the cause of the last bypass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regulating_r <= 1'b0;
      cause_r <= CAUSE_NONE;
    end else begin
      regulating_r <= regulate;
      if (regulate) begin
        cause_r <= cause;
      end
    end
  end

  regulate_clipped_setpoint :
  cover property (@(posedge i_clk) regulating && clipped);
  bypass_setpoint_rise :
  cover property (@(posedge i_clk) regulating && rise);
  bypass_droop :
  cover property (@(posedge i_clk) i_rst_n && regulating_r && !regulate && cause_r == CAUSE_DROOP);
  bypass_fault :
  cover property (@(posedge i_clk) regulating && fault);
  bypass_global_disable :
  cover property (@(posedge i_clk) regulating && !enable);
  bypass_core_disable :
  cover property (@(posedge i_clk) regulating && !core_enable);
  bypass_headroom_lost :
  cover property (@(posedge i_clk) regulating && !headroom_ok);
  bypass_not_ready :
  cover property (@(posedge i_clk) regulating && !ready);
  return_after_rise :
  cover property (@(posedge i_clk) returned && cause_r == CAUSE_RISE);
  return_after_droop :
  cover property (@(posedge i_clk) returned && cause_r == CAUSE_DROOP);
  return_after_fault_clear :
  cover property (@(posedge i_clk) returned && cause_r == CAUSE_FAULT);
  return_after_enable :
  cover property (@(posedge i_clk) returned && cause_r == CAUSE_DISABLE);
  return_after_headroom :
  cover property (@(posedge i_clk) returned && cause_r == CAUSE_HEADROOM);
  return_after_ready :
  cover property (@(posedge i_clk) returned && cause_r == CAUSE_NOT_READY);

endmodule

// LDO fault events
module wk_cover_ldo #(
    parameter int NUM_CORES = 32
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_CORES-1:0] fault_edge,
    input logic [NUM_CORES-1:0] pending_next
);

  logic several_pending;

  assign several_pending = (pending_next & (pending_next - 1'b1)) != '0;

  fault_with_two_pending :
  cover property (@(posedge i_clk) i_rst_n && (fault_edge != '0) && several_pending);

endmodule

// Phase lane stops, lock changes and request windows
module wk_cover_phase_lane (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        enable,
    input logic        site_enable,
    input logic        site_fault,
    input logic        running,
    input logic        stopping,
    input logic        locked,
    input logic        tracking_on,
    input logic        bin_flagged,
    input logic        gained,
    input logic        lost,
    input logic        request_next,
    input logic [31:0] theta,
    input logic [31:0] lead
);

  logic disabled;
  logic lead_wraps;
  logic lost_before_r;

  assign disabled   = !enable || !site_enable;
  assign lead_wraps = ({1'b0, theta} + {1'b0, lead}) > 33'hffff_ffff;

  // Remember a loss of lock until reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_before_r <= 1'b0;
    end else if (lost) begin
      lost_before_r <= 1'b1;
    end
  end

  stop_flag_lost :
  cover property (@(posedge i_clk) i_rst_n && running && stopping && !disabled && !site_fault && !locked);
  stop_sensor_fault :
  cover property (@(posedge i_clk) i_rst_n && running && stopping && !disabled && site_fault);
  stop_disable :
  cover property (@(posedge i_clk) i_rst_n && running && stopping && disabled);
  lock_lost :
  cover property (@(posedge i_clk) i_rst_n && lost);
  lock_regained :
  cover property (@(posedge i_clk) i_rst_n && gained && lost_before_r);
  locked_through_flag_drop :
  cover property (@(posedge i_clk) i_rst_n && locked && !bin_flagged && tracking_on);
  window_lead_unwrapped :
  cover property (@(posedge i_clk) i_rst_n && request_next && !lead_wraps);
  window_lead_wraps :
  cover property (@(posedge i_clk) i_rst_n && request_next && lead_wraps);

endmodule

// Phase requests of two sites on one domain
module wk_cover_phase #(
    parameter int NUM_SITES = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [NUM_SITES-1:0]      request,
    input logic [NUM_SITES-1:0][7:0] site_mask
);

  logic met;

  // Find a domain that two requesting sites share
  always_comb begin
    met = 1'b0;
    for (int d = 0; d < 8; d++) begin
      int count;
      count = 0;
      for (int s = 0; s < NUM_SITES; s++) begin
        if (request[s] && site_mask[s][d]) count++;
      end
      if (count >= 2) met = 1'b1;
    end
  end

  requests_meet_on_domain :
  cover property (@(posedge i_clk) i_rst_n && met);

endmodule

// Allocation passes
module wk_cover_alloc (
    input logic i_clk,
    input logic i_rst_n,
    input logic done,
    input logic scaled,
    input logic all_boosting,
    input logic any_acknowledged
);

  pass_filled :
  cover property (@(posedge i_clk) i_rst_n && done && !scaled);
  pass_scaled :
  cover property (@(posedge i_clk) i_rst_n && done && scaled);
  pass_every_core_boosting :
  cover property (@(posedge i_clk) i_rst_n && done && all_boosting);
  pass_boost_admitted :
  cover property (@(posedge i_clk) i_rst_n && done && any_acknowledged);

endmodule

// APB error responses
module wk_cover_regs #(
    parameter int NUM_REGIONS = 16
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   setup_write,
    input logic                   read_capture,
    input logic                   strobe_full,
    input logic [            3:0] region,
    input logic [NUM_REGIONS-1:0] mapped,
    input logic [NUM_REGIONS-1:0] legal
);

  logic write_refused;

  assign write_refused = i_rst_n && setup_write && strobe_full && !legal[region];

  slverr_read_unmapped :
  cover property (@(posedge i_clk) i_rst_n && read_capture && !mapped[region]);
  slverr_write_strobe :
  cover property (@(posedge i_clk) i_rst_n && setup_write && !strobe_full);
  slverr_write_unmapped :
  cover property (@(posedge i_clk) write_refused && !mapped[region]);

  // Refused writes to mapped registers: read-only, encoding, VF table,
  // spectrum pending and snapshot release, all counted together
  slverr_write_refused :
  cover property (@(posedge i_clk) write_refused && mapped[region]);

endmodule

// Corner cases that meet across units
module wk_cover_pcu #(
    parameter int NUM_SITES = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [NUM_SITES-1:0][1:0] site_level,
    input logic [          7:0][1:0] domain_level,
    input logic [          7:0]      vr_offered,
    input logic [NUM_SITES-1:0]      stuck_set,
    input logic [NUM_SITES-1:0]      site_flag,
    input logic                      spec_commit,
    input logic                      boundary,
    input logic [          7:0]      damp_tight,
    input logic                      trip,
    input logic                      sweep_done,
    input logic                      limit_event
);

  logic [NUM_SITES-1:0] site_level_1;
  logic [NUM_SITES-1:0] site_level_2;
  logic [          7:0] domain_throttled;

  // Flag sites and domains by level
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      site_level_1[s] = site_level[s] == 2'd1;
      site_level_2[s] = site_level[s] == 2'd2;
    end
    for (int d = 0; d < 8; d++) begin
      domain_throttled[d] = domain_level[d] != 2'd0;
    end
  end

  droop_during_vr_command :
  cover property (@(posedge i_clk) i_rst_n && |(domain_throttled & vr_offered));
  sites_at_levels_1_and_2 :
  cover property (@(posedge i_clk) i_rst_n && |site_level_1 && |site_level_2);
  stuck_while_flagged :
  cover property (@(posedge i_clk) i_rst_n && |(stuck_set & site_flag));
  spectrum_commit_mid_block :
  cover property (@(posedge i_clk) i_rst_n && spec_commit && !boundary);
  damping_during_droop :
  cover property (@(posedge i_clk) i_rst_n && |(damp_tight & domain_throttled));
  thermal_trip :
  cover property (@(posedge i_clk) i_rst_n && trip);
  sweep_finished :
  cover property (@(posedge i_clk) i_rst_n && sweep_done);
  limit_reached :
  cover property (@(posedge i_clk) i_rst_n && limit_event);

endmodule

// Sharing member contact states
module wk_cover_share_member (
    input logic i_clk,
    input logic i_rst_n,
    input logic none,
    input logic contact,
    input logic lost
);

  logic live_r;
  logic none_r;
  logic contact_r;
  logic lost_r;

  always_ff @(posedge i_clk) begin
    live_r    <= i_rst_n;
    none_r    <= none;
    contact_r <= contact;
    lost_r    <= lost;
  end

  member_none_entered :
  cover property (@(posedge i_clk) i_rst_n && live_r && none && !none_r);
  member_contact_entered :
  cover property (@(posedge i_clk) i_rst_n && live_r && contact && !contact_r);
  member_lost_entered :
  cover property (@(posedge i_clk) i_rst_n && live_r && lost && !lost_r);

endmodule

// Coordinator socket states and table operations
module wk_cover_share_coord #(
    parameter int NUM_SOCKETS = 8
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [NUM_SOCKETS-1:0] in_count,
    input logic [NUM_SOCKETS-1:0] in_start,
    input logic [NUM_SOCKETS-1:0] in_contact,
    input logic [NUM_SOCKETS-1:0] in_out,
    input logic                   reclaim,
    input logic                   probe,
    input logic                   retry,
    input logic                   held_raise,
    input logic                   held_lowered
);

  logic [NUM_SOCKETS-1:0] in_quiet;
  logic                   live_r;
  logic [NUM_SOCKETS-1:0] start_r;
  logic [NUM_SOCKETS-1:0] contact_r;
  logic [NUM_SOCKETS-1:0] quiet_r;
  logic [NUM_SOCKETS-1:0] out_r;

  assign in_quiet = in_count & ~(in_start | in_contact | in_out);

  always_ff @(posedge i_clk) begin
    live_r    <= i_rst_n;
    start_r   <= in_start;
    contact_r <= in_contact;
    quiet_r   <= in_quiet;
    out_r     <= in_out;
  end

  socket_start_entered :
  cover property (@(posedge i_clk) i_rst_n && live_r && ((in_start & ~start_r) != '0));
  socket_contact_entered :
  cover property (@(posedge i_clk) i_rst_n && live_r && ((in_contact & ~contact_r) != '0));
  socket_quiet_entered :
  cover property (@(posedge i_clk) i_rst_n && live_r && ((in_quiet & ~quiet_r) != '0));
  socket_out_entered :
  cover property (@(posedge i_clk) i_rst_n && live_r && ((in_out & ~out_r) != '0));
  socket_reclaimed :
  cover property (@(posedge i_clk) i_rst_n && reclaim);
  probe_issued :
  cover property (@(posedge i_clk) i_rst_n && probe);
  retry_issued :
  cover property (@(posedge i_clk) i_rst_n && retry);
  held_increase_issued :
  cover property (@(posedge i_clk) i_rst_n && held_raise);
  held_platform_lowered :
  cover property (@(posedge i_clk) i_rst_n && held_lowered);

endmodule

// Sharing receiver drop rules
module wk_cover_share_rx (
    input logic i_clk,
    input logic i_rst_n,
    input logic drop_crc,
    input logic drop_short,
    input logic drop_type,
    input logic drop_dest,
    input logic drop_src
);

  rx_drop_crc :
  cover property (@(posedge i_clk) i_rst_n && drop_crc);
  rx_drop_short :
  cover property (@(posedge i_clk) i_rst_n && drop_short);
  rx_drop_type :
  cover property (@(posedge i_clk) i_rst_n && drop_type);
  rx_drop_dest :
  cover property (@(posedge i_clk) i_rst_n && drop_dest);
  rx_drop_src :
  cover property (@(posedge i_clk) i_rst_n && drop_src);

endmodule

// Sharing transmitter stalls and grant slots
module wk_cover_share_tx (
    input logic i_clk,
    input logic i_rst_n,
    input logic stall_mid_frame,
    input logic slot_replaced
);

  tx_stall_mid_frame :
  cover property (@(posedge i_clk) i_rst_n && stall_mid_frame);
  tx_slot_replaced :
  cover property (@(posedge i_clk) i_rst_n && slot_replaced);

endmodule

// Socket fill searches
module wk_cover_share_fill (
    input logic i_clk,
    input logic i_rst_n,
    input logic part,
    input logic above_wants
);

  fill_first_search :
  cover property (@(posedge i_clk) i_rst_n && part && !above_wants);
  fill_second_search :
  cover property (@(posedge i_clk) i_rst_n && part && above_wants);

endmodule

bind wk_sense_site wk_cover_sense_site u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .level      (o_level),
    .miss_set   (o_miss_set),
    .stuck_set  (o_stuck_set),
    .fault_enter(o_fault_enter),
    .fault      (o_fault)
);

bind wk_droop_domain wk_cover_droop_domain u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .level     (level_r),
    .level_next(level_nxt),
    .base      (base_r),
    .escalated (escalated_r),
    .escalate  (escalate_now)
);

bind wk_dvfs_seq wk_cover_dvfs_seq u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .running    (running),
    .idle       (idle),
    .f_known    (f_known_r),
    .v_known    (v_known_r),
    .ratio_up   (target_ratio > ratio_r),
    .ratio_down (target_ratio < ratio_r),
    .vid_enough (vid_r >= target_vid),
    .vid_differs(vid_r != target_vid),
    .held_short (i_held_vid < target_vid),
    .vr_want    (vr_want),
    .cg_want    (cg_want),
    .vr_issue   (vr_issue),
    .cg_issue   (cg_issue),
    .vr_busy    (vr_valid_r || vr_wait_r),
    .cg_busy    (cg_valid_r || cg_wait_r),
    .target     (i_target),
    .fault_enter(i_rst_n && !fault_r && fault_nxt),
    .cause_next (cause_nxt),
    .fault_clear(clear_fault),
    .vr_stray   (o_vr_stray),
    .cg_stray   (o_cg_stray)
);

bind wk_ldo_lane wk_cover_ldo_lane u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .regulate   (i_regulate),
    .enable     (i_cfg.enable),
    .core_enable(i_core_cfg.enable),
    .headroom_ok(headroom_ok),
    .ready      (i_ready),
    .fault      (i_fault_sync || fault_r),
    .rise       (setpoint > vid_r),
    .clipped    (vid_t'(i_core_cfg.trim) > i_nominal_vid)
);

bind wk_ldo wk_cover_ldo #(
    .NUM_CORES(NUM_CORES)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .fault_edge  (fault_edge),
    .pending_next(pending_nxt)
);

bind wk_phase_lane wk_cover_phase_lane u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .enable      (i_enable),
    .site_enable (i_site_enable),
    .site_fault  (i_site_fault),
    .running     (state_r != TRACK_IDLE),
    .stopping    (state_nxt == TRACK_IDLE),
    .locked      (lock_r),
    .tracking_on (state_nxt == TRACK_RUN),
    .bin_flagged (bin_flagged),
    .gained      (o_gained),
    .lost        (o_lost),
    .request_next(request_nxt),
    .theta       (theta_r),
    .lead        (lead_r)
);

bind wk_phase wk_cover_phase #(
    .NUM_SITES(NUM_SITES)
) u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .request  (request),
    .site_mask(i_site_mask)
);

bind wk_alloc wk_cover_alloc u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .done            (o_done),
    .scaled          (o_scaled),
    .all_boosting    (&boost_req_r),
    .any_acknowledged(|o_core_boost_ack)
);

bind wk_regs wk_cover_regs u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .setup_write (i_psel && !i_penable && i_pwrite),
    .read_capture(read_capture),
    .strobe_full (i_pstrb == '1),
    .region      (addr_region),
    .mapped      (region_mapped),
    .legal       (region_legal)
);

bind wk_pcu wk_cover_pcu #(
    .NUM_SITES(NUM_SITES)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .site_level  (site_level),
    .domain_level(domain_level),
    .vr_offered  (o_vr_cmd_valid),
    .stuck_set   (stuck_set),
    .site_flag   (site_flag),
    .spec_commit (spec_commit),
    .boundary    (boundary),
    .damp_tight  (damp_tight),
    .trip        (trip),
    .sweep_done  (sweep_done),
    .limit_event (limit_event)
);

bind wk_share_member wk_cover_share_member u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .none   (state_r == MEMBER_NONE),
    .contact(state_r == MEMBER_CONTACT),
    .lost   (state_r == MEMBER_LOST)
);

bind wk_share_coord wk_cover_share_coord #(
    .NUM_SOCKETS(NUM_SOCKETS)
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .in_count  (in_count),
    .in_start  (in_start),
    .in_contact(in_contact),
    .in_out    (in_out),
    .reclaim   (op_reclaim),
    .probe     (op_probe),
    .retry     ((retry_pick & ~leave) != '0),
    .held_raise((raise_pick & raise_held & ~leave) != '0),
    .held_lowered(held_check_r && (held < held_kept_r))
);

bind wk_share_rx wk_cover_share_rx u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .drop_crc  (o_drop_crc),
    .drop_short(o_drop_short),
    .drop_type (o_drop_type),
    .drop_dest (o_drop_dest),
    .drop_src  (o_drop_src)
);

bind wk_share_tx wk_cover_share_tx u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .stall_mid_frame(o_valid && !i_ready && !o_sof),
    .slot_replaced  ((slot_fill & slot_kept) != '0)
);

bind wk_share_fill wk_cover_share_fill u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .part       ((state_r == ST_PART) && !i_stop),
    .above_wants(fill_r)
);
