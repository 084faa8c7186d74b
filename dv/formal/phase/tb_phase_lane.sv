// Phase lane checks in simulation

module tb_phase_lane;
  import wk_pkg::*;
  import wk_phase_pkg::*;

  localparam int BINS = 2;
  localparam int CYCLES = 400000;
  localparam int PHASE = 25000;
  localparam real CLOCK_HZ = 400.0e6;
  localparam real TURN = 4294967296.0;
  localparam real PI = 3.14159265358979;
  localparam int TAKE_EDGES = PHASE_MUL_LATENCY + 1;

  logic                                clk = 1'b0;
  logic                                rst_n;
  logic                                enable;
  logic                                site_enable;
  logic                                site_fault;
  phase_loop_cfg_t                     loop;
  logic            [PHASE_WIDTH_W-1:0] width;
  logic            [ PHASE_LEAD_W-1:0] lead;
  cal_t                                sample;
  logic            [         BINS-1:0] bin_flag;
  logic            [  PHASE_BIN_W-1:0] best_bin;
  freq_word_t                          best_word;
  logic            [      DECIM_W-1:0] ratio;
  logic            [  BLOCK_LOG_W-1:0] block_log;
  logic                                slot;
  phase_t                              product;
  phase_t          [   TAKE_EDGES-1:0] product_pipe;
  int                                  slot_every;
  int                                  slot_count;

  real                                 tone_hz;
  real                                 amplitude;
  real                                 level;
  real                                 noise;
  real                                 angle;
  freq_word_t                          next_word;
  int                                  jitter;

  int                                  requests;
  int                                  gains;
  int                                  losses;
  int                                  error_edges;

  fv_phase_lane #(
      .FV_BINS(BINS)
  ) u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_enable     (enable),
      .i_site_enable(site_enable),
      .i_site_fault (site_fault),
      .i_loop       (loop),
      .i_width      (width),
      .i_sample     (sample),
      .i_bin_flag   (bin_flag),
      .i_best_bin   (best_bin),
      .i_best_word  (best_word),
      .i_ratio      (ratio),
      .i_block_log  (block_log),
      .i_slot       (slot),
      .i_product    (product)
  );

  always #1 clk = ~clk;

  // Reciprocal of an even ratio, floor((2**24 + R / 2) / R)
  function automatic longint recip(input int r);
    return ((longint'(1) << 24) + longint'(r / 2)) / longint'(r);
  endfunction

  // Seed word of a tone at a ratio, off by up to half a bin of the block length
  task automatic seed_near(input int r);
    int  draw;
    real offset;
    draw = $urandom_range(40);
    offset = (draw - 20) / 40.0;
    next_word = freq_word_t'($rtoi((tone_hz * r / CLOCK_HZ + offset / (2.0 ** block_log)) *
                                   16777216.0 + 0.5));
  endtask

  // Loop settings, either the reset values or small counts that lock and unlock quickly
  function automatic phase_loop_cfg_t draw_loop(input bit defaults);
    phase_loop_cfg_t value;
    value.dc_shift = PHASE_DCS_RESET;
    value.lp_offset = PHASE_LPO_RESET;
    value.kp_offset = PHASE_KPO_RESET;
    value.ki_offset = PHASE_KIO_RESET;
    value.range = PHASE_RANGE_RESET;
    value.amp = PHASE_AMP_RESET;
    value.settle = PHASE_SETTLE_RESET;
    value.lock_count = PHASE_LOCKN_RESET;
    value.unlock_count = PHASE_UNLOCKN_RESET;
    if (!defaults) begin
      value.dc_shift = PHASE_DC_SHIFT_W'($urandom_range(4, 12));
      value.lp_offset = PHASE_SHIFT_W'($urandom_range(0, 6));
      value.kp_offset = PHASE_SHIFT_W'($urandom_range(2, 10));
      value.ki_offset = PHASE_SHIFT_W'($urandom_range(6, 16));
      value.range = PHASE_RANGE_W'($urandom_range(0, 2048));
      value.amp = PHASE_AMP_W'($urandom_range(0, 4000));
      value.settle = PHASE_COUNT_W'($urandom_range(0, 300));
      value.lock_count = PHASE_COUNT_W'($urandom_range(0, 64));
      value.unlock_count = PHASE_COUNT_W'($urandom_range(0, 64));
    end
    return value;
  endfunction

  // Start a new tone and seed
  task automatic draw_tone();
    int pick;
    pick = $urandom_range(3);
    tone_hz = (pick == 0) ? 37.5e6 : (pick == 1) ? 25.0e6 : (pick == 2) ? 12.5e6 : 6.25e6;
    amplitude = ($urandom_range(7) == 0) ? 2.0 : 10.0 + $urandom_range(60);
    level = 1500.0 + $urandom_range(1000);
    noise = $urandom_range(3);
    ratio <= DECIM_W'(($urandom_range(3) == 0) ? 2 * $urandom_range(2, 32) : 4);
    block_log = BLOCK_LOG_W'($urandom_range(BLOCK_LOG_MIN, BLOCK_LOG_MAX));
  endtask

  // Form each product from the operands of its issue cycle, and present it in the fifth cycle
  // after, whose closing edge takes it
  always_ff @(posedge clk) begin
    phase_t issued;
    if (!rst_n) begin
      issued = '0;
    end else if (u_fv.seed_pending) begin
      issued = phase_t'((longint'(u_fv.seed_operand) * recip(int'(u_fv.seed_ratio))) >> 16);
    end else begin
      issued = phase_t'(longint'(PHASE_DELAY + int'(lead)) * longint'(u_fv.status.freq));
    end
    product_pipe <= {product_pipe[TAKE_EDGES-2:0], issued};
  end

  assign product = product_pipe[TAKE_EDGES-1];

  // Give the lane its slot every slot_every cycles
  always_ff @(posedge clk) begin
    if (!rst_n) slot_count <= 0;
    else slot_count <= (slot_count + 1 >= slot_every) ? 0 : slot_count + 1;
  end

  assign slot = (slot_count == 0);

  // Count requests, lock events and error edges, so that a run that never reaches them is caught
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.request) requests++;
      if (u_fv.gained) gains++;
      if (u_fv.lost) losses++;
      if (u_fv.u_lane.u_checks.run_r) error_edges++;
    end
  end

  initial begin
    requests = 0;
    gains = 0;
    losses = 0;
    error_edges = 0;
    slot_every = 1;
    rst_n = 1'b0;
    enable = 1'b0;
    site_enable = 1'b0;
    site_fault = 1'b0;
    loop = draw_loop(1'b1);
    width = PHASE_WIDTH_RESET;
    lead = '0;
    sample = '0;
    bin_flag = '0;
    best_bin = '0;
    best_word = '0;
    ratio = DECIM_W'(4);
    draw_tone();
    angle = 0.0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Draw a new tone, settings and slot spacing while disabled
      if (cycle % PHASE == 0) begin
        enable <= 1'b0;
        loop   <= draw_loop(($urandom_range(2) == 0));
        width  <= PHASE_WIDTH_W'(($urandom_range(7) == 0) ? 0 : $urandom_range(1, 255));
        lead   <= PHASE_LEAD_W'($urandom_range(0, 20));
        slot_every = $urandom_range(1, 16);
        draw_tone();
        best_bin <= PHASE_BIN_W'($urandom_range(BINS - 1));
        seed_near(4);
        best_word <= next_word;
        site_enable <= 1'b1;
        site_fault <= 1'b0;
        bin_flag <= '1;
      end else if (cycle % PHASE == 1) begin
        enable <= 1'b1;
      end else if (cycle % PHASE > PHASE / 2) begin
        // Disturb the second half: flag drops, faults, disables and bin changes
        if ($urandom_range(3999) == 0) bin_flag <= BINS'($urandom);
        if ($urandom_range(7999) == 0) site_fault <= ~site_fault;
        if ($urandom_range(9999) == 0) site_enable <= ~site_enable;
        if ($urandom_range(14999) == 0) enable <= ~enable;
        if ($urandom_range(4999) == 0) begin
          best_bin <= PHASE_BIN_W'($urandom_range(BINS - 1));
          seed_near(int'(ratio));
          best_word <= next_word;
        end
        if ($urandom_range(4999) == 0) width <= PHASE_WIDTH_W'($urandom);
        if ($urandom_range(4999) == 0) lead <= PHASE_LEAD_W'($urandom_range(0, 40));
        if ($urandom_range(2999) == 0) amplitude = $urandom_range(200);
      end
      rst_n <= (cycle != CYCLES / 2 + 7);

      // Take the next sample of the tone, with noise and the odd saturated code
      angle = angle + 2.0 * PI * tone_hz / CLOCK_HZ;
      if (angle > 2.0 * PI) angle = angle - 2.0 * PI;
      if ($urandom_range(9999) == 0) sample <= ($urandom_range(1) == 0) ? cal_t'(0) : '1;
      else begin
        jitter = $urandom_range(200);
        sample <= cal_t'($rtoi(
            level + amplitude * $cos(angle) + noise * (jitter - 100) / 100.0 + 0.5
        ));
      end
      @(posedge clk);
    end

    if (requests < CYCLES / 100) $error("tb_phase_lane: only %0d request cycles", requests);
    if (gains < 4) $error("tb_phase_lane: lock gained only %0d times", gains);
    if (losses < 2) $error("tb_phase_lane: lock lost only %0d times", losses);
    if (error_edges < CYCLES / 4)
      $error("tb_phase_lane: error formed at only %0d edges", error_edges);
    $display("tb_phase_lane: %0d cycles, %0d request cycles, %0d locks gained, %0d lost", CYCLES,
             requests, gains, losses);
    $display("tb_phase_lane: error formed at %0d edges", error_edges);
    $finish;
  end

endmodule
