// Proof wrapper for the allocator

module fv_alloc
  import wk_pkg::*;
#(
    parameter int FV_CORES = 4,
    parameter bit EAGER_START = 1'b0
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_start,
    input budget_t                    i_budget,
    input power_t                     i_quantum,
    input power_t    [  FV_CORES-1:0] i_core_min,
    input weight_t   [  FV_CORES-1:0] i_core_weight,
    input vf_entry_t [NUM_LEVELS-1:0] i_vf,
    input level_t    [  FV_CORES-1:0] i_core_req_level,
    input logic      [  FV_CORES-1:0] i_core_boost_req
);

  localparam int TOTAL_W = BUDGET_W + 2;

  logic first_r;
  logic checked_r;
  logic [TOTAL_W-1:0] grant_total;

  power_t [FV_CORES-1:0] core_grant;
  logic [FV_CORES-1:0] core_boost_ack;
  level_t [NUM_DOMAINS-1:0] domain_target;
  level_t [NUM_DOMAINS-1:0] domain_req;
  logic done;
  logic busy;
  budget_t grant_sum;
  budget_t budget;
  budget_t pass_budget;
  budget_t demand_sum;
  logic scaled;
  logic [ALLOC_CYCLES_W-1:0] cycles;

  wk_alloc #(
      .NUM_CORES(FV_CORES)
  ) u_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sample        (i_start),
      .i_start         (i_start),
      .i_budget        (i_budget),
      .i_quantum       (i_quantum),
      .i_core_min      (i_core_min),
      .i_core_weight   (i_core_weight),
      .i_vf            (i_vf),
      .i_core_req_level(i_core_req_level),
      .i_core_boost_req(i_core_boost_req),
      .o_core_grant    (core_grant),
      .o_core_boost_ack(core_boost_ack),
      .o_domain_target (domain_target),
      .o_domain_req    (domain_req),
      .o_done          (done),
      .o_busy          (busy),
      .o_grant_sum     (grant_sum),
      .o_budget        (budget),
      .o_pass_budget   (pass_budget),
      .o_demand_sum    (demand_sum),
      .o_scaled        (scaled),
      .o_cycles        (cycles)
  );

  // Start from reset
  initial first_r = 1'b1;
  initial checked_r = 1'b0;

  // Plain always, because the initial values above also drive these flops
  always @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      checked_r <= 1'b1;
    end
  end

  // Sum the registered grants
  always_comb begin
    grant_total = '0;
    for (int core = 0; core < FV_CORES; core++) begin
      grant_total = grant_total + TOTAL_W'(core_grant[core]);
    end
  end

  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  assume property (@(posedge i_clk) !i_start || !busy);

  // Start each pass as soon as the last one ends, where the job asks for it.
  // The allocator holds still while idle, so this loses no pass contents.
  assume property (@(posedge i_clk) !EAGER_START || !i_rst_n || (i_start == !busy));

  assert property (@(posedge i_clk) !checked_r || !i_rst_n || (grant_total <= TOTAL_W'(budget)));

  // Reach the end of a pass with a boost admitted, so that the assumptions leave passes to check
  cover property (@(posedge i_clk) i_rst_n && done && (core_boost_ack != '0) && (grant_total != '0));

endmodule
