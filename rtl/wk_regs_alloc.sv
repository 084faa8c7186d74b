// Allocation register region

module wk_regs_alloc
  import wk_pkg::*;
#(
    parameter int NUM_CORES = 32
) (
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

    // Allocation unit, active loop group
    output budget_t                      o_budget_ceil,
    output power_t                       o_boost_quantum,
    output power_t  [     NUM_CORES-1:0] o_core_min,
    output weight_t [     NUM_CORES-1:0] o_core_weight,
    input  power_t  [     NUM_CORES-1:0] i_core_grant,
    input  level_t  [   NUM_DOMAINS-1:0] i_domain_target,
    input  level_t  [   NUM_DOMAINS-1:0] i_domain_req,
    input  budget_t                      i_grant_sum,
    input  budget_t                      i_alloc_budget,
    input  logic                         i_scaled,
    input  logic    [ALLOC_CYCLES_W-1:0] i_alloc_cycles
);

  localparam int INDEX_W = 6;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);

  typedef enum logic [3:0] {
    ALLOC_NONE,
    ALLOC_BUDGET_CEIL,
    ALLOC_BOOST_QUANTUM,
    ALLOC_STATUS,
    ALLOC_GRANT_SUM,
    ALLOC_BUDGET,
    ALLOC_CORE_MIN,
    ALLOC_CORE_WEIGHT,
    ALLOC_CORE_GRANT,
    ALLOC_DOMAIN_TARGET
  } alloc_reg_e;

  alloc_reg_e                  reg_sel;
  logic       [   INDEX_W-1:0] reg_index;
  alloc_reg_e                  reg_sel_r;
  logic       [   INDEX_W-1:0] index_r;
  logic       [APB_DATA_W-1:0] rd_value;
  logic       [APB_DATA_W-1:0] rdata_r;

  budget_t                     budget_ceil_shadow_r;
  budget_t                     budget_ceil_r;
  power_t                      quantum_shadow_r;
  power_t                      quantum_r;
  power_t     [ NUM_CORES-1:0] core_min_shadow_r;
  power_t     [ NUM_CORES-1:0] core_min_r;
  weight_t    [ NUM_CORES-1:0] core_weight_shadow_r;
  weight_t    [ NUM_CORES-1:0] core_weight_r;

  // Decode the bus offset
  always_comb begin
    reg_sel   = ALLOC_NONE;
    reg_index = '0;
    unique case (i_offset[11:8])
      REG_CORE_MIN[11:8], REG_CORE_WEIGHT[11:8], REG_CORE_GRANT[11:8]: begin
        reg_index = i_offset[7:2];
        if (32'(reg_index) < NUM_CORES) begin
          unique case (i_offset[11:8])
            REG_CORE_MIN[11:8]:    reg_sel = ALLOC_CORE_MIN;
            REG_CORE_WEIGHT[11:8]: reg_sel = ALLOC_CORE_WEIGHT;
            default:               reg_sel = ALLOC_CORE_GRANT;
          endcase
        end
      end
      REG_DOMAIN_TARGET[11:8]: begin
        reg_index = INDEX_W'(i_offset[4:2]);
        if (i_offset[7:5] == REG_DOMAIN_TARGET[7:5]) begin
          reg_sel = ALLOC_DOMAIN_TARGET;
        end
      end
      default: begin
        unique case ({
          i_offset[11:2], 2'b00
        })
          REG_BUDGET_CEIL:   reg_sel = ALLOC_BUDGET_CEIL;
          REG_BOOST_QUANTUM: reg_sel = ALLOC_BOOST_QUANTUM;
          REG_ALLOC_STATUS:  reg_sel = ALLOC_STATUS;
          REG_GRANT_SUM:     reg_sel = ALLOC_GRANT_SUM;
          REG_BUDGET:        reg_sel = ALLOC_BUDGET;
          default:           reg_sel = ALLOC_NONE;
        endcase
      end
    endcase
  end

  assign o_mapped = (reg_sel != ALLOC_NONE);
  assign o_write_legal = reg_sel inside {ALLOC_BUDGET_CEIL, ALLOC_BOOST_QUANTUM, ALLOC_CORE_MIN,
                                         ALLOC_CORE_WEIGHT};

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= ALLOC_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : ALLOC_NONE;
      index_r   <= reg_index;
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      ALLOC_BUDGET_CEIL:   rd_value[BUDGET_W-1:0] = budget_ceil_shadow_r;
      ALLOC_BOOST_QUANTUM: rd_value[POWER_W-1:0] = quantum_shadow_r;
      ALLOC_STATUS: begin
        rd_value[0]                  = i_scaled;
        rd_value[16+:ALLOC_CYCLES_W] = i_alloc_cycles;
      end
      ALLOC_GRANT_SUM:     rd_value[BUDGET_W-1:0] = i_grant_sum;
      ALLOC_BUDGET:        rd_value[BUDGET_W-1:0] = i_alloc_budget;
      ALLOC_CORE_MIN, ALLOC_CORE_WEIGHT, ALLOC_CORE_GRANT: begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (32'(index_r) == core) begin
            unique case (reg_sel_r)
              ALLOC_CORE_MIN:    rd_value[POWER_W-1:0] = core_min_shadow_r[core];
              ALLOC_CORE_WEIGHT: rd_value[WEIGHT_W-1:0] = core_weight_shadow_r[core];
              default:           rd_value[POWER_W-1:0] = i_core_grant[core];
            endcase
          end
        end
      end
      ALLOC_DOMAIN_TARGET: begin
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          if (32'(index_r) == domain) begin
            rd_value[LEVEL_W-1:0] = i_domain_target[domain];
            rd_value[4+:LEVEL_W]  = i_domain_req[domain];
          end
        end
      end
      default:             ;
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

  // Write the shadows, and copy the old shadows at the apply edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_ceil_shadow_r <= '0;
      budget_ceil_r        <= '0;
      quantum_shadow_r     <= '0;
      quantum_r            <= '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        core_min_shadow_r[core]    <= '0;
        core_min_r[core]           <= '0;
        core_weight_shadow_r[core] <= WEIGHT_RESET;
        core_weight_r[core]        <= WEIGHT_RESET;
      end
    end else begin
      if (i_write && reg_sel_r == ALLOC_BUDGET_CEIL) begin
        budget_ceil_shadow_r <= i_wdata[BUDGET_W-1:0];
      end
      if (i_write && reg_sel_r == ALLOC_BOOST_QUANTUM) begin
        quantum_shadow_r <= i_wdata[POWER_W-1:0];
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (i_write && reg_sel_r == ALLOC_CORE_MIN && 32'(index_r) == core) begin
          core_min_shadow_r[core] <= i_wdata[POWER_W-1:0];
        end
        if (i_write && reg_sel_r == ALLOC_CORE_WEIGHT && 32'(index_r) == core) begin
          core_weight_shadow_r[core] <= i_wdata[WEIGHT_W-1:0];
        end
      end

      if (i_apply_loop) begin
        budget_ceil_r <= budget_ceil_shadow_r;
        quantum_r     <= quantum_shadow_r;
        core_min_r    <= core_min_shadow_r;
        core_weight_r <= core_weight_shadow_r;
      end
    end
  end

  assign o_budget_ceil   = budget_ceil_r;
  assign o_boost_quantum = quantum_r;
  assign o_core_min      = core_min_r;
  assign o_core_weight   = core_weight_r;

`ifndef SYNTHESIS
  // Active copies move only at the apply edge
  property p_apply_only;
    @(posedge i_clk) disable iff (!i_rst_n) !i_apply_loop |=> ($stable(
        budget_ceil_r
    ) && $stable(
        quantum_r
    ) && $stable(
        core_min_r
    ) && $stable(
        core_weight_r
    ));
  endproperty
  a_apply_only :
  assert property (p_apply_only);

  // Core selects stay inside the build
  property p_core_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      (reg_sel_r inside {ALLOC_CORE_MIN, ALLOC_CORE_WEIGHT, ALLOC_CORE_GRANT}) |->
        (32'(index_r) < NUM_CORES);
  endproperty
  a_core_index :
  assert property (p_core_index);
`endif

endmodule
