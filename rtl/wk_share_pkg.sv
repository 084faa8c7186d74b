// Socket sharing types

package wk_share_pkg;
  import wk_pkg::*;

  // Widths
  localparam int SHARE_W = BUDGET_W;
  localparam int PLATFORM_W = 25;
  localparam int SOCKET_W = 4;
  localparam int SEQ_W = 4;
  localparam int SHARE_TIMEOUT_W = 6;
  localparam int SHARE_PERIODS_W = 8;
  localparam int UNANSWERED_W = 4;
  localparam int SHARE_EPOCHS_W = 16;
  localparam int SHARE_TIMER_W = 20;
  localparam int CONTACT_TIMER_W = 18;

  // Link frames
  localparam int LINK_W = 16;
  localparam int FRAME_BEATS = 7;
  localparam int PAYLOAD_BEATS = 5;
  localparam int PAYLOAD_W = PAYLOAD_BEATS * LINK_W;
  localparam int BEAT_W = 3;
  localparam logic [LINK_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [LINK_W-1:0] CRC_INIT = 16'hFFFF;

  // Timing rules
  localparam int SHARE_ACK_LIMIT = 8;
  localparam int QUIET_EXTRA_PERIODS = 3;
  localparam int TIMEOUT_MAX = (1 << SHARE_TIMEOUT_W) - 1;
  localparam int START_QUIET_CYCLES = (TIMEOUT_MAX + QUIET_EXTRA_PERIODS) * PERIOD_CYCLES;

  // Fill grid, 1/256 steps up to 2**22
  localparam int FILL_FRAC_W = 8;
  localparam int FILL_LAMBDA_W = SHARE_W + FILL_FRAC_W;

  typedef logic [SHARE_W-1:0] share_t;
  typedef logic [PLATFORM_W-1:0] platform_t;
  typedef logic [SOCKET_W-1:0] socket_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SHARE_TIMEOUT_W-1:0] share_timeout_t;
  typedef logic [SHARE_PERIODS_W-1:0] share_periods_t;
  typedef logic [LINK_W-1:0] link_beat_t;

  typedef enum logic [3:0] {
    FRAME_NONE   = 4'd0,
    FRAME_REPORT = 4'd1,
    FRAME_GRANT  = 4'd2
  } frame_type_e;

  typedef struct packed {
    logic [3:0] frame_type;
    socket_t    src;
    socket_t    dst;
    seq_t       seq;
  } frame_header_t;

  // Messages as they leave the parser or enter the framer
  typedef struct packed {
    socket_t socket;
    share_t  hold;
    share_t  demand;
    share_t  floor_value;
    weight_t weight;
    logic    ack;
    seq_t    seq;
  } share_report_t;

  typedef struct packed {
    socket_t        socket;
    share_t         value;
    share_t         floor_value;
    share_timeout_t timeout;
    seq_t           seq;
  } share_grant_t;

  // Settings
  typedef struct packed {
    platform_t      platform;
    share_t         floor_value;
    weight_t        weight;
    share_periods_t epoch;
    share_timeout_t timeout;
    share_periods_t retry;
    share_periods_t loss;
  } share_cfg_t;

  // Member contact state
  typedef enum logic [1:0] {
    MEMBER_NONE    = 2'd0,
    MEMBER_CONTACT = 2'd1,
    MEMBER_LOST    = 2'd2
  } member_state_e;

  // Coordinator contact state per socket
  typedef enum logic [1:0] {
    SOCKET_START   = 2'd0,
    SOCKET_CONTACT = 2'd1,
    SOCKET_QUIET   = 2'd2,
    SOCKET_OUT     = 2'd3
  } socket_state_e;

  // Event kinds, DATA[2:0] of a SHARE log entry
  localparam logic [2:0] SHARE_EVENT_MEMBER_LOST = 3'd1;
  localparam logic [2:0] SHARE_EVENT_MEMBER_REGAINED = 3'd2;
  localparam logic [2:0] SHARE_EVENT_SOCKET_LEFT = 3'd3;
  localparam logic [2:0] SHARE_EVENT_SOCKET_RECLAIMED = 3'd4;
  localparam logic [2:0] SHARE_EVENT_FLOOR_MISMATCH = 3'd5;

  typedef struct packed {
    member_state_e state;
    seq_t          seq;
    logic          ack;
    logic          report_waiting;
  } share_member_status_t;

  typedef struct packed {
    logic                      start_quiet;
    logic                      mismatch_seen;
    logic [SHARE_EPOCHS_W-1:0] epochs;
    platform_t                 sum;
    platform_t                 held_platform;
  } share_coord_status_t;

  // Coordinator table entry as the registers show it
  typedef struct packed {
    share_t                  committed;
    share_t                  target;
    share_t                  pending;
    logic                    pending_valid;
    share_t                  report_hold;
    share_t                  report_demand;
    share_t                  report_floor;
    weight_t                 report_weight;
    seq_t                    report_seq;
    logic                    report_ack;
    logic                    report_seen;
    logic                    mismatch;
    socket_state_e           state;
    logic                    held;
    seq_t                    seq;
    logic [UNANSWERED_W-1:0] unanswered;
  } share_entry_t;

  typedef struct packed {
    logic [COUNTER_W-1:0] tx_frames;
    logic [COUNTER_W-1:0] rx_frames;
    logic [COUNTER_W-1:0] drop_crc;
    logic [COUNTER_W-1:0] drop_short;
    logic [COUNTER_W-1:0] drop_type;
    logic [COUNTER_W-1:0] drop_dest;
    logic [COUNTER_W-1:0] drop_src;
  } share_counters_t;

  // Sharing region offsets
  localparam logic [11:0] REG_SHARE_CTRL = 12'h000;
  localparam logic [11:0] REG_SHARE_PLATFORM = 12'h004;
  localparam logic [11:0] REG_SHARE_FLOOR = 12'h008;
  localparam logic [11:0] REG_SHARE_WEIGHT = 12'h00C;
  localparam logic [11:0] REG_SHARE_EPOCH = 12'h010;
  localparam logic [11:0] REG_SHARE_TIMEOUT = 12'h014;
  localparam logic [11:0] REG_SHARE_RETRY = 12'h018;
  localparam logic [11:0] REG_SHARE_LOSS = 12'h01C;
  localparam logic [11:0] REG_SHARE_STRAPS = 12'h020;
  localparam logic [11:0] REG_SHARE_S = 12'h024;
  localparam logic [11:0] REG_SHARE_H = 12'h028;
  localparam logic [11:0] REG_SHARE_D = 12'h02C;
  localparam logic [11:0] REG_SHARE_MEMBER = 12'h030;
  localparam logic [11:0] REG_SHARE_COORD = 12'h034;
  localparam logic [11:0] REG_SHARE_SUM = 12'h038;
  localparam logic [11:0] REG_SHARE_HELD_P = 12'h03C;
  localparam logic [11:0] REG_SHARE_TX_FRAMES = 12'h040;
  localparam logic [11:0] REG_SHARE_RX_FRAMES = 12'h044;
  localparam logic [11:0] REG_SHARE_DROP_CRC = 12'h048;
  localparam logic [11:0] REG_SHARE_DROP_SHORT = 12'h04C;
  localparam logic [11:0] REG_SHARE_DROP_TYPE = 12'h050;
  localparam logic [11:0] REG_SHARE_DROP_DEST = 12'h054;
  localparam logic [11:0] REG_SHARE_DROP_SRC = 12'h058;
  localparam logic [11:0] REG_SHARE_SOCKET = 12'h100;
  localparam int SHARE_SOCKET_STRIDE = 32;

  // Reset values of the settings
  localparam logic [WEIGHT_W-1:0] SHARE_WEIGHT_RESET = 8'd1;
  localparam logic [SHARE_PERIODS_W-1:0] SHARE_EPOCH_RESET = 8'd8;
  localparam logic [SHARE_TIMEOUT_W-1:0] SHARE_TIMEOUT_RESET = 6'd16;
  localparam logic [SHARE_PERIODS_W-1:0] SHARE_RETRY_RESET = 8'd4;
  localparam logic [SHARE_PERIODS_W-1:0] SHARE_LOSS_RESET = 8'd12;

  // One step of the frame CRC over a beat, most significant bit first
  function automatic logic [LINK_W-1:0] crc_step(input logic [LINK_W-1:0] crc,
                                                 input link_beat_t beat);
    logic [LINK_W-1:0] value;
    value = crc;
    for (int bit_index = LINK_W - 1; bit_index >= 0; bit_index--) begin
      if (value[LINK_W-1] ^ beat[bit_index]) value = (value << 1) ^ CRC_POLY;
      else value = value << 1;
    end
    return value;
  endfunction

endpackage
