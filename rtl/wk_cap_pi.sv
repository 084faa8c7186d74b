// PI limiter lane

module wk_cap_pi
  import wk_pkg::*;
  import wk_cap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Step controls
    input logic i_capture,
    input logic i_take_p,
    input logic i_take_k,
    input logic i_publish,
    input logic i_windup,
    input logic i_restart,

    // Operands
    input logic    [     AVG_W-1:0] i_average,
    input budget_t                  i_limit,
    input logic    [KI_SHIFT_W-1:0] i_ki_shift,
    input logic    [          39:0] i_product,

    // Budget in force for the anti-windup step
    input logic    i_binding,
    input budget_t i_budget,
    input budget_t i_ceiling,

    output logic    [ERROR_W-1:0] o_error,
    output budget_t               o_output,
    output budget_t               o_integral
);

  localparam int PRODUCT_W = ERROR_W + GAIN_W;
  localparam int LIMIT_FRAC = 8;
  localparam int DIFF_W = AVG_W + 1;
  localparam int IPRIME_W = INTEG_W + 2;
  localparam int SUM_W = INTEG_W + 4;
  localparam logic [ERROR_W-1:0] ERROR_MAX = '1;
  localparam budget_t OUTPUT_MAX = '1;

  logic    [  ERROR_W-1:0] error_r;
  logic    [    AVG_W-1:0] average_r;
  logic                    capture_r;
  logic                    negative_r;
  logic    [PRODUCT_W-1:0] prop_r;
  logic    [PRODUCT_W-1:0] integ_step_r;
  logic                    step_valid_r;
  logic    [ IPRIME_W-1:0] iprime_r;
  logic                    iprime_valid_r;
  logic    [    SUM_W-1:0] sum_r;
  logic                    sum_valid_r;
  budget_t                 work_r;
  budget_t                 output_r;
  logic    [  INTEG_W-1:0] integ_r;

  // Hold the average, then form the error magnitude and sign, saturated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      average_r <= '0;
      capture_r <= 1'b0;
    end else begin
      capture_r <= i_capture;
      if (i_capture) average_r <= i_average;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r    <= '0;
      negative_r <= 1'b0;
    end else if (capture_r) begin
      logic [DIFF_W-1:0] up;
      logic [DIFF_W-1:0] down;
      logic [DIFF_W-1:0] limit;
      logic [DIFF_W-1:0] magnitude;
      limit = DIFF_W'({i_limit, LIMIT_FRAC'(0)});
      up = limit - {1'b0, average_r};
      down = {1'b0, average_r} - limit;
      magnitude = up[DIFF_W-1] ? down : up;
      negative_r <= up[DIFF_W-1];
      error_r <= (magnitude > DIFF_W'(ERROR_MAX)) ? ERROR_MAX : magnitude[ERROR_W-1:0];
    end
  end

  assign o_error = error_r;

  // Gain products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prop_r       <= '0;
      integ_step_r <= '0;
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= i_take_k;
      if (i_take_p) prop_r <= i_product;
      if (i_take_k) integ_step_r <= i_product >> i_ki_shift;
    end
  end

  // Integrator candidate, then the sum with the proportional term, then the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iprime_r       <= '0;
      iprime_valid_r <= 1'b0;
      sum_r          <= '0;
      sum_valid_r    <= 1'b0;
      work_r         <= '1;
    end else begin
      iprime_valid_r <= step_valid_r;
      sum_valid_r    <= iprime_valid_r;

      if (step_valid_r) begin
        if (negative_r) begin
          iprime_r <= IPRIME_W'(integ_r) - IPRIME_W'(integ_step_r);
        end else begin
          iprime_r <= IPRIME_W'(integ_r) + IPRIME_W'(integ_step_r);
        end
      end

      if (iprime_valid_r) begin
        if (negative_r) begin
          sum_r <= SUM_W'($signed(iprime_r)) - SUM_W'({prop_r, LIMIT_FRAC'(0)});
        end else begin
          sum_r <= SUM_W'($signed(iprime_r)) + SUM_W'({prop_r, LIMIT_FRAC'(0)});
        end
      end

      if (sum_valid_r) begin
        if (sum_r[SUM_W-1]) begin
          work_r <= '0;
        end else if (sum_r[SUM_W-2:INTEG_W] != '0) begin
          work_r <= OUTPUT_MAX;
        end else begin
          work_r <= sum_r[INTEG_W-1:INTEG_FRAC];
        end
      end
    end
  end

  // Publish the output, then rewrite the integrator from the budget in force.
  // A restart after the enable is applied outranks both, although the two
  // never meet while settings move only at strobe edges.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      output_r <= '1;
      integ_r  <= '0;
    end else if (i_restart) begin
      output_r <= i_ceiling;
      integ_r  <= {i_ceiling, INTEG_FRAC'(0)};
    end else begin
      if (i_publish) output_r <= work_r;
      if (i_windup) begin
        if (!i_binding) begin
          integ_r <= {i_budget, INTEG_FRAC'(0)};
        end else if (iprime_r[IPRIME_W-1]) begin
          integ_r <= '0;
        end else if (iprime_r > IPRIME_W'({i_ceiling, INTEG_FRAC'(0)})) begin
          integ_r <= {i_ceiling, INTEG_FRAC'(0)};
        end else begin
          integ_r <= iprime_r[INTEG_W-1:0];
        end
      end
    end
  end

  assign o_output   = output_r;
  assign o_integral = integ_r[INTEG_W-1:INTEG_FRAC];

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // A binding integrator stays within the ceiling
  property p_binding_clamp;
    @(posedge i_clk) disable iff (!i_rst_n) i_windup && !i_restart && i_binding |=> integ_r <= {$past(
        i_ceiling
    ), INTEG_FRAC'(0)};
  endproperty
  a_binding_clamp :
  assert property (p_binding_clamp);

  // A restart starts the lane from the ceiling
  property p_restart_ceiling;
    @(posedge i_clk) disable iff (!i_rst_n) i_restart |=> (output_r == $past(
        i_ceiling
    )) && (integ_r == {$past(
        i_ceiling
    ), INTEG_FRAC'(0)});
  endproperty
  a_restart_ceiling :
  assert property (p_restart_ceiling);

  // A lane that does not bind tracks the budget
  property p_track_budget;
    @(posedge i_clk) disable iff (!i_rst_n) i_windup && !i_restart && !i_binding |=> integ_r == {$past(
        i_budget
    ), INTEG_FRAC'(0)};
  endproperty
  a_track_budget :
  assert property (p_track_budget);
`endif

endmodule
