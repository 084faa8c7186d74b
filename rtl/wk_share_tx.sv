// Sharing link transmitter

module wk_share_tx
  import wk_pkg::*;
  import wk_share_pkg::*;
#(
    parameter int NUM_SOCKETS = 8
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_enable,
    input  socket_t       i_socket_id,
    input  logic          i_grant_valid,
    input  share_grant_t  i_grant,
    input  logic          i_slot_drop,
    input  socket_t       i_slot_drop_socket,
    input  logic          i_report_request,
    input  share_report_t i_report,
    input  logic          i_ready,
    output logic          o_valid,
    output logic          o_sof,
    output link_beat_t    o_data,
    output logic          o_sent,
    output logic          o_grant_sent,
    output socket_t       o_grant_sent_socket,
    output logic          o_report_waiting
);

  localparam logic [BEAT_W-1:0] BEAT_LAST_PAYLOAD = BEAT_W'(PAYLOAD_BEATS);
  localparam logic [BEAT_W-1:0] BEAT_CRC = BEAT_W'(FRAME_BEATS - 1);

  // Grant slots and their fill order
  logic          [NUM_SOCKETS-1:0]                  slot_valid_r;
  share_grant_t  [NUM_SOCKETS-1:0]                  slot_r;
  logic          [NUM_SOCKETS-1:0][NUM_SOCKETS-1:0] older_r;
  logic          [NUM_SOCKETS-1:0]                  slot_ready;
  logic          [NUM_SOCKETS-1:0]                  slot_head;
  logic          [NUM_SOCKETS-1:0]                  slot_fill;
  logic          [NUM_SOCKETS-1:0]                  slot_drop;
  logic          [NUM_SOCKETS-1:0]                  slot_take;
  logic          [NUM_SOCKETS-1:0]                  slot_kept;
  share_grant_t                                     head_grant;

  // Waiting report and turns
  logic                                             report_waiting_r;
  logic                                             last_report_r;
  logic                                             grant_waiting;
  logic                                             pick_report;

  // Framer
  logic                                             busy_r;
  logic          [     BEAT_W-1:0]                  beat_r;
  logic                                             frame_grant_r;
  socket_t                                          frame_socket_r;
  link_beat_t                                       data_r;
  logic          [  PAYLOAD_W-1:0]                  payload_r;
  logic          [     LINK_W-1:0]                  crc_r;
  logic          [     LINK_W-1:0]                  crc_nxt;
  logic                                             accept;
  logic                                             done;
  logic                                             idle;
  logic                                             start;
  frame_header_t                                    header;
  logic          [  PAYLOAD_W-1:0]                  payload;

  // Find the oldest waiting slot, passing over one that is dropped in this cycle
  always_comb begin
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      slot_drop[s] = i_slot_drop && (i_slot_drop_socket == socket_t'(s));
    end
  end

  assign slot_ready = slot_valid_r & ~slot_drop;

  always_comb begin
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      slot_head[s] = slot_ready[s];
      for (int o = 0; o < NUM_SOCKETS; o++) begin
        if (slot_ready[o] && older_r[o][s]) begin
          slot_head[s] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    head_grant = '0;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (slot_head[s]) begin
        head_grant = head_grant | slot_r[s];
      end
    end
  end

  // Take turns when a report and a grant both wait
  assign grant_waiting = slot_ready != '0;
  assign pick_report = report_waiting_r && (!grant_waiting || !last_report_r);

  // Start a frame when idle, including the edge that sends the last one
  assign accept = o_valid && i_ready;
  assign done = accept && (beat_r == BEAT_CRC);
  assign idle = !busy_r || done;
  assign start = i_enable && idle && (report_waiting_r || grant_waiting);

  // Fill, replace, drop and take slots
  always_comb begin
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      slot_take[s] = start && !pick_report && slot_head[s];
      slot_fill[s] = i_grant_valid && (i_grant.socket == socket_t'(s)) && (s != 0);
      slot_kept[s] = slot_valid_r[s] && !slot_take[s] && !slot_drop[s];
    end
  end

  // A refilled slot keeps its place, and a newly filled one goes behind every other
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      slot_valid_r <= '0;
      slot_r       <= '0;
      older_r      <= '0;
    end else begin
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        slot_valid_r[s] <= slot_kept[s] || slot_fill[s];
        if (slot_fill[s]) begin
          slot_r[s] <= i_grant;
          if (!slot_kept[s]) begin
            for (int o = 0; o < NUM_SOCKETS; o++) begin
              older_r[o][s] <= o != s;
              older_r[s][o] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Keep one waiting report, merging requests
  // A request at the edge that starts the report's frame is not merged into it, because the
  // frame carries the values of the cycle before the request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      report_waiting_r <= 1'b0;
      last_report_r    <= 1'b0;
    end else begin
      report_waiting_r <= i_report_request || (report_waiting_r && !(start && pick_report));
      if (start) begin
        last_report_r <= pick_report;
      end
    end
  end

  // Form the header and payload of the frame that starts
  always_comb begin
    header  = '0;
    payload = '0;
    if (pick_report) begin
      header.frame_type = FRAME_REPORT;
      header.src = i_report.socket;
      header.dst = '0;
      header.seq = i_report.seq;
      payload[0+:SHARE_W] = i_report.hold;
      payload[SHARE_W+:SHARE_W] = i_report.demand;
      payload[2*SHARE_W+:SHARE_W] = i_report.floor_value;
      payload[3*SHARE_W+:WEIGHT_W] = i_report.weight;
      payload[3*SHARE_W+WEIGHT_W] = i_report.ack;
    end else begin
      header.frame_type = FRAME_GRANT;
      header.src = i_socket_id;
      header.dst = head_grant.socket;
      header.seq = head_grant.seq;
      payload[0+:SHARE_W] = head_grant.value;
      payload[SHARE_W+:SHARE_W] = head_grant.floor_value;
      payload[2*SHARE_W+:SHARE_TIMEOUT_W] = head_grant.timeout;
    end
  end

  // Step the beats, holding each until it is accepted, with the CRC over beats 0 to 5
  assign crc_nxt = crc_step(crc_r, data_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      beat_r         <= '0;
      frame_grant_r  <= 1'b0;
      frame_socket_r <= '0;
      data_r         <= '0;
      payload_r      <= '0;
      crc_r          <= CRC_INIT;
    end else if (start) begin
      busy_r         <= 1'b1;
      beat_r         <= '0;
      frame_grant_r  <= !pick_report;
      frame_socket_r <= header.dst;
      data_r         <= link_beat_t'(header);
      payload_r      <= payload;
      crc_r          <= CRC_INIT;
    end else if (done) begin
      busy_r <= 1'b0;
    end else if (accept) begin
      beat_r    <= beat_r + 1'b1;
      crc_r     <= crc_nxt;
      data_r    <= (beat_r == BEAT_LAST_PAYLOAD) ? crc_nxt : payload_r[LINK_W-1:0];
      payload_r <= payload_r >> LINK_W;
    end
  end

  // Valid falls at the first reset edge, as every other control output does
  assign o_valid = busy_r;
  assign o_sof = busy_r && (beat_r == '0);
  assign o_data = data_r;
  assign o_sent = done;
  assign o_grant_sent = done && frame_grant_r;
  assign o_grant_sent_socket = frame_socket_r;
  assign o_report_waiting = report_waiting_r;

  // Assertions in one-expression form, so that a proof reads them too
`ifndef SYNTHESIS
  `define WK_SHARE_TX_CHECKS
`elsif FORMAL
  `define WK_SHARE_TX_CHECKS
`endif

`ifdef WK_SHARE_TX_CHECKS
  logic                    live_r;
  logic                    enable_r;
  logic                    stalled_r;
  logic                    sof_r;
  link_beat_t              data_past_r;
  logic       [BEAT_W-1:0] seen_r;

  always_ff @(posedge i_clk) begin
    live_r      <= i_rst_n;
    enable_r    <= i_enable;
    stalled_r   <= o_valid && !i_ready;
    sof_r       <= o_sof;
    data_past_r <= o_data;
  end

  // Count accepted beats from the outputs alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else if (accept) begin
      seen_r <= (seen_r == BEAT_CRC) ? '0 : seen_r + 1'b1;
    end
  end

  // Valid stays up until the beat is accepted
  a_valid_held :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !stalled_r || o_valid)
  else $error("link valid dropped before the beat was accepted");

  // A stalled beat keeps its data and start mark
  a_beat_stable :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !stalled_r ||
      ((o_data == data_past_r) && (o_sof == sof_r)))
  else $error("link beat changed while stalled");

  // The start mark is on beat 0 only, and every frame has seven beats
  a_sof_first :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || (o_sof == (seen_r == '0)))
  else $error("link start mark not on the first beat of a frame");

  // No frame starts while sharing is disabled
  a_start_enabled :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !o_valid || !o_sof || stalled_r ||
      enable_r)
  else $error("link frame started while sharing is disabled");

  // Each waiting slot has a place in the fill order
  a_slot_order :
  assert property (@(posedge i_clk) !i_rst_n || (slot_ready == '0) || (slot_head != '0))
  else $error("waiting grant slots without a head");
`endif

endmodule
