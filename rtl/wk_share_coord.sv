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

  localparam int COUNT_MAX = (1 << UNANSWERED_W) - 1;
  localparam int PERIODS_W = SHARE_PERIODS_W + 1;
  localparam int WIDE_W = PLATFORM_W + 1;

  typedef logic [SHARE_TIMER_W-1:0] timer_t;
  typedef logic [UNANSWERED_W-1:0] unanswered_t;
  typedef logic [NUM_SOCKETS-1:0] socket_mask_t;
  typedef logic [WIDE_W-1:0] wide_t;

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

  // Lowest set bit of a socket mask, as a mask
  function automatic socket_mask_t first_hot(input socket_mask_t mask);
    socket_mask_t hot;
    hot = '0;
    for (int socket = NUM_SOCKETS - 1; socket >= 0; socket--) begin
      if (mask[socket]) hot = socket_mask_t'(1) << socket;
    end
    return hot;
  endfunction

  // Socket number of a mask with at most one bit set
  function automatic socket_t hot_socket(input socket_mask_t hot);
    socket_t index;
    index = '0;
    for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
      if (hot[socket]) index = index | SOCKET_W'(socket);
    end
    return index;
  endfunction

  // Largest of a report's H and F and the coordinator's F, from compares made
  // side by side
  function automatic share_t report_largest(input share_t hold, input share_t floor_value,
                                            input share_t floor_copy);
    if ((hold > floor_copy) && (hold > floor_value)) return hold;
    return (floor_value > floor_copy) ? floor_value : floor_copy;
  endfunction

  // Run control
  logic                                run;
  socket_mask_t                        in_count;
  platform_t                           floor_total_reset;

  // Table and its per-socket timers
  share_entry_t   [   NUM_SOCKETS-1:0] entry_r;
  share_t         [   NUM_SOCKETS-1:0] last_value_r;
  timer_t         [   NUM_SOCKETS-1:0] sent_timer_r;
  timer_t         [   NUM_SOCKETS-1:0] loss_timer_r;
  socket_mask_t                        loss_run_r;
  socket_mask_t                        newest_sent_r;
  socket_mask_t                        issued_r;
  socket_mask_t                        heard_r;
  platform_t                           sum_r;
  platform_t                           held_kept_r;
  logic                                held_check_r;

  // Timer limits, compared one edge ahead
  timer_t         [   NUM_SOCKETS-1:0] sent_step;
  timer_t         [   NUM_SOCKETS-1:0] loss_step;
  socket_mask_t                        loss_start;
  timer_t         [   NUM_SOCKETS-1:0] sent_timer_next;
  timer_t         [   NUM_SOCKETS-1:0] loss_timer_next;
  socket_mask_t                        retry_expired_next;
  socket_mask_t                        quiet_expired_next;
  socket_mask_t                        loss_expired_next;
  timer_t                              start_timer_next;
  socket_mask_t                        retry_expired_r;
  socket_mask_t                        quiet_expired_r;
  socket_mask_t                        loss_expired_r;
  logic                                start_expired_r;

  // Run state
  logic                                start_quiet_r;
  timer_t                              start_timer_r;
  logic                                mismatch_seen_r;
  logic           [SHARE_EPOCHS_W-1:0] epochs_r;
  share_periods_t                      strobe_count_r;
  socket_mask_t                        copy_contact_r;
  socket_mask_t                        copy_out_r;
  socket_mask_t                        issue_first_r;
  socket_mask_t                        issue_second_r;
  socket_mask_t                        drop_pending_r;

  // Settings in cycles, as the registers take them at the next edge
  timer_t                              retry_limit_next;
  timer_t                              loss_limit_next;
  timer_t                              quiet_limit_next;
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
  socket_mask_t                        in_contact;
  socket_mask_t                        in_out;
  socket_mask_t                        in_start;
  socket_mask_t                        loss_due;
  socket_mask_t                        reclaim_due;
  socket_mask_t                        retry_due;
  socket_mask_t                        held_ready;
  socket_mask_t                        sent_now;
  logic                                start_expired;
  logic                                below_platform;
  platform_t                           headroom;
  logic                                epoch;

  // Reports
  logic                                report_valid;
  share_report_t                       report;
  socket_mask_t                        report_hot;
  socket_mask_t                        report_answer;
  logic                                report_mismatch;
  share_t                              port_top;
  share_t                              loop_top;
  share_t                              report_top;

  // Fill
  logic                                fill_busy;
  logic                                fill_done;
  share_t         [   NUM_SOCKETS-1:0] fill_target;
  share_t         [   NUM_SOCKETS-1:0] copy_committed;
  share_t         [   NUM_SOCKETS-1:0] copy_demand;
  weight_t        [   NUM_SOCKETS-1:0] copy_weight;

  // Epoch issue
  socket_mask_t                        first_turn;
  socket_mask_t                        second_turn;
  socket_mask_t                        probe_ready;
  socket_mask_t                        lower_ready;
  socket_mask_t                        raise_ready;
  logic                                first_issue;
  logic                                first_probe;
  logic                                first_defer;
  logic                                second_issue;

  // Operation of the cycle, one socket at most
  logic                                take_report;
  logic                                take_reclaim;
  logic                                take_first;
  logic                                take_second;
  logic                                take_retry;
  logic                                take_held;
  logic                                op_report;
  logic                                op_reclaim;
  logic                                op_decrease;
  logic                                op_probe;
  logic                                op_raise;
  logic                                op_retry;
  logic                                issue;
  socket_mask_t                        report_pick;
  socket_mask_t                        reclaim_pick;
  socket_mask_t                        raise_pick;
  socket_mask_t                        decrease_pick;
  socket_mask_t                        probe_pick;
  socket_mask_t                        retry_pick;
  socket_mask_t                        issue_pick;
  socket_mask_t                        chosen;

  // Results of each socket, formed in parallel
  socket_mask_t                        report_pending;
  share_t         [   NUM_SOCKETS-1:0] report_value;
  platform_t      [   NUM_SOCKETS-1:0] report_top_sum;
  platform_t      [   NUM_SOCKETS-1:0] report_pending_sum;
  platform_t      [   NUM_SOCKETS-1:0] report_sum;
  share_t         [   NUM_SOCKETS-1:0] reclaim_value;
  platform_t      [   NUM_SOCKETS-1:0] reclaim_sum;
  platform_t      [   NUM_SOCKETS-1:0] raise_sum;
  socket_mask_t                        rise_up;
  socket_mask_t                        rise_fits;
  share_t         [   NUM_SOCKETS-1:0] held_value;
  platform_t      [   NUM_SOCKETS-1:0] raise_total;
  share_t         [   NUM_SOCKETS-1:0] raise_value;
  socket_mask_t                        raise_held;
  socket_mask_t                        target_above;
  socket_mask_t                        last_above;
  socket_mask_t                        held_above;
  share_t         [   NUM_SOCKETS-1:0] committed_next;
  share_t         [   NUM_SOCKETS-1:0] grant_value;
  socket_mask_t                        pending_raise;
  seq_t           [   NUM_SOCKETS-1:0] grant_seq;
  unanswered_t    [   NUM_SOCKETS-1:0] count_next;
  socket_mask_t                        count_full;
  socket_mask_t                        leave;
  socket_mask_t                        drop_mask;
  socket_mask_t                        drop_hot;

  // Selected results
  platform_t                           sum_next;
  share_t                              grant_chosen;
  seq_t                                seq_chosen;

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

  // Convert the settings. At a reset edge the register block resets too, so
  // the settings' reset values are taken, not the inputs of the cycle that the
  // edge ends. Reports, reclaims and grants take F from a local copy, which
  // keeps the register block's flop off the report path. F is locked while the
  // coordinator runs, so the copy equals it in every cycle that they act.
  always_comb begin
    if (!i_rst_n) begin
      retry_limit_next = period_cycles(PERIODS_W'(SHARE_RETRY_RESET));
      loss_limit_next  = period_cycles(PERIODS_W'(SHARE_LOSS_RESET));
      quiet_limit_next = period_cycles(PERIODS_W'(SHARE_TIMEOUT_RESET) +
                                       PERIODS_W'(QUIET_EXTRA_PERIODS));
    end else begin
      retry_limit_next = period_cycles(PERIODS_W'(i_cfg.retry));
      loss_limit_next  = period_cycles(PERIODS_W'(i_cfg.loss));
      quiet_limit_next = period_cycles(PERIODS_W'(i_cfg.timeout) +
                                       PERIODS_W'(QUIET_EXTRA_PERIODS));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_total_r <= floor_total_reset;
      floor_r       <= FLOOR_RESET;
    end else begin
      floor_total_r <= floor_total(i_socket_count, i_cfg.floor_value);
      floor_r       <= i_cfg.floor_value;
    end
  end

  // Read the table and status from their registers. The held P takes P after
  // an edge at which the coordinator acted when the sum is at most P, both read
  // from their registers after that edge, so that a write of P at the edge
  // counts and the compare stays off the running sum's path.
  assign entry = entry_r;
  assign sum = sum_r;
  assign held = (held_check_r && (sum <= i_cfg.platform)) ? i_cfg.platform : held_kept_r;
  assign start_quiet = start_quiet_r;
  assign mismatch_seen = mismatch_seen_r;
  assign epochs = epochs_r;

  // Socket conditions from the registers. The timer compares are registered
  // from the timers' and limits' next values, so each flag equals its compare
  // in every cycle after the first reset edge.
  assign start_expired = start_expired_r;
  assign below_platform = (sum < i_cfg.platform);

  // Take the room under P, shared by every socket's raise
  assign headroom = below_platform ? i_cfg.platform - sum : '0;

  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_due
    assign in_contact[socket] = in_count[socket] && (entry[socket].state == SOCKET_CONTACT);
    assign in_out[socket] = in_count[socket] && (entry[socket].state == SOCKET_OUT);
    assign in_start[socket] = in_count[socket] && (entry[socket].state == SOCKET_START);
    assign sent_now[socket] = i_grant_sent && (i_grant_sent_socket == SOCKET_W'(socket));

    assign loss_due[socket] = in_contact[socket] && loss_run_r[socket] && loss_expired_r[socket];

    assign reclaim_due[socket] = in_count[socket] &&
        (((entry[socket].state == SOCKET_QUIET) && quiet_expired_r[socket]) ||
         ((entry[socket].state == SOCKET_START) && start_quiet && start_expired));

    assign retry_due[socket] = in_contact[socket] && !loss_due[socket] &&
        (entry[socket].unanswered != '0) && newest_sent_r[socket] && retry_expired_r[socket];

    assign held_ready[socket] = in_contact[socket] && entry[socket].held &&
        (entry[socket].unanswered == '0);
  end

  // Take the report of the cycle. The loopback holds its report while a port
  // report is taken, so the two never meet.
  assign report = i_port_report_valid ? i_port_report : i_loop_report;

  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_report
    assign report_hot[socket] = in_count[socket] && (i_port_report_valid ?
        (i_port_report.socket == SOCKET_W'(socket)) :
        (i_loop_report_valid && (i_loop_report.socket == SOCKET_W'(socket))));
    assign report_answer[socket] = issued_r[socket] && (i_port_report_valid ?
        (i_port_report.ack && (i_port_report.seq == entry[socket].seq)) :
        (i_loop_report.ack && (i_loop_report.seq == entry[socket].seq)));
  end

  assign report_valid = (report_hot != '0);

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
  assign first_turn = first_hot(issue_first_r);
  assign second_turn = first_hot(issue_second_r);

  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_ready
    assign probe_ready[socket] = copy_out_r[socket] && in_out[socket];
    assign lower_ready[socket] = copy_contact_r[socket] && in_contact[socket] &&
        !loss_due[socket] && !rise_up[socket];
    assign raise_ready[socket] = copy_contact_r[socket] && in_contact[socket] &&
        !loss_due[socket] && rise_up[socket];
  end

  assign first_probe = ((first_turn & probe_ready) != '0);
  assign first_issue = ((first_turn & (probe_ready | lower_ready)) != '0);
  assign first_defer = ((first_turn & raise_ready) != '0);
  assign second_issue = (issue_first_r == '0) &&
      ((second_turn & in_contact & ~loss_due) != '0);

  // Choose one table operation, in the order report, reclaim, epoch issue,
  // retry, held issue, and the socket it acts on as a mask
  assign take_report = i_active && report_valid;
  assign take_reclaim = i_active && !report_valid && (reclaim_due != '0);
  assign take_first = i_active && !report_valid && (reclaim_due == '0) && first_issue;
  assign take_second = i_active && !report_valid && (reclaim_due == '0) && !first_issue &&
      second_issue;
  assign take_retry = i_active && !report_valid && (reclaim_due == '0) && !first_issue &&
      !second_issue && (retry_due != '0);
  assign take_held = i_active && !report_valid && (reclaim_due == '0) && !first_issue &&
      !second_issue && (retry_due == '0) && below_platform && (held_ready != '0);

  assign op_report = take_report;
  assign op_reclaim = take_reclaim;
  assign op_probe = take_first && first_probe;
  assign op_decrease = take_first && !first_probe;
  assign op_raise = take_second || take_held;
  assign op_retry = take_retry;
  assign issue = op_decrease || op_probe || op_raise || op_retry;

  assign report_pick = take_report ? report_hot : '0;
  assign reclaim_pick = take_reclaim ? first_hot(reclaim_due) : '0;
  assign raise_pick = (take_second ? second_turn : '0) | (take_held ? first_hot(held_ready) : '0);
  assign decrease_pick = (take_first && !first_probe) ? first_turn : '0;
  assign probe_pick = (take_first && first_probe) ? first_turn : '0;
  assign retry_pick = take_retry ? first_hot(retry_due) : '0;
  assign issue_pick = raise_pick | decrease_pick | probe_pick | retry_pick;
  assign chosen = report_pick | reclaim_pick | issue_pick;

  // Judge the report
  assign report_mismatch = (report.floor_value != floor_r);

  // Take the largest of F, the report's F and H for each source before the
  // select, since the port report's valid is late
  assign port_top = report_largest(i_port_report.hold, i_port_report.floor_value, floor_r);
  assign loop_top = report_largest(i_loop_report.hold, i_loop_report.floor_value, floor_r);
  assign report_top = i_port_report_valid ? port_top : loop_top;

  // Form every socket's results from the registers, so that the choice only
  // steers finished values
  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_result
    // Form the report's C and sum, comparing the pending value with each term of the largest
    assign report_pending[socket] = !report_answer[socket] &&
        (entry[socket].pending > floor_r) && (i_port_report_valid ?
        ((entry[socket].pending > i_port_report.floor_value) &&
         (entry[socket].pending > i_port_report.hold)) :
        ((entry[socket].pending > i_loop_report.floor_value) &&
         (entry[socket].pending > i_loop_report.hold)));
    assign report_value[socket] =
        (entry[socket].state == SOCKET_OUT) ? entry[socket].committed :
        report_pending[socket] ? entry[socket].pending : report_top;
    assign report_top_sum[socket] = sum - PLATFORM_W'(entry[socket].committed) +
        PLATFORM_W'(report_top);
    assign report_pending_sum[socket] = sum - PLATFORM_W'(entry[socket].committed) +
        PLATFORM_W'(entry[socket].pending);
    assign report_sum[socket] = (entry[socket].state == SOCKET_OUT) ? sum :
        report_pending[socket] ? report_pending_sum[socket] : report_top_sum[socket];

    // Form the reclaim's C and sum
    assign reclaim_value[socket] =
        (entry[socket].report_seen && (entry[socket].report_floor > floor_r)) ?
        entry[socket].report_floor : floor_r;
    assign reclaim_sum[socket] = sum - PLATFORM_W'(entry[socket].committed) +
        PLATFORM_W'(reclaim_value[socket]);

    // Form the raise's C, grant and sum. A raise that does not fit under P is
    // held and takes C up to P.
    assign rise_up[socket] = (entry[socket].target > entry[socket].committed);
    assign raise_sum[socket] = sum - PLATFORM_W'(entry[socket].committed) +
        PLATFORM_W'(entry[socket].target);
    assign rise_fits[socket] = (PLATFORM_W'(entry[socket].target - entry[socket].committed) <=
        headroom);
    assign held_value[socket] = SHARE_W'(headroom + PLATFORM_W'(entry[socket].committed));
    assign raise_held[socket] = rise_up[socket] && !rise_fits[socket];
    assign raise_value[socket] = raise_held[socket] ? held_value[socket] : entry[socket].target;
    assign raise_total[socket] = !rise_up[socket] ? sum :
        rise_fits[socket] ? raise_sum[socket] :
        below_platform ? i_cfg.platform : sum;

    // Compare each grant value with the pending value before the choice. A
    // held raise stays below the target, so its C up to P does not wrap.
    assign target_above[socket] = (entry[socket].target > entry[socket].pending);
    assign last_above[socket] = (last_value_r[socket] > entry[socket].pending);
    assign held_above[socket] = (wide_t'(headroom) + wide_t'(entry[socket].committed) >
        wide_t'(entry[socket].pending));

    // Number the grant. The reclaim has already taken the number of every
    // probe of the OUT spell that follows it, and a probe counts as no
    // unanswered grant.
    assign grant_seq[socket] = probe_pick[socket] ? entry[socket].seq : entry[socket].seq + 1'b1;

    // Count the grant, and leave contact at the eighth unanswered one
    assign count_next[socket] =
        (entry[socket].unanswered == unanswered_t'(COUNT_MAX)) ? entry[socket].unanswered :
        entry[socket].unanswered + 1'b1;
    assign count_full[socket] = (count_next[socket] >= unanswered_t'(SHARE_ACK_LIMIT));

    assign leave[socket] = (loss_due[socket] && !(report_pick[socket] && report_answer[socket])) ||
        (issue_pick[socket] && in_contact[socket] && count_full[socket]);
  end

  // Take each socket's new C, grant value and pending raise for the operation
  // it is picked for
  always_comb begin
    for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
      committed_next[socket] = entry[socket].committed;
      grant_value[socket] = entry[socket].committed;
      pending_raise[socket] = !entry[socket].pending_valid || target_above[socket];
      if (report_pick[socket]) begin
        committed_next[socket] = report_value[socket];
      end else if (reclaim_pick[socket]) begin
        committed_next[socket] = reclaim_value[socket];
      end else if (decrease_pick[socket]) begin
        grant_value[socket] = entry[socket].target;
      end else if (probe_pick[socket]) begin
        grant_value[socket] = floor_r;
      end else if (retry_pick[socket]) begin
        grant_value[socket] = last_value_r[socket];
        pending_raise[socket] = !entry[socket].pending_valid || last_above[socket];
      end else if (raise_pick[socket]) begin
        committed_next[socket] = rise_up[socket] ? raise_value[socket] : entry[socket].committed;
        grant_value[socket] = raise_value[socket];
        if (raise_held[socket]) begin
          pending_raise[socket] = !entry[socket].pending_valid || held_above[socket];
        end
      end
    end
  end

  // Steer the chosen socket's finished values. The picks are one-hot, so the
  // order of the steps does not matter.
  always_comb begin
    sum_next = sum;
    grant_chosen = '0;
    seq_chosen = '0;
    for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
      if (report_pick[socket]) sum_next = report_sum[socket];
      if (reclaim_pick[socket]) sum_next = reclaim_sum[socket];
      if (raise_pick[socket]) sum_next = raise_total[socket];
      if (issue_pick[socket]) begin
        grant_chosen = grant_value[socket];
        seq_chosen = grant_seq[socket];
      end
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

        if (report_pick[socket]) begin
          entry_r[socket].committed <= committed_next[socket];
          entry_r[socket].report_hold <= report.hold;
          entry_r[socket].report_demand <= report.demand;
          entry_r[socket].report_floor <= report.floor_value;
          entry_r[socket].report_weight <= report.weight;
          entry_r[socket].report_seq <= report.seq;
          entry_r[socket].report_ack <= report.ack;
          entry_r[socket].report_seen <= 1'b1;
          entry_r[socket].mismatch <= report_mismatch;
          if (report_answer[socket]) begin
            entry_r[socket].pending <= '0;
            entry_r[socket].pending_valid <= 1'b0;
            entry_r[socket].unanswered <= '0;
            if ((entry[socket].state == SOCKET_OUT) && heard_r[socket]) begin
              entry_r[socket].state <= SOCKET_CONTACT;
            end
          end
          if (entry[socket].state == SOCKET_OUT) begin
            heard_r[socket] <= 1'b1;
          end
        end

        if (reclaim_pick[socket]) begin
          entry_r[socket].committed <= committed_next[socket];
          entry_r[socket].pending <= '0;
          entry_r[socket].pending_valid <= 1'b0;
          entry_r[socket].unanswered <= '0;
          entry_r[socket].held <= 1'b0;
          entry_r[socket].state <= SOCKET_OUT;
          entry_r[socket].seq <= entry[socket].seq + 1'b1;
          heard_r[socket] <= 1'b0;
        end

        if (probe_pick[socket]) begin
          issued_r[socket] <= 1'b1;
        end

        if (decrease_pick[socket] || raise_pick[socket] || retry_pick[socket]) begin
          entry_r[socket].committed <= committed_next[socket];
          entry_r[socket].seq <= grant_seq[socket];
          entry_r[socket].unanswered <= count_next[socket];
          entry_r[socket].pending_valid <= 1'b1;
          if (pending_raise[socket]) begin
            entry_r[socket].pending <= grant_value[socket];
          end
          if (!retry_pick[socket]) begin
            entry_r[socket].held <= raise_pick[socket] && raise_held[socket] && !leave[socket];
          end
          last_value_r[socket] <= grant_value[socket];
          issued_r[socket] <= 1'b1;
        end

        // Register the targets last, so that their held clear wins over a held
        // issue in the same cycle, which raises toward the old target
        if (fill_done) begin
          if (in_count[socket]) begin
            entry_r[socket].target <= fill_target[socket];
          end
          entry_r[socket].held <= 1'b0;
        end
      end
    end
  end

  // Step the timers of each socket, and compare every value that a timer can
  // take at the next edge, so that the late select picks a finished flag. The
  // loss timer counts on at the edge that ends its run, because it is read
  // only while the run is on and restarts from 1.
  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_timer
    assign sent_step[socket] = (sent_timer_r[socket] != '1) ? sent_timer_r[socket] + 1'b1 :
        sent_timer_r[socket];
    assign loss_step[socket] = (loss_timer_r[socket] != '1) ? loss_timer_r[socket] + 1'b1 :
        loss_timer_r[socket];
    assign loss_start[socket] = sent_now[socket] && in_contact[socket] &&
        (entry[socket].unanswered != '0);

    assign sent_timer_next[socket] = !run ? '0 : sent_now[socket] ? timer_t'(1) :
        sent_step[socket];
    assign loss_timer_next[socket] = !run ? '0 : loss_run_r[socket] ? loss_step[socket] :
        loss_start[socket] ? timer_t'(1) : loss_timer_r[socket];

    assign retry_expired_next[socket] = !run ? (retry_limit_next == '0) :
        sent_now[socket] ? (retry_limit_next <= timer_t'(1)) :
        (sent_step[socket] >= retry_limit_next);
    assign quiet_expired_next[socket] = !run ? (quiet_limit_next == '0) :
        sent_now[socket] ? (quiet_limit_next <= timer_t'(1)) :
        (sent_step[socket] >= quiet_limit_next);
    assign loss_expired_next[socket] = !run ? (loss_limit_next == '0) :
        loss_run_r[socket] ? (loss_step[socket] >= loss_limit_next) :
        loss_start[socket] ? (loss_limit_next <= timer_t'(1)) :
        (loss_timer_r[socket] >= loss_limit_next);
  end

  always_ff @(posedge i_clk) begin
    sent_timer_r <= sent_timer_next;
    loss_timer_r <= loss_timer_next;
    if (!run) begin
      loss_run_r    <= '0;
      newest_sent_r <= '0;
    end else begin
      for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
        if (issue_pick[socket]) begin
          newest_sent_r[socket] <= 1'b0;
        end else if (sent_now[socket]) begin
          newest_sent_r[socket] <= 1'b1;
        end

        if (leave[socket] || (report_pick[socket] && report_answer[socket]) ||
            reclaim_pick[socket]) begin
          loss_run_r[socket] <= 1'b0;
        end else if (!loss_run_r[socket] && loss_start[socket]) begin
          loss_run_r[socket] <= 1'b1;
        end
      end
    end
  end

  // Compare the timers one edge ahead
  always_ff @(posedge i_clk) begin
    retry_expired_r <= retry_expired_next;
    quiet_expired_r <= quiet_expired_next;
    loss_expired_r  <= loss_expired_next;
    start_expired_r <= (start_timer_next >= timer_t'(START_QUIET_CYCLES));
  end

  // Sum and the run status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= i_active_reset ? floor_total_reset : '0;
      start_quiet_r <= i_active_reset;
      mismatch_seen_r <= 1'b0;
      epochs_r <= '0;
    end else if (i_start) begin
      sum_r <= floor_total_r;
      start_quiet_r <= 1'b1;
      mismatch_seen_r <= 1'b0;
      epochs_r <= '0;
    end else if (run) begin
      sum_r <= sum_next;
      start_quiet_r <= start_quiet && ((in_start & ~reclaim_pick) != '0);
      mismatch_seen_r <= mismatch_seen || (op_report && report_mismatch);
      epochs_r <= epochs + SHARE_EPOCHS_W'(fill_done);
    end
  end

  // Keep the held P as each edge leaves it, and whether the coordinator acted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_kept_r  <= i_active_reset ? floor_total_reset : '0;
      held_check_r <= 1'b0;
    end else if (i_start) begin
      held_kept_r  <= i_cfg.platform;
      held_check_r <= 1'b1;
    end else begin
      held_kept_r  <= held;
      held_check_r <= i_active;
    end
  end

  // Time the start quiet time from the start edge
  always_comb begin
    if (!run) begin
      start_timer_next = timer_t'(1);
    end else if (start_quiet && !start_expired) begin
      start_timer_next = start_timer_r + 1'b1;
    end else begin
      start_timer_next = start_timer_r;
    end
  end

  always_ff @(posedge i_clk) begin
    start_timer_r <= start_timer_next;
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
        if (op_decrease || op_probe) begin
          issue_first_r <= issue_first_r & ~first_turn;
        end else if (first_defer) begin
          issue_first_r  <= issue_first_r & ~first_turn;
          issue_second_r <= issue_second_r | first_turn;
        end else if (!first_issue) begin
          issue_first_r <= issue_first_r & ~first_turn;
        end
      end else if (issue_second_r != '0) begin
        if (!second_issue || ((raise_pick & second_turn) != '0)) begin
          issue_second_r <= issue_second_r & ~second_turn;
        end
      end
    end
  end

  // Drop the waiting grants of sockets that leave contact, one a cycle
  assign drop_mask = drop_pending_r | leave;
  assign drop_hot = first_hot(drop_mask);

  always_ff @(posedge i_clk) begin
    if (!run) begin
      drop_pending_r <= '0;
      o_slot_drop <= 1'b0;
      o_slot_drop_socket <= '0;
    end else begin
      drop_pending_r <= drop_mask & ~drop_hot;
      o_slot_drop <= (drop_mask != '0);
      o_slot_drop_socket <= hot_socket(drop_hot);
    end
  end

  // Register the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grant_valid <= 1'b0;
      o_grant <= '0;
    end else begin
      o_grant_valid <= run && ((issue_pick & ~leave) != '0);
      if (run && issue) begin
        o_grant.socket <= hot_socket(chosen);
        o_grant.value <= grant_chosen;
        o_grant.floor_value <= floor_r;
        o_grant.timeout <= i_cfg.timeout;
        o_grant.seq <= seq_chosen;
      end
    end
  end

  // Raise each event in the cycle whose edge makes it, beside the table change
  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_event
    assign o_left[socket] = run && leave[socket];
    assign o_reclaimed[socket] = reclaim_pick[socket];
    assign o_mismatch[socket] = report_pick[socket] && report_mismatch &&
        !(entry[socket].report_seen && entry[socket].mismatch);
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
  timer_t             retry_limit_r;
  timer_t             loss_limit_r;
  timer_t             quiet_limit_r;

  // Keep the limits that the early compares were made against
  always_ff @(posedge i_clk) begin
    retry_limit_r <= retry_limit_next;
    loss_limit_r  <= loss_limit_next;
    quiet_limit_r <= quiet_limit_next;
  end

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

  // A raise only from headroom
  a_issue_headroom :
  assert property (@(posedge i_clk) !run || !issue || (sum_next <= sum) ||
      (sum_next <= i_cfg.platform));

  // One socket at most, and exactly one for every operation
  a_chosen_one :
  assert property (@(posedge i_clk) !i_rst_n || ((chosen & (chosen - 1'b1)) == '0));

  a_chosen_op :
  assert property (@(posedge i_clk) !i_rst_n ||
      ((chosen != '0) == (op_report || op_reclaim || issue)));

  // The start quiet time's flag equal to its compare
  a_start_time :
  assert property (@(posedge i_clk) !i_rst_n ||
      (start_expired_r == (start_timer_r >= timer_t'(START_QUIET_CYCLES))));

  // Targets within 1,000 cycles of the epoch strobe. The proof leaves this
  // out, because the bound rests on the fill's step count, which the
  // induction does not carry.
`ifndef FORMAL
  a_fill_time :
  assert property (@(posedge i_clk) !i_rst_n || (fill_cycles_r < 10'd999));
`endif

  // The report's socket as a mask
  a_report_hot :
  assert property (@(posedge i_clk) !i_rst_n || !report_valid ||
      (report_hot == (socket_mask_t'(1) << report.socket)));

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

    // Every grant within its socket's C
    a_grant_committed :
    assert property (@(posedge i_clk) !run || !issue || !chosen[socket] ||
        (grant_value[socket] <= committed_next[socket]));

    // A report of a socket out of contact, an answer too, leaves C as it is
    a_out_report :
    assert property (@(posedge i_clk) !run || !report_pick[socket] ||
        (entry[socket].state != SOCKET_OUT) || (committed_next[socket] == entry[socket].committed));

    // Timer flags equal to the compares they stand for
    a_retry_time :
    assert property (@(posedge i_clk) !i_rst_n ||
        (retry_expired_r[socket] == (sent_timer_r[socket] >= retry_limit_r)));

    a_quiet_time :
    assert property (@(posedge i_clk) !i_rst_n ||
        (quiet_expired_r[socket] == (sent_timer_r[socket] >= quiet_limit_r)));

    a_loss_time :
    assert property (@(posedge i_clk) !i_rst_n ||
        (loss_expired_r[socket] == (loss_timer_r[socket] >= loss_limit_r)));
  end
`endif
  `undef WK_SHARE_COORD_CHECKS

endmodule
