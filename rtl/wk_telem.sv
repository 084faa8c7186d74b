// Telemetry

module wk_telem
  import wk_pkg::*;
  import wk_telem_pkg::*;
#(
    parameter int NUM_CORES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Activity and thermal inputs
    input core_events_t [  NUM_CORES-1:0]             i_core_events,
    input logic         [NUM_DOMAINS-1:0][TEMP_W-1:0] i_domain_temp,
    input logic                                       i_therm_trip,

    // Period, levels and settings
    input logic                         i_period_strobe,
    input level_t     [NUM_DOMAINS-1:0] i_domain_level,
    input vf_entry_t  [ NUM_LEVELS-1:0] i_vf,
    input telem_cfg_t                   i_cfg,

    // Per-cycle estimates
    output current_t [NUM_CORES-1:0] o_core_current,

    // Period results
    output logic           [PACKAGE_ENERGY_W-1:0] o_package_energy,
    output avg_t                                  o_power_short,
    output avg_t                                  o_power_long,
    output avg_t                                  o_current_avg,
    output logic           [ PERIOD_ENERGY_W-1:0] o_period_energy,
    output logic           [ PERIOD_ENERGY_W-1:0] o_period_current,
    output domain_energy_t [     NUM_DOMAINS-1:0] o_domain_energy,
    output logic           [                31:0] o_periods,
    output logic                                  o_done,

    // Thermal state
    output logic                   o_trip,
    output logic [NUM_DOMAINS-1:0] o_domain_hot,
    output logic                   o_therm_event
);

  localparam int DOMAIN_SUM_W = CURRENT_W + 3;
  localparam int SLOTS = 8;

  current_t       [  NUM_CORES-1:0]                     current_r;
  logic           [NUM_DOMAINS-1:0][  DOMAIN_SUM_W-1:0] domain_sum_r;
  domain_energy_t [NUM_DOMAINS-1:0]                     domain_acc_r;
  domain_energy_t [NUM_DOMAINS-1:0]                     period_raw_r;
  logic           [NUM_DOMAINS-1:0][ENERGY_SCALE_W-1:0] period_scale_r;
  logic                                                 period_start_r;

  logic           [NUM_DOMAINS-1:0]                     hot_r;
  logic           [NUM_DOMAINS-1:0]                     hot_nxt;
  logic                                                 trip_r;
  logic                                                 trip_nxt;
  logic                                                 therm_event_r;

  // Weigh the event counts of one core and add the four classes as a tree. The
  // counts come from the input port late in the cycle, so a chain of adds is too slow.
  function automatic current_t estimate(input core_events_t events,
                                        input logic [NUM_EVENTS-1:0][EVENT_WEIGHT_W-1:0] weight);
    current_t product[NUM_EVENTS];
    for (int k = 0; k < NUM_EVENTS; k++) begin
      product[k] = (events[k][0] ? CURRENT_W'(weight[k]) : '0) +
          (events[k][1] ? (CURRENT_W'(weight[k]) << 1) : '0);
    end
    return (product[0] + product[1]) + (product[2] + product[3]);
  endfunction

  // Find the first core of a domain
  function automatic int first_core(input int domain);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (int'(core_domain(core, NUM_CORES)) == domain) return core;
    end
    return 0;
  endfunction

  // ------------------------------------------------------------------
  // Current estimates

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        current_r[core] <= estimate(i_core_events[core], i_cfg.weight);
      end
    end
  end

  assign o_core_current = current_r;

  // ------------------------------------------------------------------
  // Domain sums, as a three-level tree over eight slots

  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    localparam int COUNT = domain_cores(domain, NUM_CORES);
    localparam int FIRST = first_core(domain);

    logic [  SLOTS-1:0][DOMAIN_SUM_W-1:0] slot;
    logic [SLOTS/2-1:0][DOMAIN_SUM_W-1:0] pair;
    logic [SLOTS/4-1:0][DOMAIN_SUM_W-1:0] quad;

    for (genvar i = 0; i < SLOTS; i++) begin : g_slot
      if (i < COUNT) begin : g_core
        assign slot[i] = DOMAIN_SUM_W'(current_r[FIRST+i]);
      end else begin : g_empty
        assign slot[i] = '0;
      end
    end

    for (genvar i = 0; i < SLOTS / 2; i++) begin : g_pair
      assign pair[i] = slot[2*i] + slot[2*i+1];
    end

    for (genvar i = 0; i < SLOTS / 4; i++) begin : g_quad
      assign quad[i] = pair[2*i] + pair[2*i+1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        domain_sum_r[domain] <= '0;
      end else begin
        domain_sum_r[domain] <= quad[0] + quad[1];
      end
    end
  end

  // ------------------------------------------------------------------
  // Period accumulation, closed at the strobe edge

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      domain_acc_r   <= '0;
      period_raw_r   <= '0;
      period_scale_r <= '0;
      period_start_r <= 1'b0;
    end else begin
      period_start_r <= i_period_strobe;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (i_period_strobe) begin
          domain_acc_r[domain]   <= '0;
          period_raw_r[domain]   <= domain_acc_r[domain] + DOMAIN_ENERGY_W'(domain_sum_r[domain]);
          period_scale_r[domain] <= i_vf[i_domain_level[domain]].energy_scale;
        end else begin
          domain_acc_r[domain] <= domain_acc_r[domain] + DOMAIN_ENERGY_W'(domain_sum_r[domain]);
        end
      end
    end
  end

  wk_telem_period u_period (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (period_start_r),
      .i_raw           (period_raw_r),
      .i_scale         (period_scale_r),
      .i_window        (i_cfg.window),
      .o_package_energy(o_package_energy),
      .o_power_short   (o_power_short),
      .o_power_long    (o_power_long),
      .o_current_avg   (o_current_avg),
      .o_period_energy (o_period_energy),
      .o_period_current(o_period_current),
      .o_domain_energy (o_domain_energy),
      .o_periods       (o_periods),
      .o_done          (o_done)
  );

  // ------------------------------------------------------------------
  // Temperature flags and trip

  always_comb begin
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (!i_cfg.temp_enable[domain]) begin
        hot_nxt[domain] = 1'b0;
      end else if (hot_r[domain]) begin
        hot_nxt[domain] = ({1'b0, i_domain_temp[domain]} + {1'b0, i_cfg.hyst}) >= {1'b0, i_cfg.trip_temp};
      end else begin
        hot_nxt[domain] = i_domain_temp[domain] >= i_cfg.trip_temp;
      end
    end
    trip_nxt = (|hot_nxt) || i_therm_trip;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hot_r         <= '0;
      trip_r        <= 1'b0;
      therm_event_r <= 1'b0;
    end else begin
      hot_r         <= hot_nxt;
      trip_r        <= trip_nxt;
      therm_event_r <= {trip_nxt, hot_nxt} != {trip_r, hot_r};
    end
  end

  assign o_trip        = trip_r;
  assign o_domain_hot  = hot_r;
  assign o_therm_event = therm_event_r;

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // Every estimate within the largest weighted count
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_bound
    property p_current_bound;
      @(posedge i_clk) disable iff (!i_rst_n) current_r[core] <= current_t'(CURRENT_MAX);
    endproperty
    a_current_bound :
    assert property (p_current_bound);
  end

  // Trip follows any hot flag
  property p_trip_from_hot;
    @(posedge i_clk) disable iff (!i_rst_n) (|hot_r) |-> trip_r;
  endproperty
  a_trip_from_hot :
  assert property (p_trip_from_hot);

  // A disabled domain is never hot
  property p_hot_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> ((hot_r & ~$past(
        i_cfg.temp_enable
    )) == '0);
  endproperty
  a_hot_enabled :
  assert property (p_hot_enabled);

  // The period closes once per strobe
  property p_start_after_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (period_start_r == $past(
        i_period_strobe
    ));
  endproperty
  a_start_after_strobe :
  assert property (p_start_after_strobe);
`endif

endmodule
