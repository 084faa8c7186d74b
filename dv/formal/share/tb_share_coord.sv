// Sharing coordinator checks in simulation

module tb_share_coord;
  import wk_pkg::*;
  import wk_share_pkg::*;

  localparam int SOCKETS = 2;
  localparam share_t FLOOR_RESET = share_t'(1000);
  localparam int CYCLES = 3000000;
  localparam int PASS_CYCLES = 180;
  localparam int FRAME_CYCLES = 7;
  localparam longint GRID_TOP = (longint'(1) << FILL_LAMBDA_W) - 1;
  localparam int SHARE_TOP = (1 << SHARE_W) - 1;

  logic          clk = 1'b0;
  logic          rst_n;
  logic          active;
  logic          enable_q = 1'b0;
  logic          start;
  share_cfg_t    cfg;
  share_cfg_t    cfg_drawn;
  share_cfg_t    cfg_reset;
  logic          period_strobe;
  logic          port_valid;
  share_report_t port_report;
  logic          loop_valid;
  share_report_t loop_report;
  logic          sent;
  socket_t       sent_socket;

  // Member state
  int            share_value    [SOCKETS];
  int            applied_seq    [SOCKETS];
  bit            applied        [SOCKETS];
  int            grant_floor    [SOCKETS];
  int            contact_timer  [SOCKETS];
  int            force_budget   [SOCKETS];
  int            pass_budget    [SOCKETS];
  bit            pass_run       [SOCKETS];
  int            answer_owed    [SOCKETS];
  bit            report_wanted  [SOCKETS];
  int            report_delay   [SOCKETS];
  int            member_strobes [SOCKETS];
  int            demand         [SOCKETS];
  int            weight         [SOCKETS];
  int            local_budget;

  // Link state
  bit            slot_full;
  share_grant_t  slot_grant;
  int            frame_left;
  share_grant_t  frame_grant;
  share_grant_t  grant_queue    [      $];
  longint        grant_due      [      $];
  share_report_t report_queue   [      $];
  longint        report_due     [      $];
  socket_t       sent_queue     [      $];
  bit            loop_pending;
  bit            port_next;
  bit            trace;
  share_report_t loop_next;
  int            latency;
  int            loss_percent;
  bit            cut_down;
  bit            cut_up;

  // Run counters
  longint        cycle;
  int            period_count;
  int            grants;
  int            raises;
  int            answers;
  int            reclaims;
  int            lefts;
  int            fills;
  int            fill_errors;
  int            hold_errors;
  int            contact_cycles;

  // Reference fill inputs, taken at the epoch edge
  bit            copy_contact   [SOCKETS];
  int            copy_committed [SOCKETS];
  int            copy_demand    [SOCKETS];
  int            copy_weight    [SOCKETS];
  longint        copy_platform;
  int            copy_floor;

  fv_share_coord #(
      .FV_SOCKETS    (SOCKETS),
      .FV_FLOOR_RESET(FLOOR_RESET)
  ) u_fv (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_active           (enable_q),
      .i_start            (start),
      .i_cfg              (cfg),
      .i_period_strobe    (period_strobe),
      .i_port_report_valid(port_valid),
      .i_port_report      (port_report),
      .i_loop_report_valid(loop_valid),
      .i_loop_report      (loop_report),
      .i_grant_sent       (sent),
      .i_grant_sent_socket(sent_socket)
  );

  always #1 clk = ~clk;

  // Hold of a member, its share and both pass budgets
  function automatic int member_hold(input int socket);
    int hold;
    hold = share_value[socket];
    if (force_budget[socket] > hold) hold = force_budget[socket];
    if (pass_run[socket] && (pass_budget[socket] > hold)) hold = pass_budget[socket];
    return hold;
  endfunction

  function automatic share_report_t make_report(input int socket);
    share_report_t report;
    report.socket = SOCKET_W'(socket);
    report.hold = share_t'(member_hold(socket));
    report.demand = share_t'((demand[socket] < local_budget) ? demand[socket] : local_budget);
    report.floor_value = cfg.floor_value;
    report.weight = weight_t'(weight[socket]);
    report.ack = applied[socket];
    report.seq = seq_t'(applied_seq[socket]);
    return report;
  endfunction

  // Restart a member as its start edge does
  task automatic member_start(input int socket);
    share_value[socket] = int'(cfg.floor_value);
    applied[socket] = 1'b0;
    applied_seq[socket] = 0;
    grant_floor[socket] = int'(cfg.floor_value);
    contact_timer[socket] = 0;
    answer_owed[socket] = 0;
    report_wanted[socket] = 1'b0;
    member_strobes[socket] = 0;
  endtask

  // Apply a grant as the member rules say
  task automatic member_grant(input share_grant_t grant);
    int socket;
    socket = int'(grant.socket);
    if (!applied[socket] || (applied_seq[socket] != int'(grant.seq))) begin
      share_value[socket] = int'(grant.value);
      applied_seq[socket] = int'(grant.seq);
      applied[socket] = 1'b1;
      grant_floor[socket] = int'(grant.floor_value);
    end
    contact_timer[socket] = int'(grant.timeout) * PERIOD_CYCLES;
    answer_owed[socket]   = 1;
  endtask

  // Largest grid value whose terms fit the limit, by bisection
  function automatic longint grid_search(input longint limit, input bit capped);
    longint low;
    longint high;
    longint middle;
    longint total;
    low  = 0;
    high = GRID_TOP;
    while (low < high) begin
      middle = (low + high + 1) / 2;
      total  = 0;
      for (int socket = 0; socket < SOCKETS; socket++) begin
        longint term;
        if (!copy_contact[socket]) continue;
        term = (middle * copy_weight[socket]) / 256;
        if (capped) begin
          longint want;
          want = (copy_demand[socket] > copy_floor) ? copy_demand[socket] - copy_floor : 0;
          if (term > want) term = want;
        end
        total += term;
      end
      if (total <= limit) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  // Compare the registered targets with the reference fill
  task automatic check_fill();
    longint excess;
    longint wants;
    longint grid;
    bit     fill;
    excess = copy_platform;
    wants  = 0;
    for (int socket = 0; socket < SOCKETS; socket++) begin
      excess -= copy_contact[socket] ? copy_floor : copy_committed[socket];
      if (copy_contact[socket] && (copy_demand[socket] > copy_floor)) begin
        wants += copy_demand[socket] - copy_floor;
      end
    end
    if (excess < 0) excess = 0;
    fill = (wants <= excess);
    grid = grid_search(fill ? excess - wants : excess, !fill);
    for (int socket = 0; socket < SOCKETS; socket++) begin
      longint want;
      longint part;
      longint expect_target;
      want = (copy_demand[socket] > copy_floor) ? copy_demand[socket] - copy_floor : 0;
      part = (grid * copy_weight[socket]) / 256;
      if (fill) part = want + part;
      else if (part > want) part = want;
      expect_target = copy_contact[socket] ? copy_floor + part : copy_floor;
      if (expect_target > SHARE_TOP) expect_target = SHARE_TOP;
      if (longint'(u_fv.u_coord.fill_target[socket]) != expect_target) begin
        fill_errors++;
        $error("tb_share_coord: socket %0d target %0d, reference %0d", socket,
               u_fv.u_coord.fill_target[socket], expect_target);
      end
    end
  endtask

  // Draw the settings of a run. The epoch and the retry time are kept above a
  // round trip (two latencies, a period and the pass), as the specification asks.
  task automatic draw_settings();
    int floor_value;
    floor_value = $urandom_range(50, 3000);
    cfg_drawn.floor_value = share_t'(floor_value);
    cfg_drawn.platform = platform_t'(SOCKETS * floor_value + $urandom_range(0, 4 * floor_value));
    cfg_drawn.weight = weight_t'(1);
    cfg_drawn.epoch = share_periods_t'($urandom_range(2, 6));
    cfg_drawn.timeout = share_timeout_t'($urandom_range(1, 4));
    cfg_drawn.retry = share_periods_t'($urandom_range(2, 4));
    cfg_drawn.loss = share_periods_t'($urandom_range(3, 8));
    local_budget = $urandom_range(floor_value, 6 * floor_value);
    latency = $urandom_range(10, 1500);
    loss_percent = $urandom_range(0, 10);
  endtask

  // Step the link, the members and the checks at every edge
  // Register the enable as the register block does, and mark the edge that sets it
  always @(posedge clk) enable_q <= active;

  assign start = rst_n && active && !enable_q;

  always @(posedge clk) begin
    if (rst_n) begin
      // Members see the grants of this edge
      if (u_fv.grant_valid) begin
        grants++;
        if (u_fv.grant.value > u_fv.table_entry[u_fv.grant.socket[0]].committed) begin
          $error("tb_share_coord: grant above C");
        end
        if (u_fv.grant.socket == '0) begin
          member_grant(u_fv.grant);
          sent_queue.push_back('0);
        end else begin
          slot_full  = 1'b1;
          slot_grant = u_fv.grant;
        end
      end
      if (u_fv.slot_drop && (u_fv.slot_drop_socket == 4'd1)) slot_full = 1'b0;

      // Send the waiting grant frame with back-pressure
      if (frame_left > 0) begin
        frame_left--;
        if (frame_left == 0) begin
          sent_queue.push_back(frame_grant.socket);
          if (!cut_down && ($urandom_range(99) >= loss_percent)) begin
            grant_queue.push_back(frame_grant);
            grant_due.push_back(cycle + latency);
          end
        end
      end else if (slot_full) begin
        frame_grant = slot_grant;
        slot_full   = 1'b0;
        frame_left  = FRAME_CYCLES + (($urandom_range(19) == 0) ? $urandom_range(0, 5000) : 0);
      end
      while ((grant_queue.size() > 0) && (grant_due[0] <= cycle)) begin
        member_grant(grant_queue.pop_front());
        void'(grant_due.pop_front());
      end

      // Run the passes and the contact timers
      for (int socket = 0; socket < SOCKETS; socket++) begin
        if (period_strobe) begin
          pass_run[socket] = 1'b1;
          pass_budget[socket] = (share_value[socket] < local_budget) ? share_value[socket] :
              local_budget;
          if (answer_owed[socket] == 1) answer_owed[socket] = 2;
          member_strobes[socket]++;
          if (member_strobes[socket] % int'(cfg.epoch) == 0) report_wanted[socket] = 1'b1;
        end else if (pass_run[socket] && (period_count == PASS_CYCLES)) begin
          pass_run[socket] = 1'b0;
          force_budget[socket] = pass_budget[socket];
          if (answer_owed[socket] == 2) begin
            answer_owed[socket]   = 0;
            report_wanted[socket] = 1'b1;
          end
        end
        if (contact_timer[socket] > 0) begin
          contact_timer[socket]--;
          if (contact_timer[socket] == 0) begin
            share_value[socket] = (grant_floor[socket] < int'(cfg.floor_value)) ?
                grant_floor[socket] : int'(cfg.floor_value);
            applied[socket] = 1'b0;
          end
        end
        if ($urandom_range(19999) == 0)
          demand[socket] = $urandom_range(0, 5 * int'(cfg.floor_value));
        if ($urandom_range(999999) == 0) member_start(socket);
      end

      // Send the reports, socket 1 over the lossy port and socket 0 on the loopback
      if (report_wanted[1]) begin
        if (report_delay[1] == 0) report_delay[1] = $urandom_range(1, 30);
        report_delay[1]--;
        if (report_delay[1] == 0) begin
          report_wanted[1] = 1'b0;
          if (!cut_up && ($urandom_range(99) >= loss_percent)) begin
            report_queue.push_back(make_report(1));
            report_due.push_back(cycle + FRAME_CYCLES + latency);
          end
        end
      end
      port_valid <= 1'b0;
      port_next = 1'b0;
      if ((report_queue.size() > 0) && (report_due[0] <= cycle)) begin
        port_next = 1'b1;
        port_valid  <= 1'b1;
        port_report <= report_queue.pop_front();
        void'(report_due.pop_front());
      end
      if (report_wanted[0] && !loop_pending) begin
        report_wanted[0] = 1'b0;
        loop_pending = 1'b1;
      end
      loop_valid <= 1'b0;
      if (loop_pending && !port_next) begin
        loop_pending = 1'b0;
        loop_valid  <= 1'b1;
        loop_report <= make_report(0);
      end

      // One sent notice an edge
      sent <= 1'b0;
      if (sent_queue.size() > 0) begin
        sent <= 1'b1;
        sent_socket <= sent_queue.pop_front();
      end

      // Every member within its socket's C outside START
      for (int socket = 0; socket < SOCKETS; socket++) begin
        if (u_fv.u_coord.run && (u_fv.table_entry[socket].state != SOCKET_START) && (member_hold(
                socket
            ) > int'(u_fv.table_entry[socket].committed))) begin
          hold_errors++;
          if (hold_errors < 10) begin
            $error("tb_share_coord: socket %0d holds %0d above C %0d at cycle %0d", socket,
                   member_hold(socket), u_fv.table_entry[socket].committed, cycle);
          end
        end
        if (u_fv.table_entry[socket].state == SOCKET_CONTACT) contact_cycles++;
      end

      if (trace && u_fv.grant_valid && (u_fv.grant.socket == 4'd1)) begin
        $display("  %0d grant seq %0d value %0d", cycle, u_fv.grant.seq, u_fv.grant.value);
      end
      if (trace && port_valid) begin
        $display("  %0d report ack %0d seq %0d hold %0d", cycle, port_report.ack, port_report.seq,
                 port_report.hold);
      end
      if (trace && sent && (sent_socket == 4'd1)) $display("  %0d sent", cycle);
      if (trace && u_fv.left[1]) $display("  %0d left", cycle);
      if (trace && u_fv.reclaimed[1]) $display("  %0d reclaimed", cycle);

      // Count what the run reached
      for (int socket = 0; socket < SOCKETS; socket++) begin
        if (u_fv.u_coord.run && u_fv.u_coord.op_raise && u_fv.u_coord.chosen[socket] &&
            (u_fv.u_coord.committed_next[socket] > u_fv.table_entry[socket].committed)) begin
          raises++;
        end
        if (u_fv.u_coord.run && u_fv.u_coord.report_pick[socket] &&
            u_fv.u_coord.report_answer[socket]) begin
          answers++;
        end
      end
      reclaims += $countones(u_fv.reclaimed);
      lefts += $countones(u_fv.left);

      // Check each fill against the reference
      if (u_fv.u_coord.epoch) begin
        for (int socket = 0; socket < SOCKETS; socket++) begin
          copy_contact[socket] = u_fv.u_coord.in_contact[socket];
          copy_committed[socket] = int'(u_fv.table_entry[socket].committed);
          copy_demand[socket] = int'(u_fv.table_entry[socket].report_demand);
          copy_weight[socket] = int'(u_fv.table_entry[socket].report_weight);
        end
        copy_platform = longint'(cfg.platform);
        copy_floor = int'(cfg.floor_value);
      end
      if (u_fv.u_coord.fill_done) begin
        fills++;
        check_fill();
        if (trace) begin
          $display("tb_share_coord: epoch at %0d, P %0d, sum %0d", cycle, cfg.platform,
                   u_fv.status.sum);
          for (int socket = 0; socket < SOCKETS; socket++) begin
            $display("  socket %0d state %0d C %0d target %0d D %0d W %0d hold %0d unanswered %0d",
                     socket, u_fv.table_entry[socket].state, u_fv.table_entry[socket].committed,
                     u_fv.u_coord.fill_target[socket], copy_demand[socket], copy_weight[socket],
                     member_hold(socket), u_fv.table_entry[socket].unanswered);
          end
        end
      end
    end
  end

  initial begin
    if ($test$plusargs("dump")) $dumpvars;
    trace = $test$plusargs("trace");
    draw_settings();
    cfg_reset = '0;
    cfg_reset.platform = platform_t'(SOCKETS * int'(FLOOR_RESET));
    cfg_reset.floor_value = FLOOR_RESET;
    cfg_reset.weight = SHARE_WEIGHT_RESET;
    cfg_reset.epoch = SHARE_EPOCH_RESET;
    cfg_reset.timeout = SHARE_TIMEOUT_RESET;
    cfg_reset.retry = SHARE_RETRY_RESET;
    cfg_reset.loss = SHARE_LOSS_RESET;
    cfg = cfg_drawn;
    cycle = 0;
    period_count = 0;
    grants = 0;
    raises = 0;
    answers = 0;
    reclaims = 0;
    lefts = 0;
    fills = 0;
    fill_errors = 0;
    hold_errors = 0;
    contact_cycles = 0;
    slot_full = 1'b0;
    frame_left = 0;
    loop_pending = 1'b0;
    cut_down = 1'b0;
    cut_up = 1'b0;
    rst_n = 1'b0;
    active = 1'b0;
    period_strobe = 1'b0;
    port_valid = 1'b0;
    port_report = '0;
    loop_valid = 1'b0;
    loop_report = '0;
    sent = 1'b0;
    sent_socket = '0;
    for (int socket = 0; socket < SOCKETS; socket++) begin
      member_start(socket);
      force_budget[socket] = 0;
      pass_budget[socket] = 0;
      pass_run[socket] = 1'b0;
      report_delay[socket] = 0;
      demand[socket] = $urandom_range(0, 5 * int'(cfg.floor_value));
      weight[socket] = $urandom_range(0, 8);
    end
    $display(
        "tb_share_coord: F %0d, P %0d, epoch %0d, T %0d, retry %0d, loss %0d, latency %0d, loss %0d%%",
        cfg.floor_value, cfg.platform, cfg.epoch, cfg.timeout, cfg.retry, cfg.loss, latency,
        loss_percent);
    // Reset with the settings at their reset values, then write the drawn
    // settings while the coordinator is stopped and start it
    cfg = cfg_reset;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    cfg <= cfg_drawn;
    repeat (3) @(posedge clk);
    active <= 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      cycle++;
      period_count = (period_count == PERIOD_CYCLES - 1) ? 0 : period_count + 1;
      period_strobe <= (period_count == 0);

      // Disturb the run: cuts, weights, a coordinator disable and a reset
      if ($urandom_range(cut_down ? 99999 : 999999) == 0) cut_down = ~cut_down;
      if ($urandom_range(cut_up ? 99999 : 999999) == 0) cut_up = ~cut_up;
      if ($urandom_range(299999) == 0) weight[$urandom_range(1)] = $urandom_range(0, 8);
      if (step == CYCLES / 3) active <= 1'b0;
      if (step == CYCLES / 3 + 50) begin
        cfg_drawn.platform = platform_t'(SOCKETS * int'(cfg.floor_value) +
                                         $urandom_range(0, 4 * int'(cfg.floor_value)));
        cfg <= cfg_drawn;
      end
      if (step == CYCLES / 3 + 100) active <= 1'b1;

      // A reset takes the settings to their reset values at its first edge,
      // and the drawn ones are written again before the coordinator restarts
      if (step == 2 * CYCLES / 3) rst_n <= 1'b0;
      if (step == 2 * CYCLES / 3 + 1) begin
        cfg <= cfg_reset;
        active <= 1'b0;
      end
      if (step == 2 * CYCLES / 3 + 3) rst_n <= 1'b1;
      if (step == 2 * CYCLES / 3 + 6) cfg <= cfg_drawn;
      if (step == 2 * CYCLES / 3 + 9) active <= 1'b1;
      if (step % 500000 == 0) begin
        $display("tb_share_coord: cycle %0d, %0d grants, %0d raises, %0d answers, %0d fills", step,
                 grants, raises, answers, fills);
      end
      @(posedge clk);
    end

    if (grants < 100) $error("tb_share_coord: only %0d grants", grants);
    if (raises < 10) $error("tb_share_coord: only %0d raises", raises);
    if (answers < 50) $error("tb_share_coord: only %0d answers", answers);
    if (reclaims < 4) $error("tb_share_coord: only %0d reclaims", reclaims);
    if (fills < 20) $error("tb_share_coord: only %0d fills", fills);
    if (contact_cycles < CYCLES / 4)
      $error("tb_share_coord: in contact %0d cycles", contact_cycles);
    if (fill_errors > 0)
      $error("tb_share_coord: %0d targets differ from the reference", fill_errors);
    if (hold_errors > 0) $error("tb_share_coord: %0d edges with a hold above C", hold_errors);
    $display("tb_share_coord: %0d cycles, %0d grants, %0d raises, %0d answers, %0d fills", CYCLES,
             grants, raises, answers, fills);
    $display("tb_share_coord: %0d left contact, %0d reclaimed, %0d socket-cycles in contact",
             lefts, reclaims, contact_cycles);
    $finish;
  end

endmodule
