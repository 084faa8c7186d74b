// Sharing link receiver

module wk_share_rx
  import wk_pkg::*;
  import wk_share_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_enable,
    input  socket_t       i_socket_id,
    input  socket_t       i_socket_count,
    input  logic          i_valid,
    input  logic          i_sof,
    input  link_beat_t    i_data,
    output logic          o_report_valid,
    output share_report_t o_report,
    output logic          o_grant_valid,
    output share_grant_t  o_grant,
    output logic          o_taken,
    output logic          o_drop_crc,
    output logic          o_drop_short,
    output logic          o_drop_type,
    output logic          o_drop_dest,
    output logic          o_drop_src
);

  localparam logic [BEAT_W-1:0] BEAT_CRC = BEAT_W'(FRAME_BEATS - 1);

  logic                          beat;
  logic                          open_r;
  logic          [   BEAT_W-1:0] beat_r;
  logic          [   LINK_W-1:0] crc_r;
  logic          [   LINK_W-1:0] crc_nxt;
  frame_header_t                 header_r;
  logic          [PAYLOAD_W-1:0] payload_r;
  logic                          stray_seen_r;
  logic                          close;
  logic                          short_nxt;
  logic                          type_ok;
  logic                          dest_ok;
  logic                          src_ok;
  logic                          crc_ok;
  logic                          is_report;
  logic                          taken_r;
  logic                          drop_crc_r;
  logic                          drop_short_r;
  logic                          drop_type_r;
  logic                          drop_dest_r;
  logic                          drop_src_r;

  // Take beats only while sharing is enabled
  assign beat = i_valid && i_enable;
  assign crc_nxt = crc_step(i_sof ? CRC_INIT : crc_r, i_data);
  assign close = beat && !i_sof && open_r && (beat_r == BEAT_CRC);

  // Count a frame cut by a start mark, and the first stray beat after a frame
  assign short_nxt = beat && ((i_sof && open_r) || (!i_sof && !open_r && !stray_seen_r));

  // Track the open frame
  // The receiver returns to its start state in every cycle in which sharing is disabled, so an open
  // frame is then discarded without being counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      open_r       <= 1'b0;
      beat_r       <= '0;
      crc_r        <= CRC_INIT;
      header_r     <= '0;
      payload_r    <= '0;
      stray_seen_r <= 1'b0;
    end else if (beat) begin
      if (i_sof) begin
        open_r       <= 1'b1;
        beat_r       <= BEAT_W'(1);
        crc_r        <= crc_nxt;
        header_r     <= frame_header_t'(i_data);
        stray_seen_r <= 1'b0;
      end else if (open_r) begin
        crc_r  <= crc_nxt;
        beat_r <= beat_r + 1'b1;
        if (close) begin
          open_r <= 1'b0;
        end else begin
          payload_r <= {i_data, payload_r[PAYLOAD_W-1:LINK_W]};
        end
      end else begin
        stray_seen_r <= 1'b1;
      end
    end
  end

  // Judge the header in the order of the drop rules
  assign is_report = header_r.frame_type == FRAME_REPORT;
  assign type_ok = (i_socket_id == '0) ? is_report : (header_r.frame_type == FRAME_GRANT);
  assign dest_ok = header_r.dst == i_socket_id;
  assign src_ok = (header_r.src < i_socket_count) && (is_report == (header_r.src != '0));
  assign crc_ok = crc_nxt == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r      <= 1'b0;
      drop_crc_r   <= 1'b0;
      drop_short_r <= 1'b0;
      drop_type_r  <= 1'b0;
      drop_dest_r  <= 1'b0;
      drop_src_r   <= 1'b0;
    end else begin
      taken_r      <= close && crc_ok && type_ok && dest_ok && src_ok;
      drop_crc_r   <= close && !crc_ok;
      drop_short_r <= short_nxt;
      drop_type_r  <= close && crc_ok && !type_ok;
      drop_dest_r  <= close && crc_ok && type_ok && !dest_ok;
      drop_src_r   <= close && crc_ok && type_ok && dest_ok && !src_ok;
    end
  end

  // Deliver the taken frame from the held header and payload
  assign o_taken = taken_r;
  assign o_drop_crc = drop_crc_r;
  assign o_drop_short = drop_short_r;
  assign o_drop_type = drop_type_r;
  assign o_drop_dest = drop_dest_r;
  assign o_drop_src = drop_src_r;
  assign o_report_valid = taken_r && is_report;
  assign o_grant_valid = taken_r && !is_report;

  always_comb begin
    o_report             = '0;
    o_report.socket      = header_r.src;
    o_report.hold        = payload_r[0+:SHARE_W];
    o_report.demand      = payload_r[SHARE_W+:SHARE_W];
    o_report.floor_value = payload_r[2*SHARE_W+:SHARE_W];
    o_report.weight      = payload_r[3*SHARE_W+:WEIGHT_W];
    o_report.ack         = payload_r[3*SHARE_W+WEIGHT_W];
    o_report.seq         = header_r.seq;
  end

  always_comb begin
    o_grant             = '0;
    o_grant.socket      = header_r.dst;
    o_grant.value       = payload_r[0+:SHARE_W];
    o_grant.floor_value = payload_r[SHARE_W+:SHARE_W];
    o_grant.timeout     = payload_r[2*SHARE_W+:SHARE_TIMEOUT_W];
    o_grant.seq         = header_r.seq;
  end

  // Assertions in one-expression form, so that a proof reads them too
`ifndef SYNTHESIS
  `define WK_SHARE_RX_CHECKS
`elsif FORMAL
  `define WK_SHARE_RX_CHECKS
`endif

`ifdef WK_SHARE_RX_CHECKS
  logic       enable_r;
  logic [5:0] verdicts;

  always_ff @(posedge i_clk) begin
    enable_r <= i_enable && i_rst_n;
  end

  assign verdicts = {taken_r, drop_crc_r, drop_type_r, drop_dest_r, drop_src_r, drop_short_r};

  // A verdict follows only a beat taken while sharing was enabled
  a_counted_enabled :
  assert property (@(posedge i_clk) !i_rst_n || (verdicts == '0) || enable_r)
  else $error("link beat counted that arrived while sharing was disabled");

  // One counter per frame
  a_one_verdict :
  assert property (@(posedge i_clk) !i_rst_n || $onehot0(verdicts))
  else $error("frame counted by more than one counter");

  // A frame closes only at its seventh beat
  a_close_seventh :
  assert property (@(posedge i_clk) !i_rst_n || !open_r || (beat_r != '0 && beat_r <= BEAT_CRC))
  else $error("open frame beat count outside 1 to 6");
`endif

endmodule
