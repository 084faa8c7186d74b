// Per-core LDO control

module wk_ldo
  import wk_pkg::*;
  import wk_ldo_pkg::*;
#(
    parameter int NUM_CORES = 32
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  ldo_cfg_t                             i_cfg,
    input  ldo_core_cfg_t    [    NUM_CORES-1:0] i_core_cfg,
    input  vid_t             [  NUM_DOMAINS-1:0] i_nominal_vid,
    input  logic             [  NUM_DOMAINS-1:0] i_ready,
    input  logic             [    NUM_CORES-1:0] i_fault_sync,
    input  logic             [    NUM_CORES-1:0] i_fault_clear,
    input  logic             [    NUM_CORES-1:0] i_regulate,
    input  logic                                 i_event_ready,
    output logic             [    NUM_CORES-1:0] o_allow,
    output logic             [    NUM_CORES-1:0] o_stall,
    output vid_t             [    NUM_CORES-1:0] o_vid,
    output vid_t             [  NUM_DOMAINS-1:0] o_held_vid,
    output ldo_core_status_t [    NUM_CORES-1:0] o_status,
    output logic             [    NUM_CORES-1:0] o_fault,
    output logic                                 o_fault_set,
    output logic                                 o_event_valid,
    output logic             [EVENT_INDEX_W-1:0] o_event_core
);

  localparam int LANES = (NUM_CORES + NUM_DOMAINS - 1) / NUM_DOMAINS;
  localparam int LEAVES = 1 << $clog2(LANES);

  logic [    NUM_CORES-1:0] switched;
  logic [    NUM_CORES-1:0] fault_edge;
  vid_t [    NUM_CORES-1:0] held;
  logic [    NUM_CORES-1:0] pending_r;
  logic [    NUM_CORES-1:0] pending_nxt;
  logic [    NUM_CORES-1:0] lowest;
  logic [EVENT_INDEX_W-1:0] lowest_index;
  logic                     taken;
  vid_t [NUM_DOMAINS-1:0][LEAVES-1:0] held_tree;

  // One lane per core
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_lane
    localparam logic [DOMAIN_W-1:0] DOMAIN = core_domain(c, NUM_CORES);

    wk_ldo_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (i_cfg),
        .i_core_cfg   (i_core_cfg[c]),
        .i_nominal_vid(i_nominal_vid[DOMAIN]),
        .i_ready      (i_ready[DOMAIN]),
        .i_fault_sync (i_fault_sync[c]),
        .i_fault_clear(i_fault_clear[c]),
        .i_regulate   (i_regulate[c]),
        .o_allow      (o_allow[c]),
        .o_stall      (o_stall[c]),
        .o_vid        (o_vid[c]),
        .o_held       (held[c]),
        .o_switched   (switched[c]),
        .o_fault      (o_fault[c]),
        .o_fault_set  (fault_edge[c])
    );

    always_comb begin
      o_status[c] = '0;
      o_status[c].held = held[c];
      o_status[c].switched = switched[c];
      o_status[c].fault = o_fault[c];
      o_status[c].regulate = i_regulate[c];
      o_status[c].setpoint = o_vid[c];
    end
  end

  // Take the lowest held value of each domain
  // The lanes give their held values from registers, and the sequencers use this minimum in the
  // same cycle. A registered minimum would lag a falling held value by one edge, so the minimum
  // is a balanced tree of depth log2 of the lanes per domain to keep that path short.
  always_comb begin
    held_tree = {(NUM_DOMAINS * LEAVES) {HELD_NONE}};
    for (int c = 0; c < NUM_CORES; c++) begin
      held_tree[core_domain(c, NUM_CORES)][c%LANES] = held[c];
    end

    for (int width = LEAVES / 2; width > 0; width /= 2) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int i = 0; i < width; i++) begin
          held_tree[d][i] = (held_tree[d][2*i+1] < held_tree[d][2*i]) ? held_tree[d][2*i+1] :
              held_tree[d][2*i];
        end
      end
    end

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      o_held_vid[d] = held_tree[d][0];
    end
  end

  // Offer the lowest pending core
  assign lowest = pending_r & (~pending_r + 1'b1);

  always_comb begin
    lowest_index = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (lowest[c]) begin
        lowest_index = lowest_index | EVENT_INDEX_W'(c);
      end
    end
  end

  // Drop the taken core, then add this edge's faults
  assign taken = i_event_ready && (pending_r != '0);
  assign pending_nxt = (pending_r & ~(taken ? lowest : '0)) | fault_edge;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  assign o_fault_set   = fault_edge != '0;
  assign o_event_valid = pending_r != '0;
  assign o_event_core  = lowest_index;

`ifndef SYNTHESIS
  logic                   past_live_r;
  logic                   held_within;
  logic [NUM_DOMAINS-1:0] domain_used;
  logic [NUM_DOMAINS-1:0] held_found;
  logic [NUM_DOMAINS-1:0] held_exact;
  logic [  NUM_CORES-1:0] offer_bit;
  logic [  NUM_CORES-1:0] below_offer;

  always_ff @(posedge i_clk) begin
    past_live_r <= i_rst_n;
  end

  always_comb begin
    held_within = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (o_held_vid[core_domain(c, NUM_CORES)] > held[c]) begin
        held_within = 1'b0;
      end
    end
  end

  // A domain's held VID is never above what any of its cores hold
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_within)
  else $error("domain held VID above a lane's held value");

  // Look for a lane that holds its domain's held VID
  always_comb begin
    domain_used = '0;
    held_found  = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      domain_used[core_domain(c, NUM_CORES)] = 1'b1;
      if (held[c] == o_held_vid[core_domain(c, NUM_CORES)]) begin
        held_found[core_domain(c, NUM_CORES)] = 1'b1;
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      held_exact[d] = domain_used[d] ? held_found[d] : (o_held_vid[d] == HELD_NONE);
    end
  end

  // A domain's held VID is held by one of its lanes, or is 255 with no cores
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_exact == '1)
  else $error("domain held VID is not the lowest held value of its lanes");

  // Every fault edge joins the mask
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !past_live_r || (($past(
      fault_edge
  ) & ~pending_r) == '0))
  else $error("fault edge missing from the pending mask");

  // A pending core leaves the mask only when it is taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !past_live_r || (($past(
      pending_r & ~(taken ? lowest : '0)
  ) & ~pending_r) == '0))
  else $error("pending LDO fault lost");

  // The offered core is pending and no lower core is
  assign offer_bit   = NUM_CORES'(1) << o_event_core;
  assign below_offer = offer_bit - 1'b1;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_event_valid || (((pending_r & offer_bit) != '0) && ((pending_r & below_offer) == '0)))
  else $error("offered core is not the lowest pending core");
`endif

endmodule
