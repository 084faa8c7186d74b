// Goertzel coefficient CORDIC

module wk_cordic
  import wk_pkg::*;
#(
    parameter int ID_W = 8
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  freq_word_t            i_word,
    input  logic       [ID_W-1:0] i_id,
    output logic                  o_valid,
    output coef_t                 o_coef,
    output logic       [ID_W-1:0] o_id
);

  // Rotations and widths
  localparam int ITERATIONS = 28;
  localparam int CORDIC_LATENCY = ITERATIONS + 2;
  localparam int OCTANT_W = 3;
  localparam int RESIDUE_W = FREQ_WORD_W - OCTANT_W;
  localparam int ANGLE_GUARD = 11;
  localparam int VECTOR_FRAC = 32;
  localparam int DATA_W = VECTOR_FRAC + 2;
  localparam int OUT_SHIFT = VECTOR_FRAC - 1 - COEF_FRAC;

  localparam int LOW_W = DATA_W / 2;
  localparam int HIGH_W = DATA_W - LOW_W;

  typedef logic signed [DATA_W-1:0] data_t;

  // Gain-compensated start vector, 0.60725293500888 at 32 fraction bits
  localparam data_t X_START = DATA_W'(64'd2608131496);
  localparam data_t OUT_HALF = DATA_W'(1) <<< (OUT_SHIFT - 1);

  // Arc tangents of 2**-i in units of 2**-35 of a turn
  localparam data_t [ITERATIONS-1:0] ARC = {
    DATA_W'(64'd41),
    DATA_W'(64'd81),
    DATA_W'(64'd163),
    DATA_W'(64'd326),
    DATA_W'(64'd652),
    DATA_W'(64'd1304),
    DATA_W'(64'd2608),
    DATA_W'(64'd5215),
    DATA_W'(64'd10430),
    DATA_W'(64'd20861),
    DATA_W'(64'd41722),
    DATA_W'(64'd83443),
    DATA_W'(64'd166886),
    DATA_W'(64'd333772),
    DATA_W'(64'd667544),
    DATA_W'(64'd1335088),
    DATA_W'(64'd2670177),
    DATA_W'(64'd5340352),
    DATA_W'(64'd10680694),
    DATA_W'(64'd21361306),
    DATA_W'(64'd42721961),
    DATA_W'(64'd85438707),
    DATA_W'(64'd170835723),
    DATA_W'(64'd341338648),
    DATA_W'(64'd680038049),
    DATA_W'(64'd1339671259),
    DATA_W'(64'd2535467245),
    DATA_W'(64'd4294967296)
  };

  // Valid and tag delay
  logic  [CORDIC_LATENCY-1:0]           valid_r;
  logic  [CORDIC_LATENCY-1:0][ID_W-1:0] id_r;

  // Octant fold
  logic  [     RESIDUE_W : 0]           residue;
  logic                                 use_sine_nxt;
  logic                                 negate_nxt;

  // Angle stages, one rotation ahead of the vector. Entry k holds angle k
  // and the direction of rotation k.
  data_t [    ITERATIONS-2:1]           z_r;
  logic  [    ITERATIONS-1:1]           turn_r;

  // Vector stages, entry 0 after the fold. The cross terms and the carry
  // hold the stage's direction already.
  data_t [      ITERATIONS:0]           x_r;
  data_t [      ITERATIONS:0]           y_r;
  data_t [    ITERATIONS-1:0]           x_cross_r;
  data_t [    ITERATIONS-1:0]           y_cross_r;
  logic  [    ITERATIONS-1:0]           carry_r;
  logic  [      ITERATIONS:0]           use_sine_r;
  logic  [      ITERATIONS:0]           negate_r;

  // Output stage
  data_t                                picked;
  data_t                                rounded;
  coef_t                                coef_r;

  // Delay valid and tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CORDIC_LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    id_r <= {id_r[CORDIC_LATENCY-2:0], i_id};
  end

  // Fold the angle into the first octant
  always_comb begin
    logic [OCTANT_W-1:0] octant;
    octant = i_word[FREQ_WORD_W-1-:OCTANT_W];
    if (octant[0]) begin
      residue = (RESIDUE_W + 1)'(1) << RESIDUE_W;
      residue = residue - {1'b0, i_word[RESIDUE_W-1:0]};
    end else begin
      residue = {1'b0, i_word[RESIDUE_W-1:0]};
    end
    use_sine_nxt = octant[0] ^ octant[1];
    negate_nxt   = (octant == 3'd2) || (octant == 3'd3) || (octant == 3'd4) || (octant == 3'd5);
  end

  // Take the first rotation of the angle at the fold. The folded angle is
  // never negative and the first arc is an eighth of a turn, so the angle
  // after it is the residue less an eighth, and the next direction is up
  // only at exactly an eighth. The first rotation of the vector is always up.
  always_ff @(posedge i_clk) begin
    z_r[1]        <= (DATA_W'(residue) - (DATA_W'(1) <<< RESIDUE_W)) <<< ANGLE_GUARD;
    turn_r[1]     <= residue[RESIDUE_W];
    x_r[0]        <= X_START;
    y_r[0]        <= '0;
    x_cross_r[0]  <= X_START;
    y_cross_r[0]  <= '1;
    carry_r[0]    <= 1'b1;
    use_sine_r[0] <= use_sine_nxt;
    negate_r[0]   <= negate_nxt;
  end

  // Step the angle and take the next direction from it
  for (genvar step = 1; step < ITERATIONS - 1; step++) begin : g_angle
    localparam data_t DOWN = -ARC[step];
    localparam data_t UP = ARC[step];

    // Form both steps side by side, each in two halves, and pick one by the
    // registered direction. Chosen by the angle's own sign ahead of a single
    // adder, the sign's fan-out and a full-width carry chain missed the clock
    // at 16 sites.
    logic [LOW_W:0] down_low;
    logic [LOW_W:0] up_low;
    logic [HIGH_W-1:0] down_high_carry;
    logic [HIGH_W-1:0] down_high_plain;
    logic [HIGH_W-1:0] up_high_carry;
    logic [HIGH_W-1:0] up_high_plain;
    data_t z_down;
    data_t z_up;
    data_t z_next;
    assign down_low = {1'b0, z_r[step][LOW_W-1:0]} + {1'b0, DOWN[LOW_W-1:0]};
    assign up_low = {1'b0, z_r[step][LOW_W-1:0]} + {1'b0, UP[LOW_W-1:0]};
    assign down_high_plain = z_r[step][DATA_W-1:LOW_W] + DOWN[DATA_W-1:LOW_W];
    assign down_high_carry = z_r[step][DATA_W-1:LOW_W] + DOWN[DATA_W-1:LOW_W] + HIGH_W'(1);
    assign up_high_plain = z_r[step][DATA_W-1:LOW_W] + UP[DATA_W-1:LOW_W];
    assign up_high_carry = z_r[step][DATA_W-1:LOW_W] + UP[DATA_W-1:LOW_W] + HIGH_W'(1);
    assign z_down = {down_low[LOW_W] ? down_high_carry : down_high_plain, down_low[LOW_W-1:0]};
    assign z_up = {up_low[LOW_W] ? up_high_carry : up_high_plain, up_low[LOW_W-1:0]};
    assign z_next = turn_r[step] ? z_down : z_up;

    always_ff @(posedge i_clk) begin
      turn_r[step+1] <= z_next >= 0;
    end

    // The angle after the last direction is not needed
    if (step < ITERATIONS - 2) begin : g_keep
      always_ff @(posedge i_clk) begin
        z_r[step+1] <= z_next;
      end
    end
  end

  // Rotate one step per stage
  for (genvar stage = 0; stage < ITERATIONS; stage++) begin : g_stage
    data_t x_shift;
    data_t y_shift;
    assign x_shift = x_cross_r[stage] >>> stage;
    assign y_shift = y_cross_r[stage] >>> stage;

    // Add each half on its own and pick the upper sum by the lower carry. A
    // single carry chain over the whole word was the slowest path of the design.
    logic [LOW_W:0] x_low;
    logic [LOW_W:0] y_low;
    logic [HIGH_W-1:0] x_high_carry;
    logic [HIGH_W-1:0] x_high_plain;
    logic [HIGH_W-1:0] y_high_carry;
    logic [HIGH_W-1:0] y_high_plain;
    data_t x_sum;
    data_t y_sum;
    assign x_low = {1'b0, x_r[stage][LOW_W-1:0]} + {1'b0, y_shift[LOW_W-1:0]} +
        (LOW_W + 1)'(carry_r[stage]);
    assign y_low = {1'b0, y_r[stage][LOW_W-1:0]} + {1'b0, x_shift[LOW_W-1:0]} +
        (LOW_W + 1)'(!carry_r[stage]);
    assign x_high_plain = x_r[stage][DATA_W-1:LOW_W] + y_shift[DATA_W-1:LOW_W];
    assign x_high_carry = x_r[stage][DATA_W-1:LOW_W] + y_shift[DATA_W-1:LOW_W] + HIGH_W'(1);
    assign y_high_plain = y_r[stage][DATA_W-1:LOW_W] + x_shift[DATA_W-1:LOW_W];
    assign y_high_carry = y_r[stage][DATA_W-1:LOW_W] + x_shift[DATA_W-1:LOW_W] + HIGH_W'(1);
    assign x_sum = {x_low[LOW_W] ? x_high_carry : x_high_plain, x_low[LOW_W-1:0]};
    assign y_sum = {y_low[LOW_W] ? y_high_carry : y_high_plain, y_low[LOW_W-1:0]};

    always_ff @(posedge i_clk) begin
      x_r[stage+1] <= x_sum;
      y_r[stage+1] <= y_sum;
      use_sine_r[stage+1] <= use_sine_r[stage];
      negate_r[stage+1] <= negate_r[stage];
    end

    // Apply the next direction to the cross terms after the sum, where it
    // arrives long before the sum does. Taken at the adders' inputs, its
    // fan-out of 68 started the slowest path of the unit.
    if (stage < ITERATIONS - 1) begin : g_next
      always_ff @(posedge i_clk) begin
        x_cross_r[stage+1] <= x_sum ^ {DATA_W{!turn_r[stage+1]}};
        y_cross_r[stage+1] <= y_sum ^ {DATA_W{turn_r[stage+1]}};
        carry_r[stage+1]   <= turn_r[stage+1];
      end
    end
  end

  // Pick cosine or sine, negate and round to the coefficient
  assign picked = use_sine_r[ITERATIONS] ? y_r[ITERATIONS] : x_r[ITERATIONS];

  always_comb begin
    if (negate_r[ITERATIONS]) begin
      rounded = (~picked) + OUT_HALF + DATA_W'(1);
    end else begin
      rounded = picked + OUT_HALF;
    end
  end

  always_ff @(posedge i_clk) begin
    coef_r <= COEF_W'(rounded >>> OUT_SHIFT);
  end

  assign o_valid = valid_r[CORDIC_LATENCY-1];
  assign o_coef  = coef_r;
  assign o_id    = id_r[CORDIC_LATENCY-1];

  // Checks
`ifndef SYNTHESIS
  initial begin
    assert (CORDIC_LATENCY <= 32)
    else $error("wk_cordic: latency %0d is past the apply margin", CORDIC_LATENCY);
  end

  a_valid_known :
  assert property (@(posedge i_clk) !i_rst_n || !$isunknown(o_valid));

  a_coef_range :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid ||
      ((o_coef <= coef_t'(2 <<< COEF_FRAC)) && (o_coef >= -coef_t'(2 <<< COEF_FRAC))));

  // Each direction follows the sign of its angle
  for (genvar step = 1; step < ITERATIONS - 1; step++) begin : g_check_turn
    a_turn_sign :
    assert property (@(posedge i_clk) !i_rst_n || turn_r[step] == (z_r[step] >= 0));
  end

  // The cross terms are the vector with the stage's direction applied
  for (genvar stage = 1; stage < ITERATIONS; stage++) begin : g_check_cross
    a_cross_terms :
    assert property (@(posedge i_clk) !i_rst_n ||
        (x_cross_r[stage] == (x_r[stage] ^ {DATA_W{!carry_r[stage]}})) &&
        (y_cross_r[stage] == (y_r[stage] ^ {DATA_W{carry_r[stage]}})));
  end
`endif

endmodule
