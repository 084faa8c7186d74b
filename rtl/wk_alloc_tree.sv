// Allocation adder tree

module wk_alloc_tree #(
    parameter int NUM_LEAVES = 32,
    parameter int LEAF_W = 32,
    parameter int LEVELS_PER_STAGE = 2,
    parameter int TAP_LEVEL = 0,
    localparam int LEVELS = $clog2(NUM_LEAVES),
    localparam int SUM_W = LEAF_W + LEVELS,
    localparam int TAP_NODES = (1 << LEVELS) >> TAP_LEVEL
) (
    input  logic                              i_clk,
    input  logic [NUM_LEAVES-1:0][LEAF_W-1:0] i_leaf,
    output logic [     SUM_W-1:0]             o_sum,
    output logic [ TAP_NODES-1:0][ SUM_W-1:0] o_tap
);

  localparam int WIDTH = 1 << LEVELS;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = WIDTH >> level;
    localparam bit REGISTERED = (level > 0) && ((level % LEVELS_PER_STAGE == 0) || (level == LEVELS));

    logic [NODES-1:0][SUM_W-1:0] node;

    if (level == 0) begin : g_leaves
      // Pad the leaves to a power of two
      for (genvar index = 0; index < NODES; index++) begin : g_leaf
        if (index < NUM_LEAVES) begin : g_used
          assign node[index] = SUM_W'(i_leaf[index]);
        end else begin : g_pad
          assign node[index] = '0;
        end
      end
    end else begin : g_adders
      logic [NODES-1:0][SUM_W-1:0] pair_sum;

      for (genvar index = 0; index < NODES; index++) begin : g_add
        assign pair_sum[index] = g_level[level-1].node[2*index] + g_level[level-1].node[2*index+1];
      end

      if (REGISTERED) begin : g_stage
        always_ff @(posedge i_clk) begin
          node <= pair_sum;
        end
      end else begin : g_comb
        assign node = pair_sum;
      end
    end
  end

  assign o_sum = g_level[LEVELS].node[0];

  // Register the tap where its level is not a stage boundary
  if (TAP_LEVEL == 0 || TAP_LEVEL % LEVELS_PER_STAGE == 0 || TAP_LEVEL == LEVELS) begin : g_tap_direct
    assign o_tap = g_level[TAP_LEVEL].node;
  end else begin : g_tap_stage
    always_ff @(posedge i_clk) begin
      o_tap <= g_level[TAP_LEVEL].node;
    end
  end

endmodule
