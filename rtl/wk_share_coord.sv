// Sharing coordinator

module wk_share_coord
  import wk_pkg::*;
  import wk_share_pkg::*;
#(
    parameter int     NUM_SOCKETS = 8,
    parameter share_t FLOOR_RESET = share_t'(1000)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  socket_t                               i_socket_count,
    input  logic                                  i_active,
    input  logic                                  i_active_reset,
    input  logic                                  i_start,
    input  share_cfg_t                            i_cfg,
    input  logic                                  i_period_strobe,
    input  logic                                  i_port_report_valid,
    input  share_report_t                         i_port_report,
    input  logic                                  i_loop_report_valid,
    input  share_report_t                         i_loop_report,
    output logic                                  o_grant_valid,
    output share_grant_t                          o_grant,
    input  logic                                  i_grant_sent,
    input  socket_t                               i_grant_sent_socket,
    output logic                                  o_slot_drop,
    output socket_t                               o_slot_drop_socket,
    output share_coord_status_t                   o_status,
    output share_entry_t        [NUM_SOCKETS-1:0] o_table,
    output logic                [NUM_SOCKETS-1:0] o_left,
    output logic                [NUM_SOCKETS-1:0] o_reclaimed,
    output logic                [NUM_SOCKETS-1:0] o_mismatch
);

  localparam int SLOT_W = (NUM_SOCKETS > 1) ? $clog2(NUM_SOCKETS) : 1;
  localparam int COUNT_MAX = (1 << UNANSWERED_W) - 1;
  localparam int PERIODS_W = SHARE_PERIODS_W + 1;

  typedef logic [SHARE_TIMER_W-1:0] timer_t;
  typedef logic [UNANSWERED_W-1:0] unanswered_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_REPORT,
    OP_RECLAIM,
    OP_DECREASE,
    OP_PROBE,
    OP_RAISE,
    OP_RETRY
  } op_e;

  // Periods to cycles, x * 4,000 = x * 4,096 - x * 64 - x * 32
  function automatic timer_t period_cycles(input logic [PERIODS_W-1:0] periods);
    return (timer_t'(periods) << 12) - (timer_t'(periods) << 6) - (timer_t'(periods) << 5);
  endfunction

  // Socket count times F, added up by the bits of the strap
  function automatic platform_t floor_total(input socket_t count, input share_t floor_value);
    platform_t total;
    total = '0;
    for (int bit_index = 0; bit_index < SOCKET_W; bit_index++) begin
      if (count[bit_index]) total = total + (platform_t'(floor_value) << bit_index);
    end
    return total;
  endfunction

  // Lowest set bit of a socket mask
  function automatic logic [SLOT_W-1:0] first_socket(input logic [NUM_SOCKETS-1:0] mask);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int socket = NUM_SOCKETS - 1; socket >= 0; socket--) begin
      if (mask[socket]) index = SLOT_W'(socket);
    end
    return index;
  endfunction

  // Run control
  logic                                run;
  logic           [   NUM_SOCKETS-1:0] in_count;
  platform_t                           floor_total_reset;

  // Table and its per-socket timers
  share_entry_t   [   NUM_SOCKETS-1:0] entry_r;
  share_t         [   NUM_SOCKETS-1:0] last_value_r;
  timer_t         [   NUM_SOCKETS-1:0] sent_timer_r;
  timer_t         [   NUM_SOCKETS-1:0] loss_timer_r;
  logic           [   NUM_SOCKETS-1:0] loss_run_r;
  logic           [   NUM_SOCKETS-1:0] newest_sent_r;
  logic           [   NUM_SOCKETS-1:0] issued_r;
  logic           [   NUM_SOCKETS-1:0] heard_r;
  platform_t                           sum_r;
  platform_t                           held_r;

  // Run state
  logic                                start_quiet_r;
  timer_t                              start_timer_r;
  logic                                mismatch_seen_r;
  logic           [SHARE_EPOCHS_W-1:0] epochs_r;
  share_periods_t                      strobe_count_r;
  logic           [   NUM_SOCKETS-1:0] copy_contact_r;
  logic           [   NUM_SOCKETS-1:0] copy_out_r;
  logic           [   NUM_SOCKETS-1:0] issue_first_r;
  logic           [   NUM_SOCKETS-1:0] issue_second_r;
  logic           [   NUM_SOCKETS-1:0] drop_pending_r;

  // Settings in cycles
  timer_t                              retry_limit_r;
  timer_t                              loss_limit_r;
  timer_t                              quiet_limit_r;
  platform_t                           floor_total_r;
  share_t                              floor_r;

  // Table and status as the cycle reads them
  share_entry_t   [   NUM_SOCKETS-1:0] entry;
  platform_t                           sum;
  platform_t                           held;
  logic                                start_quiet;
  logic                                mismatch_seen;
  logic           [SHARE_EPOCHS_W-1:0] epochs;

  // Socket conditions
  logic           [   NUM_SOCKETS-1:0] in_contact;
  logic           [   NUM_SOCKETS-1:0] in_out;
  logic           [   NUM_SOCKETS-1:0] in_start;
  logic           [   NUM_SOCKETS-1:0] loss_due;
  logic           [   NUM_SOCKETS-1:0] reclaim_due;
  logic           [   NUM_SOCKETS-1:0] retry_due;
  logic           [   NUM_SOCKETS-1:0] held_due;
  logic           [   NUM_SOCKETS-1:0] sent_now;
  logic                                start_expired;
  logic                                epoch;

  // Reports
  logic                                report_valid;
  share_report_t                       report;
  logic                                report_answer;
  logic                                report_mismatch;
  share_t                              report_top;

  // Fill
  logic                                fill_busy;
  logic                                fill_done;
  share_t         [   NUM_SOCKETS-1:0] fill_target;
  share_t         [   NUM_SOCKETS-1:0] copy_committed;
  share_t         [   NUM_SOCKETS-1:0] copy_demand;
  weight_t        [   NUM_SOCKETS-1:0] copy_weight;

  // Operation of the cycle
  op_e                                 op;
  logic           [        SLOT_W-1:0] sel;
  logic           [        SLOT_W-1:0] first_sel;
  logic           [        SLOT_W-1:0] second_sel;
  logic                                first_issue;
  logic                                first_probe;
  logic                                first_defer;
  logic                                second_issue;
  share_entry_t                        sel_entry;
  share_t                              reclaim_value;
  platform_t                           headroom;
  logic           [         SHARE_W:0] rise;
  logic                                rise_fits;
  share_t                              committed_nxt;
  platform_t                           sum_nxt;
  share_t                              grant_value;
  logic                                grant_held;
  logic                                issue;
  unanswered_t                         count_nxt;
  seq_t                                grant_seq;
  logic                                count_full;
  logic           [   NUM_SOCKETS-1:0] leave;
  logic           [   NUM_SOCKETS-1:0] drop_mask;

  // Only the register updates look at the reset, which reaches them last. The
  // table logic runs on the enable alone, since every register it feeds is
  // reset at a reset edge anyway. The table and status take their start values
  // at the edge that sets ENABLE (i_start), and the state that software cannot
  // read is held at its start value while stopped.
  assign run = i_rst_n && i_active;

  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_count
    assign in_count[socket] = (SOCKET_W + 1)'(socket) < (SOCKET_W + 1)'(i_socket_count);
  end

  // Take the socket count times F at reset from the strap, which is static
  assign floor_total_reset = floor_total(i_socket_count, FLOOR_RESET);

  // Convert the settings, which hold still while the coordinator runs. At a
  // reset edge the register block resets too, so the settings' reset values
  // are taken, not the inputs of the cycle that the edge ends. Reports,
  // reclaims and grants take F from a local copy, which keeps the register
  // block's flop off the report path. F is locked while the coordinator runs,
  // so the copy equals it in every cycle that they act.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_limit_r <= period_cycles(PERIODS_W'(SHARE_RETRY_RESET));
      loss_limit_r  <= period_cycles(PERIODS_W'(SHARE_LOSS_RESET));
      quiet_limit_r <= period_cycles(PERIODS_W'(SHARE_TIMEOUT_RESET) +
                                     PERIODS_W'(QUIET_EXTRA_PERIODS));
      floor_total_r <= floor_total_reset;
      floor_r       <= FLOOR_RESET;
    end else begin
      retry_limit_r <= period_cycles(PERIODS_W'(i_cfg.retry));
      loss_limit_r  <= period_cycles(PERIODS_W'(i_cfg.loss));
      quiet_limit_r <= period_cycles(PERIODS_W'(i_cfg.timeout) + PERIODS_W'(QUIET_EXTRA_PERIODS));
      floor_total_r <= floor_total(i_socket_count, i_cfg.floor_value);
      floor_r       <= i_cfg.floor_value;
    end
  end

  // Read the table and status from their registers
  assign entry = entry_r;
  assign sum = sum_r;
  assign held = held_r;
  assign start_quiet = start_quiet_r;
  assign mismatch_seen = mismatch_seen_r;
  assign epochs = epochs_r;

  // Socket conditions from the registers
  assign start_expired = (start_timer_r >= timer_t'(START_QUIET_CYCLES));

  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_due
    assign in_contact[socket] = in_count[socket] && (entry[socket].state == SOCKET_CONTACT);
    assign in_out[socket] = in_count[socket] && (entry[socket].state == SOCKET_OUT);
    assign in_start[socket] = in_count[socket] && (entry[socket].state == SOCKET_START);
    assign sent_now[socket] = i_grant_sent && (i_grant_sent_socket == SOCKET_W'(socket));

    assign loss_due[socket] = in_contact[socket] && loss_run_r[socket] &&
        (loss_timer_r[socket] >= loss_limit_r);

    assign reclaim_due[socket] = in_count[socket] &&
        (((entry[socket].state == SOCKET_QUIET) && (sent_timer_r[socket] >= quiet_limit_r)) ||
         ((entry[socket].state == SOCKET_START) && start_quiet && start_expired));

    assign retry_due[socket] = in_contact[socket] && !loss_due[socket] &&
        (entry[socket].unanswered != '0) && newest_sent_r[socket] &&
        (sent_timer_r[socket] >= retry_limit_r);

    assign held_due[socket] = in_contact[socket] && entry[socket].held &&
        (entry[socket].unanswered == '0) && (sum < i_cfg.platform);
  end

  // Take the report of the cycle. The loopback holds its report while a port
  // report is taken, so the two never meet.
  always_comb begin
    report_valid = i_port_report_valid || i_loop_report_valid;
    report = i_port_report_valid ? i_port_report : i_loop_report;
    if ((NUM_SOCKETS < (1 << SOCKET_W)) && (report.socket >= SOCKET_W'(NUM_SOCKETS))) begin
      report_valid = 1'b0;
    end else if (!in_count[SLOT_W'(report.socket)]) begin
      report_valid = 1'b0;
    end
  end

  // Epoch strobes counted from the start edge
  assign epoch = i_active && i_period_strobe && (strobe_count_r >= i_cfg.epoch - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!run) begin
      strobe_count_r <= '0;
    end else if (i_period_strobe) begin
      strobe_count_r <= epoch ? '0 : strobe_count_r + 1'b1;
    end
  end

  // Run the fill on a copy of the table
  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_copy
    assign copy_committed[socket] = in_count[socket] ? entry[socket].committed : '0;
    assign copy_demand[socket] = entry[socket].report_demand;
    assign copy_weight[socket] = entry[socket].report_weight;
  end

  wk_share_fill #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_fill (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_stop     (!i_active),
      .i_start    (epoch),
      .i_platform (i_cfg.platform),
      .i_floor    (i_cfg.floor_value),
      .i_contact  (in_contact),
      .i_committed(copy_committed),
      .i_demand   (copy_demand),
      .i_weight   (copy_weight),
      .o_busy     (fill_busy),
      .o_done     (fill_done),
      .o_target   (fill_target)
  );

  // Pick the issue of the epoch: decreases, keep-alives and probes first, then raises
  assign first_sel = first_socket(issue_first_r);
  assign second_sel = first_socket(issue_second_r);
  assign first_probe = copy_out_r[first_sel] && in_out[first_sel];
  assign first_issue = (issue_first_r != '0) && (first_probe ||
      (copy_contact_r[first_sel] && in_contact[first_sel] && !loss_due[first_sel] &&
       (entry[first_sel].target <= entry[first_sel].committed)));
  assign first_defer = (issue_first_r != '0) && copy_contact_r[first_sel] &&
      in_contact[first_sel] && !loss_due[first_sel] &&
      (entry[first_sel].target > entry[first_sel].committed);
  assign second_issue = (issue_first_r == '0) && (issue_second_r != '0) &&
      in_contact[second_sel] && !loss_due[second_sel];

  // Choose one table operation, in the order report, reclaim, epoch issue,
  // retry, held issue
  always_comb begin
    op  = OP_NONE;
    sel = '0;
    if (i_active) begin
      if (report_valid) begin
        op  = OP_REPORT;
        sel = SLOT_W'(report.socket);
      end else if (reclaim_due != '0) begin
        op  = OP_RECLAIM;
        sel = first_socket(reclaim_due);
      end else if (first_issue) begin
        op  = first_probe ? OP_PROBE : OP_DECREASE;
        sel = first_sel;
      end else if (second_issue) begin
        op  = OP_RAISE;
        sel = second_sel;
      end else if (retry_due != '0) begin
        op  = OP_RETRY;
        sel = first_socket(retry_due);
      end else if (held_due != '0) begin
        op  = OP_RAISE;
        sel = first_socket(held_due);
      end
    end
  end

  assign sel_entry = entry[sel];

  // Judge the report
  assign report_answer = report.ack && issued_r[sel] && (report.seq == sel_entry.seq);
  assign report_mismatch = (report.floor_value != floor_r);

  always_comb begin
    report_top = floor_r;
    if (report.floor_value > report_top) report_top = report.floor_value;
    if (report.hold > report_top) report_top = report.hold;
  end

  assign reclaim_value = (sel_entry.report_seen && (sel_entry.report_floor > floor_r)) ?
      sel_entry.report_floor : floor_r;

  // Raise from the headroom. The candidates are formed side by side so that
  // the table update stays one cycle.
  assign headroom = (sum < i_cfg.platform) ? i_cfg.platform - sum : '0;
  assign rise = {1'b0, sel_entry.target} - {1'b0, sel_entry.committed};
  assign rise_fits = (PLATFORM_W'(rise[SHARE_W-1:0]) <= headroom);

  always_comb begin
    committed_nxt = sel_entry.committed;
    sum_nxt = sum;
    grant_value = sel_entry.committed;
    grant_held = 1'b0;
    unique case (op)
      OP_REPORT: begin
        if (sel_entry.state == SOCKET_OUT) begin
          committed_nxt = sel_entry.committed;
        end else if (report_answer) begin
          committed_nxt = report_top;
          sum_nxt = sum - PLATFORM_W'(sel_entry.committed) + PLATFORM_W'(report_top);
        end else if (sel_entry.pending > report_top) begin
          committed_nxt = sel_entry.pending;
          sum_nxt = sum - PLATFORM_W'(sel_entry.committed) + PLATFORM_W'(sel_entry.pending);
        end else begin
          committed_nxt = report_top;
          sum_nxt = sum - PLATFORM_W'(sel_entry.committed) + PLATFORM_W'(report_top);
        end
      end
      OP_RECLAIM: begin
        committed_nxt = reclaim_value;
        sum_nxt = sum - PLATFORM_W'(sel_entry.committed) + PLATFORM_W'(reclaim_value);
      end
      OP_DECREASE: begin
        grant_value = sel_entry.target;
      end
      OP_PROBE: begin
        grant_value = floor_r;
      end
      OP_RETRY: begin
        grant_value = last_value_r[sel];
      end
      OP_RAISE: begin
        if (rise[SHARE_W] || (rise == '0)) begin
          grant_value = sel_entry.target;
        end else if (rise_fits) begin
          committed_nxt = sel_entry.target;
          sum_nxt = sum - PLATFORM_W'(sel_entry.committed) + PLATFORM_W'(sel_entry.target);
          grant_value = sel_entry.target;
        end else begin
          committed_nxt = sel_entry.committed + headroom[SHARE_W-1:0];
          sum_nxt = (sum < i_cfg.platform) ? i_cfg.platform : sum;
          grant_value = sel_entry.committed + headroom[SHARE_W-1:0];
          grant_held = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // Number the grant. The reclaim has already taken the number of every probe
  // of the OUT spell that follows it, and a probe counts as no unanswered grant.
  assign grant_seq = (op == OP_PROBE) ? sel_entry.seq : sel_entry.seq + 1'b1;

  // Count the grant, and leave contact at the eighth unanswered one
  assign issue = (op == OP_DECREASE) || (op == OP_PROBE) || (op == OP_RAISE) || (op == OP_RETRY);
  assign count_nxt = (sel_entry.unanswered == unanswered_t'(COUNT_MAX)) ? sel_entry.unanswered :
      sel_entry.unanswered + 1'b1;
  assign count_full = (count_nxt >= unanswered_t'(SHARE_ACK_LIMIT));

  always_comb begin
    leave = '0;
    for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
      if (loss_due[socket] && !((op == OP_REPORT) && (sel == SLOT_W'(socket)) && report_answer)) begin
        leave[socket] = 1'b1;
      end
    end
    if (issue && in_contact[sel] && count_full) begin
      leave[sel] = 1'b1;
    end
  end

  // Update the table
  always_ff @(posedge i_clk) begin
    if (!run) begin
      last_value_r <= '0;
      issued_r <= '0;
      heard_r <= '0;
    end

    if (!i_rst_n) begin
      for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
        entry_r[socket] <= '0;
        if (i_active_reset && in_count[socket]) begin
          entry_r[socket].committed <= FLOOR_RESET;
        end
      end
    end else if (i_start) begin
      for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
        entry_r[socket] <= '0;
        if (in_count[socket]) begin
          entry_r[socket].committed <= i_cfg.floor_value;
        end
      end
    end else if (run) begin
      for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
        if (leave[socket]) begin
          entry_r[socket].state <= SOCKET_QUIET;
          entry_r[socket].held  <= 1'b0;
        end
      end

      unique case (op)
        OP_REPORT: begin
          entry_r[sel].committed <= committed_nxt;
          entry_r[sel].report_hold <= report.hold;
          entry_r[sel].report_demand <= report.demand;
          entry_r[sel].report_floor <= report.floor_value;
          entry_r[sel].report_weight <= report.weight;
          entry_r[sel].report_seq <= report.seq;
          entry_r[sel].report_ack <= report.ack;
          entry_r[sel].report_seen <= 1'b1;
          entry_r[sel].mismatch <= report_mismatch;
          if (report_answer) begin
            entry_r[sel].pending <= '0;
            entry_r[sel].pending_valid <= 1'b0;
            entry_r[sel].unanswered <= '0;
            if ((sel_entry.state == SOCKET_OUT) && heard_r[sel]) begin
              entry_r[sel].state <= SOCKET_CONTACT;
            end
          end
          if (sel_entry.state == SOCKET_OUT) begin
            heard_r[sel] <= 1'b1;
          end
        end
        OP_RECLAIM: begin
          entry_r[sel].committed <= committed_nxt;
          entry_r[sel].pending <= '0;
          entry_r[sel].pending_valid <= 1'b0;
          entry_r[sel].unanswered <= '0;
          entry_r[sel].held <= 1'b0;
          entry_r[sel].state <= SOCKET_OUT;
          entry_r[sel].seq <= sel_entry.seq + 1'b1;
          heard_r[sel] <= 1'b0;
        end
        OP_PROBE: begin
          issued_r[sel] <= 1'b1;
        end
        OP_DECREASE, OP_RAISE, OP_RETRY: begin
          entry_r[sel].committed <= committed_nxt;
          entry_r[sel].seq <= grant_seq;
          entry_r[sel].unanswered <= count_nxt;
          entry_r[sel].pending_valid <= 1'b1;
          if (!sel_entry.pending_valid || (grant_value > sel_entry.pending)) begin
            entry_r[sel].pending <= grant_value;
          end
          if (op != OP_RETRY) begin
            entry_r[sel].held <= grant_held && !leave[sel];
          end
          last_value_r[sel] <= grant_value;
          issued_r[sel] <= 1'b1;
        end
        default: begin
        end
      endcase

      // Register the targets last, so that their held clear wins over a held
      // issue in the same cycle, which raises toward the old target
      if (fill_done) begin
        for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
          if (in_count[socket]) begin
            entry_r[socket].target <= fill_target[socket];
          end
          entry_r[socket].held <= 1'b0;
        end
      end
    end
  end

  // Keep the timers of each socket
  always_ff @(posedge i_clk) begin
    if (!run) begin
      sent_timer_r  <= '0;
      loss_timer_r  <= '0;
      loss_run_r    <= '0;
      newest_sent_r <= '0;
    end else begin
      for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
        if (sent_now[socket]) begin
          sent_timer_r[socket] <= timer_t'(1);
        end else if (sent_timer_r[socket] != '1) begin
          sent_timer_r[socket] <= sent_timer_r[socket] + 1'b1;
        end

        if (issue && (sel == SLOT_W'(socket))) begin
          newest_sent_r[socket] <= 1'b0;
        end else if (sent_now[socket]) begin
          newest_sent_r[socket] <= 1'b1;
        end

        if (leave[socket] || ((op == OP_REPORT) && (sel == SLOT_W'(socket)) && report_answer) ||
            ((op == OP_RECLAIM) && (sel == SLOT_W'(socket)))) begin
          loss_run_r[socket] <= 1'b0;
        end else if (loss_run_r[socket]) begin
          if (loss_timer_r[socket] != '1) begin
            loss_timer_r[socket] <= loss_timer_r[socket] + 1'b1;
          end
        end else if (sent_now[socket] && in_contact[socket] &&
                     (entry[socket].unanswered != '0)) begin
          loss_run_r[socket]   <= 1'b1;
          loss_timer_r[socket] <= timer_t'(1);
        end
      end
    end
  end

  // Sum, held P and the run status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= i_active_reset ? floor_total_reset : '0;
      held_r <= i_active_reset ? floor_total_reset : '0;
      start_quiet_r <= i_active_reset;
      mismatch_seen_r <= 1'b0;
      epochs_r <= '0;
    end else if (i_start) begin
      sum_r <= floor_total_r;
      held_r <= i_cfg.platform;
      start_quiet_r <= 1'b1;
      mismatch_seen_r <= 1'b0;
      epochs_r <= '0;
    end else if (run) begin
      sum_r <= sum_nxt;
      held_r <= (sum <= i_cfg.platform) ? i_cfg.platform : held;
      start_quiet_r <= start_quiet &&
          ((in_start & ~(((op == OP_RECLAIM) ? NUM_SOCKETS'(1) : '0) << sel)) != '0);
      mismatch_seen_r <= mismatch_seen || ((op == OP_REPORT) && report_mismatch);
      epochs_r <= epochs + SHARE_EPOCHS_W'(fill_done);
    end
  end

  // Time the start quiet time from the start edge
  always_ff @(posedge i_clk) begin
    if (!run) begin
      start_timer_r <= timer_t'(1);
    end else if (start_quiet && !start_expired) begin
      start_timer_r <= start_timer_r + 1'b1;
    end
  end

  // Copy the table at the epoch and issue once the targets are in
  always_ff @(posedge i_clk) begin
    if (!run) begin
      copy_contact_r <= '0;
      copy_out_r <= '0;
      issue_first_r <= '0;
      issue_second_r <= '0;
    end else begin
      if (epoch) begin
        copy_contact_r <= in_contact;
        copy_out_r <= in_out;
        issue_first_r <= '0;
        issue_second_r <= '0;
      end else if (fill_done) begin
        issue_first_r  <= copy_contact_r | copy_out_r;
        issue_second_r <= '0;
      end else if (issue_first_r != '0) begin
        if ((op == OP_DECREASE) || (op == OP_PROBE)) begin
          issue_first_r[first_sel] <= 1'b0;
        end else if (first_defer) begin
          issue_first_r[first_sel]  <= 1'b0;
          issue_second_r[first_sel] <= 1'b1;
        end else if (!first_issue) begin
          issue_first_r[first_sel] <= 1'b0;
        end
      end else if (issue_second_r != '0) begin
        if (!second_issue || ((op == OP_RAISE) && (sel == second_sel))) begin
          issue_second_r[second_sel] <= 1'b0;
        end
      end
    end
  end

  // Drop the waiting grants of sockets that leave contact, one a cycle
  assign drop_mask = drop_pending_r | leave;

  always_ff @(posedge i_clk) begin
    if (!run) begin
      drop_pending_r <= '0;
      o_slot_drop <= 1'b0;
      o_slot_drop_socket <= '0;
    end else begin
      drop_pending_r <= drop_mask & ~(NUM_SOCKETS'(1) << first_socket(drop_mask));
      o_slot_drop <= (drop_mask != '0);
      o_slot_drop_socket <= SOCKET_W'(first_socket(drop_mask));
    end
  end

  // Register the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grant_valid <= 1'b0;
      o_grant <= '0;
    end else begin
      o_grant_valid <= run && issue && !leave[sel];
      if (run && issue) begin
        o_grant.socket <= SOCKET_W'(sel);
        o_grant.value <= grant_value;
        o_grant.floor_value <= floor_r;
        o_grant.timeout <= i_cfg.timeout;
        o_grant.seq <= grant_seq;
      end
    end
  end

  // Raise each event in the cycle whose edge makes it, beside the table change
  always_comb begin
    o_left = run ? leave : '0;
    o_reclaimed = '0;
    o_mismatch = '0;
    if (op == OP_RECLAIM) begin
      o_reclaimed[sel] = 1'b1;
    end
    if ((op == OP_REPORT) && report_mismatch && !(sel_entry.report_seen && sel_entry.mismatch)) begin
      o_mismatch[sel] = 1'b1;
    end
  end

  assign o_table = entry;
  assign o_status.start_quiet = start_quiet;
  assign o_status.mismatch_seen = mismatch_seen;
  assign o_status.epochs = epochs;
  assign o_status.sum = sum;
  assign o_status.held_platform = held;

  // Assertions in one-expression form, so that the proof reads them too.
  // They are kept out of synthesis but not out of the proof, which defines
  // SYNTHESIS as well as FORMAL.
`ifndef SYNTHESIS
  `define WK_SHARE_COORD_CHECKS
`elsif FORMAL
  `define WK_SHARE_COORD_CHECKS
`endif

`ifdef WK_SHARE_COORD_CHECKS
  localparam int CHECK_W = PLATFORM_W + 1;

  logic [CHECK_W-1:0] entry_total;
  logic [CHECK_W-1:0] start_total;
  logic [        9:0] fill_cycles_r;

  // Count the cycles of a fill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fill_busy) begin
      fill_cycles_r <= '0;
    end else if (fill_cycles_r != '1) begin
      fill_cycles_r <= fill_cycles_r + 1'b1;
    end
  end

  // Sum the entries, and again with a socket in START counted at its reclaim value
  always_comb begin
    entry_total = '0;
    start_total = '0;
    for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
      entry_total = entry_total + CHECK_W'(entry[socket].committed);
      if (in_start[socket]) begin
        start_total = start_total + CHECK_W'(
            (entry[socket].report_seen && (entry[socket].report_floor > i_cfg.floor_value)) ?
            entry[socket].report_floor : i_cfg.floor_value);
      end else begin
        start_total = start_total + CHECK_W'(entry[socket].committed);
      end
    end
  end


  // Table sum
  a_sum_entries :
  assert property (@(posedge i_clk) !i_rst_n || (CHECK_W'(sum) == entry_total));

  a_sum_held :
  assert property (@(posedge i_clk) !run || start_quiet || mismatch_seen || (sum <= held));

  a_start_held :
  assert property (@(posedge i_clk) !run || mismatch_seen || (start_total <= CHECK_W'(held)));

  // A raise only from headroom, and every grant within its socket's C
  a_issue_headroom :
  assert property (@(posedge i_clk) !run || !issue || (sum_nxt <= sum) ||
      (sum_nxt <= i_cfg.platform));

  a_grant_committed :
  assert property (@(posedge i_clk) !run || !issue || (grant_value <= committed_nxt));

  // A report of a socket out of contact, an answer too, leaves C as it is
  a_out_report :
  assert property (@(posedge i_clk) !run || (op != OP_REPORT) || (sel_entry.state != SOCKET_OUT) ||
      (committed_nxt == sel_entry.committed));

  // Targets within 1,000 cycles of the epoch strobe. The proof leaves this
  // out, because the bound rests on the fill's step count, which the
  // induction does not carry.
`ifndef FORMAL
  a_fill_time :
  assert property (@(posedge i_clk) !i_rst_n || (fill_cycles_r < 10'd999));
`endif

  // One report a cycle
  a_one_report :
  assert property (@(posedge i_clk) !i_rst_n || !(i_port_report_valid && i_loop_report_valid));

  // Every START socket inside the start quiet time
  a_start_quiet :
  assert property (@(posedge i_clk) !run || (in_start == '0) || start_quiet);

  // The copy of F equal to F while running
  a_floor_copy :
  assert property (@(posedge i_clk) !run || (floor_r == i_cfg.floor_value));

  // Per socket, while running
  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_check
    a_pending_bound :
    assert property (@(posedge i_clk) !i_rst_n || !entry[socket].pending_valid ||
        (entry[socket].pending <= entry[socket].committed));

    a_pending_count :
    assert property (@(posedge i_clk) !i_rst_n ||
        (entry[socket].pending_valid == (entry[socket].unanswered != '0)));

    a_pending_clear :
    assert property (@(posedge i_clk) !i_rst_n || entry[socket].pending_valid ||
        (entry[socket].pending == '0));

    a_last_value :
    assert property (@(posedge i_clk) !i_rst_n || !entry[socket].pending_valid ||
        (last_value_r[socket] <= entry[socket].pending));

    a_floor_bound :
    assert property (@(posedge i_clk) !run || !in_count[socket] ||
        (entry[socket].committed >= i_cfg.floor_value));

    a_floor_kept :
    assert property (@(posedge i_clk) !run || !entry[socket].report_seen ||
        entry[socket].mismatch || (entry[socket].report_floor == i_cfg.floor_value));

    a_mismatch_seen :
    assert property (@(posedge i_clk) !run || !entry[socket].mismatch || mismatch_seen);

    a_outside_count :
    assert property (@(posedge i_clk) !i_rst_n || in_count[socket] || (entry[socket] == '0));

    a_start_unsent :
    assert property (@(posedge i_clk) !run || !in_start[socket] ||
        (!issued_r[socket] && !entry[socket].pending_valid));

    a_contact_count :
    assert property (@(posedge i_clk) !run || (entry[socket].state != SOCKET_CONTACT) ||
        (entry[socket].unanswered < unanswered_t'(SHARE_ACK_LIMIT)));
  end
`endif
  `undef WK_SHARE_COORD_CHECKS

endmodule
