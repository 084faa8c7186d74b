// Capping register region

module wk_regs_cap
  import wk_pkg::*;
  import wk_cap_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_sel,
    input  logic [          11:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic                  i_write,
    input  logic                  i_read,
    output logic                  o_mapped,
    output logic                  o_write_legal,
    output logic [APB_DATA_W-1:0] o_rdata,
    input  logic                  i_apply_loop,

    // Capping unit
    output cap_cfg_t                    o_cfg,
    input  budget_t                     i_budget,
    input  binding_e                    i_budget_binding,
    input  budget_t  [NUM_LIMITERS-1:0] i_outputs,
    input  budget_t  [NUM_LIMITERS-1:0] i_integral
);

  localparam logic [11:0] REG_CAP_EMERGENCY = 12'h040;
  localparam logic [11:0] REG_CAP_STATUS = 12'h044;
  localparam logic [3:0] REG_CAP_INTEGRAL = 4'h5;
  localparam logic [1:0] REG_CAP_LIMIT = 2'd0;
  localparam logic [1:0] REG_CAP_KP = 2'd1;
  localparam logic [1:0] REG_CAP_KI = 2'd2;
  localparam logic [1:0] REG_CAP_OUTPUT = 2'd3;
  localparam int ENABLE_BIT = 31;
  localparam int SHIFT_FIELD = 16;
  localparam int BINDING_FIELD = 24;
  localparam int LIMITER_W = 2;

  // Reset gains are the recommended ones for the reset windows, 1 ms for the
  // short power and the current and 1.26 s for the long power
  localparam logic [GAIN_W-1:0] KP_RESET = GAIN_W'(16'h0400);
  localparam logic [GAIN_W-1:0] KI_FAST_RESET = GAIN_W'(32605);
  localparam logic [KI_SHIFT_W-1:0] SHIFT_FAST_RESET = KI_SHIFT_W'(3);
  localparam logic [GAIN_W-1:0] KI_SLOW_RESET = GAIN_W'(26606);
  localparam logic [KI_SHIFT_W-1:0] SHIFT_SLOW_RESET = KI_SHIFT_W'(13);

  typedef enum logic [3:0] {
    CAP_NONE,
    CAP_LIMIT,
    CAP_KP,
    CAP_KI,
    CAP_OUTPUT,
    CAP_EMERGENCY,
    CAP_STATUS,
    CAP_INTEGRAL
  } cap_reg_e;

  cap_reg_e                  reg_sel;
  cap_reg_e                  reg_sel_r;
  logic     [ LIMITER_W-1:0] index_r;
  logic     [APB_DATA_W-1:0] rd_value;
  logic     [APB_DATA_W-1:0] rdata_r;

  cap_cfg_t                  shadow_r;
  cap_cfg_t                  active_r;

  // Decode the bus offset
  always_comb begin
    reg_sel = CAP_NONE;
    if (i_offset[11:6] == '0) begin
      if (i_offset[5:4] != 2'd3) begin
        unique case (i_offset[3:2])
          REG_CAP_LIMIT:  reg_sel = CAP_LIMIT;
          REG_CAP_KP:     reg_sel = CAP_KP;
          REG_CAP_KI:     reg_sel = CAP_KI;
          REG_CAP_OUTPUT: reg_sel = CAP_OUTPUT;
          default:        reg_sel = CAP_NONE;
        endcase
      end
    end else if (i_offset[11:4] == {4'h0, REG_CAP_INTEGRAL}) begin
      if (i_offset[3:2] != 2'd3) reg_sel = CAP_INTEGRAL;
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        REG_CAP_EMERGENCY: reg_sel = CAP_EMERGENCY;
        REG_CAP_STATUS:    reg_sel = CAP_STATUS;
        default:           reg_sel = CAP_NONE;
      endcase
    end
  end

  assign o_mapped = (reg_sel != CAP_NONE);
  assign o_write_legal = reg_sel inside {CAP_LIMIT, CAP_KP, CAP_KI, CAP_EMERGENCY};

  // Register the decode from the stable address. The limiter index is in
  // bits [5:4] for the limiter blocks and in bits [3:2] for the integrals.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= CAP_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : CAP_NONE;
      index_r   <= (reg_sel == CAP_INTEGRAL) ? i_offset[3:2] : i_offset[5:4];
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    for (int lane = 0; lane < NUM_LIMITERS; lane++) begin
      if (index_r == LIMITER_W'(lane)) begin
        unique case (reg_sel_r)
          CAP_LIMIT: begin
            rd_value[BUDGET_W-1:0] = shadow_r.limiter[lane].limit;
            rd_value[ENABLE_BIT]   = shadow_r.limiter[lane].enable;
          end
          CAP_KP:       rd_value[GAIN_W-1:0] = shadow_r.limiter[lane].kp;
          CAP_KI: begin
            rd_value[GAIN_W-1:0]              = shadow_r.limiter[lane].ki;
            rd_value[SHIFT_FIELD+:KI_SHIFT_W] = shadow_r.limiter[lane].ki_shift;
          end
          CAP_OUTPUT:   rd_value[BUDGET_W-1:0] = i_outputs[lane];
          CAP_INTEGRAL: rd_value[BUDGET_W-1:0] = i_integral[lane];
          default:      ;
        endcase
      end
    end
    unique case (reg_sel_r)
      CAP_EMERGENCY: rd_value[BUDGET_W-1:0] = shadow_r.emergency;
      CAP_STATUS: begin
        rd_value[BUDGET_W-1:0]     = i_budget;
        rd_value[BINDING_FIELD+:3] = i_budget_binding;
      end
      default:       ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_read) begin
      rdata_r <= rd_value;
    end
  end

  assign o_rdata = rdata_r;

  // Write the shadows, which move to the active copies at the apply edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      active_r <= '0;
      for (int lane = 0; lane < NUM_LIMITERS; lane++) begin
        shadow_r.limiter[lane].kp <= KP_RESET;
        active_r.limiter[lane].kp <= KP_RESET;
        shadow_r.limiter[lane].ki <= (lane == 1) ? KI_SLOW_RESET : KI_FAST_RESET;
        active_r.limiter[lane].ki <= (lane == 1) ? KI_SLOW_RESET : KI_FAST_RESET;
        shadow_r.limiter[lane].ki_shift <= (lane == 1) ? SHIFT_SLOW_RESET : SHIFT_FAST_RESET;
        active_r.limiter[lane].ki_shift <= (lane == 1) ? SHIFT_SLOW_RESET : SHIFT_FAST_RESET;
      end
    end else begin
      if (i_apply_loop) active_r <= shadow_r;
      if (i_write) begin
        for (int lane = 0; lane < NUM_LIMITERS; lane++) begin
          if (index_r == LIMITER_W'(lane)) begin
            unique case (reg_sel_r)
              CAP_LIMIT: begin
                shadow_r.limiter[lane].limit  <= i_wdata[BUDGET_W-1:0];
                shadow_r.limiter[lane].enable <= i_wdata[ENABLE_BIT];
              end
              CAP_KP:  shadow_r.limiter[lane].kp <= i_wdata[GAIN_W-1:0];
              CAP_KI: begin
                shadow_r.limiter[lane].ki       <= i_wdata[GAIN_W-1:0];
                shadow_r.limiter[lane].ki_shift <= i_wdata[SHIFT_FIELD+:KI_SHIFT_W];
              end
              default: ;
            endcase
          end
        end
        if (reg_sel_r == CAP_EMERGENCY) shadow_r.emergency <= i_wdata[BUDGET_W-1:0];
      end
    end
  end

  assign o_cfg = active_r;

`ifndef SYNTHESIS
  // Writes land only on writable registers
  property p_write_legal;
    @(posedge i_clk) disable iff (!i_rst_n) i_write |-> (reg_sel_r inside {
      CAP_LIMIT, CAP_KP, CAP_KI, CAP_EMERGENCY
    });
  endproperty
  a_write_legal :
  assert property (p_write_legal);

  // Limiter selects stay among the three limiters
  property p_limiter_index;
    @(posedge i_clk) disable iff (!i_rst_n) (reg_sel_r inside {
      CAP_LIMIT, CAP_KP, CAP_KI, CAP_OUTPUT, CAP_INTEGRAL
    }) |-> (index_r < LIMITER_W'(NUM_LIMITERS));
  endproperty
  a_limiter_index :
  assert property (p_limiter_index);

  // Active settings move only at the apply edge
  property p_apply_only;
    @(posedge i_clk) disable iff (!i_rst_n) !i_apply_loop |=> $stable(
        active_r
    );
  endproperty
  a_apply_only :
  assert property (p_apply_only);
`endif

endmodule
