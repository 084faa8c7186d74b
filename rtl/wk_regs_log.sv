// Event log register region

module wk_regs_log
  import wk_pkg::*;
#(
    parameter int NUM_SITES = 8,
    parameter int NUM_BINS  = 8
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
    output logic                  o_read_wait,

    input logic [31:0] i_time,

    // Events
    input logic                [    NUM_SITES-1:0] i_fault_enter,
    input logic                [    NUM_SITES-1:0] i_miss_set,
    input logic                [    NUM_SITES-1:0] i_stuck_set,
    input logic                [  NUM_DOMAINS-1:0] i_escalate,
    input logic                [    NUM_SITES-1:0] i_res_set,
    input logic                [    NUM_SITES-1:0] i_res_clear,
    input logic                                    i_sweep_done,
    input logic                [EVENT_INDEX_W-1:0] i_sweep_site,
    input log_power_t                              i_sweep_peak_power,
    input logic                [  NUM_DOMAINS-1:0] i_dvfs_fault_set,
    input dvfs_domain_status_t [  NUM_DOMAINS-1:0] i_dvfs_status,
    input logic                                    i_stray_event,
    input logic                                    i_limit_event,
    input logic                [ EVENT_DATA_W-1:0] i_limit_data,
    input logic                                    i_therm_event,
    input logic                [ EVENT_DATA_W-1:0] i_therm_data,

    // LDO faults, offered one core at a time
    input  logic                     i_ldo_event_valid,
    input  logic [EVENT_INDEX_W-1:0] i_ldo_event_core,
    output logic                     o_ldo_event_ready,

    // Phase lock events, offered one at a time
    input  logic       i_phase_event_valid,
    input  log_event_t i_phase_event,
    output logic       o_phase_event_ready,

    // Sharing events, offered one at a time
    input  logic       i_share_event_valid,
    input  log_event_t i_share_event,
    output logic       o_share_event_ready,

    // Bin averages for the snapshots
    input log_power_t [NUM_SITES*NUM_BINS-1:0] i_avg,

    // Interrupt status sets
    output logic o_irq_log,
    output logic o_irq_drop,
    output logic o_irq_no_snapshot
);

  localparam int NUM_SOURCES = 3 * NUM_SITES + 23;
  localparam int SOURCE_ESCALATE = NUM_SITES;
  localparam int SOURCE_RES_SET = NUM_SITES + NUM_DOMAINS;
  localparam int SOURCE_RES_CLEAR = 2 * NUM_SITES + NUM_DOMAINS;
  localparam int SOURCE_SWEEP = 3 * NUM_SITES + NUM_DOMAINS;
  localparam int SOURCE_DVFS_FAULT = SOURCE_SWEEP + 1;
  localparam int SOURCE_STRAY = SOURCE_DVFS_FAULT + NUM_DOMAINS;
  localparam int SOURCE_LIMIT = SOURCE_STRAY + 1;
  localparam int SOURCE_THERMAL = SOURCE_LIMIT + 1;
  localparam int SOURCE_LDO = SOURCE_THERMAL + 1;
  localparam int SOURCE_PHASE = SOURCE_LDO + 1;
  localparam int SOURCE_SHARE = SOURCE_PHASE + 1;

  localparam int SITE_W = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1;
  localparam int WORDS = (NUM_BINS + 1) / 2;
  localparam int SLOTS = SNAP_WORDS / WORDS;
  localparam int SLOT_W = 8;
  localparam int SLOT_CNT_W = 9;
  localparam int ADDR_W = $clog2(SNAP_WORDS);
  localparam int COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int DROP_W = $clog2(NUM_SOURCES + 2);
  localparam int NO_SNAPSHOT_BIT = 8;
  localparam logic [11:0] SNAP_BASE = 12'h400;

  typedef enum logic [3:0] {
    LOG_NONE,
    LOG_DATA_LO,
    LOG_DATA_HI,
    LOG_COUNT,
    LOG_DROP,
    LOG_NO_SNAPSHOT,
    LOG_SNAP_RELEASE,
    LOG_SNAP_STATUS,
    LOG_SNAP_INFO,
    LOG_SNAP_WORD
  } log_reg_e;

  // Access decode
  log_reg_e                       reg_sel;
  log_reg_e                       reg_sel_r;
  logic                           snap_read;
  logic                           snap_sel_r;
  logic       [   APB_DATA_W-1:0] rd_value;
  logic       [   APB_DATA_W-1:0] rdata_r;
  logic       [       SNAP_W-1:0] snap_rdata;
  logic                           snap_done;

  // Sources
  logic       [  NUM_SOURCES-1:0] event_valid;
  log_event_t [  NUM_SOURCES-1:0] event_data;
  logic       [  NUM_DOMAINS-1:0] dvfs_fault_r;
  logic       [  NUM_SOURCES-1:0] hold_ready;

  // Log and slots
  logic                           append;
  logic                           append_res_set;
  logic       [EVENT_INDEX_W-1:0] append_index;
  logic       [ EVENT_DATA_W-1:0] res_set_data;
  logic                           pop;
  logic       [  LOG_ENTRY_W-1:0] head;
  logic       [      COUNT_W-1:0] count;
  logic       [       DROP_W-1:0] drop_count;
  logic                           alloc_ok;
  logic       [       SLOT_W-1:0] alloc_slot;
  logic                           popped;
  logic                           release_legal;
  logic                           release_write;
  logic       [       SLOT_W-1:0] release_slot;
  logic                           release_ready;
  logic       [   SLOT_CNT_W-1:0] reserved;
  logic       [   SLOT_CNT_W-1:0] popped_count;
  logic                           copy_busy;
  logic                           no_snapshot;

  // Registers
  logic       [             31:0] data_hi_r;
  logic       [    COUNTER_W-1:0] drop_count_r;
  logic       [    COUNTER_W-1:0] no_snapshot_count_r;
  logic       [      COUNTER_W:0] drop_sum;

  // ------------------------------------------------------------------
  // Access decode

  always_comb begin
    reg_sel = LOG_NONE;
    if (i_offset[11:10] == SNAP_BASE[11:10]) begin
      if (32'(i_offset[9:2]) < SLOTS * WORDS) begin
        reg_sel = LOG_SNAP_WORD;
      end
    end else begin
      unique case ({
        i_offset[11:2], 2'b00
      })
        12'h000: reg_sel = LOG_DATA_LO;
        12'h004: reg_sel = LOG_DATA_HI;
        12'h008: reg_sel = LOG_COUNT;
        12'h00C: reg_sel = LOG_DROP;
        12'h010: reg_sel = LOG_NO_SNAPSHOT;
        12'h014: reg_sel = LOG_SNAP_RELEASE;
        12'h018: reg_sel = LOG_SNAP_STATUS;
        12'h01C: reg_sel = LOG_SNAP_INFO;
        default: reg_sel = LOG_NONE;
      endcase
    end
  end

  // Release only the slot at the release pointer, once its entry has been read
  assign release_legal = i_wdata[SLOT_W-1:0] == release_slot && release_ready;

  assign o_mapped = (reg_sel != LOG_NONE);
  assign o_write_legal = (reg_sel inside {LOG_DROP, LOG_NO_SNAPSHOT}) ||
      (reg_sel == LOG_SNAP_RELEASE && release_legal);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= LOG_NONE;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : LOG_NONE;
    end
  end

  // ------------------------------------------------------------------
  // Event sources

  // Take the DVFS cause one edge after the fault, once the sequencer has registered it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvfs_fault_r <= '0;
    end else begin
      dvfs_fault_r <= i_dvfs_fault_set;
    end
  end

  always_comb begin
    event_valid = '0;
    event_data  = '0;
    for (int site = 0; site < NUM_SITES; site++) begin
      event_valid[site] = i_fault_enter[site];
      event_data[site].kind = EVENT_SENSE_FAULT;
      event_data[site].index = EVENT_INDEX_W'(site);
      event_data[site].data = EVENT_DATA_W'({i_stuck_set[site], i_miss_set[site]});
      event_valid[SOURCE_RES_SET+site] = i_res_set[site];
      event_data[SOURCE_RES_SET+site].kind = EVENT_RES_SET;
      event_data[SOURCE_RES_SET+site].index = EVENT_INDEX_W'(site);
      event_valid[SOURCE_RES_CLEAR+site] = i_res_clear[site];
      event_data[SOURCE_RES_CLEAR+site].kind = EVENT_RES_CLEAR;
      event_data[SOURCE_RES_CLEAR+site].index = EVENT_INDEX_W'(site);
    end
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      event_valid[SOURCE_ESCALATE+domain]        = i_escalate[domain];
      event_data[SOURCE_ESCALATE+domain].kind    = EVENT_DROOP_ESCALATE;
      event_data[SOURCE_ESCALATE+domain].index   = EVENT_INDEX_W'(domain);
      event_valid[SOURCE_DVFS_FAULT+domain]      = dvfs_fault_r[domain];
      event_data[SOURCE_DVFS_FAULT+domain].kind  = EVENT_DVFS_FAULT;
      event_data[SOURCE_DVFS_FAULT+domain].index = EVENT_INDEX_W'(domain);
      event_data[SOURCE_DVFS_FAULT+domain].data  = EVENT_DATA_W'(i_dvfs_status[domain].cause);
    end
    event_valid[SOURCE_SWEEP]       = i_sweep_done;
    event_data[SOURCE_SWEEP].kind   = EVENT_SWEEP_DONE;
    event_data[SOURCE_SWEEP].index  = i_sweep_site;
    event_data[SOURCE_SWEEP].data   = i_sweep_peak_power;
    event_valid[SOURCE_STRAY]       = i_stray_event;
    event_data[SOURCE_STRAY].kind   = EVENT_DVFS_STRAY;
    event_valid[SOURCE_LIMIT]       = i_limit_event;
    event_data[SOURCE_LIMIT].kind   = EVENT_LIMIT;
    event_data[SOURCE_LIMIT].data   = i_limit_data;
    event_valid[SOURCE_THERMAL]     = i_therm_event;
    event_data[SOURCE_THERMAL].kind = EVENT_THERMAL;
    event_data[SOURCE_THERMAL].data = i_therm_data;
    event_valid[SOURCE_LDO]         = i_ldo_event_valid && hold_ready[SOURCE_LDO];
    event_data[SOURCE_LDO].kind     = EVENT_LDO_FAULT;
    event_data[SOURCE_LDO].index    = i_ldo_event_core;
    event_valid[SOURCE_PHASE]       = i_phase_event_valid && hold_ready[SOURCE_PHASE];
    event_data[SOURCE_PHASE]        = i_phase_event;
    event_valid[SOURCE_SHARE]       = i_share_event_valid && hold_ready[SOURCE_SHARE];
    event_data[SOURCE_SHARE]        = i_share_event;
  end

  // Offer the LDO unit its holding register only when a load cannot drop, so the
  // unit keeps the core pending until this edge takes it
  assign o_ldo_event_ready = hold_ready[SOURCE_LDO];
  assign o_phase_event_ready = hold_ready[SOURCE_PHASE];
  assign o_share_event_ready = hold_ready[SOURCE_SHARE];

  // ------------------------------------------------------------------
  // Log and snapshot slots

  assign pop = i_read && reg_sel_r == LOG_DATA_LO;

  wk_log #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_log (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (i_time),
      .i_event_valid   (event_valid),
      .i_event         (event_data),
      .o_hold_ready    (hold_ready),
      .o_append        (append),
      .o_append_res_set(append_res_set),
      .o_append_index  (append_index),
      .i_res_set_data  (res_set_data),
      .i_pop           (pop),
      .o_head          (head),
      .o_count         (count),
      .o_drop_count    (drop_count)
  );

  // Name the slot of a resonance-set entry, or flag it when none is free
  assign no_snapshot = append_res_set && !alloc_ok;
  assign res_set_data = alloc_ok ? EVENT_DATA_W'(alloc_slot) : EVENT_DATA_W'(1 << NO_SNAPSHOT_BIT);

  // Count a popped entry that holds a slot
  assign popped = pop && count != '0 &&
      head[EVENT_DATA_W+EVENT_INDEX_W+:EVENT_TYPE_W] == EVENT_RES_SET &&
      !head[NO_SNAPSHOT_BIT];
  assign release_write = i_write && reg_sel_r == LOG_SNAP_RELEASE;
  assign snap_read = i_read && reg_sel_r == LOG_SNAP_WORD;

  wk_snapshot #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_snapshot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (append_res_set),
      .i_alloc_site   (SITE_W'(append_index)),
      .o_alloc_ok     (alloc_ok),
      .o_alloc_slot   (alloc_slot),
      .i_popped       (popped),
      .i_release      (release_write),
      .o_release_slot (release_slot),
      .o_release_ready(release_ready),
      .o_reserved     (reserved),
      .o_popped       (popped_count),
      .o_copy_busy    (copy_busy),
      .i_avg          (i_avg),
      .i_read         (snap_read),
      .i_read_addr    (i_offset[ADDR_W+1:2]),
      .o_read_wait    (o_read_wait),
      .o_read_done    (snap_done),
      .o_rdata        (snap_rdata)
  );

  // ------------------------------------------------------------------
  // Registers

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      LOG_DATA_LO:      rd_value = head[31:0];
      LOG_DATA_HI:      rd_value = data_hi_r;
      LOG_COUNT:        rd_value[COUNT_W-1:0] = count;
      LOG_DROP:         rd_value[COUNTER_W-1:0] = drop_count_r;
      LOG_NO_SNAPSHOT:  rd_value[COUNTER_W-1:0] = no_snapshot_count_r;
      LOG_SNAP_RELEASE: rd_value[SLOT_W-1:0] = release_slot;
      LOG_SNAP_STATUS: begin
        rd_value[SLOT_CNT_W-1:0] = reserved;
        rd_value[16+:SLOT_CNT_W] = popped_count;
        rd_value[31]             = copy_busy;
      end
      LOG_SNAP_INFO: begin
        rd_value[7:0]            = 8'(WORDS);
        rd_value[16+:SLOT_CNT_W] = SLOT_CNT_W'(SLOTS);
      end
      default:          ;
    endcase
    if (reg_sel_r == LOG_DATA_LO && count == '0) begin
      rd_value = '0;
    end
  end

  // Count drops of the previous edge, saturating; a write sets the count of its edge
  assign drop_sum = {1'b0, drop_count_r} + (COUNTER_W + 1)'(drop_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r             <= '0;
      snap_sel_r          <= 1'b0;
      data_hi_r           <= '0;
      drop_count_r        <= '0;
      no_snapshot_count_r <= '0;
    end else begin
      if (i_read) begin
        rdata_r <= rd_value;
      end
      if (snap_done) begin
        snap_sel_r <= 1'b1;
      end else if (i_read) begin
        snap_sel_r <= 1'b0;
      end

      if (pop) begin
        data_hi_r <= (count != '0) ? head[63:32] : '0;
      end

      if (i_write && reg_sel_r == LOG_DROP) begin
        drop_count_r <= COUNTER_W'(drop_count);
      end else if (drop_sum[COUNTER_W]) begin
        drop_count_r <= '1;
      end else begin
        drop_count_r <= drop_sum[COUNTER_W-1:0];
      end

      if (i_write && reg_sel_r == LOG_NO_SNAPSHOT) begin
        no_snapshot_count_r <= COUNTER_W'(no_snapshot);
      end else if (no_snapshot && no_snapshot_count_r != '1) begin
        no_snapshot_count_r <= no_snapshot_count_r + COUNTER_W'(1);
      end
    end
  end

  assign o_rdata = snap_sel_r ? snap_rdata : rdata_r;

  // Raise the interrupt status sets
  assign o_irq_log = append;
  assign o_irq_drop = drop_count != '0;
  assign o_irq_no_snapshot = no_snapshot;

`ifndef SYNTHESIS
  // Writes land only on writable registers
  property p_write_mapped;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> (reg_sel_r inside {LOG_DROP, LOG_NO_SNAPSHOT, LOG_SNAP_RELEASE});
  endproperty
  a_write_mapped :
  assert property (p_write_mapped);

  // Only a snapshot read waits
  property p_wait_snapshot;
    @(posedge i_clk) disable iff (!i_rst_n) (i_read && o_read_wait) |-> reg_sel_r == LOG_SNAP_WORD;
  endproperty
  a_wait_snapshot :
  assert property (p_wait_snapshot);

  // An LDO event is never dropped at its holding register, and the core offered is the one held
  property p_ldo_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) !u_log.hold_drop[SOURCE_LDO];
  endproperty
  a_ldo_no_drop :
  assert property (p_ldo_no_drop);

  property p_ldo_loaded;
    @(posedge i_clk) disable iff (!i_rst_n) (i_ldo_event_valid && o_ldo_event_ready) |=>
      (u_log.hold_valid_r[SOURCE_LDO] &&
       u_log.hold_event_r[SOURCE_LDO].index == $past(
        i_ldo_event_core
    ));
  endproperty
  a_ldo_loaded :
  assert property (p_ldo_loaded);

  // A phase event is never dropped at its holding register, and enters it as offered
  property p_phase_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) !u_log.hold_drop[SOURCE_PHASE];
  endproperty
  a_phase_no_drop :
  assert property (p_phase_no_drop);

  property p_phase_loaded;
    @(posedge i_clk) disable iff (!i_rst_n) (i_phase_event_valid && o_phase_event_ready) |=>
      (u_log.hold_valid_r[SOURCE_PHASE] && u_log.hold_event_r[SOURCE_PHASE] == $past(
        i_phase_event
    ));
  endproperty
  a_phase_loaded :
  assert property (p_phase_loaded);

  // The phase source offers only lock events
  property p_phase_kind;
    @(posedge i_clk) disable iff (!i_rst_n) i_phase_event_valid |-> i_phase_event.kind == EVENT_PHASE_LOCK;
  endproperty
  a_phase_kind :
  assert property (p_phase_kind);

  // A sharing event is never dropped at its holding register, and enters it as offered
  property p_share_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) !u_log.hold_drop[SOURCE_SHARE];
  endproperty
  a_share_no_drop :
  assert property (p_share_no_drop);

  property p_share_loaded;
    @(posedge i_clk) disable iff (!i_rst_n) (i_share_event_valid && o_share_event_ready) |=>
      (u_log.hold_valid_r[SOURCE_SHARE] && u_log.hold_event_r[SOURCE_SHARE] == $past(
        i_share_event
    ));
  endproperty
  a_share_loaded :
  assert property (p_share_loaded);

  // The sharing source offers only sharing events, the last source in the arbiter order
  property p_share_kind;
    @(posedge i_clk) disable iff (!i_rst_n) i_share_event_valid |-> i_share_event.kind == EVENT_SHARE;
  endproperty
  a_share_kind :
  assert property (p_share_kind);

  // Keep each site's averages as they stood at its last set event
  log_power_t [NUM_SITES*NUM_BINS-1:0] set_avg_r;

  always_ff @(posedge i_clk) begin
    for (int site = 0; site < NUM_SITES; site++) begin
      if (i_res_set[site]) begin
        set_avg_r[site*NUM_BINS+:NUM_BINS] <= i_avg[site*NUM_BINS+:NUM_BINS];
      end
    end
  end

  // A copy word reads the averages of the round that raised its set event
  property p_snapshot_round;
    @(posedge i_clk) disable iff (!i_rst_n) u_snapshot.copy_write |->
      i_avg[u_snapshot.copy_site*NUM_BINS+:NUM_BINS] ==
      set_avg_r[u_snapshot.copy_site*NUM_BINS+:NUM_BINS];
  endproperty
  a_snapshot_round :
  assert property (p_snapshot_round);

  // Every copy of a round ends before the next round's set events
  property p_copy_before_round;
    @(posedge i_clk) disable iff (!i_rst_n) (i_res_set != '0) |-> !copy_busy;
  endproperty
  a_copy_before_round :
  assert property (p_copy_before_round);
`endif

endmodule
