// Sensor front end

module wk_sense
  import wk_pkg::*;
#(
    parameter int NUM_SITES = 8
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  sense_code_t      [  NUM_SITES-1:0] i_code,
    input  logic             [  NUM_SITES-1:0] i_valid,
    input  sense_site_cfg_t  [  NUM_SITES-1:0] i_site_cfg,
    input  sense_fault_cfg_t                   i_fault_cfg,
    input  vid_t             [NUM_DOMAINS-1:0] i_nominal_vid,
    output site_level_t      [  NUM_SITES-1:0] o_site_level,
    output cal_t             [  NUM_SITES-1:0] o_cal_sample,
    output logic             [  NUM_SITES-1:0] o_cal_valid,
    output logic             [  NUM_SITES-1:0] o_site_fault,
    output logic             [  NUM_SITES-1:0] o_miss_set,
    output logic             [  NUM_SITES-1:0] o_stuck_set,
    output logic             [  NUM_SITES-1:0] o_fault_enter
);

  // One lane per site
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    wk_sense_site u_site (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_code       (i_code[s]),
        .i_valid      (i_valid[s]),
        .i_cfg        (i_site_cfg[s]),
        .i_fault_cfg  (i_fault_cfg),
        .i_nominal_vid(i_nominal_vid),
        .o_level      (o_site_level[s]),
        .o_cal_sample (o_cal_sample[s]),
        .o_cal_valid  (o_cal_valid[s]),
        .o_fault      (o_site_fault[s]),
        .o_miss_set   (o_miss_set[s]),
        .o_stuck_set  (o_stuck_set[s]),
        .o_fault_enter(o_fault_enter[s])
    );
  end

`ifndef SYNTHESIS
  // A fault is entered only from outside fault
  assert property (@(posedge i_clk) (o_fault_enter & o_site_fault) == '0)
  else $error("fault entered twice");

`ifndef FORMAL
  // Levels and samples are quiet in the cycle after reset
  assert property (@(posedge i_clk) !i_rst_n |=> (o_site_level == '0 && o_cal_valid == '0))
  else $error("sense outputs not cleared by reset");
`endif
`endif

endmodule
