// Capping types

package wk_cap_pkg;
  import wk_pkg::*;

  localparam int NUM_LIMITERS = 3;
  localparam int KI_SHIFT_W = 5;
  localparam int ERROR_W = 24;
  localparam int INTEG_FRAC = 24;
  localparam int INTEG_W = BUDGET_W + INTEG_FRAC;

  // What sets the budget
  typedef enum logic [2:0] {
    BIND_CEILING = 3'd0,
    BIND_SHORT   = 3'd1,
    BIND_LONG    = 3'd2,
    BIND_CURRENT = 3'd3,
    BIND_THERMAL = 3'd4,
    BIND_SHARE   = 3'd5
  } binding_e;

  // Settings of one limiter
  typedef struct packed {
    logic                  enable;
    budget_t               limit;
    logic [GAIN_W-1:0]     kp;
    logic [GAIN_W-1:0]     ki;
    logic [KI_SHIFT_W-1:0] ki_shift;
  } cap_limiter_cfg_t;

  // Active capping settings
  typedef struct packed {
    budget_t                             emergency;
    cap_limiter_cfg_t [NUM_LIMITERS-1:0] limiter;
  } cap_cfg_t;

endpackage
