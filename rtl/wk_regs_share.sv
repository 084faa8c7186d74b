// Sharing register region

module wk_regs_share
  import wk_pkg::*;
  import wk_share_pkg::*;
#(
    parameter int     NUM_SOCKETS = 8,
    parameter share_t FLOOR_RESET = share_t'(1000)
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

    // Straps
    input socket_t i_socket_id,
    input socket_t i_socket_count,
    input logic    i_share_strap,

    // Sharing unit
    output logic                                   o_enable,
    output logic                                   o_enable_reset,
    output logic                                   o_start,
    output share_cfg_t                             o_cfg,
    input  share_t                                 i_share,
    input  share_t                                 i_hold,
    input  share_t                                 i_demand,
    input  share_member_status_t                   i_member_status,
    input  share_coord_status_t                    i_coord_status,
    input  share_counters_t                        i_counters,
    input  share_entry_t         [NUM_SOCKETS-1:0] i_table
);

  localparam int STRIDE_LOG = $clog2(SHARE_SOCKET_STRIDE);
  localparam int SLOT_W = 12 - STRIDE_LOG;
  localparam int SOCKET_INDEX_W = (NUM_SOCKETS > 1) ? $clog2(NUM_SOCKETS) : 1;
  localparam int TOTAL_W = PLATFORM_W + 1;
  localparam logic [SLOT_W-1:0] FIRST_SLOT = REG_SHARE_SOCKET[11:STRIDE_LOG];

  // Field positions
  localparam int COUNT_LSB = 4;
  localparam int STRAP_BIT = 8;
  localparam int STRAP_ERROR_BIT = 9;
  localparam int NUM_SOCKETS_LSB = 16;
  localparam int MEMBER_SEQ_LSB = 4;
  localparam int MEMBER_ACK_BIT = 8;
  localparam int MEMBER_WAITING_BIT = 9;
  localparam int MISMATCH_SEEN_BIT = 1;
  localparam int EPOCHS_LSB = 16;
  localparam int PENDING_VALID_BIT = 2;
  localparam int HELD_BIT = 3;
  localparam int SEQ_LSB = 4;
  localparam int UNANSWERED_LSB = 8;
  localparam int REPORT_WEIGHT_LSB = 12;
  localparam int REPORT_SEQ_LSB = 20;
  localparam int REPORT_ACK_BIT = 24;
  localparam int REPORT_SEEN_BIT = 25;
  localparam int REPORT_MISMATCH_BIT = 26;

  typedef enum logic [4:0] {
    SHARE_NONE,
    SHARE_CTRL,
    SHARE_PLATFORM,
    SHARE_FLOOR,
    SHARE_WEIGHT,
    SHARE_EPOCH,
    SHARE_TIMEOUT,
    SHARE_RETRY,
    SHARE_LOSS,
    SHARE_STRAPS,
    SHARE_S,
    SHARE_H,
    SHARE_D,
    SHARE_MEMBER,
    SHARE_COORD,
    SHARE_SUM,
    SHARE_HELD_P,
    SHARE_COUNTER,
    SOCK_C,
    SOCK_TARGET,
    SOCK_PENDING,
    SOCK_REPORT_H,
    SOCK_REPORT_D,
    SOCK_REPORT_F,
    SOCK_STATE
  } share_reg_e;

  typedef enum logic [2:0] {
    COUNT_TX,
    COUNT_RX,
    COUNT_CRC,
    COUNT_SHORT,
    COUNT_TYPE,
    COUNT_DEST,
    COUNT_SRC
  } share_count_e;

  share_reg_e                        reg_sel;
  share_reg_e                        reg_sel_r;
  logic         [        SLOT_W-1:0] slot;
  logic         [        SLOT_W-1:0] socket_slot;
  share_count_e                      count_sel;
  share_count_e                      count_sel_r;
  logic         [SOCKET_INDEX_W-1:0] index_r;
  logic                              reg_locked;
  logic                              field_zero;
  logic                              enable_allowed;
  logic         [    APB_DATA_W-1:0] rd_value;
  logic         [    APB_DATA_W-1:0] rdata_r;
  share_entry_t                      entry_read;
  logic         [     COUNTER_W-1:0] counter_read;

  // Straps and the values they set at reset
  logic                              strap_error;
  logic                              enable_reset;
  logic         [       TOTAL_W-1:0] floor_total_reset;
  logic         [    PLATFORM_W-1:0] platform_reset;

  // Settings, and the socket count times F kept beside them
  logic                              enable_r;
  share_cfg_t                        cfg_r;
  logic         [       TOTAL_W-1:0] floor_total_r;
  logic         [       TOTAL_W-1:0] floor_low_r;
  logic         [       TOTAL_W-1:0] floor_high_r;

  // Multiply by the 4-bit socket count with shifts and adds
  function automatic logic [TOTAL_W-1:0] count_times(input socket_t count, input share_t value,
                                                     input int first, input int last);
    logic [TOTAL_W-1:0] total;
    total = '0;
    for (int bit_index = first; bit_index <= last; bit_index++) begin
      if (count[bit_index]) total = total + (TOTAL_W'(value) << bit_index);
    end
    return total;
  endfunction

  // ------------------------------------------------------------------
  // Straps

  assign strap_error = (i_socket_count == '0) || (32'(i_socket_count) > NUM_SOCKETS) ||
      (i_socket_id >= i_socket_count);
  assign enable_reset = i_share_strap && !strap_error;

  // The straps hold still outside reset, so these products are static
  assign floor_total_reset = count_times(i_socket_count, FLOOR_RESET, 0, SOCKET_W - 1);
  assign platform_reset = strap_error ? '0 : floor_total_reset[PLATFORM_W-1:0];

  // ------------------------------------------------------------------
  // Decode

  assign slot = i_offset[11:STRIDE_LOG];
  assign socket_slot = slot - FIRST_SLOT;

  always_comb begin
    reg_sel   = SHARE_NONE;
    count_sel = COUNT_TX;
    if (i_offset[11:8] == REG_SHARE_CTRL[11:8]) begin
      unique case ({
        i_offset[7:2], 2'b00
      })
        REG_SHARE_CTRL[7:0]:     reg_sel = SHARE_CTRL;
        REG_SHARE_PLATFORM[7:0]: reg_sel = SHARE_PLATFORM;
        REG_SHARE_FLOOR[7:0]:    reg_sel = SHARE_FLOOR;
        REG_SHARE_WEIGHT[7:0]:   reg_sel = SHARE_WEIGHT;
        REG_SHARE_EPOCH[7:0]:    reg_sel = SHARE_EPOCH;
        REG_SHARE_TIMEOUT[7:0]:  reg_sel = SHARE_TIMEOUT;
        REG_SHARE_RETRY[7:0]:    reg_sel = SHARE_RETRY;
        REG_SHARE_LOSS[7:0]:     reg_sel = SHARE_LOSS;
        REG_SHARE_STRAPS[7:0]:   reg_sel = SHARE_STRAPS;
        REG_SHARE_S[7:0]:        reg_sel = SHARE_S;
        REG_SHARE_H[7:0]:        reg_sel = SHARE_H;
        REG_SHARE_D[7:0]:        reg_sel = SHARE_D;
        REG_SHARE_MEMBER[7:0]:   reg_sel = SHARE_MEMBER;
        REG_SHARE_COORD[7:0]:    reg_sel = SHARE_COORD;
        REG_SHARE_SUM[7:0]:      reg_sel = SHARE_SUM;
        REG_SHARE_HELD_P[7:0]:   reg_sel = SHARE_HELD_P;
        REG_SHARE_TX_FRAMES[7:0]: begin
          reg_sel   = SHARE_COUNTER;
          count_sel = COUNT_TX;
        end
        REG_SHARE_RX_FRAMES[7:0]: begin
          reg_sel   = SHARE_COUNTER;
          count_sel = COUNT_RX;
        end
        REG_SHARE_DROP_CRC[7:0]: begin
          reg_sel   = SHARE_COUNTER;
          count_sel = COUNT_CRC;
        end
        REG_SHARE_DROP_SHORT[7:0]: begin
          reg_sel   = SHARE_COUNTER;
          count_sel = COUNT_SHORT;
        end
        REG_SHARE_DROP_TYPE[7:0]: begin
          reg_sel   = SHARE_COUNTER;
          count_sel = COUNT_TYPE;
        end
        REG_SHARE_DROP_DEST[7:0]: begin
          reg_sel   = SHARE_COUNTER;
          count_sel = COUNT_DEST;
        end
        REG_SHARE_DROP_SRC[7:0]: begin
          reg_sel   = SHARE_COUNTER;
          count_sel = COUNT_SRC;
        end
        default:                 reg_sel = SHARE_NONE;
      endcase
    end else if ((slot >= FIRST_SLOT) && (32'(socket_slot) < NUM_SOCKETS)) begin
      unique case (i_offset[STRIDE_LOG-1:2])
        3'd0:    reg_sel = SOCK_C;
        3'd1:    reg_sel = SOCK_TARGET;
        3'd2:    reg_sel = SOCK_PENDING;
        3'd3:    reg_sel = SOCK_REPORT_H;
        3'd4:    reg_sel = SOCK_REPORT_D;
        3'd5:    reg_sel = SOCK_REPORT_F;
        3'd6:    reg_sel = SOCK_STATE;
        default: reg_sel = SHARE_NONE;
      endcase
    end
  end

  // Judge a write from its offset, its data and the settings. A field of
  // periods refuses 0, P refuses a value below the socket count times F, and
  // ENABLE can be set only with the straps good and P at least that product.
  assign reg_locked = reg_sel inside {SHARE_FLOOR, SHARE_EPOCH, SHARE_TIMEOUT, SHARE_RETRY,
                                      SHARE_LOSS};
  assign enable_allowed = !strap_error && (TOTAL_W'(cfg_r.platform) >= floor_total_r);

  always_comb begin
    unique case (reg_sel)
      SHARE_EPOCH, SHARE_RETRY, SHARE_LOSS: field_zero = (i_wdata[SHARE_PERIODS_W-1:0] == '0);
      SHARE_TIMEOUT:                        field_zero = (i_wdata[SHARE_TIMEOUT_W-1:0] == '0);
      default:                              field_zero = 1'b0;
    endcase
  end

  always_comb begin
    unique case (reg_sel)
      SHARE_CTRL:     o_write_legal = !i_wdata[0] || enable_allowed;
      SHARE_PLATFORM: o_write_legal = TOTAL_W'(i_wdata[PLATFORM_W-1:0]) >= floor_total_r;
      SHARE_WEIGHT:   o_write_legal = 1'b1;
      default:        o_write_legal = reg_locked && !enable_r && !field_zero;
    endcase
  end

  assign o_mapped = (reg_sel != SHARE_NONE);

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r   <= SHARE_NONE;
      count_sel_r <= COUNT_TX;
      index_r     <= '0;
    end else begin
      reg_sel_r   <= i_sel ? reg_sel : SHARE_NONE;
      count_sel_r <= count_sel;
      index_r     <= socket_slot[SOCKET_INDEX_W-1:0];
    end
  end

  // ------------------------------------------------------------------
  // Read

  assign entry_read = i_table[index_r];

  always_comb begin
    unique case (count_sel_r)
      COUNT_TX:    counter_read = i_counters.tx_frames;
      COUNT_RX:    counter_read = i_counters.rx_frames;
      COUNT_CRC:   counter_read = i_counters.drop_crc;
      COUNT_SHORT: counter_read = i_counters.drop_short;
      COUNT_TYPE:  counter_read = i_counters.drop_type;
      COUNT_DEST:  counter_read = i_counters.drop_dest;
      default:     counter_read = i_counters.drop_src;
    endcase
  end

  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      SHARE_CTRL:     rd_value[0] = enable_r;
      SHARE_PLATFORM: rd_value[PLATFORM_W-1:0] = cfg_r.platform;
      SHARE_FLOOR:    rd_value[SHARE_W-1:0] = cfg_r.floor_value;
      SHARE_WEIGHT:   rd_value[WEIGHT_W-1:0] = cfg_r.weight;
      SHARE_EPOCH:    rd_value[SHARE_PERIODS_W-1:0] = cfg_r.epoch;
      SHARE_TIMEOUT:  rd_value[SHARE_TIMEOUT_W-1:0] = cfg_r.timeout;
      SHARE_RETRY:    rd_value[SHARE_PERIODS_W-1:0] = cfg_r.retry;
      SHARE_LOSS:     rd_value[SHARE_PERIODS_W-1:0] = cfg_r.loss;
      SHARE_STRAPS: begin
        rd_value[SOCKET_W-1:0]              = i_socket_id;
        rd_value[COUNT_LSB+:SOCKET_W]       = i_socket_count;
        rd_value[STRAP_BIT]                 = i_share_strap;
        rd_value[STRAP_ERROR_BIT]           = strap_error;
        rd_value[NUM_SOCKETS_LSB+:SOCKET_W] = SOCKET_W'(NUM_SOCKETS);
      end
      SHARE_S:        rd_value[SHARE_W-1:0] = i_share;
      SHARE_H:        rd_value[SHARE_W-1:0] = i_hold;
      SHARE_D:        rd_value[SHARE_W-1:0] = i_demand;
      SHARE_MEMBER: begin
        rd_value[1:0]                   = i_member_status.state;
        rd_value[MEMBER_SEQ_LSB+:SEQ_W] = i_member_status.seq;
        rd_value[MEMBER_ACK_BIT]        = i_member_status.ack;
        rd_value[MEMBER_WAITING_BIT]    = i_member_status.report_waiting;
      end
      SHARE_COORD: begin
        rd_value[0]                          = i_coord_status.start_quiet;
        rd_value[MISMATCH_SEEN_BIT]          = i_coord_status.mismatch_seen;
        rd_value[EPOCHS_LSB+:SHARE_EPOCHS_W] = i_coord_status.epochs;
      end
      SHARE_SUM:      rd_value[PLATFORM_W-1:0] = i_coord_status.sum;
      SHARE_HELD_P:   rd_value[PLATFORM_W-1:0] = i_coord_status.held_platform;
      SHARE_COUNTER:  rd_value[COUNTER_W-1:0] = counter_read;
      SOCK_C:         rd_value[SHARE_W-1:0] = entry_read.committed;
      SOCK_TARGET:    rd_value[SHARE_W-1:0] = entry_read.target;
      SOCK_PENDING:   rd_value[SHARE_W-1:0] = entry_read.pending_valid ? entry_read.pending : '0;
      SOCK_REPORT_H:  rd_value[SHARE_W-1:0] = entry_read.report_hold;
      SOCK_REPORT_D:  rd_value[SHARE_W-1:0] = entry_read.report_demand;
      SOCK_REPORT_F:  rd_value[SHARE_W-1:0] = entry_read.report_floor;
      SOCK_STATE: begin
        rd_value[1:0]                          = entry_read.state;
        rd_value[PENDING_VALID_BIT]            = entry_read.pending_valid;
        rd_value[HELD_BIT]                     = entry_read.held;
        rd_value[SEQ_LSB+:SEQ_W]               = entry_read.seq;
        rd_value[UNANSWERED_LSB+:UNANSWERED_W] = entry_read.unanswered;
        rd_value[REPORT_WEIGHT_LSB+:WEIGHT_W]  = entry_read.report_weight;
        rd_value[REPORT_SEQ_LSB+:SEQ_W]        = entry_read.report_seq;
        rd_value[REPORT_ACK_BIT]               = entry_read.report_ack;
        rd_value[REPORT_SEEN_BIT]              = entry_read.report_seen;
        rd_value[REPORT_MISMATCH_BIT]          = entry_read.mismatch;
      end
      default:        ;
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

  // ------------------------------------------------------------------
  // Write

  // Form the two halves of the socket count times the bus data in every
  // cycle. The data holds from the setup cycle, so a write of F finds both
  // halves ready and adds them at its edge, and the product never lags F.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_low_r  <= '0;
      floor_high_r <= '0;
    end else begin
      floor_low_r <= count_times(i_socket_count, i_wdata[SHARE_W-1:0], 0, SOCKET_W / 2 - 1);
      floor_high_r <= count_times(i_socket_count, i_wdata[SHARE_W-1:0], SOCKET_W / 2, SOCKET_W - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r          <= enable_reset;
      cfg_r.platform    <= platform_reset;
      cfg_r.floor_value <= FLOOR_RESET;
      cfg_r.weight      <= SHARE_WEIGHT_RESET;
      cfg_r.epoch       <= SHARE_EPOCH_RESET;
      cfg_r.timeout     <= SHARE_TIMEOUT_RESET;
      cfg_r.retry       <= SHARE_RETRY_RESET;
      cfg_r.loss        <= SHARE_LOSS_RESET;
      floor_total_r     <= floor_total_reset;
    end else if (i_write) begin
      unique case (reg_sel_r)
        SHARE_CTRL:     enable_r <= i_wdata[0];
        SHARE_PLATFORM: cfg_r.platform <= i_wdata[PLATFORM_W-1:0];
        SHARE_FLOOR: begin
          cfg_r.floor_value <= i_wdata[SHARE_W-1:0];
          floor_total_r     <= floor_low_r + floor_high_r;
        end
        SHARE_WEIGHT:   cfg_r.weight <= i_wdata[WEIGHT_W-1:0];
        SHARE_EPOCH:    cfg_r.epoch <= i_wdata[SHARE_PERIODS_W-1:0];
        SHARE_TIMEOUT:  cfg_r.timeout <= i_wdata[SHARE_TIMEOUT_W-1:0];
        SHARE_RETRY:    cfg_r.retry <= i_wdata[SHARE_PERIODS_W-1:0];
        SHARE_LOSS:     cfg_r.loss <= i_wdata[SHARE_PERIODS_W-1:0];
        default:        ;
      endcase
    end
  end

  assign o_enable       = enable_r;
  assign o_enable_reset = enable_reset;

  // Mark the edge that sets the enable, which is the coordinator's start edge
  assign o_start = i_write && (reg_sel_r == SHARE_CTRL) && i_wdata[0] && !enable_r;
  assign o_cfg          = cfg_r;

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // The product beside F is the socket count times F
  property p_floor_total;
    @(posedge i_clk) disable iff (!i_rst_n)
      floor_total_r == TOTAL_W'(i_socket_count) * TOTAL_W'(cfg_r.floor_value);
  endproperty
  a_floor_total :
  assert property (p_floor_total);

  // Sharing runs only with the straps good and P at least the socket count times F
  property p_enable_allowed;
    @(posedge i_clk) disable iff (!i_rst_n) enable_r |-> enable_allowed;
  endproperty
  a_enable_allowed :
  assert property (p_enable_allowed);

  // A locked register write while enabled is never legal
  property p_locked_refused;
    @(posedge i_clk) disable iff (!i_rst_n) (reg_locked && enable_r) |-> !o_write_legal;
  endproperty
  a_locked_refused :
  assert property (p_locked_refused);

  // The locked settings never change while sharing is enabled
  property p_locked_stable;
    @(posedge i_clk) disable iff (!i_rst_n) enable_r |=> $stable(
        {cfg_r.floor_value, cfg_r.epoch, cfg_r.timeout, cfg_r.retry, cfg_r.loss}
    );
  endproperty
  a_locked_stable :
  assert property (p_locked_stable);

  // No period setting is ever 0
  property p_periods_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cfg_r.epoch != '0) && (cfg_r.timeout != '0) && (cfg_r.retry != '0) && (cfg_r.loss != '0);
  endproperty
  a_periods_nonzero :
  assert property (p_periods_nonzero);

  // The mapped answer follows the offset alone
  property p_mapped_offset;
    @(posedge i_clk) disable iff (!i_rst_n) $stable(
        i_offset
    ) |-> $stable(
        o_mapped
    );
  endproperty
  a_mapped_offset :
  assert property (p_mapped_offset);

  // Socket selects stay inside the build
  property p_socket_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      (reg_sel_r inside {SOCK_C, SOCK_TARGET, SOCK_PENDING, SOCK_REPORT_H, SOCK_REPORT_D,
                         SOCK_REPORT_F, SOCK_STATE}) |-> (32'(index_r) < NUM_SOCKETS);
  endproperty
  a_socket_index :
  assert property (p_socket_index);
`endif

endmodule
