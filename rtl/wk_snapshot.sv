// Spectrum snapshot slots and copy

module wk_snapshot
  import wk_pkg::*;
#(
    parameter  int NUM_SITES  = 8,
    parameter  int NUM_BINS   = 8,
    localparam int WORDS      = (NUM_BINS + 1) / 2,
    localparam int SLOTS      = SNAP_WORDS / WORDS,
    localparam int SLOT_W     = 8,
    localparam int SLOT_CNT_W = 9,
    localparam int ADDR_W     = $clog2(SNAP_WORDS),
    localparam int SITE_W     = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot for a resonance-set entry at its append edge
    input  logic              i_alloc,
    input  logic [SITE_W-1:0] i_alloc_site,
    output logic              o_alloc_ok,
    output logic [SLOT_W-1:0] o_alloc_slot,

    // Entry with a snapshot read from the log, and a legal release
    input  logic                  i_popped,
    input  logic                  i_release,
    output logic [    SLOT_W-1:0] o_release_slot,
    output logic                  o_release_ready,
    output logic [SLOT_CNT_W-1:0] o_reserved,
    output logic [SLOT_CNT_W-1:0] o_popped,
    output logic                  o_copy_busy,

    // Bin averages of every site
    input log_power_t [NUM_SITES*NUM_BINS-1:0] i_avg,

    // Snapshot word read, from the first access cycle on
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic              o_read_wait,
    output logic              o_read_done,
    output logic [SNAP_W-1:0] o_rdata
);

  localparam int QUEUE_PTR_W = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1;
  localparam int QUEUE_CNT_W = $clog2(NUM_SITES + 1);
  localparam int WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int SPAN = SLOTS * WORDS;

  // Slot accounting
  logic [     SLOT_W-1:0] alloc_slot_r;
  logic [     SLOT_W-1:0] release_slot_r;
  logic [ SLOT_CNT_W-1:0] reserved_r;
  logic [ SLOT_CNT_W-1:0] popped_r;

  // Copy queue
  logic [     SITE_W-1:0] queue_site_r   [NUM_SITES];
  logic [QUEUE_PTR_W-1:0] queue_write_r;
  logic [QUEUE_PTR_W-1:0] queue_read_r;
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic                   copy_write;
  logic                   copy_last;
  logic [     WORD_W-1:0] copy_word_r;
  logic [     ADDR_W-1:0] copy_base_r;
  logic [     SITE_W-1:0] copy_site;
  logic [     SNAP_W-1:0] copy_data;

  // Read port
  logic                   read_pending_r;
  logic [     ADDR_W-1:0] read_addr_r;
  logic                   read_now;
  logic                   ram_en;
  logic [     ADDR_W-1:0] ram_addr;

  // ------------------------------------------------------------------
  // Slot accounting

  // Take the slot at the allocation pointer if one is free and the copy queue has room
  assign o_alloc_ok = i_alloc && reserved_r != SLOT_CNT_W'(SLOTS) &&
      queue_count_r != QUEUE_CNT_W'(NUM_SITES);
  assign o_alloc_slot = alloc_slot_r;
  assign o_release_slot = release_slot_r;
  assign o_release_ready = popped_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_slot_r   <= '0;
      release_slot_r <= '0;
      reserved_r     <= '0;
      popped_r       <= '0;
    end else begin
      if (o_alloc_ok) begin
        alloc_slot_r <= (32'(alloc_slot_r) == SLOTS - 1) ? '0 : alloc_slot_r + SLOT_W'(1);
      end
      if (i_release) begin
        release_slot_r <= (32'(release_slot_r) == SLOTS - 1) ? '0 : release_slot_r + SLOT_W'(1);
      end
      reserved_r <= reserved_r + SLOT_CNT_W'(o_alloc_ok) - SLOT_CNT_W'(i_release);
      popped_r   <= popped_r + SLOT_CNT_W'(i_popped) - SLOT_CNT_W'(i_release);
    end
  end

  assign o_reserved = reserved_r;
  assign o_popped   = popped_r;

  // ------------------------------------------------------------------
  // Copy queue

  // Write one word per edge while a copy is queued
  assign copy_write = queue_count_r != '0;
  assign copy_last  = copy_write && 32'(copy_word_r) == WORDS - 1;
  assign copy_site  = queue_site_r[queue_read_r];

  always_comb begin
    copy_data = '0;
    for (int site = 0; site < NUM_SITES; site++) begin
      for (int word = 0; word < WORDS; word++) begin
        if (32'(copy_site) == site && 32'(copy_word_r) == word) begin
          copy_data[LOG_POWER_W-1:0] = i_avg[site*NUM_BINS+2*word];
          if (2 * word + 1 < NUM_BINS) begin
            copy_data[LOG_POWER_W+:LOG_POWER_W] = i_avg[site*NUM_BINS+2*word+1];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_write_r <= '0;
      queue_read_r  <= '0;
      queue_count_r <= '0;
      copy_word_r   <= '0;
      copy_base_r   <= '0;
    end else begin
      if (o_alloc_ok) begin
        queue_write_r <= (32'(queue_write_r) == NUM_SITES - 1) ? '0 :
            queue_write_r + QUEUE_PTR_W'(1);
      end
      if (copy_last) begin
        queue_read_r <= (32'(queue_read_r) == NUM_SITES - 1) ? '0 : queue_read_r + QUEUE_PTR_W'(1);
        copy_word_r  <= '0;
        copy_base_r  <= (32'(copy_base_r) + WORDS == SPAN) ? '0 : copy_base_r + ADDR_W'(WORDS);
      end else if (copy_write) begin
        copy_word_r <= copy_word_r + WORD_W'(1);
      end
      queue_count_r <= queue_count_r + QUEUE_CNT_W'(o_alloc_ok) - QUEUE_CNT_W'(copy_last);
    end
  end

  // Keep the queued sites without reset, qualified by the count
  always_ff @(posedge i_clk) begin
    if (o_alloc_ok) begin
      queue_site_r[queue_write_r] <= i_alloc_site;
    end
  end

  assign o_copy_busy = copy_write;

  // ------------------------------------------------------------------
  // Snapshot RAM

  // Copy writes go first, and a read waits for an edge without one
  assign read_now = (i_read || read_pending_r) && !copy_write;
  assign o_read_wait = (i_read || read_pending_r) && copy_write;
  assign o_read_done = read_now;

  // Keep the RAM idle at a reset edge. The copy queue still reads as busy at the
  // first such edge, and a word written there would outlive the reset.
  assign ram_en = i_rst_n && (copy_write || read_now);
  assign ram_addr = copy_write ? copy_base_r + ADDR_W'(copy_word_r) :
      (read_pending_r ? read_addr_r : i_read_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_addr_r    <= '0;
    end else begin
      read_pending_r <= o_read_wait;
      if (i_read) begin
        read_addr_r <= i_read_addr;
      end
    end
  end

  wk_ram_sp #(
      .DEPTH(SNAP_WORDS),
      .WIDTH(SNAP_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (copy_write),
      .i_addr (ram_addr),
      .i_wdata(copy_data),
      .o_rdata(o_rdata)
  );

  // ------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // Never more slots reserved than exist, and no release beyond the read entries
  property p_reserved_bound;
    @(posedge i_clk) disable iff (!i_rst_n) reserved_r <= SLOT_CNT_W'(SLOTS);
  endproperty
  a_reserved_bound :
  assert property (p_reserved_bound);

  property p_popped_bound;
    @(posedge i_clk) disable iff (!i_rst_n) popped_r <= reserved_r;
  endproperty
  a_popped_bound :
  assert property (p_popped_bound);

  property p_release_legal;
    @(posedge i_clk) disable iff (!i_rst_n) i_release |-> (popped_r != '0);
  endproperty
  a_release_legal :
  assert property (p_release_legal);

  // A reserved slot is never taken again: the allocation pointer runs exactly reserved slots
  // ahead of the release pointer
  property p_slot_gap;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((32'(alloc_slot_r) - 32'(release_slot_r) + SLOTS) % SLOTS) == (32'(reserved_r) % SLOTS);
  endproperty
  a_slot_gap :
  assert property (p_slot_gap);

  // The copy queue never overflows
  property p_queue_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= NUM_SITES;
  endproperty
  a_queue_bound :
  assert property (p_queue_bound);

  // A pending read is served before a new one starts
  property p_read_single;
    @(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> !i_read;
  endproperty
  a_read_single :
  assert property (p_read_single);

  // The snapshot memory is neither written nor read at a reset edge
  property p_reset_idle;
    @(posedge i_clk) !i_rst_n |-> !ram_en;
  endproperty
  a_reset_idle :
  assert property (p_reset_idle);

  // Reads stay inside the slots
  property p_read_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_read |-> (32'(i_read_addr) < SPAN);
  endproperty
  a_read_range :
  assert property (p_read_range);
`endif

endmodule
