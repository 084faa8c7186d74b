// Resonance detection and sweep

module wk_resdet
  import wk_pkg::*;
  import wk_resdet_pkg::*;
#(
    parameter  int NUM_SITES = 8,
    parameter  int NUM_BINS  = 8,
    localparam int SITE_W    = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1,
    localparam int BIN_W     = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_res_valid,
    input  logic        [    BIN_W-1:0]               i_res_bin,
    input  bin_result_t [NUM_SITES-1:0]               i_res,
    input  logic        [NUM_SITES-1:0]               i_res_changed,
    input  logic                                      i_wide_valid,
    input  log_power_t  [NUM_SITES-1:0]               i_wide_power,
    input  logic        [NUM_SITES-1:0]               i_wide_ok,
    input  tag_t                                      i_wide_tag,
    input  logic        [NUM_SITES-1:0]               i_site_fault,
    input  logic                                      i_boundary,
    input  resdet_cfg_t                               i_cfg,
    input  sweep_cfg_t                                i_sweep_cfg,
    input  logic                                      i_sweep_start,
    output logic        [NUM_SITES-1:0]               o_site_flag,
    output logic        [NUM_SITES-1:0][NUM_BINS-1:0] o_bin_flag,
    output log_power_t  [NUM_SITES-1:0][NUM_BINS-1:0] o_avg,
    output logic        [NUM_SITES-1:0]               o_set_event,
    output logic        [NUM_SITES-1:0]               o_clear_event,
    output logic                                      o_sweep_load,
    output logic        [   SITE_W-1:0]               o_sweep_site,
    output logic        [    BIN_W-1:0]               o_sweep_bin,
    output freq_word_t                                o_sweep_word,
    output logic                                      o_sweep_active,
    output logic                                      o_sweep_done,
    output freq_word_t                                o_sweep_peak_word,
    output log_power_t                                o_sweep_peak_power
);

  // Settings of the round, taken with the wideband result
  resdet_cfg_t              round_cfg_r;
  logic                     round_swept_r;
  logic        [SITE_W-1:0] round_swept_site_r;
  logic        [ BIN_W-1:0] round_swept_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_cfg_r        <= '0;
      round_swept_r      <= 1'b0;
      round_swept_site_r <= '0;
      round_swept_bin_r  <= '0;
    end else if (i_wide_valid) begin
      round_cfg_r        <= i_cfg;
      round_swept_r      <= o_sweep_active;
      round_swept_site_r <= o_sweep_site;
      round_swept_bin_r  <= o_sweep_bin;
    end
  end

  // Site lanes
  for (genvar site = 0; site < NUM_SITES; site++) begin : g_lane
    wk_resdet_lane #(
        .NUM_BINS(NUM_BINS)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_res_valid  (i_res_valid),
        .i_res_bin    (i_res_bin),
        .i_res_power  (i_res[site].power),
        .i_res_word   (i_res[site].word),
        .i_res_ok     (i_res[site].ok),
        .i_res_changed(i_res_changed[site]),
        .i_shift      (i_cfg.shift),
        .i_wide_valid (i_wide_valid),
        .i_wide_power (i_wide_power[site]),
        .i_wide_ok    (i_wide_ok[site]),
        .i_site_fault (i_site_fault[site]),
        .i_round_cfg  (round_cfg_r),
        .i_swept      (round_swept_r && (round_swept_site_r == SITE_W'(site))),
        .i_swept_bin  (round_swept_bin_r),
        .o_avg        (o_avg[site]),
        .o_bin_flag   (o_bin_flag[site]),
        .o_site_flag  (o_site_flag[site]),
        .o_set_event  (o_set_event[site]),
        .o_clear_event(o_clear_event[site])
    );
  end

  // Sweep engine
  wk_sweep #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_sweep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_sweep_cfg),
      .i_start     (i_sweep_start),
      .i_boundary  (i_boundary),
      .i_res_valid (i_res_valid),
      .i_res_bin   (i_res_bin),
      .i_res       (i_res),
      .i_wide_valid(i_wide_valid),
      .o_load      (o_sweep_load),
      .o_site      (o_sweep_site),
      .o_bin       (o_sweep_bin),
      .o_word      (o_sweep_word),
      .o_active    (o_sweep_active),
      .o_done      (o_sweep_done),
      .o_peak_word (o_sweep_peak_word),
      .o_peak_power(o_sweep_peak_power)
  );

  // Checks
`ifndef SYNTHESIS
  tag_t res_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_res_valid) res_tag_r <= i_res[0].tag;
  end

  a_wide_tag :
  assert property (@(posedge i_clk) !i_rst_n || !i_wide_valid || (i_wide_tag == res_tag_r));

  a_flag_events :
  assert property (@(posedge i_clk) !i_rst_n || ((o_set_event & o_clear_event) == '0));
`endif

endmodule
