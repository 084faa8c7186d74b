// Resonance detection types

package wk_resdet_pkg;
  import wk_pkg::*;

  // Site and bin fields of the sweep settings, wide enough for 16 of each
  localparam int SWEEP_INDEX_W = 4;

  // Detection settings
  typedef struct packed {
    logic [EWMA_SHIFT_W-1:0] shift;
    log_power_t              set_thresh;
    logic [PERSIST_W-1:0]    set_count;
    log_power_t              clear_thresh;
    logic [PERSIST_W-1:0]    clear_count;
    log_power_t              floor;
  } resdet_cfg_t;

  // Sweep settings
  typedef struct packed {
    logic [SWEEP_INDEX_W-1:0] site;
    logic [SWEEP_INDEX_W-1:0] bin;
    logic [DWELL_W-1:0]       dwell;
    freq_word_t               start;
    freq_word_t               step;
    logic [SWEEP_COUNT_W-1:0] count;
  } sweep_cfg_t;

endpackage
