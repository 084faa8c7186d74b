// Event log arbiter and FIFO

module wk_log
  import wk_pkg::*;
#(
    parameter  int NUM_SOURCES = 44,
    localparam int SOURCE_W    = $clog2(NUM_SOURCES),
    localparam int COUNT_W     = $clog2(LOG_DEPTH + 1),
    localparam int DROP_W      = $clog2(NUM_SOURCES + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sources
    input logic       [           31:0] i_time,
    input logic       [NUM_SOURCES-1:0] i_event_valid,
    input log_event_t [NUM_SOURCES-1:0] i_event,

    // Holding register empty or taken at this edge
    output logic [NUM_SOURCES-1:0] o_hold_ready,

    // Append, with the data of a resonance-set entry supplied by the snapshot slots
    output logic                     o_append,
    output logic                     o_append_res_set,
    output logic [EVENT_INDEX_W-1:0] o_append_index,
    input  logic [ EVENT_DATA_W-1:0] i_res_set_data,

    // Pop at the edge ending the first access cycle of a LOG_DATA_LO read
    input  logic                   i_pop,
    output logic [LOG_ENTRY_W-1:0] o_head,
    output logic [    COUNT_W-1:0] o_count,

    // Drops of the previous edge
    output logic [DROP_W-1:0] o_drop_count
);

  localparam int PTR_W = $clog2(LOG_DEPTH);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(LOG_DEPTH);
  localparam int TIME_W = 32;
  localparam int TIME_LSB = LOG_ENTRY_W - TIME_W;

  // Holding registers
  logic       [     TIME_W-1:0]       time_late_r;
  logic       [NUM_SOURCES-1:0]       hold_valid_r;
  log_event_t [NUM_SOURCES-1:0]       hold_event_r;
  logic       [NUM_SOURCES-1:0][31:0] hold_time_r;
  logic       [NUM_SOURCES-1:0]       hold_load;
  logic       [NUM_SOURCES-1:0]       hold_drop;

  // Arbiter
  logic       [   SOURCE_W-1:0]       pointer_r;
  logic       [NUM_SOURCES-1:0]       request_upper;
  logic       [NUM_SOURCES-1:0]       request_pick;
  logic       [NUM_SOURCES-1:0]       first;
  logic       [   SOURCE_W-1:0]       first_index;
  logic       [   SOURCE_W-1:0]       pointer_next;
  logic       [LOG_ENTRY_W-1:0]       first_entry;
  logic       [NUM_SOURCES-1:0]       grant;
  logic                               pick;

  // Move register
  logic                               move_valid_r;
  logic       [LOG_ENTRY_W-1:0]       move_entry_r;
  logic                               move_out;
  logic                               full_drop;
  logic       [LOG_ENTRY_W-1:0]       append_entry;

  // FIFO
  logic       [      PTR_W-1:0]       write_ptr_r;
  logic       [      PTR_W-1:0]       read_ptr_r;
  logic       [    COUNT_W-1:0]       count_r;
  logic       [LOG_ENTRY_W-1:0]       head_r;
  logic                               head_load_r;
  logic                               pop;
  logic                               fetch;
  logic                               ram_en;
  logic       [      PTR_W-1:0]       ram_addr;
  logic       [LOG_ENTRY_W-1:0]       ram_rdata;

  // Drops
  logic       [  NUM_SOURCES:0]       drop_r;

  // ------------------------------------------------------------------
  // Arbiter

  // Move the move register on unless a pop holds the RAM
  assign move_out = move_valid_r && !i_pop;
  assign pick = (!move_valid_r || move_out) && (hold_valid_r != '0);

  // Pick the first held source from the pointer on, wrapping to 0
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      request_upper[source] = hold_valid_r[source] && source >= 32'(pointer_r);
    end
  end

  assign request_pick = (request_upper != '0) ? request_upper : hold_valid_r;
  assign first = request_pick & (~request_pick + NUM_SOURCES'(1));

  // Encode the first held source and select its entry whether or not the
  // arbiter picks at this edge, so that a pop, which comes late from the bus,
  // only gates the grant and the register enables
  always_comb begin
    first_index = '0;
    first_entry = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (first[source]) begin
        first_index = first_index | SOURCE_W'(source);
        first_entry = first_entry | {hold_time_r[source], hold_event_r[source]};
      end
    end
  end

  assign pointer_next = (32'(first_index) == NUM_SOURCES - 1) ? '0 : first_index + SOURCE_W'(1);
  assign grant = pick ? first : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (pick) begin
      pointer_r <= pointer_next;
    end
  end

  // ------------------------------------------------------------------
  // Holding registers

  // Take an event into an empty register or one the arbiter empties now
  assign o_hold_ready = ~hold_valid_r | grant;
  assign hold_load = i_event_valid & o_hold_ready;
  assign hold_drop = i_event_valid & hold_valid_r & ~grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      hold_valid_r <= hold_load | (hold_valid_r & ~grant);
    end
  end

  // Keep the time one cycle late in a register of its own. Every holding
  // register loads this copy rather than the timestamp counter, whose carry
  // chain then drives no capture, and the head adds the cycle back. The reset
  // value is the cycle before the first one, so an event at the first edge
  // reads time 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_late_r <= '1;
    end else begin
      time_late_r <= i_time;
    end
  end

  // Hold event data without reset, qualified by the valid bits
  always_ff @(posedge i_clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (hold_load[source]) begin
        hold_event_r[source] <= i_event[source];
        hold_time_r[source]  <= time_late_r;
      end
    end
  end

  // ------------------------------------------------------------------
  // Move register

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_valid_r <= 1'b0;
    end else begin
      move_valid_r <= pick || (move_valid_r && !move_out);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      move_entry_r <= first_entry;
    end
  end

  // Append unless the log is full, and fill in the slot of a resonance-set entry
  assign o_append = move_out && count_r != FULL;
  assign full_drop = move_out && count_r == FULL;
  assign o_append_res_set = o_append &&
      move_entry_r[EVENT_DATA_W+EVENT_INDEX_W+:EVENT_TYPE_W] == EVENT_RES_SET;
  assign o_append_index = move_entry_r[EVENT_DATA_W+:EVENT_INDEX_W];

  always_comb begin
    append_entry = move_entry_r;
    if (o_append_res_set) begin
      append_entry[EVENT_DATA_W-1:0] = i_res_set_data;
    end
  end

  // ------------------------------------------------------------------
  // FIFO

  // Keep the oldest entry in a register; a pop fetches the next one from the RAM
  assign pop = i_pop && count_r != '0;
  assign fetch = pop && count_r > COUNT_W'(1);
  assign ram_en = fetch || o_append;
  assign ram_addr = fetch ? read_ptr_r + PTR_W'(1) : write_ptr_r;

  wk_ram_sp #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(LOG_ENTRY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (o_append),
      .i_addr (ram_addr),
      .i_wdata(append_entry),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
      head_load_r <= 1'b0;
      head_r      <= '0;
    end else begin
      head_load_r <= fetch;
      if (o_append) begin
        write_ptr_r <= write_ptr_r + PTR_W'(1);
        count_r     <= count_r + COUNT_W'(1);
      end
      if (pop) begin
        read_ptr_r <= read_ptr_r + PTR_W'(1);
        count_r    <= count_r - COUNT_W'(1);
      end
      if (o_append && count_r == '0) begin
        head_r <= append_entry;
      end else if (head_load_r) begin
        head_r <= ram_rdata;
      end
    end
  end

  // Give the head its time back the cycle that the late copy lost
  assign o_head  = {head_r[LOG_ENTRY_W-1:TIME_LSB] + TIME_W'(1), head_r[TIME_LSB-1:0]};
  assign o_count = count_r;

  // ------------------------------------------------------------------
  // Drops

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      drop_r <= {full_drop, hold_drop};
    end
  end

  always_comb begin
    o_drop_count = '0;
    for (int bit_index = 0; bit_index <= NUM_SOURCES; bit_index++) begin
      o_drop_count = o_drop_count + DROP_W'(drop_r[bit_index]);
    end
  end

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // The log never holds more than its depth, and an append never meets a pop
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL;
  endproperty
  a_count_bound :
  assert property (p_count_bound);

  property p_append_not_pop;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_append && i_pop);
  endproperty
  a_append_not_pop :
  assert property (p_append_not_pop);

  // Count follows appends and pops
  property p_count_step;
    @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> count_r == $past(
        count_r
    ) + COUNT_W'($past(
        o_append
    )) - COUNT_W'($past(
        pop
    ));
  endproperty
  a_count_step :
  assert property (p_count_step);

  // Pointers stay count apart
  property p_pointer_gap;
    @(posedge i_clk) disable iff (!i_rst_n) PTR_W'(write_ptr_r - read_ptr_r) == PTR_W'(count_r);
  endproperty
  a_pointer_gap :
  assert property (p_pointer_gap);

  // The arbiter grants at most one held source
  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant
    ) && ((grant & ~hold_valid_r) == '0);
  endproperty
  a_grant_onehot :
  assert property (p_grant_onehot);

  // The move register is never overwritten while it holds an entry
  property p_move_kept;
    @(posedge i_clk) disable iff (!i_rst_n) pick |-> (!move_valid_r || move_out);
  endproperty
  a_move_kept :
  assert property (p_move_kept);

  // A ready holding register takes its event at that edge
  property p_ready_loads;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_event_valid & o_hold_ready) != '0 |=> ((hold_valid_r & $past(
        i_event_valid & o_hold_ready
    )) == $past(
        i_event_valid & o_hold_ready
    ));
  endproperty
  a_ready_loads :
  assert property (p_ready_loads);

  // The pointer stays inside the source list
  property p_pointer_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(pointer_r) < NUM_SOURCES;
  endproperty
  a_pointer_range :
  assert property (p_pointer_range);

  // The time counts one a cycle, so the late copy is always one behind it
  property p_time_late;
    @(posedge i_clk) disable iff (!i_rst_n) time_late_r + TIME_W'(1) == i_time;
  endproperty
  a_time_late :
  assert property (p_time_late);
`endif

endmodule
