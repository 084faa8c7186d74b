// Allocator pass invariants

module fv_alloc_invariants
  import wk_pkg::*;
#(
    parameter int NUM_CORES = 32,
    parameter int WAIT_W = 4,
    parameter int PHASE_W = 3,
    parameter int SUM_WAIT = 3,
    parameter int STEP_LAST = 5,
    parameter int SUM_W = 37
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_sum_state,
    input logic                             i_search,
    input logic                             i_in_search,
    input logic                             i_walk,
    input logic                             i_scaled,
    input logic             [   WAIT_W-1:0] i_wait,
    input logic             [  PHASE_W-1:0] i_phase,
    input logic             [NUM_CORES-1:0] i_walk_ptr,
    input logic             [NUM_CORES-1:0] i_start_ptr,
    input logic             [NUM_CORES-1:0] i_ack,
    input budget_t                          i_budget,
    input power_t           [NUM_CORES-1:0] i_min
);

  logic [NUM_CORES-1:0] expected_ptr;
  logic [NUM_CORES-1:0] visited;
  logic [    SUM_W-1:0] min_total;

  // Rotate the start pointer by the cores walked so far
  always_comb begin
    expected_ptr = i_start_ptr;
    visited = '0;
    for (int step = 0; step < NUM_CORES; step++) begin
      if (WAIT_W'(step) < i_wait) begin
        visited = visited | expected_ptr;
        expected_ptr = {expected_ptr[NUM_CORES-2:0], expected_ptr[NUM_CORES-1]};
      end
    end
  end

  // Sum the minimums in force
  always_comb begin
    min_total = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      min_total = min_total + SUM_W'(i_min[core]);
    end
  end

  // Tree waits and search phases stay within their counts
  a_sum_wait :
  assert property (@(posedge i_clk) !i_rst_n || !i_sum_state || (i_wait <= WAIT_W'(SUM_WAIT)));

  a_search_phase :
  assert property (@(posedge i_clk) !i_rst_n || !i_search || (i_phase <= PHASE_W'(STEP_LAST)));

  // A scaled pass has a budget below the minimum sum
  a_scale_budget :
  assert property (@(posedge i_clk) !i_rst_n || !i_in_search || !i_scaled ||
      (SUM_W'(i_budget) < min_total));

  // The boost walk visits each core once, from the start pointer
  a_walk_pointer :
  assert property (@(posedge i_clk) !i_rst_n || !i_walk || (i_walk_ptr == expected_ptr));

  a_walk_acks :
  assert property (@(posedge i_clk) !i_rst_n || !i_walk || ((i_ack & ~visited) == '0));

endmodule

bind wk_alloc fv_alloc_invariants #(
    .NUM_CORES(NUM_CORES),
    .WAIT_W   (WAIT_W),
    .PHASE_W  (PHASE_W),
    .SUM_WAIT (SUM_WAIT),
    .STEP_LAST(STEP_LAST),
    .SUM_W    (SUM_W)
) u_invariants (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_sum_state((state_r == ST_MIN_SUM) || (state_r == ST_GRANT_SUM) || (state_r == ST_DOMAIN_SUM)),
    .i_search   (state_r == ST_SEARCH),
    .i_in_search((state_r == ST_INIT) || (state_r == ST_SEARCH) || (state_r == ST_GRANT)),
    .i_walk     (state_r == ST_WALK),
    .i_scaled   (scaled_r),
    .i_wait     (wait_r),
    .i_phase    (phase_r),
    .i_walk_ptr (walk_ptr_r),
    .i_start_ptr(start_ptr_r),
    .i_ack      (ack_r),
    .i_budget   (budget_r),
    .i_min      (lane_min)
);
