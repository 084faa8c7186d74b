// Proof wrapper for the sharing coordinator

module fv_share_coord
  import wk_pkg::*;
  import wk_share_pkg::*;
#(
    parameter int     FV_SOCKETS     = 2,
    parameter share_t FV_FLOOR_RESET = share_t'(1000)
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_active,
    input logic          i_start,
    input share_cfg_t    i_cfg,
    input logic          i_period_strobe,
    input logic          i_port_report_valid,
    input share_report_t i_port_report,
    input logic          i_loop_report_valid,
    input share_report_t i_loop_report,
    input logic          i_grant_sent,
    input socket_t       i_grant_sent_socket
);

  localparam socket_t COUNT = SOCKET_W'(FV_SOCKETS);
  localparam int TOTAL_W = PLATFORM_W + 1;

  logic                                 first_r;
  logic                                 second_r;
  logic                                 reset_r;
  logic                                 active_r;
  logic                                 start_r;
  logic                                 stopped_r;
  share_cfg_t                           cfg_r;
  share_cfg_t                           cfg_reset;
  logic                [   TOTAL_W-1:0] floor_total;

  logic                                 grant_valid;
  share_grant_t                         grant;
  logic                                 slot_drop;
  socket_t                              slot_drop_socket;
  share_coord_status_t                  status;
  share_entry_t        [FV_SOCKETS-1:0] table_entry;
  logic                [FV_SOCKETS-1:0] left;
  logic                [FV_SOCKETS-1:0] reclaimed;
  logic                [FV_SOCKETS-1:0] mismatch;
  share_entry_t                         port_entry;
  share_entry_t                         loop_entry;

  wk_share_coord #(
      .NUM_SOCKETS(FV_SOCKETS),
      .FLOOR_RESET(FV_FLOOR_RESET)
  ) u_coord (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_socket_count     (COUNT),
      .i_active           (i_active),
      .i_active_reset     (1'b1),
      .i_start            (i_start),
      .i_cfg              (i_cfg),
      .i_period_strobe    (i_period_strobe),
      .i_port_report_valid(i_port_report_valid),
      .i_port_report      (i_port_report),
      .i_loop_report_valid(i_loop_report_valid),
      .i_loop_report      (i_loop_report),
      .o_grant_valid      (grant_valid),
      .o_grant            (grant),
      .i_grant_sent       (i_grant_sent),
      .i_grant_sent_socket(i_grant_sent_socket),
      .o_slot_drop        (slot_drop),
      .o_slot_drop_socket (slot_drop_socket),
      .o_status           (status),
      .o_table            (table_entry),
      .o_left             (left),
      .o_reclaimed        (reclaimed),
      .o_mismatch         (mismatch)
  );

  // Hold reset for the first two cycles, then let it fall and rise freely
  initial first_r = 1'b1;
  initial second_r = 1'b1;

  // Plain always, because the initial values above also drive these flops
  always @(posedge i_clk) begin
    first_r <= 1'b0;
    second_r <= first_r;
    reset_r <= !i_rst_n;
    active_r <= i_rst_n && i_active;
    start_r <= i_rst_n && i_start;
    stopped_r <= i_rst_n && !i_active && !i_start;
    cfg_r <= i_cfg;
  end

  assume property (@(posedge i_clk) !second_r || !i_rst_n);

  // The enable rises only at a start edge, which the register block marks while
  // the coordinator is stopped
  assume property (@(posedge i_clk) !i_rst_n || !i_start || !i_active);
  assume property (@(posedge i_clk) first_r || !start_r || i_active);
  assume property (@(posedge i_clk) first_r || !stopped_r || !i_active);
  assume property (@(posedge i_clk) first_r || reset_r || !i_start || (i_cfg == cfg_r));

  // Settings of the register block's reset
  always_comb begin
    cfg_reset             = '0;
    cfg_reset.platform    = platform_t'(FV_SOCKETS) * platform_t'(FV_FLOOR_RESET);
    cfg_reset.floor_value = FV_FLOOR_RESET;
    cfg_reset.weight      = SHARE_WEIGHT_RESET;
    cfg_reset.epoch       = SHARE_EPOCH_RESET;
    cfg_reset.timeout     = SHARE_TIMEOUT_RESET;
    cfg_reset.retry       = SHARE_RETRY_RESET;
    cfg_reset.loss        = SHARE_LOSS_RESET;
  end

  // Settings at their reset values after a reset edge, changed only while the
  // coordinator is stopped in the cycle before and the cycle of the change, P
  // at least twice F, and every time at least one period
  assume property (@(posedge i_clk) first_r || !reset_r || (i_cfg == cfg_reset));
  assume property (@(posedge i_clk) first_r || reset_r || (i_cfg == cfg_r) ||
      (!active_r && !(i_rst_n && i_active)));
  assume property (@(posedge i_clk) TOTAL_W'(i_cfg.platform) >= floor_total);
  assume property (@(posedge i_clk) (i_cfg.epoch != '0) && (i_cfg.timeout != '0) &&
      (i_cfg.retry != '0) && (i_cfg.loss != '0));

  assign floor_total = TOTAL_W'(i_cfg.floor_value) * TOTAL_W'(FV_SOCKETS);

  // Reports as the receiver and the loopback deliver them: socket 0 only on the
  // loopback, one report a cycle, and every floor equal
  assign port_entry  = table_entry[i_port_report.socket[0]];
  assign loop_entry  = table_entry[0];

  assume property (@(posedge i_clk) !i_port_report_valid || (i_port_report.socket == 4'd1));
  assume property (@(posedge i_clk) !i_loop_report_valid || (i_loop_report.socket == 4'd0));
  assume property (@(posedge i_clk) !(i_port_report_valid && i_loop_report_valid));
  assume property (@(posedge i_clk) !i_port_report_valid ||
      (i_port_report.floor_value == i_cfg.floor_value));
  assume property (@(posedge i_clk) !i_loop_report_valid ||
      (i_loop_report.floor_value == i_cfg.floor_value));

  // A member holds at most C, except one that may hold a grant from before the start
  assume property (@(posedge i_clk) !i_port_report_valid ||
      (port_entry.state == SOCKET_START) || (i_port_report.hold <= port_entry.committed));
  assume property (@(posedge i_clk) !i_loop_report_valid ||
      (loop_entry.state == SOCKET_START) || (i_loop_report.hold <= loop_entry.committed));

  assume property (@(posedge i_clk) !i_grant_sent || (i_grant_sent_socket < COUNT));

  // The table within P outside the start quiet time while the coordinator
  // runs, with P held
  a_held_platform :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !i_active ||
      (status.held_platform == i_cfg.platform));

  a_platform :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !i_active || status.start_quiet ||
      (TOTAL_W'(status.sum) <= TOTAL_W'(i_cfg.platform)));

  a_no_mismatch :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !status.mismatch_seen);

  // A grant never above its socket's C
  a_grant_value :
  assert property (@(posedge i_clk) first_r || !i_rst_n || !grant_valid ||
      (grant.value <= table_entry[grant.socket[0]].committed));

endmodule
