// Socket water fill

module wk_share_fill
  import wk_pkg::*;
  import wk_share_pkg::*;
#(
    parameter int NUM_SOCKETS = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_stop,
    input  logic                        i_start,
    input  platform_t                   i_platform,
    input  share_t                      i_floor,
    input  logic      [NUM_SOCKETS-1:0] i_contact,
    input  share_t    [NUM_SOCKETS-1:0] i_committed,
    input  share_t    [NUM_SOCKETS-1:0] i_demand,
    input  weight_t   [NUM_SOCKETS-1:0] i_weight,
    output logic                        o_busy,
    output logic                        o_done,
    output share_t    [NUM_SOCKETS-1:0] o_target
);

  // Search and tree sizes. A leaf saturates just above any limit, which keeps
  // every comparison exact with a narrow tree.
  localparam int GRID_W = FILL_LAMBDA_W;
  localparam int ACC_W = GRID_W + WEIGHT_W;
  localparam int TERM_W = ACC_W - FILL_FRAC_W;
  localparam int LEAF_W = PLATFORM_W + 1;
  localparam int TREE_LEVELS = $clog2(NUM_SOCKETS);
  localparam int TAP_NODES = 1 << TREE_LEVELS;
  localparam int SUM_W = LEAF_W + TREE_LEVELS;
  localparam int LEVELS_PER_STAGE = 2;
  localparam int ROOT_LATENCY = (TREE_LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int SUM_WAIT = ROOT_LATENCY + 1;
  localparam int STEP_LAST = ROOT_LATENCY + 3;
  localparam int PHASE_W = $clog2(STEP_LAST + 2);
  localparam int BIT_W = $clog2(GRID_W);
  localparam int PART_W = PLATFORM_W + 2;
  localparam logic [LEAF_W-1:0] LEAF_CEILING = LEAF_W'(1) << PLATFORM_W;
  localparam share_t SHARE_MAX = '1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_BASE_SUM,
    ST_WANT_SUM,
    ST_SEARCH,
    ST_PART,
    ST_FINISH
  } state_e;

  state_e                                  state_r;
  logic      [    PHASE_W-1:0]             phase_r;
  logic      [      BIT_W-1:0]             bit_r;

  // Copy of the table and the pass state
  platform_t                               platform_r;
  share_t                                  floor_r;
  logic      [NUM_SOCKETS-1:0]             contact_r;
  platform_t                               excess_r;
  logic                                    fill_r;
  logic      [      SUM_W-1:0]             limit_r;
  logic                                    fits_r;

  // Lanes
  share_t    [NUM_SOCKETS-1:0]             base_r;
  share_t    [NUM_SOCKETS-1:0]             want_r;
  weight_t   [NUM_SOCKETS-1:0]             weight_r;
  logic      [NUM_SOCKETS-1:0][ ACC_W-1:0] acc_r;
  logic      [NUM_SOCKETS-1:0][ ACC_W-1:0] step_r;
  logic      [NUM_SOCKETS-1:0][ ACC_W-1:0] trial_r;
  logic      [NUM_SOCKETS-1:0][LEAF_W-1:0] leaf_r;
  logic      [NUM_SOCKETS-1:0][PART_W-1:0] part_r;

  logic      [      SUM_W-1:0]             tree_sum;
  logic      [  TAP_NODES-1:0][ SUM_W-1:0] tree_tap;
  logic                                    sum_ready;
  logic                                    update;
  logic                                    capture;

  assign capture   = i_start && !i_stop;
  assign sum_ready = (phase_r == PHASE_W'(SUM_WAIT));
  assign update    = (state_r == ST_SEARCH) && (phase_r == PHASE_W'(STEP_LAST));

  // Take the copy and the settings of the epoch
  always_ff @(posedge i_clk) begin
    if (capture) begin
      platform_r <= i_platform;
      floor_r    <= i_floor;
      contact_r  <= i_contact;
    end
  end

  // Build one lane per socket
  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_lane
    logic [ SHARE_W:0] spare;
    logic [TERM_W-1:0] term;
    logic [TERM_W-1:0] share_part;
    logic [LEAF_W-1:0] term_leaf;

    assign spare = {1'b0, i_demand[socket]} - {1'b0, i_floor};

    always_ff @(posedge i_clk) begin
      if (capture) begin
        base_r[socket]   <= i_contact[socket] ? i_floor : i_committed[socket];
        want_r[socket]   <= (i_contact[socket] && !spare[SHARE_W]) ? spare[SHARE_W-1:0] : '0;
        weight_r[socket] <= i_contact[socket] ? i_weight[socket] : '0;
      end
    end

    // Accumulate mu x W or lambda x W one grid bit at a time
    always_ff @(posedge i_clk) begin
      if ((state_r == ST_WANT_SUM) && sum_ready) begin
        acc_r[socket]  <= '0;
        step_r[socket] <= ACC_W'(weight_r[socket]) << (GRID_W - 1);
      end else if (update) begin
        if (fits_r) begin
          acc_r[socket] <= trial_r[socket];
        end
        step_r[socket] <= step_r[socket] >> 1;
      end
    end

    always_ff @(posedge i_clk) begin
      trial_r[socket] <= acc_r[socket] + step_r[socket];
    end

    // Cap the term at the want in the first search, and saturate the leaf
    assign term = trial_r[socket][ACC_W-1:FILL_FRAC_W];

    always_comb begin
      if (!fill_r && (term > TERM_W'(want_r[socket]))) begin
        term_leaf = LEAF_W'(want_r[socket]);
      end else if (term > TERM_W'(LEAF_CEILING)) begin
        term_leaf = LEAF_CEILING;
      end else begin
        term_leaf = LEAF_W'(term);
      end
    end

    always_ff @(posedge i_clk) begin
      if (state_r == ST_BASE_SUM) begin
        leaf_r[socket] <= LEAF_W'(base_r[socket]);
      end else if (state_r == ST_WANT_SUM) begin
        leaf_r[socket] <= LEAF_W'(want_r[socket]);
      end else begin
        leaf_r[socket] <= term_leaf;
      end
    end

    // Form the part from the accepted grid value
    assign share_part = acc_r[socket][ACC_W-1:FILL_FRAC_W];

    always_ff @(posedge i_clk) begin
      if (state_r == ST_PART) begin
        if (fill_r) begin
          part_r[socket] <= PART_W'(want_r[socket]) + PART_W'(share_part);
        end else if (share_part > TERM_W'(want_r[socket])) begin
          part_r[socket] <= PART_W'(want_r[socket]);
        end else begin
          part_r[socket] <= PART_W'(share_part);
        end
      end
    end
  end

  // Sum the lanes in the allocator's tree
  wk_alloc_tree #(
      .NUM_LEAVES      (NUM_SOCKETS),
      .LEAF_W          (LEAF_W),
      .LEVELS_PER_STAGE(LEVELS_PER_STAGE),
      .TAP_LEVEL       (0)
  ) u_tree (
      .i_clk (i_clk),
      .i_leaf(leaf_r),
      .o_sum (tree_sum),
      .o_tap (tree_tap)
  );

  always_ff @(posedge i_clk) begin
    fits_r <= (tree_sum <= limit_r);
  end

  // Find the excess, then choose the search from the sum of the wants
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_BASE_SUM) && sum_ready) begin
      if (SUM_W'(platform_r) > tree_sum) begin
        excess_r <= platform_r - tree_sum[PLATFORM_W-1:0];
      end else begin
        excess_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_WANT_SUM) && sum_ready) begin
      if (tree_sum <= SUM_W'(excess_r)) begin
        fill_r  <= 1'b1;
        limit_r <= SUM_W'(excess_r) - tree_sum;
      end else begin
        fill_r  <= 1'b0;
        limit_r <= SUM_W'(excess_r);
      end
    end
  end

  // Sequence the fill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      state_r <= ST_IDLE;
      phase_r <= '0;
      bit_r   <= '0;
    end else if (capture) begin
      state_r <= ST_BASE_SUM;
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
      unique case (state_r)
        ST_IDLE: begin
          phase_r <= '0;
        end
        ST_BASE_SUM: begin
          if (sum_ready) begin
            state_r <= ST_WANT_SUM;
            phase_r <= '0;
          end
        end
        ST_WANT_SUM: begin
          if (sum_ready) begin
            state_r <= ST_SEARCH;
            phase_r <= '0;
            bit_r   <= BIT_W'(GRID_W - 1);
          end
        end
        ST_SEARCH: begin
          if (update) begin
            phase_r <= '0;
            bit_r   <= bit_r - 1'b1;
            if (bit_r == '0) begin
              state_r <= ST_PART;
            end
          end
        end
        ST_PART: begin
          state_r <= ST_FINISH;
        end
        ST_FINISH: begin
          state_r <= ST_IDLE;
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // Register the targets, F for a socket out of contact
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done   <= 1'b0;
      o_target <= '0;
    end else begin
      o_done <= 1'b0;
      if ((state_r == ST_FINISH) && !i_stop && !capture) begin
        o_done <= 1'b1;
        for (int socket = 0; socket < NUM_SOCKETS; socket++) begin
          if (!contact_r[socket]) begin
            o_target[socket] <= floor_r;
          end else if (((PART_W + 1)'(floor_r) + (PART_W + 1)'(part_r[socket])) > (PART_W + 1)'(SHARE_MAX)) begin
            o_target[socket] <= SHARE_MAX;
          end else begin
            o_target[socket] <= floor_r + part_r[socket][SHARE_W-1:0];
          end
        end
      end
    end
  end

  assign o_busy = (state_r != ST_IDLE);

  // Assertions in one-expression form, so that a proof can read them too
`ifndef SYNTHESIS
  `define WK_SHARE_FILL_CHECKS
`elsif FORMAL
  `define WK_SHARE_FILL_CHECKS
`endif

`ifdef WK_SHARE_FILL_CHECKS
  logic done_prev_r;
  logic after_excess;
  logic after_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_prev_r <= 1'b0;
    end else begin
      done_prev_r <= o_done;
    end
  end

  // Search limits, from the excess to the targets
  assign after_excess = (state_r == ST_WANT_SUM) || after_limit;
  assign after_limit  = (state_r == ST_SEARCH) || (state_r == ST_PART) || (state_r == ST_FINISH);

  a_fill_limit :
  assert property (@(posedge i_clk) !i_rst_n || !after_limit || (limit_r <= SUM_W'(excess_r)));

  a_excess_platform :
  assert property (@(posedge i_clk) !i_rst_n || !after_excess || (excess_r <= platform_r));

  // Done pulse
  a_done_pulse :
  assert property (@(posedge i_clk) !i_rst_n || !done_prev_r || !o_done);

  // Targets at least F
  for (genvar socket = 0; socket < NUM_SOCKETS; socket++) begin : g_check
    a_target_floor :
    assert property (@(posedge i_clk) !i_rst_n || !o_done || (o_target[socket] >= floor_r));
  end
`endif
  `undef WK_SHARE_FILL_CHECKS

endmodule
