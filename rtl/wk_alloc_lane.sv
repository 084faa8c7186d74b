// Allocation search lane of one core

module wk_alloc_lane
  import wk_pkg::*;
#(
    parameter int ACC_W = 32
) (
    input  logic                i_clk,
    input  logic                i_capture,
    input  power_t              i_min,
    input  weight_t             i_weight,
    input  logic                i_demand_en,
    input  power_t              i_demand,
    input  logic                i_init,
    input  logic                i_scaled,
    input  logic                i_update,
    input  logic                i_fits,
    input  logic                i_grant_en,
    input  logic                i_boost_en,
    input  logic                i_boost_ack,
    input  power_t              i_quantum,
    input  logic                i_leaf_min,
    input  logic                i_leaf_grant,
    output logic    [ACC_W-1:0] o_leaf,
    output logic    [POWER_W:0] o_grant,
    output power_t              o_min,
    output power_t              o_excess,
    output logic    [ACC_W-1:0] o_held
);

  localparam int LAMBDA_W = LAMBDA_INT_W + LAMBDA_FRAC_W;
  localparam int EXCESS_W = POWER_W + LAMBDA_FRAC_W;

  power_t                            min_r;
  power_t                            excess_r;
  weight_t                           weight_r;
  logic    [              ACC_W-1:0] acc_r;
  logic    [              ACC_W-1:0] step_r;
  logic    [              ACC_W-1:0] trial_r;
  logic    [              POWER_W:0] grant_r;

  logic    [              POWER_W:0] spare;
  logic    [           EXCESS_W-1:0] excess_fixed;
  logic    [              ACC_W-1:0] term;
  logic    [ACC_W-LAMBDA_FRAC_W-1:0] share;
  power_t                            share_clip;
  logic    [              POWER_W:0] boosted;

  // Split the demand into the minimum in force and the excess
  assign spare = {1'b0, i_demand} - {1'b0, min_r};

  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      min_r    <= i_min;
      weight_r <= i_weight;
    end else if (i_demand_en) begin
      if (spare[POWER_W]) begin
        min_r    <= i_demand;
        excess_r <= '0;
      end else begin
        excess_r <= spare[POWER_W-1:0];
      end
    end
  end

  // Accumulate lambda x w or s x m one bit at a time
  always_ff @(posedge i_clk) begin
    if (i_init) begin
      acc_r <= '0;
      if (i_scaled) begin
        step_r <= ACC_W'(min_r) << (SCALE_FRAC_W - 1);
      end else begin
        step_r <= ACC_W'(weight_r) << (LAMBDA_W - 1);
      end
    end else if (i_update) begin
      if (i_fits) begin
        acc_r <= trial_r;
      end
      step_r <= step_r >> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    trial_r <= acc_r + step_r;
  end

  // Clip the trial share at the excess
  assign excess_fixed = {excess_r, LAMBDA_FRAC_W'(0)};

  always_comb begin
    if (i_scaled || trial_r < ACC_W'(excess_fixed)) begin
      term = trial_r;
    end else begin
      term = ACC_W'(excess_fixed);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_leaf_min) begin
      o_leaf <= ACC_W'(min_r);
    end else if (i_leaf_grant) begin
      o_leaf <= ACC_W'(grant_r);
    end else begin
      o_leaf <= term;
    end
  end

  // Round the grant down, then add the boost quantum. The grant keeps the
  // carry of the boost, so the domain sums and the total see the full value.
  assign share = acc_r[ACC_W-1:LAMBDA_FRAC_W];
  assign share_clip = (share < (ACC_W - LAMBDA_FRAC_W)'(excess_r)) ? share[POWER_W-1:0] : excess_r;
  assign boosted = grant_r + {1'b0, i_quantum};

  always_ff @(posedge i_clk) begin
    if (i_grant_en) begin
      if (i_scaled) begin
        grant_r <= {1'b0, acc_r[ACC_W-1-:POWER_W]};
      end else begin
        grant_r <= {1'b0, min_r} + {1'b0, share_clip};
      end
    end else if (i_boost_en && i_boost_ack) begin
      grant_r <= boosted;
    end
  end

  assign o_grant = grant_r;

  // Expose the demand split and the accepted term for the allocator checks
  assign o_min = min_r;
  assign o_excess = excess_r;
  assign o_held = (i_scaled || acc_r < ACC_W'(excess_fixed)) ? acc_r : ACC_W'(excess_fixed);

endmodule
