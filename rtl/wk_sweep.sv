// Sweep engine

module wk_sweep
  import wk_pkg::*;
  import wk_resdet_pkg::*;
#(
    parameter  int NUM_SITES = 8,
    parameter  int NUM_BINS  = 8,
    localparam int SITE_W    = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1,
    localparam int BIN_W     = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  sweep_cfg_t                  i_cfg,
    input  logic                        i_start,
    input  logic                        i_boundary,
    input  logic                        i_res_valid,
    input  logic        [    BIN_W-1:0] i_res_bin,
    input  bin_result_t [NUM_SITES-1:0] i_res,
    input  logic                        i_wide_valid,
    output logic                        o_load,
    output logic        [   SITE_W-1:0] o_site,
    output logic        [    BIN_W-1:0] o_bin,
    output freq_word_t                  o_word,
    output logic                        o_active,
    output logic                        o_done,
    output freq_word_t                  o_peak_word,
    output log_power_t                  o_peak_power
);

  typedef logic [SWEEP_COUNT_W-1:0] steps_t;
  typedef logic [DWELL_W-1:0] dwell_t;

  // Engine states
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ARMED,
    ST_RUN
  } state_e;

  state_e                  state_r;
  logic                    load_r;
  freq_word_t              load_word_r;
  freq_word_t              next_word_r;
  steps_t                  steps_left_r;
  logic                    apply_pending_r;
  logic                    block_counts_r;
  dwell_t                  blocks_left_r;
  logic                    result_counts_r;
  logic                    done_r;
  freq_word_t              peak_word_r;
  log_power_t              peak_power_r;

  // Result of the swept bin
  logic                    pick_valid_r;
  log_power_t              pick_power_r;
  freq_word_t              pick_word_r;

  logic       [SITE_W-1:0] site;
  logic       [ BIN_W-1:0] bin;
  dwell_t                  dwell;
  steps_t                  count;
  logic                    issue;
  logic                    block_last;
  logic                    dwell_one_r;
  freq_word_t              step_r;

  assign site  = SITE_W'(i_cfg.site);
  assign bin   = BIN_W'(i_cfg.bin);
  assign dwell = (i_cfg.dwell == '0) ? dwell_t'(1) : i_cfg.dwell;
  assign count = (i_cfg.count == '0) ? steps_t'(1) : i_cfg.count;

  // Keep copies of the settings, which hold still while a sweep runs
  always_ff @(posedge i_clk) begin
    dwell_one_r <= (dwell == dwell_t'(1));
    step_r      <= i_cfg.step;
  end

  // Blocks of the step left after the block that starts now
  always_comb begin
    block_last = 1'b0;
    if (apply_pending_r) begin
      block_last = dwell_one_r;
    end else if (block_counts_r && (blocks_left_r != '0)) begin
      block_last = (blocks_left_r == dwell_t'(1));
    end
  end

  // Load the next word at the start of the last block of a step
  always_comb begin
    issue = 1'b0;
    if (i_boundary) begin
      if (state_r == ST_ARMED) begin
        issue = 1'b1;
      end else if (state_r == ST_RUN) begin
        issue = block_last && (steps_left_r != '0);
      end
    end
  end

  // Step through the sweep at each boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      load_r          <= 1'b0;
      load_word_r     <= '0;
      next_word_r     <= '0;
      steps_left_r    <= '0;
      apply_pending_r <= 1'b0;
      block_counts_r  <= 1'b0;
      blocks_left_r   <= '0;
      result_counts_r <= 1'b0;
      done_r          <= 1'b0;
    end else begin
      load_r <= issue;
      done_r <= 1'b0;
      if (issue) begin
        load_word_r  <= next_word_r;
        next_word_r  <= next_word_r + step_r;
        steps_left_r <= steps_left_r - steps_t'(1);
      end

      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r         <= ST_ARMED;
            next_word_r     <= i_cfg.start;
            steps_left_r    <= count;
            apply_pending_r <= 1'b0;
            block_counts_r  <= 1'b0;
            result_counts_r <= 1'b0;
          end
        end

        ST_ARMED: begin
          if (i_boundary) begin
            state_r         <= ST_RUN;
            apply_pending_r <= 1'b1;
          end
        end

        ST_RUN: begin
          if (i_boundary) begin
            result_counts_r <= block_counts_r;
            apply_pending_r <= issue;
            if (apply_pending_r) begin
              block_counts_r <= 1'b1;
              blocks_left_r  <= dwell - dwell_t'(1);
            end else if (block_counts_r && (blocks_left_r != '0)) begin
              blocks_left_r <= blocks_left_r - dwell_t'(1);
            end else begin
              block_counts_r <= 1'b0;
            end
          end else if (i_wide_valid && result_counts_r && !block_counts_r && !apply_pending_r) begin
            state_r         <= ST_IDLE;
            result_counts_r <= 1'b0;
            done_r          <= 1'b1;
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Pick the swept bin's result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= i_res_valid && (i_res_bin == bin) && i_res[site].ok && result_counts_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_power_r <= i_res[site].power;
    pick_word_r  <= i_res[site].word;
  end

  // Keep the first highest power
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_word_r  <= '0;
      peak_power_r <= log_power_t'(-32768);
    end else if ((state_r == ST_IDLE) && i_start) begin
      peak_word_r  <= i_cfg.start;
      peak_power_r <= log_power_t'(-32768);
    end else if (pick_valid_r && (pick_power_r > peak_power_r)) begin
      peak_word_r  <= pick_word_r;
      peak_power_r <= pick_power_r;
    end
  end

  // Outputs
  assign o_load       = load_r;
  assign o_site       = site;
  assign o_bin        = bin;
  assign o_word       = load_word_r;
  assign o_active     = (state_r != ST_IDLE);
  assign o_done       = done_r;
  assign o_peak_word  = peak_word_r;
  assign o_peak_power = peak_power_r;

  // Checks
`ifndef SYNTHESIS
  a_load_while_active :
  assert property (@(posedge i_clk) !i_rst_n || !o_load || o_active);

  a_done_pulse :
  assert property (@(posedge i_clk) !i_rst_n || !o_done || !o_active);

  a_site_in_range :
  assert property (@(posedge i_clk) !i_rst_n || !o_active ||
      ((32'(i_cfg.site) < NUM_SITES) && (32'(i_cfg.bin) < NUM_BINS)));

  // A running step with no block count is the last step
  a_counting_or_done :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != ST_RUN) || apply_pending_r ||
      (block_counts_r && (blocks_left_r != '0)) || (steps_left_r == '0));

  // The registered dwell test matches the settings during a sweep
  a_dwell_copy :
  assert property (@(posedge i_clk) !i_rst_n || !o_active ||
      (dwell_one_r == (dwell == dwell_t'(1))));
`endif

endmodule
