// Telemetry types

package wk_telem_pkg;
  import wk_pkg::*;

  // Raw domain energy of one period, room for 8 cores at the highest estimate
  localparam int CURRENT_MAX = 180;
  localparam int DOMAIN_ENERGY_W = 23;
  localparam int NUM_AVERAGES = 3;
  localparam int AVG_FRAC = 16;
  localparam int AVG_STATE_W = 46;

  // Averages in step order
  localparam int AVG_SHORT = 0;
  localparam int AVG_LONG = 1;
  localparam int AVG_CURRENT = 2;

  typedef logic [DOMAIN_ENERGY_W-1:0] domain_energy_t;
  typedef logic [AVG_W-1:0] avg_t;

  // Active telemetry settings
  typedef struct packed {
    logic [NUM_EVENTS-1:0][EVENT_WEIGHT_W-1:0] weight;
    logic [NUM_AVERAGES-1:0][WINDOW_SEL_W-1:0] window;
    logic [NUM_DOMAINS-1:0]                    temp_enable;
    logic [TEMP_W-1:0]                         trip_temp;
    logic [TEMP_W-1:0]                         hyst;
  } telem_cfg_t;

endpackage
