// DVFS sequencers

module wk_dvfs
  import wk_pkg::*;
#(
    parameter int NUM_CORES = 32
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  dvfs_cfg_t                             i_cfg,
    input  vf_entry_t           [ NUM_LEVELS-1:0] i_vf,
    input  logic                                  i_vf_pending,
    input  level_t              [NUM_DOMAINS-1:0] i_domain_target,
    input  logic                [NUM_DOMAINS-1:0] i_fault_clear,
    input  logic                                  i_stray_clear,
    input  vid_t                [NUM_DOMAINS-1:0] i_held_vid,
    output logic                [NUM_DOMAINS-1:0] o_vr_cmd_valid,
    output vid_t                [NUM_DOMAINS-1:0] o_vr_cmd_vid,
    input  logic                [NUM_DOMAINS-1:0] i_vr_cmd_ready,
    input  logic                [NUM_DOMAINS-1:0] i_vr_rsp_valid,
    input  vid_t                [NUM_DOMAINS-1:0] i_vr_rsp_vid,
    input  logic                [NUM_DOMAINS-1:0] i_vr_rsp_error,
    output logic                [NUM_DOMAINS-1:0] o_cg_cmd_valid,
    output ratio_t              [NUM_DOMAINS-1:0] o_cg_cmd_ratio,
    input  logic                [NUM_DOMAINS-1:0] i_cg_cmd_ready,
    input  logic                [NUM_DOMAINS-1:0] i_cg_rsp_valid,
    input  ratio_t              [NUM_DOMAINS-1:0] i_cg_rsp_ratio,
    input  logic                [NUM_DOMAINS-1:0] i_cg_rsp_error,
    output vid_t                [NUM_DOMAINS-1:0] o_nominal_vid,
    output logic                [NUM_DOMAINS-1:0] o_ready,
    output dvfs_domain_status_t [NUM_DOMAINS-1:0] o_status,
    output logic                                  o_active,
    output logic                [NUM_DOMAINS-1:0] o_fault_set,
    output logic                [  COUNTER_W-1:0] o_stray_count,
    output logic                                  o_stray_event
);

  // Up to two stray responses per domain in one cycle
  localparam int STRAY_SUM_W = $clog2(2 * NUM_DOMAINS + 1);
  localparam logic [COUNTER_W-1:0] STRAY_MAX = '1;

  logic [NUM_DOMAINS-1:0] busy;
  logic [NUM_DOMAINS-1:0] vr_stray;
  logic [NUM_DOMAINS-1:0] cg_stray;
  logic [NUM_DOMAINS-1:0] vr_stray_r;
  logic [NUM_DOMAINS-1:0] cg_stray_r;
  logic [STRAY_SUM_W-1:0] stray_sum;
  logic [COUNTER_W:0] stray_total;
  logic [COUNTER_W-1:0] stray_seen;
  logic [COUNTER_W-1:0] stray_count_r;
  logic [COUNTER_W-1:0] stray_count_nxt;

  // Build one sequencer per domain
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    wk_dvfs_seq #(
        .HAS_CORES(domain_cores(domain, NUM_CORES) != 0)
    ) u_seq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cfg         (i_cfg),
        .i_vf          (i_vf),
        .i_vf_pending  (i_vf_pending),
        .i_target      (i_domain_target[domain]),
        .i_fault_clear (i_fault_clear[domain]),
        .i_held_vid    (i_held_vid[domain]),
        .o_vr_cmd_valid(o_vr_cmd_valid[domain]),
        .o_vr_cmd_vid  (o_vr_cmd_vid[domain]),
        .i_vr_cmd_ready(i_vr_cmd_ready[domain]),
        .i_vr_rsp_valid(i_vr_rsp_valid[domain]),
        .i_vr_rsp_vid  (i_vr_rsp_vid[domain]),
        .i_vr_rsp_error(i_vr_rsp_error[domain]),
        .o_cg_cmd_valid(o_cg_cmd_valid[domain]),
        .o_cg_cmd_ratio(o_cg_cmd_ratio[domain]),
        .i_cg_cmd_ready(i_cg_cmd_ready[domain]),
        .i_cg_rsp_valid(i_cg_rsp_valid[domain]),
        .i_cg_rsp_ratio(i_cg_rsp_ratio[domain]),
        .i_cg_rsp_error(i_cg_rsp_error[domain]),
        .o_nominal_vid (o_nominal_vid[domain]),
        .o_status      (o_status[domain]),
        .o_busy        (busy[domain]),
        .o_ready       (o_ready[domain]),
        .o_fault_set   (o_fault_set[domain]),
        .o_vr_stray    (vr_stray[domain]),
        .o_cg_stray    (cg_stray[domain])
    );
  end

  // Count every stray response of the cycle
  // The strays are registered raw and summed a cycle later, off the response input path. The
  // count shown adds that pending sum, so a read still includes the strays of the last edge.
  always_comb begin
    stray_sum = '0;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      stray_sum = stray_sum + STRAY_SUM_W'(vr_stray_r[domain]) + STRAY_SUM_W'(cg_stray_r[domain]);
    end
  end

  // Saturate the shown count
  assign stray_total = {1'b0, stray_count_r} + (COUNTER_W + 1)'(stray_sum);
  assign stray_seen = stray_total[COUNTER_W] ? STRAY_MAX : stray_total[COUNTER_W-1:0];

  // Drop the shown count on a write, keeping this cycle's strays pending
  assign stray_count_nxt = i_stray_clear ? '0 : stray_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vr_stray_r <= '0;
      cg_stray_r <= '0;
      stray_count_r <= '0;
    end else begin
      vr_stray_r <= vr_stray;
      cg_stray_r <= cg_stray;
      stray_count_r <= stray_count_nxt;
    end
  end

  assign o_stray_count = stray_seen;
  assign o_stray_event = |{vr_stray, cg_stray};
  assign o_active = i_cfg.enable || (|busy);

`ifndef SYNTHESIS

  // Stray count never wraps and counts every stray of the last edge
  // verilog_format: off
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(i_rst_n && !i_stray_clear) || (o_stray_count >= $past(o_stray_count)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(i_rst_n) || ($past(o_stray_event) == (stray_sum != '0)));
  // verilog_format: on

`endif

endmodule
