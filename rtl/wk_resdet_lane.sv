// Resonance detection lane of one site

module wk_resdet_lane
  import wk_pkg::*;
  import wk_resdet_pkg::*;
#(
    parameter  int NUM_BINS = 8,
    localparam int BIN_W    = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_res_valid,
    input  logic        [       BIN_W-1:0] i_res_bin,
    input  log_power_t                     i_res_power,
    input  freq_word_t                     i_res_word,
    input  logic                           i_res_ok,
    input  logic                           i_res_changed,
    input  logic        [EWMA_SHIFT_W-1:0] i_shift,
    input  logic                           i_wide_valid,
    input  log_power_t                     i_wide_power,
    input  logic                           i_wide_ok,
    input  logic                           i_site_fault,
    input  resdet_cfg_t                    i_round_cfg,
    input  logic                           i_swept,
    input  logic        [       BIN_W-1:0] i_swept_bin,
    output log_power_t  [    NUM_BINS-1:0] o_avg,
    output logic        [    NUM_BINS-1:0] o_bin_flag,
    output logic                           o_site_flag,
    output logic                           o_set_event,
    output logic                           o_clear_event
);

  // Averages keep seven fraction bits below the power word
  localparam int AVG_FRAC = 7;
  localparam int MEAN_W = LOG_POWER_W + AVG_FRAC;
  localparam int DIFF_W = MEAN_W + 1;
  localparam int GAP_W = LOG_POWER_W + 1;

  typedef logic signed [MEAN_W-1:0] avg_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [GAP_W-1:0] gap_t;
  typedef logic [PERSIST_W-1:0] count_t;

  // Per-bin state
  avg_t       [    NUM_BINS-1:0] avg_r;
  logic       [    NUM_BINS-1:0] has_avg_r;
  freq_word_t [    NUM_BINS-1:0] word_r;
  logic       [    NUM_BINS-1:0] flag_r;
  count_t     [    NUM_BINS-1:0] count_r;

  // Results of the round
  logic       [    NUM_BINS-1:0] ok_round_r;
  logic       [    NUM_BINS-1:0] taken_round_r;
  logic       [    NUM_BINS-1:0] restart_round_r;
  logic       [    NUM_BINS-1:0] changed_round_r;

  // Averaging pipe
  logic                          take_valid_r;
  logic       [       BIN_W-1:0] take_bin_r;
  log_power_t                    take_power_r;
  freq_word_t                    take_word_r;
  logic                          take_ok_r;
  logic                          take_changed_r;
  logic                          take_fault_r;
  logic       [EWMA_SHIFT_W-1:0] take_shift_r;
  logic                          take_accept;
  logic                          take_restart;
  diff_t                         take_diff;
  logic                          step_valid_r;
  logic       [       BIN_W-1:0] step_bin_r;
  logic                          step_ok_r;
  logic                          step_accept_r;
  logic                          step_restart_r;
  logic                          step_changed_r;
  diff_t                         step_diff_r;
  log_power_t                    step_power_r;
  freq_word_t                    step_word_r;
  logic       [EWMA_SHIFT_W-1:0] step_shift_r;

  // Wideband average
  avg_t                          wide_avg_r;
  logic                          wide_has_r;
  logic                          wide_valid_r;
  log_power_t                    wide_power_r;
  logic                          wide_ok_r;
  logic                          frozen_r;
  logic                          wide_step_valid_r;
  logic                          wide_step_restart_r;
  diff_t                         wide_step_diff_r;
  log_power_t                    wide_step_power_r;
  logic                          wide_step_r;

  // Compare pass
  logic                          pass_valid_r;
  logic       [       BIN_W-1:0] pass_bin_r;
  gap_t                          pass_gap;
  logic                          check_valid_r;
  logic       [       BIN_W-1:0] check_bin_r;
  logic                          check_above_r;
  logic                          check_below_r;
  logic                          check_taken_r;
  logic                          check_restart_r;
  logic                          check_disabled_r;
  logic                          check_swept_r;
  logic                          check_changed_r;
  logic                          finish_r;
  logic                          site_flag_r;
  logic                          set_event_r;
  logic                          clear_event_r;
  count_t                        set_limit;
  count_t                        clear_limit;

  // Take the result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
    end else begin
      take_valid_r <= i_res_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    take_bin_r     <= i_res_bin;
    take_power_r   <= i_res_power;
    take_word_r    <= i_res_word;
    take_ok_r      <= i_res_ok;
    take_changed_r <= i_res_changed;
    take_fault_r   <= i_site_fault;
    take_shift_r   <= i_shift;
  end

  // Decide restart and form the step toward the new power
  assign take_accept = take_ok_r && !take_fault_r;
  assign take_restart = !has_avg_r[take_bin_r] || (word_r[take_bin_r] != take_word_r);
  assign take_diff = (diff_t'(take_power_r) <<< AVG_FRAC) - diff_t'(avg_r[take_bin_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= take_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    step_bin_r     <= take_bin_r;
    step_ok_r      <= take_ok_r;
    step_accept_r  <= take_accept;
    step_restart_r <= take_restart || take_changed_r;
    step_changed_r <= take_changed_r;
    step_diff_r    <= take_diff;
    step_power_r   <= take_power_r;
    step_word_r    <= take_word_r;
    step_shift_r   <= take_shift_r;
  end

  // Take the wideband result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wide_valid_r <= 1'b0;
      wide_ok_r    <= 1'b0;
      frozen_r     <= 1'b0;
    end else begin
      wide_valid_r <= i_wide_valid;
      if (i_wide_valid) begin
        wide_ok_r <= i_wide_ok;
        frozen_r  <= i_site_fault;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wide_power_r <= i_wide_power;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wide_step_valid_r <= 1'b0;
    end else begin
      wide_step_valid_r <= wide_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wide_step_r         <= wide_ok_r && !frozen_r;
    wide_step_restart_r <= !wide_has_r;
    wide_step_diff_r    <= (diff_t'(wide_power_r) <<< AVG_FRAC) - diff_t'(wide_avg_r);
    wide_step_power_r   <= wide_power_r;
  end

  // Update the wideband average
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wide_avg_r <= '0;
      wide_has_r <= 1'b0;
    end else if (wide_step_valid_r) begin
      if (wide_step_r) begin
        wide_has_r <= 1'b1;
        if (wide_step_restart_r) begin
          wide_avg_r <= avg_t'(wide_step_power_r) <<< AVG_FRAC;
        end else begin
          wide_avg_r <= avg_t'(diff_t'(wide_avg_r) + (wide_step_diff_r >>> i_round_cfg.shift));
        end
      end else if (!wide_ok_r) begin
        wide_has_r <= 1'b0;
      end
    end
  end

  // Run the compare pass over the bins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
      pass_bin_r   <= '0;
    end else if (wide_step_valid_r) begin
      pass_valid_r <= 1'b1;
      pass_bin_r   <= '0;
    end else if (pass_valid_r) begin
      if (pass_bin_r == BIN_W'(NUM_BINS - 1)) begin
        pass_valid_r <= 1'b0;
      end
      pass_bin_r <= pass_bin_r + BIN_W'(1);
    end
  end

  assign pass_gap = gap_t'(avg_r[pass_bin_r] >>> AVG_FRAC) - gap_t'(wide_avg_r >>> AVG_FRAC);

  // Count a bin at or below the floor toward a clear and never toward a set
  logic pass_loud;
  assign pass_loud = gap_t'(avg_r[pass_bin_r] >>> AVG_FRAC) > gap_t'(i_round_cfg.floor);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      finish_r      <= 1'b0;
    end else begin
      check_valid_r <= pass_valid_r;
      finish_r      <= check_valid_r && (check_bin_r == BIN_W'(NUM_BINS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    check_bin_r      <= pass_bin_r;
    check_above_r    <= (pass_gap > gap_t'(i_round_cfg.set_thresh)) && pass_loud;
    check_below_r    <= (pass_gap < gap_t'(i_round_cfg.clear_thresh)) || !pass_loud;
    check_taken_r    <= taken_round_r[pass_bin_r];
    check_restart_r  <= restart_round_r[pass_bin_r];
    check_disabled_r <= wide_ok_r && !ok_round_r[pass_bin_r];
    check_swept_r    <= i_swept && (i_swept_bin == pass_bin_r);
    check_changed_r  <= changed_round_r[pass_bin_r];
  end

  assign set_limit   = (i_round_cfg.set_count == '0) ? count_t'(1) : i_round_cfg.set_count;
  assign clear_limit = (i_round_cfg.clear_count == '0) ? count_t'(1) : i_round_cfg.clear_count;

  // Update averages from results, flags and counts from the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_r           <= '0;
      has_avg_r       <= '0;
      word_r          <= '0;
      flag_r          <= '0;
      count_r         <= '0;
      ok_round_r      <= '0;
      taken_round_r   <= '0;
      restart_round_r <= '0;
      changed_round_r <= '0;
    end else begin
      if (step_valid_r) begin
        ok_round_r[step_bin_r]      <= step_ok_r;
        taken_round_r[step_bin_r]   <= step_accept_r;
        restart_round_r[step_bin_r] <= step_accept_r && step_restart_r;
        changed_round_r[step_bin_r] <= step_changed_r;
        if (step_accept_r) begin
          has_avg_r[step_bin_r] <= 1'b1;
          word_r[step_bin_r]    <= step_word_r;
          if (step_restart_r) begin
            avg_r[step_bin_r] <= avg_t'(step_power_r) <<< AVG_FRAC;
          end else begin
            avg_r[step_bin_r] <= avg_t'(diff_t'(avg_r[step_bin_r]) + (step_diff_r >>> step_shift_r));
          end
        end else if (step_changed_r) begin
          has_avg_r[step_bin_r] <= 1'b0;
        end
      end

      // A bin whose word or enable changed starts the round clear, in fault too
      if (check_valid_r) begin
        if (frozen_r) begin
          if (check_changed_r) begin
            flag_r[check_bin_r]  <= 1'b0;
            count_r[check_bin_r] <= '0;
          end
        end else if (check_swept_r) begin
          flag_r[check_bin_r]  <= 1'b0;
          count_r[check_bin_r] <= '0;
        end else if (check_disabled_r) begin
          flag_r[check_bin_r]    <= 1'b0;
          count_r[check_bin_r]   <= '0;
          has_avg_r[check_bin_r] <= 1'b0;
        end else if (check_taken_r) begin
          logic   flag;
          count_t count;
          flag  = flag_r[check_bin_r] && !check_restart_r;
          count = check_restart_r ? '0 : count_r[check_bin_r];
          if (!flag) begin
            if (check_above_r) begin
              count = count + count_t'(1);
              if (count >= set_limit) begin
                flag  = 1'b1;
                count = '0;
              end
            end else begin
              count = '0;
            end
          end else begin
            if (check_below_r) begin
              count = count + count_t'(1);
              if (count >= clear_limit) begin
                flag  = 1'b0;
                count = '0;
              end
            end else begin
              count = '0;
            end
          end
          flag_r[check_bin_r]  <= flag;
          count_r[check_bin_r] <= count;
        end else if (check_changed_r) begin
          flag_r[check_bin_r]  <= 1'b0;
          count_r[check_bin_r] <= '0;
        end
      end
    end
  end

  // Update the site flag once the pass is over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      site_flag_r   <= 1'b0;
      set_event_r   <= 1'b0;
      clear_event_r <= 1'b0;
    end else begin
      set_event_r   <= 1'b0;
      clear_event_r <= 1'b0;
      if (finish_r) begin
        site_flag_r   <= |flag_r;
        set_event_r   <= !site_flag_r && (|flag_r);
        clear_event_r <= site_flag_r && !(|flag_r);
      end
    end
  end

  // Outputs
  for (genvar bin = 0; bin < NUM_BINS; bin++) begin : g_avg
    assign o_avg[bin] = log_power_t'(avg_r[bin] >>> AVG_FRAC);
  end

  assign o_bin_flag    = flag_r;
  assign o_site_flag   = site_flag_r;
  assign o_set_event   = set_event_r;
  assign o_clear_event = clear_event_r;

  // Checks
`ifndef SYNTHESIS
  a_pass_after_steps :
  assert property (@(posedge i_clk) !i_rst_n || !(check_valid_r && step_valid_r));

  a_flag_matches_bins :
  assert property (@(posedge i_clk) !i_rst_n || pass_valid_r || check_valid_r || finish_r ||
      (o_site_flag == (|flag_r)));

  a_one_event :
  assert property (@(posedge i_clk) !i_rst_n || !(o_set_event && o_clear_event));

  a_wide_after_bins :
  assert property (@(posedge i_clk) !i_rst_n || !(i_wide_valid && i_res_valid));

  // The step and the pass of the last cycle, for the checks of a changed bin
  logic                   after_step_r;
  logic                   after_accept_r;
  logic       [BIN_W-1:0] after_step_bin_r;
  log_power_t             after_power_r;
  logic                   after_check_r;
  logic                   after_counted_r;
  logic       [BIN_W-1:0] after_check_bin_r;
  logic                   after_live_r;

  always_ff @(posedge i_clk) begin
    after_step_r      <= step_valid_r && step_changed_r;
    after_accept_r    <= step_accept_r;
    after_step_bin_r  <= step_bin_r;
    after_power_r     <= step_power_r;
    after_check_r     <= check_valid_r && check_changed_r;
    after_counted_r   <= check_taken_r && !frozen_r && !check_swept_r;
    after_check_bin_r <= check_bin_r;
    after_live_r      <= i_rst_n;
  end

  // Each check skips the cycle after a reset edge, whose step came from before it.
  // A changed bin restarts on a taken result and stops on any other
  a_changed_average :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) after_live_r && after_step_r |->
      (has_avg_r[after_step_bin_r] == after_accept_r) &&
      (!after_accept_r || (avg_r[after_step_bin_r] == (avg_t'(after_power_r) <<< AVG_FRAC))));

  // A changed bin leaves the pass with its flag and count clear, unless a
  // taken result counted once from zero
  a_changed_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) after_live_r && after_check_r && !after_counted_r |->
      !flag_r[after_check_bin_r] && (count_r[after_check_bin_r] == '0));

  a_changed_counts_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) after_live_r && after_check_r |->
      count_r[after_check_bin_r] <= count_t'(1));

  a_changed_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r && check_changed_r && check_taken_r |-> check_restart_r);
`endif

endmodule
