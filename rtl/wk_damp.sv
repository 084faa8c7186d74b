// Current damping

module wk_damp
  import wk_pkg::*;
  import wk_damp_pkg::*;
#(
    parameter int NUM_CORES = 32,
    parameter int NUM_SITES = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  current_t     [  NUM_CORES-1:0] i_core_current,
    input  logic         [  NUM_SITES-1:0] i_site_flag,
    input  domain_mask_t [  NUM_SITES-1:0] i_site_mask,
    input  damp_cfg_t                      i_cfg,
    output logic         [  NUM_CORES-1:0] o_damp_pulse,
    output logic         [NUM_DOMAINS-1:0] o_tight
);

  typedef logic [PULSE_LEN_W-1:0] delay_t;
  typedef logic [PULSE_W-1:0] length_t;

  // Domain sets
  logic      [NUM_DOMAINS-1:0]                  tight_nxt;
  logic      [NUM_DOMAINS-1:0]                  tight_r;
  damp_set_t [NUM_DOMAINS-1:0]                  set_in_use;
  logic      [NUM_DOMAINS-1:0]                  enable_r;
  credit_t   [NUM_DOMAINS-1:0][NUM_BUCKETS-1:0] limit_r;
  margin_t   [NUM_DOMAINS-1:0][NUM_BUCKETS-1:0] full_at_r;

  // Per core
  logic      [  NUM_CORES-1:0]                  request;
  logic      [  NUM_CORES-1:0]                  arm;
  logic      [  NUM_CORES-1:0]                  active_r;
  delay_t    [  NUM_CORES-1:0]                  wait_r;
  length_t   [  NUM_CORES-1:0]                  length_r;
  logic      [  NUM_CORES-1:0][     LFSR_W-1:0] random;
  delay_t    [  NUM_CORES-1:0]                  delay;
  length_t   [  NUM_CORES-1:0]                  length;
  delay_t    [  NUM_CORES-1:0]                  spread;

  // Tighten a domain while a flagged site covers it
  always_comb begin
    tight_nxt = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (i_site_flag[s]) begin
        tight_nxt = tight_nxt | i_site_mask[s];
      end
    end
  end

  // Pick each domain's set, and prepare its depths and full points
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      set_in_use[d] = i_cfg.sets[tight_r[d]][d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tight_r   <= '0;
      enable_r  <= '0;
      limit_r   <= '0;
      full_at_r <= '0;
    end else begin
      tight_r  <= tight_nxt;
      enable_r <= i_cfg.enable;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        limit_r[d][BUCKET_MAIN] <= set_in_use[d].main_depth;
        limit_r[d][BUCKET_PEAK] <= set_in_use[d].peak_depth;
        full_at_r[d][BUCKET_MAIN] <= margin_t'(set_in_use[d].main_depth) -
            margin_t'(set_in_use[d].main_rate);
        full_at_r[d][BUCKET_PEAK] <= margin_t'(set_in_use[d].peak_depth) -
            margin_t'(set_in_use[d].peak_rate);
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    localparam int DOMAIN = int'(core_domain(c, NUM_CORES));

    // Dual bucket
    wk_damp_bucket u_bucket (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_current(i_core_current[c]),
        .i_rate   ({set_in_use[DOMAIN].peak_rate, set_in_use[DOMAIN].main_rate}),
        .i_depth  ({set_in_use[DOMAIN].peak_depth, set_in_use[DOMAIN].main_depth}),
        .i_enable (enable_r[DOMAIN]),
        .i_limit  (limit_r[DOMAIN]),
        .i_full_at(full_at_r[DOMAIN]),
        .o_request(request[c])
    );

    // Draw the delay and length from the core's own sequence
    wk_lfsr #(
        .WIDTH(LFSR_W),
        .TAPS (LFSR_TAPS),
        .SEED (lfsr_seed(LFSR_W'(c)))
    ) u_lfsr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_step (arm[c]),
        .o_value(random[c])
    );

    assign arm[c] = request[c] && !active_r[c];
    assign delay[c] = random[c][PULSE_LEN_W-1:0] & i_cfg.delay_spread;
    assign spread[c] = random[c][LFSR_W-1:PULSE_LEN_W] & i_cfg.length_spread;
    assign length[c] = length_t'(i_cfg.length) + length_t'(spread[c]);

    // Wait out the delay, then pulse for the length
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[c] <= 1'b0;
        wait_r[c]   <= '0;
        length_r[c] <= '0;
      end else if (!active_r[c]) begin
        if (arm[c] && length[c] != '0) begin
          active_r[c] <= 1'b1;
          wait_r[c]   <= delay[c];
          length_r[c] <= length[c];
        end
      end else if (wait_r[c] != '0) begin
        wait_r[c] <= wait_r[c] - 1'b1;
      end else begin
        length_r[c] <= length_r[c] - 1'b1;
        active_r[c] <= length_r[c] != length_t'(1);
      end
    end

    assign o_damp_pulse[c] = active_r[c] && (wait_r[c] == '0);
  end

  assign o_tight = tight_r;

`ifndef SYNTHESIS
  // An armed generator has pulse cycles left
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r[c] |-> (length_r[c] != '0))
    else $error("core %0d armed with no pulse left", c);
  end

  // Tight follows the flagged sites' masks one edge later
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 1'b1 |-> (o_tight == $past(
      tight_nxt
  )))
  else $error("tight state does not follow the flags");
`endif

endmodule
