// LDO lane of one core

module wk_ldo_lane
  import wk_pkg::*;
  import wk_ldo_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  ldo_cfg_t      i_cfg,
    input  ldo_core_cfg_t i_core_cfg,
    input  vid_t          i_nominal_vid,
    input  logic          i_ready,
    input  logic          i_fault_sync,
    input  logic          i_fault_clear,
    input  logic          i_regulate,
    output logic          o_allow,
    output logic          o_stall,
    output vid_t          o_vid,
    output vid_t          o_held,
    output logic          o_switched,
    output logic          o_fault,
    output logic          o_fault_set
);

  logic        [VID_W:0] trimmed;
  vid_t                  trimmed_floor;
  vid_t                  setpoint;
  logic                  headroom_ok;
  logic                  allow;
  logic                  switched;
  logic                  fault_edge;

  vid_t                  vid_r;
  ldo_switch_t           count_r;
  ldo_switch_t           count_nxt;
  ldo_switch_t           bypass_count;
  vid_t                  nominal_r;
  vid_t                  bypass_held_r;
  vid_t                  bypass_held_nxt;
  vid_t                  held;
  logic                  fault_r;
  logic                  fault_nxt;
  logic                  stall_r;
  logic                  stall_nxt;

  // Form the setpoint, clipped at 0 and raised to the floor
  assign trimmed = {1'b0, i_nominal_vid} - (VID_W + 1)'(i_core_cfg.trim);
  assign trimmed_floor = trimmed[VID_W] ? '0 : trimmed[VID_W-1:0];
  assign setpoint = (trimmed_floor > i_cfg.vid_min) ? trimmed_floor : i_cfg.vid_min;

  // Judge the headroom from the setpoint actually presented
  assign headroom_ok = ({1'b0, setpoint} + {1'b0, i_cfg.headroom}) <= {1'b0, i_nominal_vid};

  // R is registered in the droop unit beside the throttle, so the lane keeps the count and held
  // value that a bypass at this edge would give and selects them with R.
  assign bypass_count = i_regulate ? '0 : count_r;
  assign held = i_regulate ? nominal_r : bypass_held_r;
  assign switched = bypass_count >= i_cfg.switch_time;

  // Allow regulation, apart from the droop term
  assign allow = i_cfg.enable && i_core_cfg.enable && headroom_ok && i_ready && !fault_r &&
      !i_fault_sync;
  assign o_allow = allow && (i_regulate ? (setpoint <= vid_r) : switched);

  // Count the bypass, saturating
  assign count_nxt = (bypass_count == BYPASS_MAX) ? BYPASS_MAX : bypass_count + 1'b1;

  // Lower the held value until the switch time is served
  always_comb begin
    if (switched) begin
      bypass_held_nxt = HELD_NONE;
    end else if (i_nominal_vid < held) begin
      bypass_held_nxt = i_nominal_vid;
    end else begin
      bypass_held_nxt = held;
    end
  end

  // Latch faults and stall until the switch time is served
  assign fault_edge = i_fault_sync && !fault_r;
  assign fault_nxt  = i_fault_sync || (fault_r && !i_fault_clear);
  assign stall_nxt  = !switched && (fault_edge || stall_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vid_r <= '0;
      count_r <= BYPASS_MAX;
      nominal_r <= HELD_NONE;
      bypass_held_r <= HELD_NONE;
      fault_r <= 1'b0;
      stall_r <= 1'b0;
    end else begin
      vid_r <= setpoint;
      count_r <= count_nxt;
      nominal_r <= i_nominal_vid;
      bypass_held_r <= bypass_held_nxt;
      fault_r <= fault_nxt;
      stall_r <= stall_nxt;
    end
  end

  assign o_stall = stall_nxt;
  assign o_vid = vid_r;
  assign o_held = held;
  assign o_switched = switched;
  assign o_fault = fault_r;
  assign o_fault_set = fault_edge;

`ifndef SYNTHESIS
  logic past_live_r;
  int   nominal_less_trim;
  vid_t expected_setpoint;

  always_ff @(posedge i_clk) begin
    past_live_r <= i_rst_n;
  end

  // Form S from the settings and the nominal VID
  always_comb begin
    nominal_less_trim = int'(i_nominal_vid) - int'(i_core_cfg.trim);
    if (nominal_less_trim < 0) begin
      nominal_less_trim = 0;
    end
    expected_setpoint = vid_t'(nominal_less_trim);
    if (i_cfg.vid_min > expected_setpoint) begin
      expected_setpoint = i_cfg.vid_min;
    end
  end

  // verilog_format: off
  // Regulation starts only once the switch time is served
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && i_regulate && !$past(i_regulate)) || $past(switched))
  else $error("lane entered regulation before its switch time");

  // Regulation needs the lane's allowance of the previous edge
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && i_regulate) || $past(o_allow))
  else $error("lane regulates without its allowance");

  // A setpoint rise while regulating leaves regulation
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && $past(i_regulate && (setpoint > vid_r))) || !i_regulate)
  else $error("lane kept regulating through a setpoint rise");

  // The presented setpoint follows S
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !past_live_r || (o_vid == $past(expected_setpoint)))
  else $error("presented setpoint does not follow S");

  // A regulating lane holds the nominal VID of the previous edge
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && i_regulate) || (o_held == $past(i_nominal_vid)))
  else $error("regulating lane holds another nominal VID");

  // The held value never rises within the switch time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && !i_regulate && !$past(switched)) ||
      ((o_held <= $past(o_held)) && (o_held <= $past(i_nominal_vid))))
  else $error("held VID rose during the switch time");

  // A bypass that has served its switch time holds nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && !i_regulate && $past(bypass_count >= i_cfg.switch_time)) ||
      (o_held == HELD_NONE))
  else $error("bypassed lane still holds a VID after its switch time");

  // Restart the bypass count in regulation
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_regulate || (bypass_count == '0))
  else $error("bypass count not zero while regulating");

  // Count the bypass by one per edge up to its maximum
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && !i_regulate) ||
      (bypass_count == (($past(bypass_count) == BYPASS_MAX) ? BYPASS_MAX :
      $past(bypass_count) + 1'b1)))
  else $error("bypass count did not step or saturate");

  // Stall from the fault edge until the switch time is served
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && $past((fault_edge || stall_r) && !switched)) || stall_r)
  else $error("core not stalled before its switch time");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && stall_r) || !$past(switched))
  else $error("stall outlived the switch time");

  // A synchronized fault sets the fault bit from the next edge
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && $past(i_fault_sync)) || o_fault)
  else $error("synchronized fault did not set the fault bit");

  // A latched fault keeps the lane out of regulation until cleared
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_regulate && fault_r))
  else $error("lane regulates with a latched fault");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(past_live_r && $past(fault_r && !(i_fault_clear && !i_fault_sync))) || fault_r)
  else $error("fault bit cleared without a clear");
  // verilog_format: on
`endif

endmodule
