// DVFS domain sequencer

module wk_dvfs_seq
  import wk_pkg::*;
#(
    parameter bit HAS_CORES = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  dvfs_cfg_t                            i_cfg,
    input  vf_entry_t           [NUM_LEVELS-1:0] i_vf,
    input  logic                                 i_vf_pending,
    input  level_t                               i_target,
    input  logic                                 i_fault_clear,
    input  vid_t                                 i_held_vid,
    output logic                                 o_vr_cmd_valid,
    output vid_t                                 o_vr_cmd_vid,
    input  logic                                 i_vr_cmd_ready,
    input  logic                                 i_vr_rsp_valid,
    input  vid_t                                 i_vr_rsp_vid,
    input  logic                                 i_vr_rsp_error,
    output logic                                 o_cg_cmd_valid,
    output ratio_t                               o_cg_cmd_ratio,
    input  logic                                 i_cg_cmd_ready,
    input  logic                                 i_cg_rsp_valid,
    input  ratio_t                               i_cg_rsp_ratio,
    input  logic                                 i_cg_rsp_error,
    output vid_t                                 o_nominal_vid,
    output dvfs_domain_status_t                  o_status,
    output logic                                 o_busy,
    output logic                                 o_ready,
    output logic                                 o_fault_set,
    output logic                                 o_vr_stray,
    output logic                                 o_cg_stray
);

  localparam logic [DVFS_TIMEOUT_W-1:0] ELAPSED_MAX = '1;
  localparam int OWED_W = 4;
  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam logic [OWED_W-1:0] OWED_ONE = OWED_W'(1);

  // Command ports
  logic vr_valid_r;
  logic vr_valid_nxt;
  vid_t vr_vid_r;
  vid_t vr_vid_nxt;
  logic vr_wait_r;
  logic vr_wait_nxt;
  logic cg_valid_r;
  logic cg_valid_nxt;
  ratio_t cg_ratio_r;
  ratio_t cg_ratio_nxt;
  logic cg_wait_r;
  logic cg_wait_nxt;

  // Answers owed by each responder
  logic [OWED_W-1:0] vr_owed_r;
  logic [OWED_W-1:0] vr_owed_nxt;
  logic [OWED_W-1:0] cg_owed_r;
  logic [OWED_W-1:0] cg_owed_nxt;

  // Accept timeout already taken for the command on offer
  logic offer_failed_r;
  logic offer_failed_nxt;
  logic [DVFS_TIMEOUT_W-1:0] elapsed_r;
  logic [DVFS_TIMEOUT_W-1:0] elapsed_nxt;

  // Acknowledged codes
  vid_t vid_r;
  vid_t vid_nxt;
  logic v_known_r;
  logic v_known_nxt;
  ratio_t ratio_r;
  ratio_t ratio_nxt;
  logic f_known_r;
  logic f_known_nxt;

  // Fault state
  logic fault_r;
  logic fault_nxt;
  dvfs_cause_e cause_r;
  dvfs_cause_e cause_nxt;

  // Response handling
  logic vr_transfer;
  logic cg_transfer;
  logic vr_rsp_done;
  logic vr_rsp_fail;
  logic cg_rsp_done;
  logic cg_rsp_fail;
  logic offer;
  logic transfer;
  logic waiting;
  logic answered;
  logic accept_expire;
  logic response_expire;
  logic fail_event;
  logic clear_fault;
  logic busy;
  logic busy_nxt;

  // Decision
  logic running;
  logic idle;
  vid_t target_vid;
  ratio_t target_ratio;
  ratio_t base_ratio;
  logic vr_want;
  logic cg_want;
  logic vr_issue;
  logic cg_issue;
  vid_t issue_vid;
  ratio_t issue_ratio;
  logic vr_hold;

  // Classify this cycle's transfers and responses
  assign vr_transfer = vr_valid_r && i_vr_cmd_ready;
  assign cg_transfer = cg_valid_r && i_cg_cmd_ready;

  // Only the last answer owed can belong to the awaited command
  assign vr_rsp_done = vr_wait_r && (vr_owed_r == OWED_ONE) && i_vr_rsp_valid && !i_vr_rsp_error &&
      (i_vr_rsp_vid == vr_vid_r);
  assign vr_rsp_fail = vr_wait_r && (vr_owed_r == OWED_ONE) && i_vr_rsp_valid && i_vr_rsp_error;
  assign cg_rsp_done = cg_wait_r && (cg_owed_r == OWED_ONE) && i_cg_rsp_valid && !i_cg_rsp_error &&
      (i_cg_rsp_ratio == cg_ratio_r);
  assign cg_rsp_fail = cg_wait_r && (cg_owed_r == OWED_ONE) && i_cg_rsp_valid && i_cg_rsp_error;
  assign o_vr_stray = i_vr_rsp_valid && !vr_rsp_done && !vr_rsp_fail;
  assign o_cg_stray = i_cg_rsp_valid && !cg_rsp_done && !cg_rsp_fail;

  // Detect timeouts, a value of 0 never expires
  assign offer = vr_valid_r || cg_valid_r;
  assign transfer = vr_transfer || cg_transfer;
  assign waiting = vr_wait_r || cg_wait_r;
  assign answered = vr_rsp_done || vr_rsp_fail || cg_rsp_done || cg_rsp_fail;
  assign accept_expire = offer && !transfer && !offer_failed_r && (i_cfg.accept_timeout != '0) &&
      (elapsed_r >= i_cfg.accept_timeout);
  assign response_expire = waiting && !answered && (i_cfg.response_timeout != '0) &&
      (elapsed_r >= i_cfg.response_timeout);
  assign fail_event = accept_expire || response_expire || vr_rsp_fail || cg_rsp_fail;
  assign clear_fault = fault_r && i_fault_clear && !fail_event;
  assign busy = offer || waiting;

  // Look up the target operating point
  assign target_vid = i_vf[i_target].vid;
  assign target_ratio = i_vf[i_target].ratio;
  assign base_ratio = i_vf[0].ratio;

  // Decide only while enabled, committed, with cores and out of fault
  assign running = i_cfg.enable && !i_vf_pending && HAS_CORES && !fault_r;
  assign idle = !busy;

  // Pick the first command that applies
  always_comb begin
    vr_want = 1'b0;
    cg_want = 1'b0;
    issue_vid = target_vid;
    issue_ratio = target_ratio;
    if (running && idle) begin
      if (!f_known_r) begin
        cg_want = 1'b1;
        issue_ratio = base_ratio;
      end else if (!v_known_r) begin
        vr_want = 1'b1;
      end else if (target_ratio > ratio_r) begin
        if (vid_r >= target_vid) begin
          cg_want = i_held_vid >= target_vid;
        end else begin
          vr_want = 1'b1;
        end
      end else if (target_ratio < ratio_r) begin
        cg_want = 1'b1;
      end else if (vid_r != target_vid) begin
        vr_want = 1'b1;
      end
    end
  end

  // Hold the command while its port owes the most answers it can count
  assign vr_issue = vr_want && (vr_owed_r != OWED_MAX);
  assign cg_issue = cg_want && (cg_owed_r != OWED_MAX);

  // Count owed answers, up at each transfer and down at each response
  always_comb begin
    vr_owed_nxt = vr_owed_r;
    if (vr_transfer && !(i_vr_rsp_valid && (vr_owed_r != '0))) begin
      vr_owed_nxt = vr_owed_r + OWED_ONE;
    end else if (!vr_transfer && i_vr_rsp_valid && (vr_owed_r != '0)) begin
      vr_owed_nxt = vr_owed_r - OWED_ONE;
    end
    cg_owed_nxt = cg_owed_r;
    if (cg_transfer && !(i_cg_rsp_valid && (cg_owed_r != '0))) begin
      cg_owed_nxt = cg_owed_r + OWED_ONE;
    end else if (!cg_transfer && i_cg_rsp_valid && (cg_owed_r != '0)) begin
      cg_owed_nxt = cg_owed_r - OWED_ONE;
    end
  end

  // Advance the regulator port
  // A command whose accept timed out is not awaited after its transfer, so its answer is stray.
  always_comb begin
    vr_valid_nxt = vr_valid_r;
    vr_vid_nxt   = vr_vid_r;
    vr_wait_nxt  = vr_wait_r;
    if (vr_issue) begin
      vr_valid_nxt = 1'b1;
      vr_vid_nxt   = issue_vid;
    end else if (vr_transfer) begin
      vr_valid_nxt = 1'b0;
      vr_wait_nxt  = !offer_failed_r;
    end else if (vr_wait_r && (answered || response_expire)) begin
      vr_wait_nxt = 1'b0;
    end
  end

  // Advance the clock-generator port
  always_comb begin
    cg_valid_nxt = cg_valid_r;
    cg_ratio_nxt = cg_ratio_r;
    cg_wait_nxt  = cg_wait_r;
    if (cg_issue) begin
      cg_valid_nxt = 1'b1;
      cg_ratio_nxt = issue_ratio;
    end else if (cg_transfer) begin
      cg_valid_nxt = 1'b0;
      cg_wait_nxt  = !offer_failed_r;
    end else if (cg_wait_r && (answered || response_expire)) begin
      cg_wait_nxt = 1'b0;
    end
  end

  // Count cycles on offer or awaiting the answer
  always_comb begin
    offer_failed_nxt = offer_failed_r;
    elapsed_nxt = elapsed_r;
    if (vr_issue || cg_issue || transfer) begin
      offer_failed_nxt = 1'b0;
      elapsed_nxt = DVFS_TIMEOUT_W'(1);
    end else if (offer || (waiting && !answered && !response_expire)) begin
      if (accept_expire) begin
        offer_failed_nxt = 1'b1;
      end
      if (elapsed_r != ELAPSED_MAX) begin
        elapsed_nxt = elapsed_r + DVFS_TIMEOUT_W'(1);
      end
    end else begin
      elapsed_nxt = '0;
    end
  end

  assign busy_nxt = vr_valid_nxt || vr_wait_nxt || cg_valid_nxt || cg_wait_nxt;

  // Update the acknowledged codes
  always_comb begin
    vid_nxt = vid_r;
    v_known_nxt = v_known_r;
    ratio_nxt = ratio_r;
    f_known_nxt = f_known_r;
    if (vr_rsp_done) begin
      vid_nxt = vr_vid_r;
      v_known_nxt = 1'b1;
    end
    if (cg_rsp_done) begin
      ratio_nxt   = cg_ratio_r;
      f_known_nxt = 1'b1;
    end
    if (clear_fault || (!i_cfg.enable && !busy_nxt)) begin
      v_known_nxt = 1'b0;
      f_known_nxt = 1'b0;
    end
  end

  // Enter or leave fault
  always_comb begin
    fault_nxt = fault_r;
    cause_nxt = cause_r;
    if (accept_expire) begin
      fault_nxt = 1'b1;
      cause_nxt = vr_valid_r ? CAUSE_VR_ACCEPT : CAUSE_CG_ACCEPT;
    end else if (response_expire) begin
      fault_nxt = 1'b1;
      cause_nxt = vr_wait_r ? CAUSE_VR_RESPONSE : CAUSE_CG_RESPONSE;
    end else if (vr_rsp_fail) begin
      fault_nxt = 1'b1;
      cause_nxt = CAUSE_VR_ERROR;
    end else if (cg_rsp_fail) begin
      fault_nxt = 1'b1;
      cause_nxt = CAUSE_CG_ERROR;
    end else if (clear_fault) begin
      fault_nxt = 1'b0;
      cause_nxt = CAUSE_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vr_valid_r <= 1'b0;
      vr_vid_r <= '0;
      vr_wait_r <= 1'b0;
      cg_valid_r <= 1'b0;
      cg_ratio_r <= '0;
      cg_wait_r <= 1'b0;
      vr_owed_r <= '0;
      cg_owed_r <= '0;
      offer_failed_r <= 1'b0;
      elapsed_r <= '0;
      vid_r <= '0;
      v_known_r <= 1'b0;
      ratio_r <= '0;
      f_known_r <= 1'b0;
      fault_r <= 1'b0;
      cause_r <= CAUSE_NONE;
    end else begin
      vr_valid_r <= vr_valid_nxt;
      vr_vid_r <= vr_vid_nxt;
      vr_wait_r <= vr_wait_nxt;
      cg_valid_r <= cg_valid_nxt;
      cg_ratio_r <= cg_ratio_nxt;
      cg_wait_r <= cg_wait_nxt;
      vr_owed_r <= vr_owed_nxt;
      cg_owed_r <= cg_owed_nxt;
      offer_failed_r <= offer_failed_nxt;
      elapsed_r <= elapsed_nxt;
      vid_r <= vid_nxt;
      v_known_r <= v_known_nxt;
      ratio_r <= ratio_nxt;
      f_known_r <= f_known_nxt;
      fault_r <= fault_nxt;
      cause_r <= cause_nxt;
    end
  end

  // Hold the lower VID while a voltage command is out or has failed
  assign vr_hold = vr_valid_r || vr_wait_r || (fault_r &&
      ((cause_r == CAUSE_VR_ACCEPT) || (cause_r == CAUSE_VR_RESPONSE) ||
       (cause_r == CAUSE_VR_ERROR)));

  always_comb begin
    if (!v_known_r) begin
      o_nominal_vid = i_cfg.boot_vid;
    end else if (vr_hold && (vr_vid_r < vid_r)) begin
      o_nominal_vid = vr_vid_r;
    end else begin
      o_nominal_vid = vid_r;
    end
  end

  // Drive outputs
  assign o_vr_cmd_valid = vr_valid_r;
  assign o_vr_cmd_vid = vr_vid_r;
  assign o_cg_cmd_valid = cg_valid_r;
  assign o_cg_cmd_ratio = cg_ratio_r;
  assign o_busy = busy;
  assign o_ready = running && v_known_r;
  assign o_fault_set = fail_event && !fault_r;

  always_comb begin
    o_status = '0;
    o_status.target = i_target;
    o_status.busy = busy;
    o_status.cause = cause_r;
    o_status.fault = fault_r;
    o_status.f_known = f_known_r;
    o_status.v_known = v_known_r;
    o_status.ratio = ratio_r;
    o_status.vid = vid_r;
  end

`ifndef SYNTHESIS

  logic vr_stalled;
  logic cg_stalled;
  logic [2:0] outstanding;
  logic ratio_fits_vid;
  logic vid_fits_ratio;
  logic cg_issue_safe;
  logic vr_lower_safe;
  logic codes_fit;
  logic codes_safe;
  logic cg_code_fits;
  logic cg_live;
  logic vr_live;
  logic cg_command_safe;
  logic vr_command_safe;

  // Form the checked conditions
  assign vr_stalled = i_rst_n && o_vr_cmd_valid && !i_vr_cmd_ready;
  assign cg_stalled = i_rst_n && o_cg_cmd_valid && !i_cg_cmd_ready;
  assign outstanding = 3'(vr_valid_r) + 3'(vr_wait_r) + 3'(cg_valid_r) + 3'(cg_wait_r);
  assign ratio_fits_vid = vf_supports(i_vf, vid_r, issue_ratio);
  assign vid_fits_ratio = vf_supports(i_vf, issue_vid, ratio_r);
  assign cg_issue_safe = v_known_r ? ratio_fits_vid : (issue_ratio <= base_ratio);
  assign vr_lower_safe = f_known_r && (!v_known_r || (issue_vid >= vid_r) || vid_fits_ratio);
  assign codes_fit = vf_supports(i_vf, vid_r, ratio_r);
  assign codes_safe = !f_known_r || (v_known_r ? codes_fit : (ratio_r <= base_ratio));
  assign cg_live = cg_wait_r || (cg_valid_r && !offer_failed_r);
  assign vr_live = vr_wait_r || (vr_valid_r && !offer_failed_r);
  assign cg_code_fits = vf_supports(i_vf, vid_r, cg_ratio_r);
  assign cg_command_safe = v_known_r ? cg_code_fits : (cg_ratio_r <= base_ratio);
  assign vr_command_safe = f_known_r && vf_supports(i_vf, vr_vid_r, ratio_r);

  // Valid and code hold until the transfer
  // verilog_format: off
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(vr_stalled) || (o_vr_cmd_valid && (o_vr_cmd_vid == $past(o_vr_cmd_vid))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(cg_stalled) || (o_cg_cmd_valid && (o_cg_cmd_ratio == $past(o_cg_cmd_ratio))));
  // verilog_format: on

  // At most one command outstanding over both ports
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding <= 3'd1);

  // A domain without cores never commands
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      HAS_CORES || (!o_vr_cmd_valid && !o_cg_cmd_valid));

  // Frequency never above what the acknowledged VID supports
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cg_issue || cg_issue_safe);

  // Frequency never raised while the cores hold less than the target VID
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cg_issue && f_known_r && (issue_ratio > ratio_r)) || (i_held_vid >= target_vid));

  // Voltage lowered only under a ratio the new VID supports
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !vr_issue || vr_lower_safe);

  // Acknowledged codes and live commands stay supported
  assert property (@(posedge i_clk) disable iff (!i_rst_n) codes_safe);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cg_live || cg_command_safe);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !vr_live || vr_command_safe);

  // Owed counts never wrap, and an awaited command is owed an answer when it transfers
  // verilog_format: off
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(i_rst_n && vr_transfer) || (vr_owed_r != '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(i_rst_n && cg_transfer) || (cg_owed_r != '0));
  // verilog_format: on

  // A command on offer always has room in its owed count
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !vr_valid_r || (vr_owed_r != OWED_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cg_valid_r || (cg_owed_r != OWED_MAX));

  // A domain in fault has no live command
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r || (!cg_live && !vr_live));

  // No second fault while in fault, so the cause logged and raised stays until the clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r || !fail_event);
  // verilog_format: off
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(i_rst_n && fault_r && !clear_fault) || (fault_r && (cause_r == $past(cause_r))));
  // verilog_format: on

`endif

endmodule
