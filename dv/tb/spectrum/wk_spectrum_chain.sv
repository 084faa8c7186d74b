// Spectrum chain testbench top

module wk_spectrum_chain
  import wk_pkg::*;
#(
    parameter  int NUM_SITES   = 8,
    parameter  int NUM_BINS    = 8,
    localparam int NUM_ENTRIES = NUM_SITES * NUM_BINS,
    localparam int BIN_W       = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Calibrated samples and sensor faults
    input cal_t [NUM_SITES-1:0] i_sample,
    input logic [NUM_SITES-1:0] i_site_fault,

    // Shadow settings and commit
    input spec_cfg_t                    i_cfg_shadow,
    input freq_word_t [NUM_ENTRIES-1:0] i_word_shadow,
    input logic       [NUM_ENTRIES-1:0] i_enable_shadow,
    input logic                         i_commit,

    // Decimator output
    output logic                         o_strobe,
    output spec_sample_t [NUM_SITES-1:0] o_sample,

    // Bank status
    output logic                          o_pending,
    output tag_t                          o_tag,
    output spec_cfg_t                     o_cfg_active,
    output logic      [      DECIM_W-1:0] o_decim_ratio,
    output logic                          o_decim_restart,
    output logic                          o_boundary,
    output logic      [BLOCK_COUNT_W-1:0] o_block_count,

    // Results
    output logic                        o_res_valid,
    output logic        [    BIN_W-1:0] o_res_bin,
    output bin_result_t [NUM_SITES-1:0] o_res,
    output logic                        o_wide_valid,
    output log_power_t  [NUM_SITES-1:0] o_wide_power,
    output logic        [NUM_SITES-1:0] o_wide_ok,
    output tag_t                        o_wide_tag
);

  localparam int SITE_W = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1;

  // Decimator
  wk_decim #(
      .NUM_SITES(NUM_SITES)
  ) u_decim (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_sample (i_sample),
      .i_ratio  (o_decim_ratio),
      .i_restart(o_decim_restart),
      .o_strobe (o_strobe),
      .o_sample (o_sample)
  );

  // Goertzel bank, sweep idle
  wk_goertzel #(
      .NUM_SITES(NUM_SITES),
      .NUM_BINS (NUM_BINS)
  ) u_goertzel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_strobe       (o_strobe),
      .i_sample       (o_sample),
      .i_site_fault   (i_site_fault),
      .i_cfg_shadow   (i_cfg_shadow),
      .i_word_shadow  (i_word_shadow),
      .i_enable_shadow(i_enable_shadow),
      .i_commit       (i_commit),
      .i_sweep_load   (1'b0),
      .i_sweep_site   (SITE_W'(0)),
      .i_sweep_bin    (BIN_W'(0)),
      .i_sweep_word   ('0),
      .i_sweep_active (1'b0),
      .o_pending      (o_pending),
      .o_tag          (o_tag),
      .o_cfg_active   (o_cfg_active),
      .o_decim_ratio  (o_decim_ratio),
      .o_decim_restart(o_decim_restart),
      .o_boundary     (o_boundary),
      .o_block_count  (o_block_count),
      .o_res_valid    (o_res_valid),
      .o_res_bin      (o_res_bin),
      .o_res          (o_res),
      .o_wide_valid   (o_wide_valid),
      .o_wide_power   (o_wide_power),
      .o_wide_ok      (o_wide_ok),
      .o_wide_tag     (o_wide_tag)
  );

endmodule
