// LDO control types

package wk_ldo_pkg;
  import wk_pkg::*;

  localparam int LDO_TRIM_W = 6;
  localparam int LDO_SWITCH_W = 8;

  // LDO region offsets
  localparam logic [11:0] REG_LDO_CTRL = 12'h000;
  localparam logic [11:0] REG_LDO_HEADROOM = 12'h004;
  localparam logic [11:0] REG_LDO_SWITCH = 12'h008;
  localparam logic [11:0] REG_LDO_VID_MIN = 12'h00C;
  localparam logic [11:0] REG_LDO_FAULT = 12'h010;
  localparam logic [11:0] REG_LDO_FAULT_HI = 12'h014;
  localparam logic [11:0] REG_LDO_HELD_VID = 12'h020;
  localparam logic [11:0] REG_LDO_CORE = 12'h100;
  localparam logic [11:0] REG_LDO_CORE_STATE = 12'h200;

  // Held VID of a lane or domain that limits nothing
  localparam vid_t HELD_NONE = '1;

  // Bypass count after reset, so a lane starts with its switch time served
  localparam logic [LDO_SWITCH_W-1:0] BYPASS_MAX = '1;

  typedef logic [LDO_TRIM_W-1:0] ldo_trim_t;
  typedef logic [LDO_SWITCH_W-1:0] ldo_switch_t;

  // Global LDO settings
  typedef struct packed {
    vid_t        vid_min;
    ldo_switch_t switch_time;
    vid_t        headroom;
    throttle_t   droop_level;
    logic        enable;
  } ldo_cfg_t;

  // Settings of one core
  typedef struct packed {
    ldo_trim_t trim;
    logic      enable;
  } ldo_core_cfg_t;

  // State of one lane as the registers show it
  typedef struct packed {
    vid_t held;
    logic switched;
    logic fault;
    logic regulate;
    vid_t setpoint;
  } ldo_core_status_t;

endpackage
