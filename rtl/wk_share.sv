// Budget sharing between sockets

module wk_share
  import wk_pkg::*;
  import wk_share_pkg::*;
#(
    parameter int     NUM_SOCKETS = 8,
    parameter share_t FLOOR_RESET = share_t'(1000)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  socket_t                                i_socket_id,
    input  socket_t                                i_socket_count,
    input  logic                                   i_enable,
    input  logic                                   i_enable_reset,
    input  logic                                   i_start,
    input  share_cfg_t                             i_cfg,
    input  logic                                   i_period_strobe,
    input  logic                                   i_pass_start,
    input  logic                                   i_pass_done,
    input  share_t                                 i_pass_budget,
    input  share_t                                 i_force_budget,
    input  share_t                                 i_demand_sum,
    input  share_t                                 i_local_budget,
    input  logic                                   i_event_ready,
    output share_t                                 o_share,
    output logic                                   o_share_enable,
    output share_t                                 o_hold,
    output share_t                                 o_demand,
    output share_member_status_t                   o_member_status,
    output share_coord_status_t                    o_coord_status,
    output share_counters_t                        o_counters,
    output share_entry_t         [NUM_SOCKETS-1:0] o_table,
    output logic                                   o_event_valid,
    output socket_t                                o_event_index,
    output logic                 [            2:0] o_event_kind,
    output logic                                   o_contact_lost,
    output logic                                   o_floor_mismatch,
    output logic                                   o_link_tx_valid,
    output logic                                   o_link_tx_sof,
    output link_beat_t                             o_link_tx_data,
    input  logic                                   i_link_tx_ready,
    input  logic                                   i_link_rx_valid,
    input  logic                                   i_link_rx_sof,
    input  link_beat_t                             i_link_rx_data
);

  localparam int EVENTS = 2 + 3 * NUM_SOCKETS;

  logic                              coordinator;
  logic                              active;
  logic                              share_enable_r;
  logic                              start_cycle;

  // Receiver
  logic                              rx_report_valid;
  share_report_t                     rx_report;
  logic                              rx_grant_valid;
  share_grant_t                      rx_grant;
  logic                              rx_taken;
  logic                              rx_drop_crc;
  logic                              rx_drop_short;
  logic                              rx_drop_type;
  logic                              rx_drop_dest;
  logic                              rx_drop_src;

  // Member
  logic                              member_grant_valid;
  share_grant_t                      member_grant;
  member_state_e                     member_state;
  seq_t                              member_seq;
  logic                              member_ack;
  logic                              member_request;
  share_report_t                     member_report;
  logic                              member_lost;
  logic                              member_regained;

  // Coordinator
  logic                              coord_grant_valid;
  share_grant_t                      coord_grant;
  logic                              slot_drop;
  socket_t                           slot_drop_socket;
  logic            [NUM_SOCKETS-1:0] socket_left;
  logic            [NUM_SOCKETS-1:0] socket_reclaimed;
  logic            [NUM_SOCKETS-1:0] socket_mismatch;

  // Loopback and transmitter
  logic                              loop_grant;
  logic                              loop_report_r;
  logic                              loop_report_valid;
  logic                              tx_report_request;
  logic                              tx_sent;
  logic                              tx_grant_sent;
  socket_t                           tx_grant_sent_socket;
  logic                              tx_report_waiting;
  logic                              sent_held_r;
  socket_t                           sent_held_socket_r;
  logic                              grant_sent;
  socket_t                           grant_sent_socket;

  // Counters and events
  share_counters_t                   counters_r;
  logic            [     EVENTS-1:0] pending_r;
  logic            [     EVENTS-1:0] raised;
  logic            [     EVENTS-1:0] first_pending;
  logic            [     EVENTS-1:0] taken;

  // Run the coordinator at socket 0 only
  assign coordinator = i_socket_id == '0;
  assign active = i_enable && coordinator;

  // Keep S in the budget until the edge after the enable is cleared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_enable_r <= i_enable_reset;
    end else begin
      share_enable_r <= i_enable;
    end
  end

  // Mark the cycle after an edge that set the enable, in which the counters read as cleared
  assign start_cycle = i_enable && !share_enable_r;

  // ------------------------------------------------------------------
  // Link receiver

  wk_share_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_socket_id   (i_socket_id),
      .i_socket_count(i_socket_count),
      .i_valid       (i_link_rx_valid),
      .i_sof         (i_link_rx_sof),
      .i_data        (i_link_rx_data),
      .o_report_valid(rx_report_valid),
      .o_report      (rx_report),
      .o_grant_valid (rx_grant_valid),
      .o_grant       (rx_grant),
      .o_taken       (rx_taken),
      .o_drop_crc    (rx_drop_crc),
      .o_drop_short  (rx_drop_short),
      .o_drop_type   (rx_drop_type),
      .o_drop_dest   (rx_drop_dest),
      .o_drop_src    (rx_drop_src)
  );

  // ------------------------------------------------------------------
  // Member

  // Serve socket 0's member from the coordinator's grant register
  assign loop_grant = coord_grant_valid && (coord_grant.socket == '0);
  assign member_grant_valid = coordinator ? loop_grant : rx_grant_valid;
  assign member_grant = coordinator ? coord_grant : rx_grant;

  wk_share_member #(
      .FLOOR_RESET(FLOOR_RESET)
  ) u_member (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_enable),
      .i_socket_id    (i_socket_id),
      .i_floor        (i_cfg.floor_value),
      .i_weight       (i_cfg.weight),
      .i_epoch        (i_cfg.epoch),
      .i_period_strobe(i_period_strobe),
      .i_pass_start   (i_pass_start),
      .i_pass_done    (i_pass_done),
      .i_pass_budget  (i_pass_budget),
      .i_force_budget (i_force_budget),
      .i_demand_sum   (i_demand_sum),
      .i_local_budget (i_local_budget),
      .i_grant_valid  (member_grant_valid),
      .i_grant        (member_grant),
      .o_share        (o_share),
      .o_hold         (o_hold),
      .o_demand       (o_demand),
      .o_state        (member_state),
      .o_seq          (member_seq),
      .o_ack          (member_ack),
      .o_request      (member_request),
      .o_report       (member_report),
      .o_lost         (member_lost),
      .o_regained     (member_regained)
  );

  // Cap the budget from the cycle after the edge that sets the enable, so that a
  // pass that starts there samples S
  assign o_share_enable = i_enable || share_enable_r;

  // Hold a loopback report while a port report is taken
  // The coordinator takes one report a cycle and the port report goes first, so the loopback
  // report waits a cycle in this register and carries the values of the cycle it is taken in.
  assign loop_report_valid = loop_report_r && !rx_report_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      loop_report_r <= 1'b0;
    end else begin
      loop_report_r <= (coordinator && member_request) || (loop_report_r && rx_report_valid);
    end
  end

  always_comb begin
    o_member_status                = '0;
    o_member_status.state          = member_state;
    o_member_status.seq            = member_seq;
    o_member_status.ack            = member_ack;
    o_member_status.report_waiting = coordinator ? loop_report_r : tx_report_waiting;
  end

  // ------------------------------------------------------------------
  // Coordinator

  wk_share_coord #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .FLOOR_RESET(FLOOR_RESET)
  ) u_coord (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_socket_count     (i_socket_count),
      .i_active           (active),
      .i_active_reset     (i_enable_reset && coordinator),
      .i_start            (i_start && coordinator),
      .i_cfg              (i_cfg),
      .i_period_strobe    (i_period_strobe),
      .i_port_report_valid(rx_report_valid),
      .i_port_report      (rx_report),
      .i_loop_report_valid(loop_report_valid),
      .i_loop_report      (member_report),
      .o_grant_valid      (coord_grant_valid),
      .o_grant            (coord_grant),
      .i_grant_sent       (grant_sent),
      .i_grant_sent_socket(grant_sent_socket),
      .o_slot_drop        (slot_drop),
      .o_slot_drop_socket (slot_drop_socket),
      .o_status           (o_coord_status),
      .o_table            (o_table),
      .o_left             (socket_left),
      .o_reclaimed        (socket_reclaimed),
      .o_mismatch         (socket_mismatch)
  );

  // Tell the coordinator which grant counts as sent, a loopback delivery before a frame
  // A frame sent at the edge of a loopback delivery is reported at the next edge without one.
  // Frames are seven beats apart, so one held notice is enough.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_held_r        <= 1'b0;
      sent_held_socket_r <= '0;
    end else begin
      sent_held_r <= loop_grant ? (sent_held_r || tx_grant_sent) : (sent_held_r && tx_grant_sent);
      if (tx_grant_sent) begin
        sent_held_socket_r <= tx_grant_sent_socket;
      end
    end
  end

  always_comb begin
    grant_sent = 1'b0;
    grant_sent_socket = '0;
    if (loop_grant) begin
      grant_sent = 1'b1;
    end else if (sent_held_r) begin
      grant_sent = 1'b1;
      grant_sent_socket = sent_held_socket_r;
    end else if (tx_grant_sent) begin
      grant_sent = 1'b1;
      grant_sent_socket = tx_grant_sent_socket;
    end
  end

  // ------------------------------------------------------------------
  // Link transmitter

  assign tx_report_request = member_request && !coordinator;

  wk_share_tx #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_tx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_socket_id        (i_socket_id),
      .i_grant_valid      (coord_grant_valid && !loop_grant),
      .i_grant            (coord_grant),
      .i_slot_drop        (slot_drop),
      .i_slot_drop_socket (slot_drop_socket),
      .i_report_request   (tx_report_request),
      .i_report           (member_report),
      .i_ready            (i_link_tx_ready),
      .o_valid            (o_link_tx_valid),
      .o_sof              (o_link_tx_sof),
      .o_data             (o_link_tx_data),
      .o_sent             (tx_sent),
      .o_grant_sent       (tx_grant_sent),
      .o_grant_sent_socket(tx_grant_sent_socket),
      .o_report_waiting   (tx_report_waiting)
  );

  // ------------------------------------------------------------------
  // Counters

  function automatic logic [COUNTER_W-1:0] count_up(input logic [COUNTER_W-1:0] value,
                                                    input logic step);
    return (step && (value != '1)) ? value + 1'b1 : value;
  endfunction

  // Clear at the edge after a start edge, and read as cleared in the cycle between
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counters_r <= '0;
    end else if (start_cycle) begin
      counters_r            <= '0;
      counters_r.tx_frames  <= COUNTER_W'(tx_sent);
      counters_r.rx_frames  <= COUNTER_W'(rx_taken);
      counters_r.drop_crc   <= COUNTER_W'(rx_drop_crc);
      counters_r.drop_short <= COUNTER_W'(rx_drop_short);
      counters_r.drop_type  <= COUNTER_W'(rx_drop_type);
      counters_r.drop_dest  <= COUNTER_W'(rx_drop_dest);
      counters_r.drop_src   <= COUNTER_W'(rx_drop_src);
    end else begin
      counters_r.tx_frames  <= count_up(counters_r.tx_frames, tx_sent);
      counters_r.rx_frames  <= count_up(counters_r.rx_frames, rx_taken);
      counters_r.drop_crc   <= count_up(counters_r.drop_crc, rx_drop_crc);
      counters_r.drop_short <= count_up(counters_r.drop_short, rx_drop_short);
      counters_r.drop_type  <= count_up(counters_r.drop_type, rx_drop_type);
      counters_r.drop_dest  <= count_up(counters_r.drop_dest, rx_drop_dest);
      counters_r.drop_src   <= count_up(counters_r.drop_src, rx_drop_src);
    end
  end

  assign o_counters = start_cycle ? '0 : counters_r;

  // ------------------------------------------------------------------
  // Events and interrupts

  // Order the pending bits as the log takes them, member first, then three per socket
  always_comb begin
    raised    = '0;
    raised[0] = member_lost;
    raised[1] = member_regained;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      raised[2+3*s] = socket_left[s];
      raised[3+3*s] = socket_reclaimed[s];
      raised[4+3*s] = socket_mismatch[s];
    end
  end

  assign first_pending = pending_r & (~pending_r + 1'b1);
  assign taken = (i_event_ready && o_event_valid) ? first_pending : '0;

  // Clear the loaded bit, then add this edge's events, which merge with a bit still set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~taken) | raised;
    end
  end

  // Offer the first pending event
  assign o_event_valid = pending_r != '0;

  always_comb begin
    o_event_index = first_pending[1:0] != '0 ? i_socket_id : '0;
    o_event_kind  = first_pending[1] ? SHARE_EVENT_MEMBER_REGAINED : SHARE_EVENT_MEMBER_LOST;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (first_pending[2+3*s]) begin
        o_event_index = socket_t'(s);
        o_event_kind  = SHARE_EVENT_SOCKET_LEFT;
      end
      if (first_pending[3+3*s]) begin
        o_event_index = socket_t'(s);
        o_event_kind  = SHARE_EVENT_SOCKET_RECLAIMED;
      end
      if (first_pending[4+3*s]) begin
        o_event_index = socket_t'(s);
        o_event_kind  = SHARE_EVENT_FLOOR_MISMATCH;
      end
    end
  end

  assign o_contact_lost   = member_lost || (socket_left != '0);
  assign o_floor_mismatch = socket_mismatch != '0;

  // Assertions in one-expression form, so that a proof reads them too
`ifndef SYNTHESIS
  `define WK_SHARE_CHECKS
`elsif FORMAL
  `define WK_SHARE_CHECKS
`endif

`ifdef WK_SHARE_CHECKS
  logic [EVENTS-1:0] kept_r;
  logic [EVENTS-1:0] raised_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r   <= '0;
      raised_r <= '0;
    end else begin
      kept_r   <= pending_r & ~taken;
      raised_r <= raised;
    end
  end

  // A pending sharing event leaves only when the log takes it
  a_pending_kept :
  assert property (@(posedge i_clk) !i_rst_n || ((kept_r & ~pending_r) == '0))
  else $error("pending sharing event lost");

  // Every raised event joins the pending bits
  a_pending_joined :
  assert property (@(posedge i_clk) !i_rst_n || ((raised_r & ~pending_r) == '0))
  else $error("sharing event missing from the pending bits");

  // Frames are far enough apart that a held sent notice never meets another
  a_sent_held_once :
  assert property (@(posedge i_clk) !i_rst_n || !sent_held_r || !tx_grant_sent)
  else $error("second grant frame sent while a sent notice is held");

  // Only socket 0 sends grants, and only the other sockets send reports
  a_roles :
  assert property (@(posedge i_clk) !i_rst_n || !(coordinator ? tx_report_request :
      (coord_grant_valid || rx_report_valid)))
  else $error("sharing message at a socket of the wrong role");
`endif

endmodule
