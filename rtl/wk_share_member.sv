// Sharing member

module wk_share_member
  import wk_pkg::*;
  import wk_share_pkg::*;
#(
    parameter share_t FLOOR_RESET = share_t'(1000)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_enable,
    input  socket_t        i_socket_id,
    input  share_t         i_floor,
    input  weight_t        i_weight,
    input  share_periods_t i_epoch,
    input  logic           i_period_strobe,
    input  logic           i_pass_start,
    input  logic           i_pass_done,
    input  share_t         i_pass_budget,
    input  share_t         i_force_budget,
    input  share_t         i_demand_sum,
    input  share_t         i_local_budget,
    input  logic           i_grant_valid,
    input  share_grant_t   i_grant,
    output share_t         o_share,
    output share_t         o_hold,
    output share_t         o_demand,
    output member_state_e  o_state,
    output seq_t           o_seq,
    output logic           o_ack,
    output logic           o_request,
    output share_report_t  o_report,
    output logic           o_lost,
    output logic           o_regained
);

  localparam logic [CONTACT_TIMER_W-1:0] PERIOD = CONTACT_TIMER_W'(PERIOD_CYCLES);

  share_t                               share_r;
  share_t                               share_nxt;
  seq_t                                 seq_r;
  logic                                 ack_r;
  share_t                               grant_floor_r;
  member_state_e                        state_r;
  logic           [CONTACT_TIMER_W-1:0] timer_r;
  share_periods_t                       epoch_count_r;
  logic                                 owed_r;
  logic                                 armed_r;
  share_t                               hold_r;
  share_t                               demand_r;
  logic                                 apply;
  logic                                 expire;
  logic                                 epoch_end;
  logic                                 answer;
  share_t                               fall_value;
  share_t                               budget_high;

  // Apply a grant with a new sequence number, and fall when the timer runs out
  // The fall clears the applied bit, so that no later report answers a grant from before the fall
  // and the next grant is applied whatever its number.
  assign apply = i_grant_valid && (!ack_r || (i_grant.seq != seq_r));
  assign expire = !i_grant_valid && (state_r == MEMBER_CONTACT) && (timer_r <= CONTACT_TIMER_W'(1));
  assign fall_value = (grant_floor_r < i_floor) ? grant_floor_r : i_floor;

  always_comb begin
    share_nxt = share_r;
    if (!i_enable) begin
      share_nxt = i_floor;
    end else if (apply) begin
      share_nxt = i_grant.value;
    end else if (expire) begin
      share_nxt = fall_value;
    end
  end

  // Hold the start state while sharing is disabled, so the edge that sets the enable starts the member
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r       <= FLOOR_RESET;
      seq_r         <= '0;
      ack_r         <= 1'b0;
      grant_floor_r <= '0;
      state_r       <= MEMBER_NONE;
      timer_r       <= '0;
    end else begin
      share_r <= share_nxt;
      if (!i_enable) begin
        seq_r         <= '0;
        ack_r         <= 1'b0;
        grant_floor_r <= '0;
        state_r       <= MEMBER_NONE;
        timer_r       <= '0;
      end else if (i_grant_valid) begin
        state_r <= MEMBER_CONTACT;
        timer_r <= CONTACT_TIMER_W'(i_grant.timeout) * PERIOD;
        if (apply) begin
          seq_r         <= i_grant.seq;
          ack_r         <= 1'b1;
          grant_floor_r <= i_grant.floor_value;
        end
      end else if (expire) begin
        state_r <= MEMBER_LOST;
        timer_r <= '0;
        ack_r   <= 1'b0;
      end else if (state_r == MEMBER_CONTACT) begin
        timer_r <= timer_r - 1'b1;
      end
    end
  end

  assign o_lost = i_enable && expire;
  assign o_regained = i_enable && i_grant_valid && (state_r == MEMBER_LOST);

  // Count periods to the epoch report
  assign epoch_end = i_period_strobe && ((epoch_count_r + 1'b1) == i_epoch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      epoch_count_r <= '0;
    end else if (epoch_end) begin
      epoch_count_r <= '0;
    end else if (i_period_strobe) begin
      epoch_count_r <= epoch_count_r + 1'b1;
    end
  end

  // Owe an answer from a grant, arm it at the next pass start, and ask at that pass's done
  // A pass that starts in the cycle that the grant's edge ends sampled the budget before the
  // grant, so only a pass start seen after the grant arms the answer.
  assign answer = armed_r && i_pass_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      owed_r  <= 1'b0;
      armed_r <= 1'b0;
    end else begin
      owed_r  <= i_grant_valid || (owed_r && !i_pass_start);
      armed_r <= (armed_r && !i_pass_done) || (owed_r && i_pass_start);
    end
  end

  assign o_request   = i_enable && (epoch_end || answer);

  // Register the hold with the share that this edge sets, and the demand
  assign budget_high = (i_force_budget > i_pass_budget) ? i_force_budget : i_pass_budget;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r   <= '0;
      demand_r <= '0;
    end else begin
      hold_r   <= (share_nxt > budget_high) ? share_nxt : budget_high;
      demand_r <= (i_demand_sum < i_local_budget) ? i_demand_sum : i_local_budget;
    end
  end

  assign o_share = share_r;
  assign o_hold = hold_r;
  assign o_demand = demand_r;
  assign o_state = state_r;
  assign o_seq = seq_r;
  assign o_ack = ack_r;

  always_comb begin
    o_report             = '0;
    o_report.socket      = i_socket_id;
    o_report.hold        = hold_r;
    o_report.demand      = demand_r;
    o_report.floor_value = i_floor;
    o_report.weight      = i_weight;
    o_report.ack         = ack_r;
    o_report.seq         = seq_r;
  end

  // Assertions in one-expression form, so that a proof reads them too
`ifndef SYNTHESIS
  `define WK_SHARE_MEMBER_CHECKS
`elsif FORMAL
  `define WK_SHARE_MEMBER_CHECKS
`endif

`ifdef WK_SHARE_MEMBER_CHECKS
  logic   running_r;
  logic   applied_r;
  share_t share_past_r;

  always_ff @(posedge i_clk) begin
    running_r    <= i_rst_n && i_enable;
    applied_r    <= apply;
    share_past_r <= share_r;
  end

  // S rises only at an edge that applies a grant while sharing runs
  a_raise_by_grant :
  assert property (@(posedge i_clk) !i_rst_n || !running_r || applied_r ||
      (share_r <= share_past_r))
  else $error("member share raised without a grant");

  // The hold covers the share
  a_hold_covers :
  assert property (@(posedge i_clk) !i_rst_n || !running_r || (hold_r >= share_r))
  else $error("member hold below its share");

  // The contact timer runs only in contact
  a_timer_contact :
  assert property (@(posedge i_clk) !i_rst_n || (state_r == MEMBER_CONTACT) || (timer_r == '0))
  else $error("contact timer running outside contact");
`endif

endmodule
