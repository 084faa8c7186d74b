// Telemetry register region

module wk_regs_telem
  import wk_pkg::*;
  import wk_telem_pkg::*;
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

    // Telemetry unit
    output telem_cfg_t                            o_cfg,
    input  logic           [PACKAGE_ENERGY_W-1:0] i_package_energy,
    input  logic           [ PERIOD_ENERGY_W-1:0] i_period_energy,
    input  logic           [ PERIOD_ENERGY_W-1:0] i_period_current,
    input  avg_t                                  i_power_short,
    input  avg_t                                  i_power_long,
    input  avg_t                                  i_current_avg,
    input  domain_energy_t [     NUM_DOMAINS-1:0] i_domain_energy,
    input  logic           [                31:0] i_periods,
    input  logic           [     NUM_DOMAINS-1:0] i_domain_hot,
    input  logic                                  i_trip
);

  localparam logic [11:0] REG_TELEM_WEIGHT = 12'h000;
  localparam logic [11:0] REG_TELEM_WINDOW = 12'h004;
  localparam logic [11:0] REG_THERM_CTRL = 12'h008;
  localparam logic [11:0] REG_THERM_LIMIT = 12'h00C;
  localparam logic [11:0] REG_THERM_STATUS = 12'h010;
  localparam logic [11:0] REG_TELEM_PERIODS = 12'h014;
  localparam logic [11:0] REG_ENERGY_LO = 12'h018;
  localparam logic [11:0] REG_ENERGY_HI = 12'h01C;
  localparam logic [11:0] REG_PERIOD_ENERGY = 12'h020;
  localparam logic [11:0] REG_PERIOD_CURRENT = 12'h024;
  localparam logic [11:0] REG_POWER_SHORT = 12'h028;
  localparam logic [11:0] REG_POWER_LONG = 12'h02C;
  localparam logic [11:0] REG_CURRENT_AVG = 12'h030;
  localparam logic [11:0] REG_DOMAIN_ENERGY = 12'h100;
  localparam int WINDOW_FIELD = 8;
  localparam int HYST_FIELD = 16;
  localparam int HALF_W = PACKAGE_ENERGY_W / 2;

  // Reset settings
  localparam logic [EVENT_WEIGHT_W-1:0] WEIGHT_RESET = EVENT_WEIGHT_W'(1);
  localparam logic [WINDOW_SEL_W-1:0] WINDOW_SHORT_RESET = WINDOW_SEL_W'(0);
  localparam logic [WINDOW_SEL_W-1:0] WINDOW_LONG_RESET = WINDOW_SEL_W'(20);
  localparam logic [WINDOW_SEL_W-1:0] WINDOW_CURRENT_RESET = WINDOW_SEL_W'(0);
  localparam logic [TEMP_W-1:0] TRIP_TEMP_RESET = '1;

  typedef enum logic [3:0] {
    TELEM_NONE,
    TELEM_WEIGHT,
    TELEM_WINDOW,
    TELEM_THERM_CTRL,
    TELEM_THERM_LIMIT,
    TELEM_THERM_STATUS,
    TELEM_PERIODS,
    TELEM_ENERGY_LO,
    TELEM_ENERGY_HI,
    TELEM_PERIOD_ENERGY,
    TELEM_PERIOD_CURRENT,
    TELEM_POWER_SHORT,
    TELEM_POWER_LONG,
    TELEM_CURRENT_AVG,
    TELEM_DOMAIN_ENERGY
  } telem_reg_e;

  typedef logic [NUM_EVENTS-1:0][EVENT_WEIGHT_W-1:0] weights_t;
  typedef logic [NUM_AVERAGES-1:0][WINDOW_SEL_W-1:0] windows_t;

  telem_reg_e                   reg_sel;
  telem_reg_e                   reg_sel_r;
  logic       [   DOMAIN_W-1:0] index_r;
  logic       [ APB_DATA_W-1:0] rd_value;
  logic       [ APB_DATA_W-1:0] rdata_r;

  weights_t                     weight_shadow_r;
  weights_t                     weight_r;
  windows_t                     window_shadow_r;
  windows_t                     window_r;
  logic       [NUM_DOMAINS-1:0] temp_enable_r;
  logic       [     TEMP_W-1:0] trip_temp_r;
  logic       [     TEMP_W-1:0] hyst_r;
  logic       [     HALF_W-1:0] energy_hi_r;

  // Decode the bus offset
  always_comb begin
    reg_sel = TELEM_NONE;
    if (i_offset[11:8] == REG_DOMAIN_ENERGY[11:8]) begin
      if (i_offset[7:2] < 6'(NUM_DOMAINS)) reg_sel = TELEM_DOMAIN_ENERGY;
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        REG_TELEM_WEIGHT:   reg_sel = TELEM_WEIGHT;
        REG_TELEM_WINDOW:   reg_sel = TELEM_WINDOW;
        REG_THERM_CTRL:     reg_sel = TELEM_THERM_CTRL;
        REG_THERM_LIMIT:    reg_sel = TELEM_THERM_LIMIT;
        REG_THERM_STATUS:   reg_sel = TELEM_THERM_STATUS;
        REG_TELEM_PERIODS:  reg_sel = TELEM_PERIODS;
        REG_ENERGY_LO:      reg_sel = TELEM_ENERGY_LO;
        REG_ENERGY_HI:      reg_sel = TELEM_ENERGY_HI;
        REG_PERIOD_ENERGY:  reg_sel = TELEM_PERIOD_ENERGY;
        REG_PERIOD_CURRENT: reg_sel = TELEM_PERIOD_CURRENT;
        REG_POWER_SHORT:    reg_sel = TELEM_POWER_SHORT;
        REG_POWER_LONG:     reg_sel = TELEM_POWER_LONG;
        REG_CURRENT_AVG:    reg_sel = TELEM_CURRENT_AVG;
        default:            reg_sel = TELEM_NONE;
      endcase
    end
  end

  assign o_mapped = (reg_sel != TELEM_NONE);
  assign o_write_legal = reg_sel inside {TELEM_WEIGHT, TELEM_WINDOW, TELEM_THERM_CTRL, TELEM_THERM_LIMIT};

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= TELEM_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : TELEM_NONE;
      index_r   <= i_offset[DOMAIN_W+1:2];
    end
  end

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      TELEM_WEIGHT:         rd_value[NUM_EVENTS*EVENT_WEIGHT_W-1:0] = weight_shadow_r;
      TELEM_WINDOW: begin
        for (int average = 0; average < NUM_AVERAGES; average++) begin
          rd_value[WINDOW_FIELD*average+:WINDOW_SEL_W] = window_shadow_r[average];
        end
      end
      TELEM_THERM_CTRL:     rd_value[NUM_DOMAINS-1:0] = temp_enable_r;
      TELEM_THERM_LIMIT: begin
        rd_value[TEMP_W-1:0]         = trip_temp_r;
        rd_value[HYST_FIELD+:TEMP_W] = hyst_r;
      end
      TELEM_THERM_STATUS: begin
        rd_value[NUM_DOMAINS-1:0] = i_domain_hot;
        rd_value[NUM_DOMAINS]     = i_trip;
      end
      TELEM_PERIODS:        rd_value = i_periods;
      TELEM_ENERGY_LO:      rd_value = i_package_energy[HALF_W-1:0];
      TELEM_ENERGY_HI:      rd_value = energy_hi_r;
      TELEM_PERIOD_ENERGY:  rd_value = i_period_energy;
      TELEM_PERIOD_CURRENT: rd_value = i_period_current;
      TELEM_POWER_SHORT:    rd_value = i_power_short;
      TELEM_POWER_LONG:     rd_value = i_power_long;
      TELEM_CURRENT_AVG:    rd_value = i_current_avg;
      TELEM_DOMAIN_ENERGY:  rd_value[DOMAIN_ENERGY_W-1:0] = i_domain_energy[index_r];
      default:              ;
    endcase
  end

  // Capture the read, and copy the high energy word with its low word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r     <= '0;
      energy_hi_r <= '0;
    end else if (i_read) begin
      rdata_r <= rd_value;
      if (reg_sel_r == TELEM_ENERGY_LO) energy_hi_r <= i_package_energy[PACKAGE_ENERGY_W-1:HALF_W];
    end
  end

  assign o_rdata = rdata_r;

  // Write the settings, with the shadows moved to the active copies at the apply edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_shadow_r <= {NUM_EVENTS{WEIGHT_RESET}};
      weight_r        <= {NUM_EVENTS{WEIGHT_RESET}};
      window_shadow_r <= {WINDOW_CURRENT_RESET, WINDOW_LONG_RESET, WINDOW_SHORT_RESET};
      window_r        <= {WINDOW_CURRENT_RESET, WINDOW_LONG_RESET, WINDOW_SHORT_RESET};
      temp_enable_r   <= '0;
      trip_temp_r     <= TRIP_TEMP_RESET;
      hyst_r          <= '0;
    end else begin
      if (i_apply_loop) begin
        weight_r <= weight_shadow_r;
        window_r <= window_shadow_r;
      end
      if (i_write) begin
        unique case (reg_sel_r)
          TELEM_WEIGHT:     weight_shadow_r <= i_wdata[NUM_EVENTS*EVENT_WEIGHT_W-1:0];
          TELEM_WINDOW: begin
            for (int average = 0; average < NUM_AVERAGES; average++) begin
              window_shadow_r[average] <= i_wdata[WINDOW_FIELD*average+:WINDOW_SEL_W];
            end
          end
          TELEM_THERM_CTRL: temp_enable_r <= i_wdata[NUM_DOMAINS-1:0];
          TELEM_THERM_LIMIT: begin
            trip_temp_r <= i_wdata[TEMP_W-1:0];
            hyst_r      <= i_wdata[HYST_FIELD+:TEMP_W];
          end
          default:          ;
        endcase
      end
    end
  end

  assign o_cfg.weight      = weight_r;
  assign o_cfg.window      = window_r;
  assign o_cfg.temp_enable = temp_enable_r;
  assign o_cfg.trip_temp   = trip_temp_r;
  assign o_cfg.hyst        = hyst_r;

`ifndef SYNTHESIS
  // Writes land only on writable registers
  property p_write_legal;
    @(posedge i_clk) disable iff (!i_rst_n) i_write |-> (reg_sel_r inside {
      TELEM_WEIGHT, TELEM_WINDOW, TELEM_THERM_CTRL, TELEM_THERM_LIMIT
    });
  endproperty
  a_write_legal :
  assert property (p_write_legal);

  // Active settings move only at the apply edge
  property p_apply_only;
    @(posedge i_clk) disable iff (!i_rst_n) !i_apply_loop |=> $stable(
        weight_r
    ) && $stable(
        window_r
    );
  endproperty
  a_apply_only :
  assert property (p_apply_only);
`endif

endmodule
