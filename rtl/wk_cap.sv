// Power and current capping

module wk_cap
  import wk_pkg::*;
  import wk_cap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Averages of the closed period
    input logic             i_start,
    input logic [AVG_W-1:0] i_power_short,
    input logic [AVG_W-1:0] i_power_long,
    input logic [AVG_W-1:0] i_current_avg,

    // Trip, ceiling and settings, all registered at their source
    input logic     i_trip,
    input budget_t  i_ceiling,
    input cap_cfg_t i_cfg,

    // Share of the platform budget, registered in the sharing unit
    input budget_t i_share,
    input logic    i_share_enable,

    output budget_t                     o_budget,
    output binding_e                    o_budget_binding,
    output budget_t                     o_local_budget,
    output logic                        o_done,
    output binding_e                    o_binding,
    output logic                        o_limit_event,
    output budget_t  [NUM_LIMITERS-1:0] o_outputs,
    output budget_t  [NUM_LIMITERS-1:0] o_integral
);

  // Step plan: averages held at step 0, errors at step 1, gain products
  // issued in steps 2 to 7 (KP then KI of each limiter), outputs published
  // at step 32 and integrators rewritten at step 33, which puts both at
  // fixed edges after the strobe
  localparam int STEP_W = 6;
  localparam int MUL_LATENCY = 4;
  localparam logic [STEP_W-1:0] STEP_ISSUE_FIRST = STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_ISSUE_LAST = STEP_ISSUE_FIRST + STEP_W'(2 * NUM_LIMITERS - 1);
  localparam logic [STEP_W-1:0] STEP_TAKE_FIRST = STEP_ISSUE_FIRST + STEP_W'(MUL_LATENCY);
  localparam logic [STEP_W-1:0] STEP_TAKE_LAST = STEP_ISSUE_LAST + STEP_W'(MUL_LATENCY);
  localparam logic [STEP_W-1:0] STEP_PUBLISH = STEP_W'(32);
  localparam logic [STEP_W-1:0] STEP_WINDUP = STEP_W'(33);

  logic     [      STEP_W-1:0]              step_r;
  logic                                     running;
  logic     [NUM_LIMITERS-1:0]              enable;
  logic     [NUM_LIMITERS-1:0]              enable_r;
  logic     [NUM_LIMITERS-1:0]              restart;
  logic     [NUM_LIMITERS-1:0]              counted;

  logic     [NUM_LIMITERS-1:0][  AVG_W-1:0] average;
  logic     [NUM_LIMITERS-1:0][ERROR_W-1:0] error;
  logic     [NUM_LIMITERS-1:0]              take_p;
  logic     [NUM_LIMITERS-1:0]              take_k;
  logic     [NUM_LIMITERS-1:0]              take_p_nxt;
  logic     [NUM_LIMITERS-1:0]              take_k_nxt;
  logic     [NUM_LIMITERS-1:0]              binding_lane;
  budget_t  [NUM_LIMITERS-1:0]              outputs;

  logic     [     ERROR_W-1:0]              mul_a;
  logic     [      GAIN_W-1:0]              mul_b;
  logic     [            39:0]              product;

  budget_t                                  local_budget;
  binding_e                                 local_binding;
  logic                                     share_below;
  budget_t                                  budget;
  binding_e                                 binding;
  binding_e                                 binding_r;
  logic                                     limit_event_r;
  logic                                     done_r;

  assign average[0] = i_power_short;
  assign average[1] = i_power_long;
  assign average[2] = i_current_avg;

  // Step counter, 0 in the start cycle
  assign running = i_start || (step_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (running && (step_r != STEP_WINDUP)) begin
      step_r <= step_r + 1'b1;
    end else begin
      step_r <= '0;
    end
  end

  // Restart a limiter from the ceiling at the edge after its enable is
  // applied. It takes no part in the budget until then, which forms the same
  // budget and binding input as an output at the ceiling would.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
    end else begin
      enable_r <= enable;
    end
  end

  for (genvar lane = 0; lane < NUM_LIMITERS; lane++) begin : g_enable
    assign enable[lane] = i_cfg.limiter[lane].enable;
  end

  assign restart = enable & ~enable_r;
  assign counted = enable & enable_r;

  // ------------------------------------------------------------------
  // Shared multiplier

  always_comb begin
    logic [STEP_W-1:0] offset;
    offset = step_r - STEP_ISSUE_FIRST;
    mul_a  = '0;
    mul_b  = '0;
    if ((step_r >= STEP_ISSUE_FIRST) && (step_r <= STEP_ISSUE_LAST)) begin
      for (int lane = 0; lane < NUM_LIMITERS; lane++) begin
        if (offset[STEP_W-1:1] == (STEP_W - 1)'(lane)) begin
          mul_a = error[lane];
          mul_b = offset[0] ? i_cfg.limiter[lane].ki : i_cfg.limiter[lane].kp;
        end
      end
    end
  end

  wk_telem_mul #(
      .A_W(ERROR_W),
      .B_W(GAIN_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_product(product)
  );

  // Route each product to its lane, decoded a step ahead so that the lane
  // enables come straight from flops
  always_comb begin
    logic [STEP_W-1:0] offset;
    offset = step_r - (STEP_TAKE_FIRST - 1'b1);
    take_p_nxt = '0;
    take_k_nxt = '0;
    if ((step_r >= STEP_TAKE_FIRST - 1'b1) && (step_r < STEP_TAKE_LAST)) begin
      for (int lane = 0; lane < NUM_LIMITERS; lane++) begin
        if (offset[STEP_W-1:1] == (STEP_W - 1)'(lane)) begin
          take_p_nxt[lane] = !offset[0];
          take_k_nxt[lane] = offset[0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_p <= '0;
      take_k <= '0;
    end else begin
      take_p <= take_p_nxt;
      take_k <= take_k_nxt;
    end
  end

  // ------------------------------------------------------------------
  // Limiter lanes

  for (genvar lane = 0; lane < NUM_LIMITERS; lane++) begin : g_lane
    assign binding_lane[lane] = (binding == binding_e'(lane + 1));

    wk_cap_pi u_pi (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_capture (i_start),
        .i_take_p  (take_p[lane]),
        .i_take_k  (take_k[lane]),
        .i_publish (step_r == STEP_PUBLISH),
        .i_windup  (step_r == STEP_WINDUP),
        .i_restart (restart[lane]),
        .i_average (average[lane]),
        .i_limit   (i_cfg.limiter[lane].limit),
        .i_ki_shift(i_cfg.limiter[lane].ki_shift),
        .i_product (product),
        .i_binding (binding_lane[lane]),
        .i_budget  (budget),
        .i_ceiling (i_ceiling),
        .o_error   (error[lane]),
        .o_output  (outputs[lane]),
        .o_integral(o_integral[lane])
    );
  end

  assign o_outputs = outputs;

  // ------------------------------------------------------------------
  // Form the budget from registered values only, as a two-level tree. Ties
  // go to the ceiling and then to the lower-numbered limiter. The share is
  // compared with every term in the first level, and the tree's own selects
  // pick the compare that matches the local budget, so the share adds a mux
  // rather than a third compare level.

  always_comb begin
    budget_t  left;
    binding_e left_binding;
    logic     left_share;
    budget_t  right;
    binding_e right_binding;
    logic     right_share;
    logic     right_valid;
    budget_t  emergency;
    logic     emergency_share;

    left         = i_ceiling;
    left_binding = BIND_CEILING;
    left_share   = i_share < i_ceiling;
    if (counted[0] && (outputs[0] < i_ceiling)) begin
      left         = outputs[0];
      left_binding = BIND_SHORT;
      left_share   = i_share < outputs[0];
    end

    right_valid   = counted[1] || counted[2];
    right         = outputs[1];
    right_binding = BIND_LONG;
    right_share   = i_share < outputs[1];
    if (!counted[1] || (counted[2] && (outputs[2] < outputs[1]))) begin
      right         = outputs[2];
      right_binding = BIND_CURRENT;
      right_share   = i_share < outputs[2];
    end

    if (i_cfg.emergency < i_ceiling) begin
      emergency       = i_cfg.emergency;
      emergency_share = i_share < i_cfg.emergency;
    end else begin
      emergency       = i_ceiling;
      emergency_share = i_share < i_ceiling;
    end

    if (i_trip) begin
      local_budget  = emergency;
      local_binding = BIND_THERMAL;
      share_below   = emergency_share;
    end else if (right_valid && (right < left)) begin
      local_budget  = right;
      local_binding = right_binding;
      share_below   = right_share;
    end else begin
      local_budget  = left;
      local_binding = left_binding;
      share_below   = left_share;
    end
  end

  // Cap the local budget with the share while sharing is enabled
  always_comb begin
    if (i_share_enable && share_below) begin
      budget  = i_share;
      binding = BIND_SHARE;
    end else begin
      budget  = local_budget;
      binding = local_binding;
    end
  end

  assign o_budget         = budget;
  assign o_budget_binding = binding;
  assign o_local_budget   = local_budget;

  // Register the binding input and mark its changes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      binding_r     <= BIND_CEILING;
      limit_event_r <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      binding_r     <= binding;
      limit_event_r <= binding != binding_r;
      done_r        <= step_r == STEP_PUBLISH;
    end
  end

  assign o_binding     = binding_r;
  assign o_limit_event = limit_event_r;
  assign o_done        = done_r;

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // The budget never exceeds the ceiling
  property p_budget_ceiling;
    @(posedge i_clk) disable iff (!i_rst_n) budget <= i_ceiling;
  endproperty
  a_budget_ceiling :
  assert property (p_budget_ceiling);

  // The share caps the budget while sharing is enabled, and leaves it alone otherwise
  property p_budget_share;
    @(posedge i_clk) disable iff (!i_rst_n) i_share_enable |-> (budget <= i_share) && (budget <= local_budget);
  endproperty
  a_budget_share :
  assert property (p_budget_share);

  property p_budget_local;
    @(posedge i_clk) disable iff (!i_rst_n) !i_share_enable |-> (budget == local_budget) && (binding == local_binding);
  endproperty
  a_budget_local :
  assert property (p_budget_local);

  // The share binds only while enabled and below the local budget
  property p_share_binding;
    @(posedge i_clk) disable iff (!i_rst_n)
      (binding == BIND_SHARE) == (i_share_enable && (i_share < local_budget));
  endproperty
  a_share_binding :
  assert property (p_share_binding);

  // No counted limiter is below the budget outside a trip
  property p_budget_lowest;
    @(posedge i_clk) disable iff (!i_rst_n) !i_trip |-> (
        (!counted[0] || budget <= outputs[0]) &&
        (!counted[1] || budget <= outputs[1]) &&
        (!counted[2] || budget <= outputs[2]));
  endproperty
  a_budget_lowest :
  assert property (p_budget_lowest);

  // A trip holds the emergency level
  property p_trip_emergency;
    @(posedge i_clk) disable iff (!i_rst_n) i_trip |-> (local_budget <= i_cfg.emergency) && (local_binding == BIND_THERMAL);
  endproperty
  a_trip_emergency :
  assert property (p_trip_emergency);

  // An enable is applied only while no step is in work, so a restart never
  // meets the use or the rewrite of an integrator
  property p_restart_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (restart != '0) |-> !running;
  endproperty
  a_restart_idle :
  assert property (p_restart_idle);

  // A newly enabled limiter starts at the ceiling and never binds on its old output
  for (genvar lane = 0; lane < NUM_LIMITERS; lane++) begin : g_restart_check
    property p_restart_lane;
      @(posedge i_clk) disable iff (!i_rst_n) restart[lane] |-> !binding_lane[lane] ##1 (
          outputs[lane] == $past(
          i_ceiling
      )) && (o_integral[lane] == $past(
          i_ceiling
      ));
    endproperty
    a_restart_lane :
    assert property (p_restart_lane);
  end

  // A new period never starts while the last is in work
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (step_r == '0);
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  // A limit event marks each change of the binding input
  property p_limit_event;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (limit_event_r == (binding_r != $past(
        binding_r
    )));
  endproperty
  a_limit_event :
  assert property (p_limit_event);

  // The binding input beside the budget names the term the budget came from
  property p_budget_binding_share;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_budget_binding == BIND_SHARE) |-> i_share_enable && (o_budget == i_share);
  endproperty
  a_budget_binding_share :
  assert property (p_budget_binding_share);

  property p_budget_binding_trip;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_budget_binding == BIND_THERMAL) |-> i_trip &&
        (o_budget == ((i_cfg.emergency < i_ceiling) ? i_cfg.emergency : i_ceiling));
  endproperty
  a_budget_binding_trip :
  assert property (p_budget_binding_trip);

  property p_budget_binding_ceiling;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_budget_binding == BIND_CEILING) |-> !i_trip && (o_budget == i_ceiling);
  endproperty
  a_budget_binding_ceiling :
  assert property (p_budget_binding_ceiling);

  for (genvar lane = 0; lane < NUM_LIMITERS; lane++) begin : g_budget_binding_check
    property p_budget_binding_lane;
      @(posedge i_clk) disable iff (!i_rst_n)
        (o_budget_binding == binding_e'(lane + 1)) |-> !i_trip && counted[lane] && (o_budget == outputs[lane]);
    endproperty
    a_budget_binding_lane :
    assert property (p_budget_binding_lane);
  end

  // The registered binding input is the one beside the budget an edge earlier
  property p_budget_binding_registered;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (o_binding == $past(
        o_budget_binding
    ));
  endproperty
  a_budget_binding_registered :
  assert property (p_budget_binding_registered);
`endif

endmodule
