// Phase trackers

module wk_phase
  import wk_pkg::*;
  import wk_phase_pkg::*;
#(
    parameter int NUM_SITES = 8,
    parameter int NUM_BINS = 8,
    localparam int BIN_W = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  phase_cfg_t                                    i_cfg,
    input  logic          [  NUM_SITES-1:0]               i_site_enable,
    input  cal_t          [  NUM_SITES-1:0]               i_cal_sample,
    input  logic          [  NUM_SITES-1:0]               i_site_fault,
    input  logic          [  NUM_SITES-1:0][NUM_BINS-1:0] i_bin_flag,
    input  log_power_t    [  NUM_SITES-1:0][NUM_BINS-1:0] i_bin_avg,
    input  logic                                          i_res_valid,
    input  logic          [      BIN_W-1:0]               i_res_bin,
    input  bin_result_t   [  NUM_SITES-1:0]               i_res,
    input  logic          [    DECIM_W-1:0]               i_ratio,
    input  logic          [BLOCK_LOG_W-1:0]               i_block_log,
    input  domain_mask_t  [  NUM_SITES-1:0]               i_site_mask,
    input  logic                                          i_event_ready,
    output logic          [NUM_DOMAINS-1:0]               o_predict,
    output phase_status_t [  NUM_SITES-1:0]               o_status,
    output logic                                          o_lost,
    output logic                                          o_event_valid,
    output log_event_t                                    o_event
);

  localparam int SLOT_W = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1;
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(NUM_SITES - 1);

  // Shared multiplier operands: A is F, the shifted range or the seed word, B the lead factor or RECIP(R)
  localparam int MUL_A_W = PHASE_W;
  localparam int MUL_B_W = PHASE_RECIP_W;
  localparam int PART_A_W = MUL_A_W / 2;
  localparam int PART_B_W = 12;
  localparam int PART_W = PART_A_W + PART_B_W;
  localparam int HALF_W = PART_A_W + MUL_B_W;
  localparam int PRODUCT_W = PHASE_W + 16;
  localparam int KIND_STAGES = PHASE_MUL_LATENCY - 1;

  // Best bin and word per site
  logic         [    NUM_SITES-1:0][   NUM_BINS-1:0] best_onehot;
  logic         [    NUM_SITES-1:0][PHASE_BIN_W-1:0] best_bin;
  freq_word_t   [    NUM_SITES-1:0]                  best_word;
  freq_word_t   [    NUM_SITES-1:0][   NUM_BINS-1:0] word_r;

  // Lanes
  logic         [    NUM_SITES-1:0]                  slot_hit;
  logic         [    NUM_SITES-1:0]                  seed_pending;
  phase_t       [    NUM_SITES-1:0]                  seed_operand;
  logic         [    NUM_SITES-1:0][    DECIM_W-1:0] seed_ratio;
  logic         [    NUM_SITES-1:0]                  request;
  logic         [    NUM_SITES-1:0]                  gained;
  logic         [    NUM_SITES-1:0]                  lost;

  // Shared multiplier
  logic         [       SLOT_W-1:0]                  slot_r;
  logic                                              issue_seed;
  logic         [      MUL_A_W-1:0]                  operand_a;
  logic         [      MUL_B_W-1:0]                  operand_b;
  logic         [      MUL_B_W-1:0]                  recip;
  logic         [      MUL_A_W-1:0]                  operand_a_r;
  logic         [      MUL_B_W-1:0]                  operand_b_r;
  logic         [  KIND_STAGES-1:0]                  seed_stage_r;
  logic         [              3:0][     PART_W-1:0] part_r;
  logic         [              1:0][     HALF_W-1:0] half_r;
  logic         [    PRODUCT_W-1:0]                  full_product;
  phase_t                                            product_sel_r;
  phase_t                                            product_r;

  // Requests and events
  domain_mask_t                                      predict_nxt;
  logic         [    NUM_SITES-1:0]                  gain_pending_r;
  logic         [    NUM_SITES-1:0]                  lost_pending_r;
  logic         [    NUM_SITES-1:0][PHASE_BIN_W-1:0] gain_bin_r;
  logic         [    NUM_SITES-1:0][PHASE_BIN_W-1:0] lost_bin_r;
  logic         [    NUM_SITES-1:0]                  any_pending;
  logic         [    NUM_SITES-1:0]                  lowest;
  logic         [    NUM_SITES-1:0]                  take_gain;
  logic         [    NUM_SITES-1:0]                  take_lost;
  logic         [EVENT_INDEX_W-1:0]                  lowest_index;
  logic                                              offer_gain;
  logic         [  PHASE_BIN_W-1:0]                  offer_bin;
  logic                                              taken;

  // Keep the word of each bin's last result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else if (i_res_valid) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        for (int b = 0; b < NUM_BINS; b++) begin
          if (i_res_bin == BIN_W'(b)) begin
            word_r[s][b] <= i_res[s].word;
          end
        end
      end
    end
  end

  // Choose the best bin of each site
  // Every pair of averages is compared at once, because a tree of compares would not meet the
  // clock at 16 bins and the choice loads the tracker in the same cycle.
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_best
    logic [NUM_BINS-1:0][NUM_BINS-1:0] at_least;

    always_comb begin
      at_least = '0;
      for (int i = 0; i < NUM_BINS; i++) begin
        for (int k = i + 1; k < NUM_BINS; k++) begin
          at_least[i][k] = i_bin_avg[s][i] >= i_bin_avg[s][k];
        end
      end
    end

    always_comb begin
      for (int i = 0; i < NUM_BINS; i++) begin
        best_onehot[s][i] = i_bin_flag[s][i];
        for (int k = 0; k < NUM_BINS; k++) begin
          if ((k > i) && i_bin_flag[s][k] && !at_least[i][k]) begin
            best_onehot[s][i] = 1'b0;
          end
          if ((k < i) && i_bin_flag[s][k] && at_least[k][i]) begin
            best_onehot[s][i] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      best_bin[s]  = '0;
      best_word[s] = '0;
      for (int i = 0; i < NUM_BINS; i++) begin
        if (best_onehot[s][i]) begin
          best_bin[s]  = best_bin[s] | PHASE_BIN_W'(i);
          best_word[s] = best_word[s] | word_r[s][i];
        end
      end
    end
  end

  // One tracker per site
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_lane
    assign slot_hit[s] = slot_r == SLOT_W'(s);

    wk_phase_lane #(
        .NUM_BINS(NUM_BINS)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_cfg.enable),
        .i_site_enable (i_site_enable[s]),
        .i_site_fault  (i_site_fault[s]),
        .i_loop        (i_cfg.loop),
        .i_width       (i_cfg.width),
        .i_sample      (i_cal_sample[s]),
        .i_bin_flag    (i_bin_flag[s]),
        .i_best_bin    (best_bin[s]),
        .i_best_word   (best_word[s]),
        .i_ratio       (i_ratio),
        .i_block_log   (i_block_log),
        .i_slot        (slot_hit[s]),
        .i_product     (product_r),
        .o_seed_pending(seed_pending[s]),
        .o_seed_operand(seed_operand[s]),
        .o_seed_ratio  (seed_ratio[s]),
        .o_request     (request[s]),
        .o_gained      (gained[s]),
        .o_lost        (lost[s]),
        .o_status      (o_status[s])
    );
  end

  // Step the slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= (slot_r == SLOT_LAST) ? '0 : slot_r + 1'b1;
    end
  end

  // Select the slot's operands, a range or a seed while one is owed and the lead otherwise
  assign issue_seed = seed_pending[slot_r];

  wk_phase_recip u_recip (
      .i_ratio(seed_ratio[slot_r]),
      .o_recip(recip)
  );

  assign operand_a = issue_seed ? seed_operand[slot_r] : o_status[slot_r].freq;
  assign operand_b = issue_seed ? recip : MUL_B_W'(PHASE_DELAY) + MUL_B_W'(i_cfg.lead);

  // Multiply over three stages, then hold the product in its own register for the lanes, which take
  // it at the fifth edge after the issue
  assign full_product = PRODUCT_W'(half_r[0]) + (PRODUCT_W'(half_r[1]) << PART_A_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_a_r   <= '0;
      operand_b_r   <= '0;
      seed_stage_r  <= '0;
      part_r        <= '0;
      half_r        <= '0;
      product_sel_r <= '0;
      product_r     <= '0;
    end else begin
      operand_a_r <= operand_a;
      operand_b_r <= operand_b;
      seed_stage_r <= {seed_stage_r[KIND_STAGES-2:0], issue_seed};
      part_r[0] <= operand_a_r[PART_A_W-1:0] * operand_b_r[PART_B_W-1:0];
      part_r[1] <= operand_a_r[MUL_A_W-1:PART_A_W] * operand_b_r[PART_B_W-1:0];
      part_r[2] <= PART_W'(operand_a_r[PART_A_W-1:0] * operand_b_r[MUL_B_W-1:PART_B_W]);
      part_r[3] <= PART_W'(operand_a_r[MUL_A_W-1:PART_A_W] * operand_b_r[MUL_B_W-1:PART_B_W]);
      half_r[0] <= HALF_W'(part_r[0]) + (HALF_W'(part_r[2]) << PART_B_W);
      half_r[1] <= HALF_W'(part_r[1]) + (HALF_W'(part_r[3]) << PART_B_W);
      product_sel_r <= seed_stage_r[KIND_STAGES-1] ? full_product[PHASE_PRODUCT_SHIFT+:PHASE_W] :
          full_product[PHASE_W-1:0];
      product_r <= product_sel_r;
    end
  end

  // Predict each domain's request
  always_comb begin
    predict_nxt = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (request[s]) begin
        predict_nxt = predict_nxt | i_site_mask[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_predict <= '0;
    end else begin
      o_predict <= predict_nxt;
    end
  end

  // Offer the lowest pending site, a gained event before a lost one
  assign any_pending = gain_pending_r | lost_pending_r;
  assign lowest = any_pending & (~any_pending + 1'b1);
  assign offer_gain = (gain_pending_r & lowest) != '0;

  always_comb begin
    lowest_index = '0;
    offer_bin = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (lowest[s]) begin
        lowest_index = lowest_index | EVENT_INDEX_W'(s);
        offer_bin = offer_bin | (offer_gain ? gain_bin_r[s] : lost_bin_r[s]);
      end
    end
  end

  // Drop the taken event, then add this edge's events with their bins
  assign taken = i_event_ready && o_event_valid;
  assign take_gain = (taken && offer_gain) ? lowest : '0;
  assign take_lost = (taken && !offer_gain) ? lowest : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_pending_r <= '0;
      lost_pending_r <= '0;
      gain_bin_r     <= '0;
      lost_bin_r     <= '0;
    end else begin
      gain_pending_r <= (gain_pending_r & ~take_gain) | gained;
      lost_pending_r <= (lost_pending_r & ~take_lost) | lost;
      for (int s = 0; s < NUM_SITES; s++) begin
        if (gained[s]) begin
          gain_bin_r[s] <= o_status[s].bin;
        end
        if (lost[s]) begin
          lost_bin_r[s] <= o_status[s].bin;
        end
      end
    end
  end

  assign o_lost = lost != '0;
  assign o_event_valid = any_pending != '0;

  always_comb begin
    o_event       = '0;
    o_event.kind  = EVENT_PHASE_LOCK;
    o_event.index = lowest_index;
    o_event.data  = {{(EVENT_DATA_W - 9) {1'b0}}, offer_gain, 8'(offer_bin)};
  end

  // Assertions in one-expression form, so that a proof reads them too.
  // They are kept out of synthesis but not out of a proof, which defines
  // SYNTHESIS as well as FORMAL.
`ifndef SYNTHESIS
  `define WK_PHASE_CHECKS
`elsif FORMAL
  `define WK_PHASE_CHECKS
`endif

`ifdef WK_PHASE_CHECKS
  logic         [NUM_SITES-1:0] offer_bit;
  logic         [NUM_SITES-1:0] below_offer;
  logic         [NUM_SITES-1:0] gain_kept_r;
  logic         [NUM_SITES-1:0] lost_kept_r;
  logic         [NUM_SITES-1:0] gained_r;
  logic         [NUM_SITES-1:0] lost_r;
  domain_mask_t                 locked_mask;
  domain_mask_t                 locked_mask_r;

  always_comb begin
    locked_mask = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (o_status[s].locked) begin
        locked_mask = locked_mask | i_site_mask[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_kept_r   <= '0;
      lost_kept_r   <= '0;
      gained_r      <= '0;
      lost_r        <= '0;
      locked_mask_r <= '0;
    end else begin
      gain_kept_r   <= gain_pending_r & ~take_gain;
      lost_kept_r   <= lost_pending_r & ~take_lost;
      gained_r      <= gained;
      lost_r        <= lost;
      locked_mask_r <= locked_mask;
    end
  end

  assign offer_bit   = NUM_SITES'(1) << lowest_index;
  assign below_offer = offer_bit - 1'b1;

  // An event is offered only from a pending bit, the lowest pending site's
  a_offer_lowest :
  assert property (@(posedge i_clk) !i_rst_n || !o_event_valid ||
      (((any_pending & offer_bit) != '0) && ((any_pending & below_offer) == '0)))
  else $error("offered site is not the lowest pending site");

  // A gained event goes before a lost one of the same site
  a_offer_gain_first :
  assert property (@(posedge i_clk) !i_rst_n || !o_event_valid || o_event.data[8] ||
      ((gain_pending_r & offer_bit) == '0))
  else $error("lost event offered before a pending gained event");

  // A pending bit leaves only when it is taken
  a_pending_kept :
  assert property (@(posedge i_clk) !i_rst_n ||
      (((gain_kept_r & ~gain_pending_r) == '0) && ((lost_kept_r & ~lost_pending_r) == '0)))
  else $error("pending lock event lost");

  // Every lock edge joins the pending bits
  a_pending_joined :
  assert property (@(posedge i_clk) !i_rst_n ||
      (((gained_r & ~gain_pending_r) == '0) && ((lost_r & ~lost_pending_r) == '0)))
  else $error("lock event missing from the pending bits");

  // A predicted request needs a locked site in the domain's mask
  a_predict_locked :
  assert property (@(posedge i_clk) !i_rst_n || ((o_predict & ~locked_mask_r) == '0))
  else $error("predicted request without a locked mask site");
`endif

endmodule
