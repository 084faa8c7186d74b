// Goertzel bank

module wk_goertzel
  import wk_pkg::*;
#(
    parameter  int NUM_SITES   = 8,
    parameter  int NUM_BINS    = 8,
    localparam int NUM_ENTRIES = NUM_SITES * NUM_BINS,
    localparam int SITE_W      = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1,
    localparam int BIN_W       = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decimated samples and sensor faults
    input logic                         i_strobe,
    input spec_sample_t [NUM_SITES-1:0] i_sample,
    input logic         [NUM_SITES-1:0] i_site_fault,

    // Shadow settings and commit
    input spec_cfg_t                    i_cfg_shadow,
    input freq_word_t [NUM_ENTRIES-1:0] i_word_shadow,
    input logic       [NUM_ENTRIES-1:0] i_enable_shadow,
    input logic                         i_commit,

    // Sweep engine
    input logic                    i_sweep_load,
    input logic       [SITE_W-1:0] i_sweep_site,
    input logic       [ BIN_W-1:0] i_sweep_bin,
    input freq_word_t              i_sweep_word,
    input logic                    i_sweep_active,

    // Settings in force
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
    output logic        [NUM_SITES-1:0] o_res_changed,
    output logic                        o_wide_valid,
    output log_power_t  [NUM_SITES-1:0] o_wide_power,
    output logic        [NUM_SITES-1:0] o_wide_ok,
    output tag_t                        o_wide_tag
);

  localparam int ENTRY_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam int ID_W = ENTRY_W + 1;
  localparam int SLOT_W = $clog2(BINS_PER_PIPE);
  localparam int COUNT_W = BLOCK_LOG_MAX;
  localparam int L_APPLY = NUM_ENTRIES + 40;
  localparam int APPLY_WAIT_W = $clog2(L_APPLY);
  localparam int SWEEP_WAIT = 40;
  localparam int SWEEP_WAIT_W = $clog2(SWEEP_WAIT);
  localparam int SWITCH_DELAY = 4;
  localparam int START_DELAY = 9;
  localparam int HALF_WAVE = 1 << (BLOCK_LOG_MAX - 1);
  localparam int QUARTER_WAVE = 1 << (BLOCK_LOG_MAX - 2);
  localparam int TABLE_INDEX_W = BLOCK_LOG_MAX - 1;
  localparam logic [WINDOW_W-1:0] WINDOW_ONE = WINDOW_W'(1) << (WINDOW_W - 1);
  localparam coef_t COEF_DC = coef_t'(2) <<< COEF_FRAC;
  localparam spec_cfg_t CFG_RESET = '{
      ratio: DECIM_W'(4),
      window: 1'b0,
      block_log: BLOCK_LOG_W'(10)
  };

  typedef logic [ENTRY_W-1:0] entry_t;

  // Block sequencer
  logic        [      COUNT_W-1:0]            count_r;
  logic        [      COUNT_W-1:0]            count_last;
  logic                                       last_sample;
  logic                                       boundary;
  logic        [    START_DELAY:1]            boundary_pipe_r;
  logic                                       boundary_r;
  logic        [BLOCK_COUNT_W-1:0]            block_count_r;

  // Window value of the next sample
  logic        [      COUNT_W-1:0]            phase;
  logic        [      COUNT_W-1:0]            phase_folded;
  logic        [TABLE_INDEX_W-1:0]            table_index_r;
  logic                                       table_upper_r;
  logic        [     WINDOW_W-1:0]            table_value;
  logic        [     WINDOW_W-1:0]            table_value_r;
  logic                                       table_upper_d_r;
  logic        [     WINDOW_W-1:0]            window_value_r;

  // Issue schedule
  logic                                       strobe_d_r;
  logic                                       last_d_r;
  logic                                       issue_r;
  logic        [       SLOT_W-1:0]            slot_r;
  logic                                       issue_last_r;
  logic                                       pre_issue;
  logic        [       SLOT_W-1:0]            pre_slot;
  logic                                       pre_last;

  // Settings in force and their apply
  spec_cfg_t                                  cfg_r;
  tag_t                                       tag_r;
  logic                                       pending_r;
  logic        [ APPLY_WAIT_W-1:0]            apply_wait_r;
  logic                                       commit_apply;
  logic                                       restore_apply;
  logic                                       sweep_apply;
  logic                                       any_apply;
  logic                                       ratio_change;
  logic                                       first_block_r;
  logic                                       restart_r;
  freq_word_t  [  NUM_ENTRIES-1:0]            word_r;
  logic        [  NUM_ENTRIES-1:0]            enable_r;

  // Coefficient pass over every bin
  logic                                       pass_r;
  entry_t                                     pass_index_r;
  logic                                       request_valid_r;
  freq_word_t                                 request_word_r;
  logic        [         ID_W-1:0]            request_id_r;
  logic                                       cordic_valid;
  coef_t                                      cordic_coef;
  logic        [         ID_W-1:0]            cordic_id;
  logic                                       sweep_result;
  logic                                       pass_result;
  logic        [         ID_W-1:0]            outstanding_r;
  logic        [         ID_W-1:0]            sweep_outstanding_r;
  coef_t       [  NUM_ENTRIES-1:0]            coef_pend_r;
  coef_t       [  NUM_ENTRIES-1:0]            coef_r;

  // Sweep override of one bin
  entry_t                                     sweep_entry;
  logic                                       load_pending_r;
  logic        [ SWEEP_WAIT_W-1:0]            load_wait_r;
  entry_t                                     load_entry_r;
  freq_word_t                                 load_word_r;
  coef_t                                      sweep_coef_r;
  logic                                       sweep_active_r;
  logic                                       sweep_end;
  logic                                       override_r;
  entry_t                                     override_entry_r;
  freq_word_t                                 base_word_r;
  logic                                       restore_pending_r;
  logic                                       override_next;
  entry_t                                     override_entry_next;
  freq_word_t                                 committed_word;

  // Coefficient switch after the last issue of a block
  logic                                       switch_commit_r;
  logic                                       switch_sweep_r;
  logic                                       switch_restore_r;
  logic                                       switch_override_r;
  entry_t                                     switch_entry_r;
  entry_t                                     switch_old_entry_r;
  logic                                       switch_now;

  // Block snapshot
  logic        [  BLOCK_LOG_W-1:0]            snap_block_log_r;
  logic                                       snap_window_r;
  tag_t                                       snap_tag_r;
  logic        [    NUM_SITES-1:0]            snap_valid_r;
  freq_word_t  [  NUM_ENTRIES-1:0]            snap_word_r;
  logic        [  NUM_ENTRIES-1:0]            snap_enable_r;
  logic        [  NUM_ENTRIES-1:0]            snap_changed_r;
  logic        [    NUM_SITES-1:0]            fault_seen_r;

  // Bins whose word or enable the last boundary changed
  logic        [  NUM_ENTRIES-1:0]            changed_r;

  // Site results
  logic        [    NUM_SITES-1:0]            site_valid;
  logic        [    NUM_SITES-1:0][BIN_W-1:0] site_index;
  log_power_t  [    NUM_SITES-1:0]            site_power;
  logic        [    NUM_SITES-1:0]            site_wide_valid;
  log_power_t  [    NUM_SITES-1:0]            site_wide_power;
  logic                                       res_valid_r;
  logic        [        BIN_W-1:0]            res_bin_r;
  bin_result_t [    NUM_SITES-1:0]            res_r;
  logic        [    NUM_SITES-1:0]            res_changed_r;
  logic                                       wide_valid_r;
  log_power_t  [    NUM_SITES-1:0]            wide_power_r;
  logic        [    NUM_SITES-1:0]            wide_ok_r;
  tag_t                                       wide_tag_r;

  // ------------------------------------------------------------------
  // Block sequencer

  // Count samples; the boundary is the edge that takes the last one
  assign count_last = ~({COUNT_W{1'b1}} << cfg_r.block_log);
  assign last_sample = (count_r == count_last);
  assign boundary = i_strobe && last_sample;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      boundary_pipe_r <= '0;
      boundary_r <= 1'b0;
      block_count_r <= '0;
    end else begin
      if (i_strobe) begin
        count_r <= last_sample ? '0 : count_r + 1'b1;
      end
      boundary_pipe_r <= {boundary_pipe_r[START_DELAY-1:1], boundary};
      boundary_r <= boundary;
      if (boundary) begin
        block_count_r <= block_count_r + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Window

  // Fold the phase n * 4096 / N onto the quarter-wave table
  assign phase = count_r << (BLOCK_LOG_MAX - 32'(cfg_r.block_log));
  assign phase_folded = (phase > COUNT_W'(HALF_WAVE)) ? COUNT_W'(0) - phase : phase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_index_r <= '0;
      table_upper_r <= 1'b0;
    end else begin
      table_upper_r <= (phase_folded > COUNT_W'(QUARTER_WAVE));
      table_index_r <= (phase_folded > COUNT_W'(QUARTER_WAVE)) ?
          TABLE_INDEX_W'(COUNT_W'(HALF_WAVE) - phase_folded) : TABLE_INDEX_W'(phase_folded);
    end
  end

  wk_hann_table u_hann (
      .i_index(table_index_r),
      .o_value(table_value)
  );

  // Look up, then mirror the upper half and apply the window switch; the
  // value is ready three edges after the count moves, before the next strobe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_value_r   <= '0;
      table_upper_d_r <= 1'b0;
      window_value_r  <= WINDOW_ONE;
    end else begin
      table_value_r   <= table_value;
      table_upper_d_r <= table_upper_r;
      if (!cfg_r.window) begin
        window_value_r <= WINDOW_ONE;
      end else if (table_upper_d_r) begin
        window_value_r <= WINDOW_ONE - table_value_r;
      end else begin
        window_value_r <= table_value_r;
      end
    end
  end

  // ------------------------------------------------------------------
  // Issue schedule

  // Issue the four slots of every pipeline in the four cycles after the
  // windowed sample is ready. The pipelines take the schedule one cycle
  // ahead and keep their own copies, to select their operands early.
  assign pre_issue = strobe_d_r || (issue_r && slot_r != SLOT_W'(BINS_PER_PIPE - 1));
  assign pre_slot  = strobe_d_r ? '0 : slot_r + 1'b1;
  assign pre_last  = strobe_d_r ? last_d_r : issue_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_d_r <= 1'b0;
      last_d_r <= 1'b0;
      issue_r <= 1'b0;
      slot_r <= '0;
      issue_last_r <= 1'b0;
    end else begin
      strobe_d_r <= i_strobe;
      last_d_r <= boundary;
      issue_r <= pre_issue;
      slot_r <= pre_slot;
      issue_last_r <= pre_last;
    end
  end

  // ------------------------------------------------------------------
  // Apply decision

  // A commit applies at the first boundary at least L_APPLY cycles after its
  // edge, a sweep load 40 cycles after its edge, and a swept bin goes back to
  // its committed word at a boundary with no commit pending
  assign sweep_entry = entry_t'(32'(i_sweep_site) * NUM_BINS + 32'(i_sweep_bin));
  assign sweep_end = sweep_active_r && !i_sweep_active;
  assign commit_apply = boundary && pending_r && (apply_wait_r == '0);
  assign restore_apply = boundary && restore_pending_r && (!pending_r || commit_apply);
  assign sweep_apply = boundary && load_pending_r && (load_wait_r == '0) &&
      (!restore_pending_r || restore_apply);
  assign any_apply = commit_apply || restore_apply || sweep_apply;
  assign ratio_change = commit_apply && (i_cfg_shadow.ratio != cfg_r.ratio);

  // Override after this edge
  always_comb begin
    override_next = override_r;
    override_entry_next = override_entry_r;
    if (sweep_apply) begin
      override_next = 1'b1;
      override_entry_next = load_entry_r;
    end else if (restore_apply) begin
      override_next = 1'b0;
    end
  end

  // Committed word of the bin a sweep load takes over
  assign committed_word = (override_r && !restore_apply && override_entry_r == load_entry_r) ?
      base_word_r : word_r[load_entry_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      apply_wait_r <= '0;
      cfg_r <= CFG_RESET;
      tag_r <= '0;
      first_block_r <= 1'b1;
      restart_r <= 1'b0;
    end else begin
      if (i_commit && !pending_r) begin
        pending_r <= 1'b1;
        apply_wait_r <= APPLY_WAIT_W'(L_APPLY - 1);
      end else begin
        if (commit_apply) begin
          pending_r <= 1'b0;
        end
        if (apply_wait_r != '0) begin
          apply_wait_r <= apply_wait_r - 1'b1;
        end
      end
      if (commit_apply) begin
        cfg_r <= i_cfg_shadow;
      end
      if (any_apply) begin
        tag_r <= tag_r + 1'b1;
      end
      if (boundary) begin
        first_block_r <= ratio_change;
      end
      restart_r <= ratio_change;
    end
  end

  // Take the words and enables at the apply edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r   <= '0;
      enable_r <= '0;
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (sweep_apply && entry_t'(entry) == load_entry_r) begin
          word_r[entry] <= load_word_r;
        end else if (commit_apply &&
                     !(override_next && entry_t'(entry) == override_entry_next)) begin
          word_r[entry] <= i_word_shadow[entry];
        end else if (restore_apply && entry_t'(entry) == override_entry_r) begin
          word_r[entry] <= base_word_r;
        end
      end
      if (commit_apply) begin
        enable_r <= i_enable_shadow;
      end
    end
  end

  // ------------------------------------------------------------------
  // Sweep override

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= 1'b0;
      load_pending_r <= 1'b0;
      load_wait_r <= '0;
      load_entry_r <= '0;
      load_word_r <= '0;
      override_r <= 1'b0;
      override_entry_r <= '0;
      base_word_r <= '0;
      restore_pending_r <= 1'b0;
    end else begin
      sweep_active_r <= i_sweep_active;
      override_r <= override_next;
      override_entry_r <= override_entry_next;

      // Hold the newest load until its boundary; the end of a sweep drops it
      if (i_sweep_load) begin
        load_pending_r <= 1'b1;
        load_wait_r <= SWEEP_WAIT_W'(SWEEP_WAIT - 1);
        load_entry_r <= sweep_entry;
        load_word_r <= i_sweep_word;
      end else begin
        if (sweep_apply || sweep_end) begin
          load_pending_r <= 1'b0;
        end
        if (load_wait_r != '0) begin
          load_wait_r <= load_wait_r - 1'b1;
        end
      end

      // Keep the committed word of the swept bin for its return
      if (commit_apply) begin
        base_word_r <= i_word_shadow[override_entry_next];
      end else if (sweep_apply) begin
        base_word_r <= committed_word;
      end

      if (sweep_end) begin
        restore_pending_r <= override_next;
      end else if (restore_apply) begin
        restore_pending_r <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Coefficients

  // Request one coefficient per cycle; a sweep load goes ahead of the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= 1'b0;
      pass_index_r <= '0;
      request_valid_r <= 1'b0;
      request_word_r <= '0;
      request_id_r <= '0;
    end else begin
      request_valid_r <= 1'b0;
      if (i_sweep_load) begin
        request_valid_r <= 1'b1;
        request_word_r <= i_sweep_word;
        request_id_r <= {1'b1, sweep_entry};
      end else if (pass_r) begin
        request_valid_r <= 1'b1;
        request_word_r <= i_word_shadow[pass_index_r];
        request_id_r <= {1'b0, pass_index_r};
        pass_index_r <= pass_index_r + 1'b1;
        if (pass_index_r == entry_t'(NUM_ENTRIES - 1)) begin
          pass_r <= 1'b0;
        end
      end
      if (i_commit && !pending_r) begin
        pass_r <= 1'b1;
        pass_index_r <= '0;
      end
    end
  end

  wk_cordic #(
      .ID_W(ID_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(request_valid_r),
      .i_word (request_word_r),
      .i_id   (request_id_r),
      .o_valid(cordic_valid),
      .o_coef (cordic_coef),
      .o_id   (cordic_id)
  );

  assign sweep_result = cordic_valid && cordic_id[ID_W-1];
  assign pass_result  = cordic_valid && !cordic_id[ID_W-1];

  // Count requests in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      sweep_outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + ID_W'(request_valid_r) - ID_W'(cordic_valid);
      sweep_outstanding_r <= sweep_outstanding_r +
          ID_W'(request_valid_r && request_id_r[ID_W-1]) - ID_W'(sweep_result);
    end
  end

  // Store results; the pass fills the pending store, a load its own register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_pend_r  <= {NUM_ENTRIES{COEF_DC}};
      sweep_coef_r <= COEF_DC;
    end else begin
      if (pass_result) begin
        coef_pend_r[cordic_id[ENTRY_W-1:0]] <= cordic_coef;
      end
      if (sweep_result) begin
        sweep_coef_r <= cordic_coef;
      end
    end
  end

  // Remember what the apply changes until the last issue of the old block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_commit_r <= 1'b0;
      switch_sweep_r <= 1'b0;
      switch_restore_r <= 1'b0;
      switch_override_r <= 1'b0;
      switch_entry_r <= '0;
      switch_old_entry_r <= '0;
    end else if (boundary) begin
      switch_commit_r <= commit_apply;
      switch_sweep_r <= sweep_apply;
      switch_restore_r <= restore_apply;
      switch_override_r <= override_next;
      switch_entry_r <= override_entry_next;
      switch_old_entry_r <= override_entry_r;
    end
  end

  // Switch the coefficients in use once the pipelines have selected them for
  // the last sample of the old block, so that it still runs with its own
  assign switch_now = boundary_pipe_r[SWITCH_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r <= {NUM_ENTRIES{COEF_DC}};
    end else if (switch_now) begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (switch_sweep_r && entry_t'(entry) == switch_entry_r) begin
          coef_r[entry] <= sweep_coef_r;
        end else if (switch_commit_r &&
                     !(switch_override_r && entry_t'(entry) == switch_entry_r)) begin
          coef_r[entry] <= coef_pend_r[entry];
        end else if (switch_restore_r && entry_t'(entry) == switch_old_entry_r) begin
          coef_r[entry] <= coef_pend_r[entry];
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Block snapshot

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_block_log_r <= CFG_RESET.block_log;
      snap_window_r <= 1'b0;
      snap_tag_r <= '0;
      snap_valid_r <= '0;
      snap_word_r <= '0;
      snap_enable_r <= '0;
      snap_changed_r <= '0;
      fault_seen_r <= '0;
    end else if (boundary) begin
      snap_block_log_r <= cfg_r.block_log;
      snap_window_r <= cfg_r.window;
      snap_tag_r <= tag_r;
      snap_valid_r <= ~(fault_seen_r | i_site_fault) & {NUM_SITES{!first_block_r}};
      snap_word_r <= word_r;
      snap_enable_r <= enable_r;
      snap_changed_r <= changed_r;
      fault_seen_r <= '0;
    end else begin
      fault_seen_r <= fault_seen_r | i_site_fault;
    end
  end

  // Compare the new settings with the snapshot of the old ones in the cycle
  // after the boundary, which keeps the compare off the apply decision path
  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_changed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        changed_r[entry] <= 1'b0;
      end else if (boundary_r) begin
        changed_r[entry] <= (word_r[entry] != snap_word_r[entry]) ||
            (enable_r[entry] != snap_enable_r[entry]);
      end
    end
  end

  // ------------------------------------------------------------------
  // Sites

  for (genvar site = 0; site < NUM_SITES; site++) begin : g_site
    wk_goertzel_site #(
        .NUM_BINS(NUM_BINS)
    ) u_site (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_strobe      (i_strobe),
        .i_sample      (i_sample[site]),
        .i_last        (last_sample),
        .i_window_value(window_value_r),
        .i_pre_issue   (pre_issue),
        .i_pre_slot    (pre_slot),
        .i_pre_last    (pre_last),
        .i_coef        (coef_r[site*NUM_BINS+:NUM_BINS]),
        .i_switch      (switch_now),
        .i_mag_start   (boundary_pipe_r[START_DELAY]),
        .i_block_log   (snap_block_log_r),
        .i_window      (snap_window_r),
        .o_valid       (site_valid[site]),
        .o_index       (site_index[site]),
        .o_power       (site_power[site]),
        .o_wide_valid  (site_wide_valid[site]),
        .o_wide_power  (site_wide_power[site])
    );
  end

  // ------------------------------------------------------------------
  // Results

  // Join every site's power with the word, tag and OK of its snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r  <= 1'b0;
      wide_valid_r <= 1'b0;
    end else begin
      res_valid_r  <= site_valid[0];
      wide_valid_r <= site_wide_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_bin_r <= '0;
      res_r <= '0;
      res_changed_r <= '0;
      wide_power_r <= '0;
      wide_ok_r <= '0;
      wide_tag_r <= '0;
    end else begin
      if (site_valid[0]) begin
        res_bin_r <= site_index[0];
        for (int site = 0; site < NUM_SITES; site++) begin
          res_r[site].power <= site_power[site];
          res_r[site].word <= snap_word_r[site*NUM_BINS+32'(site_index[0])];
          res_r[site].tag <= snap_tag_r;
          res_r[site].ok <= snap_valid_r[site] && snap_enable_r[site*NUM_BINS+32'(site_index[0])];
          res_changed_r[site] <= snap_changed_r[site*NUM_BINS+32'(site_index[0])];
        end
      end
      if (site_wide_valid[0]) begin
        wide_power_r <= site_wide_power;
        wide_ok_r <= snap_valid_r;
        wide_tag_r <= snap_tag_r;
      end
    end
  end

  // ------------------------------------------------------------------
  // Outputs

  assign o_pending = pending_r;
  assign o_tag = tag_r;
  assign o_cfg_active = cfg_r;
  assign o_decim_ratio = cfg_r.ratio;
  assign o_decim_restart = restart_r;
  assign o_boundary = boundary_r;
  assign o_block_count = block_count_r;
  assign o_res_valid = res_valid_r;
  assign o_res_bin = res_bin_r;
  assign o_res = res_r;
  assign o_res_changed = res_changed_r;
  assign o_wide_valid = wide_valid_r;
  assign o_wide_power = wide_power_r;
  assign o_wide_ok = wide_ok_r;
  assign o_wide_tag = wide_tag_r;

`ifndef SYNTHESIS
  // Cycles since the last strobe, requests in recent cycles and since the
  // magnitude start, for the checks below
  localparam int CORDIC_MIN = 8;
  localparam int CORDIC_MAX = 32;
  localparam int RESULT_WINDOW = 240;

  logic [7:0] check_strobe_gap_r;
  logic [CORDIC_MAX-1:0] check_requests_r;
  logic [8:0] check_since_start_r;
  logic check_started_r;
  logic [SITE_W-1:0] check_sweep_site_r;
  logic [BIN_W-1:0] check_sweep_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_strobe_gap_r <= '1;
      check_requests_r <= '0;
      check_since_start_r <= '0;
      check_started_r <= 1'b0;
    end else begin
      check_strobe_gap_r <= i_strobe ? 8'd1 :
          (check_strobe_gap_r == '1 ? check_strobe_gap_r : check_strobe_gap_r + 1'b1);
      check_requests_r <= {check_requests_r[CORDIC_MAX-2:0], request_valid_r};
      if (boundary_pipe_r[START_DELAY]) begin
        check_since_start_r <= '0;
        check_started_r <= 1'b1;
      end else if (check_since_start_r != '1) begin
        check_since_start_r <= check_since_start_r + 1'b1;
      end
    end
    check_sweep_site_r <= i_sweep_site;
    check_sweep_bin_r  <= i_sweep_bin;
  end

  // Strobes are at least one pipeline round apart
  assert property (@(posedge i_clk) !i_rst_n || !i_strobe || 32'(check_strobe_gap_r) >= BINS_PER_PIPE)
  else $error("decimated strobes closer than %0d cycles", BINS_PER_PIPE);

  // A commit never arrives while the group is pending
  assert property (@(posedge i_clk) !i_rst_n || !(i_commit && pending_r))
  else $error("commit while pending");

  // The coefficient pass has finished at its apply
  assert property (@(posedge i_clk) !i_rst_n || !commit_apply ||
                   (!pass_r && outstanding_r == sweep_outstanding_r))
  else $error("commit applied before its coefficient pass finished");

  // A sweep coefficient has arrived at its apply
  assert property (@(posedge i_clk) !i_rst_n || !sweep_apply || sweep_outstanding_r == '0)
  else $error("sweep applied before its coefficient arrived");

  // Every coefficient comes back within the latency bounds
  assert property (@(posedge i_clk) !i_rst_n || 32'(outstanding_r) <= $countones(check_requests_r))
  else $error("coefficient later than %0d cycles", CORDIC_MAX);

  assert property (@(posedge i_clk) !i_rst_n || !cordic_valid || 32'(outstanding_r) > $countones(
      check_requests_r[CORDIC_MIN-2:0]
  ))
  else $error("coefficient earlier than %0d cycles", CORDIC_MIN);

  // No coefficient that an apply takes lands between its boundary and its switch
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(pass_result && (commit_apply || restore_apply)) &&
                   !(sweep_result && sweep_apply))
  else $error("coefficient written in the cycle of its apply");

  assert property (@(posedge i_clk) !i_rst_n || boundary_pipe_r[SWITCH_DELAY-1:1] == '0 ||
                   !(pass_result && (switch_commit_r || switch_restore_r)) &&
                   !(sweep_result && switch_sweep_r))
  else $error("coefficient written before the switch of its apply");

  // The swept bin stays put through a sweep, and loads come only inside one
  assert property (@(posedge i_clk) !i_rst_n || !sweep_active_r || !i_sweep_active ||
                   (i_sweep_site == check_sweep_site_r && i_sweep_bin == check_sweep_bin_r))
  else $error("swept bin changed during a sweep");

  assert property (@(posedge i_clk) !i_rst_n || !i_sweep_load || i_sweep_active)
  else $error("sweep load outside a sweep");

  // Every site engine runs the same schedule
  assert property (@(posedge i_clk) !i_rst_n ||
                   (site_valid == '0 || site_valid == '1) &&
                   (site_wide_valid == '0 || site_wide_valid == '1))
  else $error("magnitude engines out of step");

  for (genvar site = 1; site < NUM_SITES; site++) begin : g_check_site
    assert property (@(posedge i_clk) !i_rst_n || !site_valid[0] ||
                     site_index[site] == site_index[0])
    else $error("magnitude engine of site %0d on another bin", site);
  end

  // Results leave before the next block changes the snapshot
  assert property (@(posedge i_clk) !i_rst_n || !site_valid[0] ||
                   (check_started_r && 32'(check_since_start_r) < RESULT_WINDOW))
  else $error("bin result outside its window after the block end");

  // The tag moves only at a boundary
  assert property (@(posedge i_clk) !i_rst_n || !any_apply || boundary)
  else $error("apply away from a boundary");

  // A block is marked changed only after an apply at its start
  assert property (@(posedge i_clk) !i_rst_n || !(boundary && boundary_r))
  else $error("boundaries on consecutive edges");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   boundary && !any_apply |=> ##1 (changed_r == '0))
  else $error("bin marked changed at a boundary with no apply");
`endif

endmodule
