// Bucket depth in simulation

module tb_damp_bucket;
  import wk_pkg::*;
  import wk_damp_pkg::*;

  localparam int CYCLES = 40000;
  localparam int PHASE = 2000;

  logic      clk = 1'b0;
  logic      rst_n;
  current_t  current;
  damp_set_t set;
  logic      enable;
  int        full_cycles;

  fv_damp_bucket u_bucket (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_current(current),
      .i_set    (set),
      .i_enable (enable)
  );

  always #1 clk = ~clk;

  // Count cycles with a bucket at its depth, so that a run that never fills is caught
  always @(posedge clk) begin
    if (rst_n && (u_bucket.u_bucket.credit_r[BUCKET_MAIN] == u_bucket.limit_r[BUCKET_MAIN])) begin
      full_cycles++;
    end
  end

  // Draw a set with small depths, so that the buckets fill and drain often
  function automatic damp_set_t draw_set();
    damp_set_t value;
    value.main_rate = rate_t'($urandom_range(1, 300));
    value.peak_rate = rate_t'($urandom_range(1, 600));
    value.main_depth = credit_t'($urandom_range(0, 4000));
    value.peak_depth = credit_t'($urandom_range(0, 1500));
    return value;
  endfunction

  initial begin
    full_cycles = 0;
    rst_n = 1'b0;
    current = '0;
    enable = 1'b0;
    set = draw_set();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Change the set, the enable and the current load now and then, with a reset in traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE == 0) begin
        set <= draw_set();
        enable <= ($urandom_range(7) != 0);
      end else if ($urandom_range(199) == 0) begin
        set <= draw_set();
      end
      current <= current_t'($urandom_range(0, ($urandom_range(1) != 0) ? 150 : 1023));
      rst_n <= (cycle != CYCLES / 2);
      @(posedge clk);
    end

    if (full_cycles < CYCLES / 100) $error("tb_damp_bucket: main bucket full in only %0d cycles", full_cycles);
    $display("tb_damp_bucket: %0d cycles, main bucket full in %0d", CYCLES, full_cycles);
    $finish;
  end

endmodule
