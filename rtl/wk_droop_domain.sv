// Droop level of one domain

module wk_droop_domain
  import wk_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  throttle_t  i_level,
    input  droop_cfg_t i_cfg,
    output throttle_t  o_level,
    output logic       o_escalate
);

  localparam throttle_t LEVEL_MAX = '1;

  typedef logic [DROOP_TIME_W-1:0] time_t;

  throttle_t                  level_nxt;
  throttle_t                  level_r;
  logic                       escalated_nxt;
  logic                       escalated_r;
  throttle_t                  base_nxt;
  throttle_t                  base_r;
  time_t                      persist_nxt;
  time_t                      persist_r;
  time_t                      hold_nxt;
  time_t                      hold_r;
  throttle_t                  floor_level;
  logic      [DROOP_TIME_W:0] persist_inc;
  logic      [DROOP_TIME_W:0] hold_inc;
  time_t                      hold_target;
  logic                       escalate_now;

  assign floor_level = escalated_r ? base_r : level_r;
  assign persist_inc = {1'b0, persist_r} + 1'b1;
  assign hold_inc = {1'b0, hold_r} + 1'b1;
  assign hold_target = (i_cfg.hold_time == '0) ? time_t'(1) : i_cfg.hold_time;

  // Escalate once the level has persisted for the escalation time
  assign escalate_now = (i_level <= level_r) && (level_r != '0) && (i_level >= floor_level) &&
      (level_r != LEVEL_MAX) && (i_cfg.esc_time != '0) &&
      (persist_inc >= {1'b0, i_cfg.esc_time});

  // Apply the rise, persist, hold and idle rules
  always_comb begin
    level_nxt = level_r;
    escalated_nxt = escalated_r;
    base_nxt = base_r;
    persist_nxt = persist_r;
    hold_nxt = hold_r;
    if (i_level > level_r) begin
      level_nxt = i_level;
      escalated_nxt = 1'b0;
      persist_nxt = '0;
      hold_nxt = '0;
    end else if (level_r != '0 && i_level >= floor_level) begin
      hold_nxt = '0;
      if (level_r == LEVEL_MAX || i_cfg.esc_time == '0) begin
        persist_nxt = '0;
      end else if (escalate_now) begin
        level_nxt   = level_r + 1'b1;
        persist_nxt = '0;
        if (!escalated_r) begin
          escalated_nxt = 1'b1;
          base_nxt = level_r;
        end
      end else begin
        persist_nxt = persist_inc[DROOP_TIME_W-1:0];
      end
    end else if (level_r != '0) begin
      persist_nxt = '0;
      if (hold_inc >= {1'b0, hold_target}) begin
        level_nxt = level_r - 1'b1;
        hold_nxt  = '0;
        if (level_nxt <= base_r) begin
          escalated_nxt = 1'b0;
        end
      end else begin
        hold_nxt = hold_inc[DROOP_TIME_W-1:0];
      end
    end else begin
      escalated_nxt = 1'b0;
      base_nxt = '0;
      persist_nxt = '0;
      hold_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      escalated_r <= 1'b0;
      base_r <= '0;
      persist_r <= '0;
      hold_r <= '0;
    end else begin
      level_r <= level_nxt;
      escalated_r <= escalated_nxt;
      base_r <= base_nxt;
      persist_r <= persist_nxt;
      hold_r <= hold_nxt;
    end
  end

  assign o_level = level_r;
  assign o_escalate = i_rst_n && escalate_now && (level_nxt == LEVEL_MAX);

`ifndef SYNTHESIS
  // Values at the previous edge, for the checks below
  logic      check_live_r;
  throttle_t check_level_r;
  throttle_t check_input_r;
  throttle_t check_floor_r;
  logic      check_held_r;
  logic      check_persisted_r;

  always_ff @(posedge i_clk) begin
    check_live_r <= i_rst_n;
    check_level_r <= level_r;
    check_input_r <= i_level;
    check_floor_r <= floor_level;
    check_held_r <= hold_inc >= {1'b0, hold_target};
    check_persisted_r <= (i_cfg.esc_time != '0) && (persist_inc >= {1'b0, i_cfg.esc_time});
  end

  // A higher input is taken at the next edge
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r ||
                   check_input_r <= check_level_r || level_r == check_input_r)
  else $error("domain level did not rise with its input");

  // The level falls by one step, after a full hold time below the floor
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || level_r >= check_level_r ||
                   (level_r == check_level_r - 1'b1 && check_input_r < check_floor_r &&
                    check_held_r))
  else $error("domain level fell early or by more than one step");

  // A rise above the input is one escalation step after the persistence time
  assert property (@(posedge i_clk) !i_rst_n || !check_live_r || level_r <= check_level_r ||
                   check_input_r > check_level_r ||
                   (level_r == check_level_r + 1'b1 && check_persisted_r))
  else $error("domain level escalated without persistence");

  // An escalated level stays above its base
  assert property (@(posedge i_clk) !i_rst_n || !escalated_r || base_r < level_r)
  else $error("escalation base not below the level");
`endif

endmodule
