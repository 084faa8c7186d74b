// Winkler-PCU types and widths

package wk_pkg;

  // Fixed sizes
  localparam int NUM_DOMAINS = 8;
  localparam int NUM_LEVELS = 8;
  localparam int NUM_EVENTS = 4;
  localparam int DOMAIN_W = 3;
  localparam int LEVEL_W = 3;

  // Timebase
  localparam int PERIOD_CYCLES = 4000;
  localparam int PERIOD_CNT_W = 12;
  localparam int TIMESTAMP_W = 64;

  // Sensor front end
  localparam int SENSE_CODE_W = 10;
  localparam int CAL_W = 12;
  localparam int CAL_OFFSET_W = 11;
  localparam int CAL_GAIN_W = 14;
  localparam int CAL_GAIN_FRAC = 12;
  localparam int CAL_FULL_W = 27;
  localparam int CAL_THRESH_W = 12;
  localparam int SITE_LEVEL_W = 2;
  localparam int FAULT_CNT_W = 16;
  localparam int VID_TO_CAL_SHIFT = 4;

  // Decimator
  localparam int DECIM_W = 7;
  localparam int DECIM_MIN = 4;
  localparam int DECIM_MAX = 64;
  localparam int CIC_W = 36;
  localparam int SPEC_SAMPLE_W = 18;

  // Goertzel bank
  localparam int FREQ_WORD_W = 24;
  localparam int COEF_W = 27;
  localparam int COEF_FRAC = 24;
  localparam int GSTATE_W = 42;
  localparam int BLOCK_LOG_W = 4;
  localparam int BLOCK_LOG_MIN = 6;
  localparam int BLOCK_LOG_MAX = 12;
  localparam int WINDOW_W = 16;
  localparam int WIDE_ENERGY_W = 48;
  localparam int LOG_POWER_W = 16;
  localparam int LOG_POWER_FRAC = 8;
  localparam int TAG_W = 8;
  localparam int BINS_PER_PIPE = 4;
  localparam int BLOCK_COUNT_W = 32;

  // Resonance detection
  localparam int EWMA_SHIFT_W = 3;
  localparam int PERSIST_W = 8;
  localparam int SWEEP_COUNT_W = 12;
  localparam int DWELL_W = 8;

  // Damping
  localparam int CURRENT_W = 10;
  localparam int CREDIT_W = 20;
  localparam int PULSE_LEN_W = 8;
  localparam int LFSR_W = 16;

  // Telemetry and capping
  localparam int EVENT_WEIGHT_W = 4;
  localparam int PERIOD_ENERGY_W = 32;
  localparam int PACKAGE_ENERGY_W = 64;
  localparam int AVG_W = 32;
  localparam int WINDOW_SEL_W = 5;
  localparam int GAIN_W = 16;

  // Event log
  localparam int LOG_DEPTH = 128;
  localparam int LOG_ENTRY_W = 64;
  localparam int SNAP_WORDS = 256;
  localparam int SNAP_W = 32;
  localparam int EVENT_TYPE_W = 8;
  localparam int EVENT_INDEX_W = 8;
  localparam int EVENT_DATA_W = 16;

  // Droop response
  localparam int THROTTLE_W = 2;
  localparam int DROOP_TIME_W = 16;

  // Core activity inputs
  localparam int EVENT_CNT_W = 2;
  localparam int TEMP_W = 10;

  // Power allocation
  localparam int POWER_W = 16;
  localparam int WEIGHT_W = 8;
  localparam int BUDGET_W = 22;
  localparam int ENERGY_SCALE_W = 16;
  localparam int LAMBDA_INT_W = 16;
  localparam int LAMBDA_FRAC_W = 8;
  localparam int SCALE_FRAC_W = 16;
  localparam int ALLOC_CYCLES_W = 12;

  // Voltage and frequency
  localparam int VID_W = 8;
  localparam int RATIO_W = 6;
  localparam int DVFS_TIMEOUT_W = 24;
  localparam int DVFS_CAUSE_W = 3;
  localparam int COUNTER_W = 16;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  // Register regions, address bits [15:12]
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_SENSE = 4'h1;
  localparam logic [3:0] REGION_DROOP = 4'h2;
  localparam logic [3:0] REGION_SPECTRUM = 4'h3;
  localparam logic [3:0] REGION_RESDET = 4'h4;
  localparam logic [3:0] REGION_DAMP = 4'h5;
  localparam logic [3:0] REGION_TELEM = 4'h6;
  localparam logic [3:0] REGION_CAP = 4'h7;
  localparam logic [3:0] REGION_ALLOC = 4'h8;
  localparam logic [3:0] REGION_DVFS = 4'h9;
  localparam logic [3:0] REGION_LOG = 4'hA;
  localparam logic [3:0] REGION_LDO = 4'hB;
  localparam logic [3:0] REGION_PHASE = 4'hC;
  localparam logic [3:0] REGION_SHARE = 4'hD;

  // Global region offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] REG_COMMIT = 12'h010;
  localparam logic [11:0] REG_TIMESTAMP_LO = 12'h018;
  localparam logic [11:0] REG_TIMESTAMP_HI = 12'h01C;
  localparam logic [11:0] REG_THERMAL = 12'h020;
  localparam logic [31:0] ID_VALUE = 32'h574B_5043;

  // Release in BUILD[31:24]
  localparam logic [3:0] RELEASE_MAJOR = 4'd1;
  localparam logic [3:0] RELEASE_MINOR = 4'd3;

  // Sense region offsets
  localparam int SENSE_SITE_STRIDE = 32;
  localparam logic [11:0] REG_SITE_CTRL = 12'h000;
  localparam logic [11:0] REG_SITE_CAL = 12'h004;
  localparam logic [11:0] REG_SITE_THRESH = 12'h008;
  localparam logic [11:0] REG_SITE_HYST = 12'h00C;
  localparam logic [11:0] REG_SITE_STATUS = 12'h010;
  localparam logic [11:0] REG_FAULT_MISS_LIMIT = 12'h800;
  localparam logic [11:0] REG_FAULT_STUCK_LIMIT = 12'h804;
  localparam logic [11:0] REG_FAULT_GOOD_LIMIT = 12'h808;
  localparam logic [11:0] REG_FAULT_MISS_STATUS = 12'h810;
  localparam logic [11:0] REG_FAULT_STUCK_STATUS = 12'h814;
  localparam logic [11:0] REG_FAULT_LIVE = 12'h818;

  // Droop region offsets
  localparam logic [11:0] REG_SITE_MASK = 12'h000;
  localparam logic [11:0] REG_DROOP_ESC_TIME = 12'h100;
  localparam logic [11:0] REG_DROOP_HOLD_TIME = 12'h104;
  localparam logic [11:0] REG_DROOP_LEVEL = 12'h108;
  localparam logic [11:0] REG_DROOP_ESC_STATUS = 12'h10C;

  // Allocation region offsets
  localparam logic [11:0] REG_BUDGET_CEIL = 12'h000;
  localparam logic [11:0] REG_BOOST_QUANTUM = 12'h004;
  localparam logic [11:0] REG_ALLOC_STATUS = 12'h008;
  localparam logic [11:0] REG_GRANT_SUM = 12'h00C;
  localparam logic [11:0] REG_BUDGET = 12'h010;
  localparam logic [11:0] REG_CORE_MIN = 12'h100;
  localparam logic [11:0] REG_CORE_WEIGHT = 12'h200;
  localparam logic [11:0] REG_CORE_GRANT = 12'h300;
  localparam logic [11:0] REG_DOMAIN_TARGET = 12'h400;

  // DVFS region offsets
  localparam logic [11:0] REG_DVFS_CTRL = 12'h000;
  localparam logic [11:0] REG_DVFS_STATUS = 12'h004;
  localparam logic [11:0] REG_DVFS_FAULT = 12'h008;
  localparam logic [11:0] REG_DVFS_STRAY = 12'h00C;
  localparam logic [11:0] REG_DVFS_ACCEPT_TIMEOUT = 12'h010;
  localparam logic [11:0] REG_DVFS_RESPONSE_TIMEOUT = 12'h014;
  localparam logic [11:0] REG_DVFS_BOOT_VID = 12'h018;
  localparam logic [11:0] REG_VF_COMMIT = 12'h01C;
  localparam logic [11:0] REG_DOMAIN_STATE = 12'h020;
  localparam logic [11:0] REG_VF_ENTRY = 12'h100;

  // Interrupt status bits
  localparam int IRQ_SENSE_FAULT = 0;
  localparam int IRQ_DVFS_FAULT = 1;
  localparam int IRQ_DROOP_ESCALATE = 2;
  localparam int IRQ_PERIOD = 3;
  localparam int IRQ_RESONANCE = 4;
  localparam int IRQ_SWEEP_DONE = 5;
  localparam int IRQ_THERMAL = 6;
  localparam int IRQ_LIMIT = 7;
  localparam int IRQ_LOG = 8;
  localparam int IRQ_LOG_DROP = 9;
  localparam int IRQ_NO_SNAPSHOT = 10;
  localparam int IRQ_LDO_FAULT = 11;
  localparam int IRQ_PHASE_LOST = 12;
  localparam int IRQ_SHARE_CONTACT = 13;
  localparam int IRQ_SHARE_FLOOR = 14;
  localparam int IRQ_W = 15;

  // Event log entry types
  typedef enum logic [EVENT_TYPE_W-1:0] {
    EVENT_NONE = 8'd0,
    EVENT_SENSE_FAULT = 8'd1,
    EVENT_DROOP_ESCALATE = 8'd2,
    EVENT_RES_SET = 8'd3,
    EVENT_RES_CLEAR = 8'd4,
    EVENT_SWEEP_DONE = 8'd5,
    EVENT_DVFS_FAULT = 8'd6,
    EVENT_DVFS_STRAY = 8'd7,
    EVENT_LIMIT = 8'd8,
    EVENT_THERMAL = 8'd9,
    EVENT_LDO_FAULT = 8'd10,
    EVENT_PHASE_LOCK = 8'd11,
    EVENT_SHARE = 8'd12
  } event_type_e;

  // Event offered to the log by one source
  typedef struct packed {
    event_type_e              kind;
    logic [EVENT_INDEX_W-1:0] index;
    logic [EVENT_DATA_W-1:0]  data;
  } log_event_t;

  // DVFS fault causes
  typedef enum logic [DVFS_CAUSE_W-1:0] {
    CAUSE_NONE = 3'd0,
    CAUSE_VR_ACCEPT = 3'd1,
    CAUSE_VR_RESPONSE = 3'd2,
    CAUSE_VR_ERROR = 3'd3,
    CAUSE_CG_ACCEPT = 3'd4,
    CAUSE_CG_RESPONSE = 3'd5,
    CAUSE_CG_ERROR = 3'd6
  } dvfs_cause_e;

  // Scalar types
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [SITE_LEVEL_W-1:0] site_level_t;
  typedef logic [THROTTLE_W-1:0] throttle_t;
  typedef logic [SENSE_CODE_W-1:0] sense_code_t;
  typedef logic [CAL_W-1:0] cal_t;
  typedef logic [VID_W-1:0] vid_t;
  typedef logic [RATIO_W-1:0] ratio_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [NUM_DOMAINS-1:0] domain_mask_t;
  typedef logic [NUM_EVENTS-1:0][EVENT_CNT_W-1:0] core_events_t;

  typedef logic signed [SPEC_SAMPLE_W-1:0] spec_sample_t;
  typedef logic [FREQ_WORD_W-1:0] freq_word_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [LOG_POWER_W-1:0] log_power_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CURRENT_W-1:0] current_t;

  // Spectrum settings of one block
  typedef struct packed {
    logic [DECIM_W-1:0]     ratio;
    logic                   window;
    logic [BLOCK_LOG_W-1:0] block_log;
  } spec_cfg_t;

  // One bin result at a block end
  typedef struct packed {
    log_power_t power;
    freq_word_t word;
    tag_t       tag;
    logic       ok;
  } bin_result_t;

  // Operating point
  typedef struct packed {
    logic [ENERGY_SCALE_W-1:0] energy_scale;
    power_t                    power;
    ratio_t                    ratio;
    vid_t                      vid;
  } vf_entry_t;

  // Site front-end settings
  typedef struct packed {
    logic [CAL_THRESH_W-1:0]        hyst2;
    logic [CAL_THRESH_W-1:0]        hyst1;
    logic [CAL_THRESH_W-1:0]        thresh2;
    logic [CAL_THRESH_W-1:0]        thresh1;
    logic [CAL_GAIN_W-1:0]          gain;
    logic signed [CAL_OFFSET_W-1:0] offset;
    logic [DOMAIN_W-1:0]            home;
    logic                           enable;
  } sense_site_cfg_t;

  typedef struct packed {
    logic [FAULT_CNT_W-1:0] good_limit;
    logic [FAULT_CNT_W-1:0] stuck_limit;
    logic [FAULT_CNT_W-1:0] miss_limit;
  } sense_fault_cfg_t;

  typedef struct packed {
    logic [DROOP_TIME_W-1:0] hold_time;
    logic [DROOP_TIME_W-1:0] esc_time;
  } droop_cfg_t;

  typedef struct packed {
    vid_t                      boot_vid;
    logic [DVFS_TIMEOUT_W-1:0] response_timeout;
    logic [DVFS_TIMEOUT_W-1:0] accept_timeout;
    logic                      enable;
  } dvfs_cfg_t;

  typedef struct packed {
    level_t      target;
    logic        busy;
    dvfs_cause_e cause;
    logic        fault;
    logic        f_known;
    logic        v_known;
    ratio_t      ratio;
    vid_t        vid;
  } dvfs_domain_status_t;

  // Domain of a core: contiguous groups
  function automatic logic [DOMAIN_W-1:0] core_domain(input int core, input int num_cores);
    return DOMAIN_W'((core * NUM_DOMAINS) / num_cores);
  endfunction

  // Cores in a domain
  function automatic int domain_cores(input int domain, input int num_cores);
    int count;
    count = 0;
    for (int core = 0; core < num_cores; core++) begin
      if ((core * NUM_DOMAINS) / num_cores == domain) count++;
    end
    return count;
  endfunction

  // A VID supports a ratio when some level at or below it reaches the ratio
  function automatic logic vf_supports(input vf_entry_t [NUM_LEVELS-1:0] table_in, input vid_t vid,
                                       input ratio_t ratio);
    logic found;
    found = (ratio <= table_in[0].ratio);
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if ((table_in[level].vid <= vid) && (table_in[level].ratio >= ratio)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

endpackage
