// Bucket depth in simulation

module tb_damp_depth;
  import wk_pkg::*;
  import wk_damp_pkg::*;

  localparam int NUM_CORES = 4;
  localparam int NUM_SITES = 1;
  localparam int CYCLES = 40000;
  localparam int PHASE = 2000;

  logic                           clk = 1'b0;
  logic                           rst_n;
  current_t     [  NUM_CORES-1:0] current;
  logic         [  NUM_SITES-1:0] site_flag;
  domain_mask_t [  NUM_SITES-1:0] site_mask;
  damp_cfg_t                      cfg;
  logic         [  NUM_CORES-1:0] damp_pulse;
  logic         [NUM_DOMAINS-1:0] tight;
  int                             full_cycles;
  int                             tight_cycles;

  wk_damp #(
      .NUM_CORES(NUM_CORES),
      .NUM_SITES(NUM_SITES)
  ) u_damp (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_core_current(current),
      .i_site_flag   (site_flag),
      .i_site_mask   (site_mask),
      .i_cfg         (cfg),
      .o_damp_pulse  (damp_pulse),
      .o_tight       (tight)
  );

  always #1 clk = ~clk;

  // Count the topped-up main buckets of enabled domains and the cycles with a tight set in
  // use, so that a run that never fills or never tightens is caught
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_count
    always @(posedge clk) begin
      if (rst_n && u_damp.g_core[c].u_bucket.i_enable && u_damp.g_core[c].u_bucket.full[BUCKET_MAIN]) begin
        full_cycles++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (tight != '0)) tight_cycles++;
  end

  // Draw a set with small depths, so that the buckets fill and drain often
  function automatic damp_set_t draw_set();
    damp_set_t value;
    value.main_rate  = rate_t'($urandom_range(1, 300));
    value.peak_rate  = rate_t'($urandom_range(1, 600));
    value.main_depth = credit_t'($urandom_range(0, 4000));
    value.peak_depth = credit_t'($urandom_range(0, 1500));
    return value;
  endfunction

  // Draw both sets of every domain, mostly enabled
  function automatic damp_cfg_t draw_cfg();
    damp_cfg_t value;
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) value.sets[set][d] = draw_set();
    end
    for (int d = 0; d < NUM_DOMAINS; d++) value.enable[d] = ($urandom_range(7) != 0);
    value.length = PULSE_LEN_W'($urandom_range(0, 20));
    value.length_spread = PULSE_LEN_W'($urandom_range(0, 15));
    value.delay_spread = PULSE_LEN_W'($urandom_range(0, 63));
    return value;
  endfunction

  initial begin
    full_cycles = 0;
    tight_cycles = 0;
    rst_n = 1'b0;
    current = '0;
    site_flag = '0;
    site_mask = '0;
    cfg = draw_cfg();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Change the settings, flags and loads now and then, with a reset in traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE == 0) begin
        cfg <= draw_cfg();
        site_mask <= domain_mask_t'($urandom);
      end else if ($urandom_range(199) == 0) begin
        cfg.sets[$urandom_range(1)][$urandom_range(NUM_DOMAINS-1)] <= draw_set();
      end
      if ($urandom_range(99) == 0) site_flag <= ~site_flag;
      for (int c = 0; c < NUM_CORES; c++) begin
        current[c] <= current_t'($urandom_range(0, ($urandom_range(3) != 0) ? 150 : 1023));
      end
      rst_n <= (cycle != CYCLES / 2);
      @(posedge clk);
    end

    if (full_cycles < CYCLES / 100)
      $error("tb_damp_depth: main buckets topped up in only %0d core cycles", full_cycles);
    if (tight_cycles < CYCLES / 10)
      $error("tb_damp_depth: tight sets in use in only %0d cycles", tight_cycles);
    $display("tb_damp_depth: %0d cycles, main buckets topped up in %0d core cycles, tight in %0d",
             CYCLES, full_cycles, tight_cycles);
    $finish;
  end

endmodule
