// Power allocation

module wk_alloc
  import wk_pkg::*;
#(
    parameter int NUM_CORES = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_sample,
    input  logic                           i_start,
    input  budget_t                        i_budget,
    input  power_t                         i_quantum,
    input  power_t    [     NUM_CORES-1:0] i_core_min,
    input  weight_t   [     NUM_CORES-1:0] i_core_weight,
    input  vf_entry_t [    NUM_LEVELS-1:0] i_vf,
    input  level_t    [     NUM_CORES-1:0] i_core_req_level,
    input  logic      [     NUM_CORES-1:0] i_core_boost_req,
    output power_t    [     NUM_CORES-1:0] o_core_grant,
    output logic      [     NUM_CORES-1:0] o_core_boost_ack,
    output level_t    [   NUM_DOMAINS-1:0] o_domain_target,
    output level_t    [   NUM_DOMAINS-1:0] o_domain_req,
    output logic                           o_done,
    output logic                           o_busy,
    output budget_t                        o_grant_sum,
    output budget_t                        o_budget,
    output budget_t                        o_pass_budget,
    output budget_t                        o_demand_sum,
    output logic                           o_scaled,
    output logic      [ALLOC_CYCLES_W-1:0] o_cycles
);

  // Search and tree sizes
  localparam int ACC_W = 32;
  localparam int TREE_LEVELS = $clog2(NUM_CORES);
  localparam int SUM_W = ACC_W + TREE_LEVELS;
  localparam int LEVELS_PER_STAGE = 2;
  localparam int ROOT_LATENCY = (TREE_LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int DOMAIN_SIZE = (NUM_CORES >= NUM_DOMAINS) ? NUM_CORES / NUM_DOMAINS : 1;
  localparam int TAP_LEVEL = $clog2(DOMAIN_SIZE);
  localparam int TAP_NODES = (1 << TREE_LEVELS) >> TAP_LEVEL;
  localparam int DOMAIN_SUM_W = POWER_W + 1 + TAP_LEVEL;

  // A tree result is read this many cycles after its leaves are selected
  localparam int SUM_WAIT = ROOT_LATENCY + 1;
  localparam int STEP_LAST = ROOT_LATENCY + 3;
  localparam int WAIT_W = $clog2(NUM_CORES + SUM_WAIT + 1);
  localparam int PHASE_W = $clog2(STEP_LAST + 1);
  localparam int LAMBDA_W = LAMBDA_INT_W + LAMBDA_FRAC_W;
  localparam int BIT_W = $clog2(LAMBDA_W);
  localparam int FILL_SHIFT = LAMBDA_FRAC_W;
  localparam int SCALE_SHIFT = SCALE_FRAC_W;
  localparam int DEMAND_INDEX_W = $clog2(NUM_DOMAINS + 1);
  localparam int DEMAND_ACC_W = POWER_W + DOMAIN_W;

  // Domains with cores, each of DOMAIN_SIZE cores
  function automatic logic [NUM_DOMAINS-1:0] filled_domains();
    logic [NUM_DOMAINS-1:0] filled;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      filled[domain] = domain_cores(domain, NUM_CORES) != 0;
    end
    return filled;
  endfunction

  localparam logic [NUM_DOMAINS-1:0] DOMAIN_FILLED = filled_domains();

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_REQ,
    ST_DEMAND,
    ST_MIN_SUM,
    ST_INIT,
    ST_SEARCH,
    ST_GRANT,
    ST_GRANT_SUM,
    ST_WALK,
    ST_BOOST,
    ST_DOMAIN_SUM,
    ST_TARGET,
    ST_FINISH
  } state_e;

  state_e                                         state_r;
  logic    [        WAIT_W-1:0]                   wait_r;
  logic    [       PHASE_W-1:0]                   phase_r;
  logic    [         BIT_W-1:0]                   bit_r;
  level_t                                         level_r;
  logic    [ALLOC_CYCLES_W-1:0]                   cycles_r;

  // Inputs held for the pass
  budget_t                                        budget_r;
  power_t                                         quantum_r;
  power_t  [    NUM_LEVELS-1:0]                   power_r;
  level_t  [     NUM_CORES-1:0]                   req_level_r;
  logic    [     NUM_CORES-1:0]                   boost_req_r;

  // Pass state
  level_t  [   NUM_DOMAINS-1:0]                   dom_req_r;
  logic                                           scaled_r;
  logic    [         SUM_W-1:0]                   target_r;
  logic                                           fits_r;
  budget_t                                        headroom_r;
  logic    [     NUM_CORES-1:0]                   walk_ptr_r;
  logic    [     NUM_CORES-1:0]                   start_ptr_r;
  logic    [     NUM_CORES-1:0]                   ack_r;
  budget_t                                        grant_sum_r;
  logic    [   NUM_DOMAINS-1:0][DOMAIN_SUM_W-1:0] dom_sum_r;
  level_t  [   NUM_DOMAINS-1:0]                   dom_target_r;
  logic    [   NUM_DOMAINS-1:0]                   dom_found_r;

  // Demand sum, one domain a cycle
  logic    [DEMAND_INDEX_W-1:0]                   demand_index_r;
  logic                                           demand_step;
  logic                                           demand_term_valid_r;
  power_t                                         demand_term_r;
  logic    [  DEMAND_ACC_W-1:0]                   demand_acc_r;

  // Lane and tree signals
  logic    [     NUM_CORES-1:0][       ACC_W-1:0] leaf;
  logic    [     NUM_CORES-1:0][       POWER_W:0] lane_grant;
  power_t  [     NUM_CORES-1:0]                   lane_min;
  power_t  [     NUM_CORES-1:0]                   lane_excess;
  logic    [     NUM_CORES-1:0][       ACC_W-1:0] lane_held;
  logic    [         SUM_W-1:0]                   tree_sum;
  logic    [     TAP_NODES-1:0][       SUM_W-1:0] tree_tap;
  power_t  [     NUM_CORES-1:0]                   demand;

  logic                                           capture;
  logic                                           demand_en;
  logic                                           init;
  logic                                           update;
  logic                                           grant_en;
  logic                                           boost_en;
  logic                                           leaf_min;
  logic                                           leaf_grant;
  logic                                           sum_ready;
  logic                                           walk_hit;
  logic    [        BUDGET_W:0]                   walk_diff;
  logic                                           walk_admit;
  level_t  [   NUM_DOMAINS-1:0]                   dom_req_nxt;

  assign capture = i_start && (state_r == ST_IDLE);
  assign demand_en = (state_r == ST_DEMAND);
  assign init = (state_r == ST_INIT);
  assign update = (state_r == ST_SEARCH) && (phase_r == PHASE_W'(STEP_LAST));
  assign grant_en = (state_r == ST_GRANT);
  assign boost_en = (state_r == ST_BOOST);
  assign leaf_min = (state_r == ST_MIN_SUM);
  assign leaf_grant = (state_r == ST_GRANT_SUM) || (state_r == ST_DOMAIN_SUM);
  assign sum_ready = (wait_r == WAIT_W'(SUM_WAIT));

  // Capture requests and settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_level_r <= '0;
      boost_req_r <= '0;
    end else if (i_sample && (state_r == ST_IDLE)) begin
      req_level_r <= i_core_req_level;
      boost_req_r <= i_core_boost_req;
    end
  end

  // Hold the budget of the pass from reset, since the sharing unit reads it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_r <= '0;
    end else if (capture) begin
      budget_r <= i_budget;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      quantum_r <= i_quantum;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        power_r[level] <= i_vf[level].power;
      end
    end
  end

  // Find the requested level of each domain
  always_comb begin
    dom_req_nxt = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (req_level_r[core] > dom_req_nxt[core_domain(core, NUM_CORES)]) begin
        dom_req_nxt[core_domain(core, NUM_CORES)] = req_level_r[core];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_REQ) begin
      dom_req_r <= dom_req_nxt;
    end
  end

  // Build one search lane per core
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign demand[core] = power_r[dom_req_r[core_domain(core, NUM_CORES)]];

    wk_alloc_lane #(
        .ACC_W(ACC_W)
    ) u_lane (
        .i_clk       (i_clk),
        .i_capture   (capture),
        .i_min       (i_core_min[core]),
        .i_weight    (i_core_weight[core]),
        .i_demand_en (demand_en),
        .i_demand    (demand[core]),
        .i_init      (init),
        .i_scaled    (scaled_r),
        .i_update    (update),
        .i_fits      (fits_r),
        .i_grant_en  (grant_en),
        .i_boost_en  (boost_en),
        .i_boost_ack (ack_r[core]),
        .i_quantum   (quantum_r),
        .i_leaf_min  (leaf_min),
        .i_leaf_grant(leaf_grant),
        .o_leaf      (leaf[core]),
        .o_grant     (lane_grant[core]),
        .o_min       (lane_min[core]),
        .o_excess    (lane_excess[core]),
        .o_held      (lane_held[core])
    );
  end

  // Sum the demands one domain a cycle from the demand step on, which ends
  // long before the search does. A domain with cores holds DOMAIN_SIZE of
  // them, so the sum of the domain demands is shifted once at the end.
  assign demand_step = (demand_index_r != DEMAND_INDEX_W'(NUM_DOMAINS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_index_r      <= DEMAND_INDEX_W'(NUM_DOMAINS);
      demand_term_valid_r <= 1'b0;
    end else begin
      demand_term_valid_r <= demand_step && (state_r != ST_DEMAND);
      if (state_r == ST_DEMAND) begin
        demand_index_r <= '0;
      end else if (demand_step) begin
        demand_index_r <= demand_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (demand_step) begin
      demand_term_r <= DOMAIN_FILLED[demand_index_r[DOMAIN_W-1:0]] ?
          power_r[dom_req_r[demand_index_r[DOMAIN_W-1:0]]] : '0;
    end
    if (state_r == ST_DEMAND) begin
      demand_acc_r <= '0;
    end else if (demand_term_valid_r) begin
      demand_acc_r <= demand_acc_r + DEMAND_ACC_W'(demand_term_r);
    end
  end

  // Sum every lane in the shared tree
  wk_alloc_tree #(
      .NUM_LEAVES      (NUM_CORES),
      .LEAF_W          (ACC_W),
      .LEVELS_PER_STAGE(LEVELS_PER_STAGE),
      .TAP_LEVEL       (TAP_LEVEL)
  ) u_tree (
      .i_clk (i_clk),
      .i_leaf(leaf),
      .o_sum (tree_sum),
      .o_tap (tree_tap)
  );

  // Compare each trial sum with the target
  always_ff @(posedge i_clk) begin
    fits_r <= (tree_sum <= target_r);
  end

  // Choose the fill or the scale from the sum of minimums. The scale target
  // fits SUM_W because a scaled pass has a budget below the minimum sum.
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_MIN_SUM) && sum_ready) begin
      if (SUM_W'(budget_r) < tree_sum) begin
        scaled_r <= 1'b1;
        target_r <= SUM_W'(budget_r) << SCALE_SHIFT;
      end else begin
        scaled_r <= 1'b0;
        target_r <= (SUM_W'(budget_r) - tree_sum) << FILL_SHIFT;
      end
    end
  end

  // Walk the cores once for boost admission
  assign walk_hit   = |(walk_ptr_r & boost_req_r);
  assign walk_diff  = {1'b0, headroom_r} - (BUDGET_W + 1)'(quantum_r);
  assign walk_admit = walk_hit && !walk_diff[BUDGET_W];

  always_ff @(posedge i_clk) begin
    if (capture) begin
      ack_r <= '0;
    end else if ((state_r == ST_GRANT_SUM) && sum_ready) begin
      headroom_r <= budget_r - tree_sum[BUDGET_W-1:0];
      walk_ptr_r <= start_ptr_r;
    end else if (state_r == ST_WALK) begin
      if (walk_admit) begin
        headroom_r <= walk_diff[BUDGET_W-1:0];
        ack_r      <= ack_r | walk_ptr_r;
      end
      walk_ptr_r <= {walk_ptr_r[NUM_CORES-2:0], walk_ptr_r[NUM_CORES-1]};
    end
  end

  // Capture the domain sums and the total, boosts included
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_DOMAIN_SUM) && sum_ready) begin
      grant_sum_r <= tree_sum[BUDGET_W-1:0];
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (domain_cores(domain, NUM_CORES) == 0) begin
          dom_sum_r[domain] <= '0;
        end else begin
          dom_sum_r[domain] <= tree_tap[((domain * NUM_CORES + NUM_DOMAINS - 1) / NUM_DOMAINS) >> TAP_LEVEL][DOMAIN_SUM_W-1:0];
        end
      end
    end
  end

  // Check that every domain with cores is one tree node
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_layout
    localparam int COUNT = domain_cores(domain, NUM_CORES);
    localparam int FIRST = (domain * NUM_CORES + NUM_DOMAINS - 1) / NUM_DOMAINS;

    if (COUNT != 0 && (COUNT != DOMAIN_SIZE || FIRST % DOMAIN_SIZE != 0)) begin : g_misfit
      $error("wk_alloc: domain %0d of %0d cores is not a node of the adder tree", domain, COUNT);
    end
  end

  // Walk the levels down from the top for each domain target
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    localparam int COUNT = domain_cores(domain, NUM_CORES);

    logic [DOMAIN_SUM_W-1:0] cost;
    logic                    fits_level;

    if (COUNT > 0 && (COUNT & (COUNT - 1)) == 0) begin : g_shift
      assign cost = DOMAIN_SUM_W'(power_r[level_r]) << $clog2(COUNT);
    end else begin : g_multiply
      assign cost = DOMAIN_SUM_W'(power_r[level_r] * COUNT);
    end

    assign fits_level = (COUNT > 0) && (level_r <= dom_req_r[domain]) && (cost <= dom_sum_r[domain]);

    always_ff @(posedge i_clk) begin
      if ((state_r == ST_DOMAIN_SUM) && sum_ready) begin
        dom_target_r[domain] <= '0;
        dom_found_r[domain]  <= 1'b0;
      end else if ((state_r == ST_TARGET) && !dom_found_r[domain] && fits_level) begin
        dom_target_r[domain] <= level_r;
        dom_found_r[domain]  <= 1'b1;
      end
    end
  end

  // Sequence the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      wait_r      <= '0;
      phase_r     <= '0;
      bit_r       <= '0;
      level_r     <= '0;
      cycles_r    <= '0;
      start_ptr_r <= NUM_CORES'(1);
    end else begin
      if (state_r != ST_IDLE) begin
        cycles_r <= cycles_r + 1'b1;
      end
      wait_r  <= wait_r + 1'b1;
      phase_r <= phase_r + 1'b1;

      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r  <= ST_REQ;
            cycles_r <= ALLOC_CYCLES_W'(1);
          end
        end
        ST_REQ: begin
          state_r <= ST_DEMAND;
        end
        ST_DEMAND: begin
          state_r <= ST_MIN_SUM;
          wait_r  <= '0;
        end
        ST_MIN_SUM: begin
          if (sum_ready) begin
            state_r <= ST_INIT;
          end
        end
        ST_INIT: begin
          state_r <= ST_SEARCH;
          phase_r <= '0;
          bit_r   <= scaled_r ? BIT_W'(SCALE_FRAC_W - 1) : BIT_W'(LAMBDA_W - 1);
        end
        ST_SEARCH: begin
          if (update) begin
            phase_r <= '0;
            bit_r   <= bit_r - 1'b1;
            if (bit_r == '0) begin
              state_r <= ST_GRANT;
            end
          end
        end
        ST_GRANT: begin
          state_r <= ST_GRANT_SUM;
          wait_r  <= '0;
        end
        ST_GRANT_SUM: begin
          if (sum_ready) begin
            state_r <= ST_WALK;
            wait_r  <= '0;
          end
        end
        ST_WALK: begin
          if (wait_r == WAIT_W'(NUM_CORES - 1)) begin
            state_r <= ST_BOOST;
          end
        end
        ST_BOOST: begin
          state_r <= ST_DOMAIN_SUM;
          wait_r  <= '0;
        end
        ST_DOMAIN_SUM: begin
          if (sum_ready) begin
            state_r <= ST_TARGET;
            level_r <= level_t'(NUM_LEVELS - 1);
          end
        end
        ST_TARGET: begin
          level_r <= level_r - 1'b1;
          if (level_r == level_t'(1)) begin
            state_r <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          state_r     <= ST_IDLE;
          start_ptr_r <= {start_ptr_r[NUM_CORES-2:0], start_ptr_r[NUM_CORES-1]};
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // Register the results together
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_core_grant     <= '0;
      o_core_boost_ack <= '0;
      o_domain_target  <= '0;
      o_domain_req     <= '0;
      o_done           <= 1'b0;
      o_grant_sum      <= '0;
      o_budget         <= '0;
      o_demand_sum     <= '0;
      o_scaled         <= 1'b0;
      o_cycles         <= '0;
    end else begin
      o_done <= 1'b0;
      if (state_r == ST_FINISH) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          o_core_grant[core] <= lane_grant[core][POWER_W] ? '1 : lane_grant[core][POWER_W-1:0];
        end
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          o_domain_req[domain] <= (domain_cores(domain, NUM_CORES) == 0) ? '0 : dom_req_r[domain];
        end
        o_core_boost_ack <= ack_r;
        o_domain_target  <= dom_target_r;
        o_done           <= 1'b1;
        o_grant_sum      <= grant_sum_r;
        o_budget         <= budget_r;
        o_demand_sum     <= BUDGET_W'(demand_acc_r) << TAP_LEVEL;
        o_scaled         <= scaled_r;
        o_cycles         <= cycles_r + 1'b1;
      end
    end
  end

  assign o_busy = (state_r != ST_IDLE);
  assign o_pass_budget = budget_r;

  // Assertions in one-expression form, so that the proof reads them too.
  // They are kept out of synthesis but not out of the proof, which defines
  // SYNTHESIS as well as FORMAL.
`ifndef SYNTHESIS
  `define WK_ALLOC_CHECKS
`elsif FORMAL
  `define WK_ALLOC_CHECKS
`endif

`ifdef WK_ALLOC_CHECKS
  localparam int TREE_WIDTH = 1 << TREE_LEVELS;

  typedef logic [NUM_CORES-1:0][ACC_W-1:0] lane_values_t;

  logic         [SUM_W-1:0] grant_total;
  logic         [SUM_W-1:0] min_total;
  logic         [SUM_W-1:0] lane_total;
  logic         [SUM_W-1:0] boosted_total;
  logic         [SUM_W-1:0] held_total;
  logic                     lane_wide;
  logic                     demand_wide;
  logic                     in_search;
  logic                     before_walk;
  logic                     in_walk;
  logic                     after_grant;
  logic                     done_prev_r;

  lane_values_t             output_values;
  lane_values_t             min_values;
  lane_values_t             lane_values;
  lane_values_t             boosted_values;
  lane_values_t             demand_values;

  // Sum in the pairing of the adder tree, so that the proof compares like with like
  function automatic logic [SUM_W-1:0] tree_total(input lane_values_t values);
    logic [2*TREE_WIDTH-1:0][SUM_W-1:0] node;
    node = '0;
    for (int index = 0; index < NUM_CORES; index++) begin
      node[TREE_WIDTH+index] = SUM_W'(values[index]);
    end
    for (int index = TREE_WIDTH - 1; index > 0; index--) begin
      node[index] = node[2*index] + node[2*index+1];
    end
    return node[1];
  endfunction

  always_comb begin
    lane_wide   = 1'b0;
    demand_wide = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      output_values[core]  = ACC_W'(o_core_grant[core]);
      min_values[core]     = ACC_W'(lane_min[core]);
      lane_values[core]    = ACC_W'(lane_grant[core]);
      boosted_values[core] = ACC_W'(lane_grant[core]) + (ack_r[core] ? ACC_W'(quantum_r) : '0);
      demand_values[core]  = ACC_W'(demand[core]);
      lane_wide |= lane_grant[core][POWER_W];
      demand_wide |= (ACC_W'(lane_min[core]) + ACC_W'(lane_excess[core])) > ACC_W'(power_t'('1));
    end
  end

  assign grant_total = tree_total(output_values);
  assign min_total = tree_total(min_values);
  assign lane_total = tree_total(lane_values);
  assign boosted_total = tree_total(boosted_values);
  assign held_total = tree_total(lane_held);

  assign in_search = (state_r == ST_INIT) || (state_r == ST_SEARCH) || (state_r == ST_GRANT);
  assign before_walk = (state_r == ST_REQ) || (state_r == ST_DEMAND) || (state_r == ST_MIN_SUM) ||
      in_search || (state_r == ST_GRANT_SUM);
  assign in_walk = (state_r == ST_WALK) || (state_r == ST_BOOST);
  assign after_grant = (state_r == ST_GRANT_SUM) || (state_r == ST_DOMAIN_SUM) ||
      (state_r == ST_TARGET) || (state_r == ST_FINISH);

  // Registered grants within the registered budget
  a_grant_sum :
  assert property (@(posedge i_clk) !i_rst_n || (grant_total <= SUM_W'(o_budget)));

  a_grant_sum_reg :
  assert property (@(posedge i_clk) !i_rst_n || (o_grant_sum <= o_budget));

  // Search targets and the accepted terms
  a_fill_target :
  assert property (@(posedge i_clk) !i_rst_n || !in_search || scaled_r ||
      ((min_total <= SUM_W'(budget_r)) &&
       (target_r == (SUM_W'(budget_r) - min_total) << FILL_SHIFT)));

  a_scale_target :
  assert property (@(posedge i_clk) !i_rst_n || !in_search || !scaled_r ||
      (target_r == SUM_W'(budget_r) << SCALE_SHIFT));

  a_demand_narrow :
  assert property (@(posedge i_clk) !i_rst_n || !(in_search || (state_r == ST_MIN_SUM)) ||
      !demand_wide);

  a_search_fits :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != ST_SEARCH && state_r != ST_GRANT) ||
      (held_total <= target_r));

  // Grants and the boost walk
  a_ack_clear :
  assert property (@(posedge i_clk) !i_rst_n || !before_walk || (ack_r == '0));

  a_grants_narrow :
  assert property (@(posedge i_clk) !i_rst_n ||
      !(in_walk || (state_r == ST_GRANT_SUM)) || !lane_wide);

  a_grants_fit :
  assert property (@(posedge i_clk) !i_rst_n || !after_grant || (lane_total <= SUM_W'(budget_r)));

  a_walk_balance :
  assert property (@(posedge i_clk) !i_rst_n || !in_walk ||
      (boosted_total + SUM_W'(headroom_r) == SUM_W'(budget_r)));

  a_walk_length :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != ST_WALK) ||
      ((wait_r < WAIT_W'(NUM_CORES)) && (walk_ptr_r != '0) &&
       ((walk_ptr_r & (walk_ptr_r - 1'b1)) == '0)));

  a_start_onehot :
  assert property (@(posedge i_clk) !i_rst_n ||
      ((start_ptr_r != '0) && ((start_ptr_r & (start_ptr_r - 1'b1)) == '0)));

  a_grant_total :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != ST_TARGET && state_r != ST_FINISH) ||
      (SUM_W'(grant_sum_r) == lane_total));

  // The demand sum is complete before the results are registered, and is the sum of the lanes'
  // demands. The proof leaves it out, because its induction does not carry the running sum.
`ifndef FORMAL
  a_demand_done :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != ST_FINISH) ||
      (!demand_step && !demand_term_valid_r &&
       ((SUM_W'(demand_acc_r) << TAP_LEVEL) == tree_total(
      demand_values
  ))));
`endif

  // Handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_prev_r <= 1'b0;
    end else begin
      done_prev_r <= o_done;
    end
  end

  a_done_pulse :
  assert property (@(posedge i_clk) !i_rst_n || !done_prev_r || !o_done);

  a_start_idle :
  assert property (@(posedge i_clk) !i_rst_n || !i_start || !o_busy);

  // Empty domains
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_empty_check
    if (domain_cores(domain, NUM_CORES) == 0) begin : g_empty
      a_empty_grants :
      assert property (@(posedge i_clk) !i_rst_n || (state_r != ST_TARGET) ||
          (dom_sum_r[domain] == '0));

      a_empty_levels :
      assert property (@(posedge i_clk) !i_rst_n ||
          ((o_domain_target[domain] == '0) && (o_domain_req[domain] == '0)));

      a_empty_target :
      assert property (@(posedge i_clk) !i_rst_n ||
          ((state_r != ST_TARGET) && (state_r != ST_FINISH)) || (dom_target_r[domain] == '0));
    end
  end
`endif
  `undef WK_ALLOC_CHECKS

endmodule
