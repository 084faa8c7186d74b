// LDO register region

module wk_regs_ldo
  import wk_pkg::*;
  import wk_ldo_pkg::*;
#(
    parameter int NUM_CORES = 32
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_sel,
    input  logic [          11:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic                  i_write,
    input  logic                  i_read,
    output logic                  o_mapped,
    output logic                  o_write_legal,
    output logic [APB_DATA_W-1:0] o_rdata,

    // LDO unit
    output ldo_cfg_t                           o_ldo_cfg,
    output ldo_core_cfg_t    [  NUM_CORES-1:0] o_ldo_core_cfg,
    output logic             [  NUM_CORES-1:0] o_fault_clear,
    input  ldo_core_status_t [  NUM_CORES-1:0] i_ldo_status,
    input  vid_t             [NUM_DOMAINS-1:0] i_held_vid
);

  localparam int INDEX_W = 6;
  localparam int CORE_W = $clog2(NUM_CORES);
  localparam int FAULT_WORD = APB_DATA_W;
  localparam int DROOP_LEVEL_LSB = 8;
  localparam int TRIM_LSB = 8;
  localparam int REGULATE_BIT = 8;
  localparam int FAULT_BIT = 9;
  localparam int SWITCHED_BIT = 10;
  localparam int HELD_LSB = 16;

  typedef enum logic [3:0] {
    LDO_NONE,
    LDO_CTRL,
    LDO_HEADROOM,
    LDO_SWITCH,
    LDO_VID_MIN,
    LDO_FAULT,
    LDO_FAULT_HI,
    LDO_HELD_VID,
    LDO_CORE,
    LDO_CORE_STATE
  } ldo_reg_e;

  ldo_reg_e                       reg_sel;
  logic          [   INDEX_W-1:0] reg_index;
  ldo_reg_e                       reg_sel_r;
  logic          [   INDEX_W-1:0] index_r;
  logic          [APB_DATA_W-1:0] rd_value;
  logic          [APB_DATA_W-1:0] rdata_r;
  logic          [ NUM_CORES-1:0] fault_bits;
  ldo_core_cfg_t                  core_cfg_read;
  ldo_core_status_t               core_status_read;

  ldo_cfg_t                       ldo_cfg_r;
  ldo_core_cfg_t [ NUM_CORES-1:0] core_cfg_r;

  // Decode the bus offset
  always_comb begin
    reg_sel   = LDO_NONE;
    reg_index = i_offset[7:2];
    unique case (i_offset[11:8])
      REG_LDO_CORE[11:8]: begin
        if (32'(reg_index) < NUM_CORES) begin
          reg_sel = LDO_CORE;
        end
      end
      REG_LDO_CORE_STATE[11:8]: begin
        if (32'(reg_index) < NUM_CORES) begin
          reg_sel = LDO_CORE_STATE;
        end
      end
      REG_LDO_CTRL[11:8]: begin
        if (i_offset[7:5] == REG_LDO_HELD_VID[7:5]) begin
          reg_index = INDEX_W'(i_offset[4:2]);
          reg_sel   = LDO_HELD_VID;
        end else begin
          unique case ({
            i_offset[7:2], 2'b00
          })
            REG_LDO_CTRL[7:0]:     reg_sel = LDO_CTRL;
            REG_LDO_HEADROOM[7:0]: reg_sel = LDO_HEADROOM;
            REG_LDO_SWITCH[7:0]:   reg_sel = LDO_SWITCH;
            REG_LDO_VID_MIN[7:0]:  reg_sel = LDO_VID_MIN;
            REG_LDO_FAULT[7:0]:    reg_sel = LDO_FAULT;
            REG_LDO_FAULT_HI[7:0]: reg_sel = (NUM_CORES > FAULT_WORD) ? LDO_FAULT_HI : LDO_NONE;
            default:               reg_sel = LDO_NONE;
          endcase
        end
      end
      default: reg_sel = LDO_NONE;
    endcase
  end

  // Accept every value of a writable field
  assign o_mapped = (reg_sel != LDO_NONE);
  assign o_write_legal = reg_sel inside {LDO_CTRL, LDO_HEADROOM, LDO_SWITCH, LDO_VID_MIN,
                                         LDO_FAULT, LDO_FAULT_HI, LDO_CORE};

  // Register the decode from the stable address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_sel_r <= LDO_NONE;
      index_r   <= '0;
    end else begin
      reg_sel_r <= i_sel ? reg_sel : LDO_NONE;
      index_r   <= reg_index;
    end
  end

  // Gather the sticky fault bits
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      fault_bits[core] = i_ldo_status[core].fault;
    end
  end

  // Index the core arrays directly, so that a core read is a mux tree rather than a chain of
  // compares, which at 64 cores missed the clock
  assign core_cfg_read    = core_cfg_r[index_r[CORE_W-1:0]];
  assign core_status_read = i_ldo_status[index_r[CORE_W-1:0]];

  // Select the read value
  always_comb begin
    rd_value = '0;
    unique case (reg_sel_r)
      LDO_CTRL: begin
        rd_value[0]                           = ldo_cfg_r.enable;
        rd_value[DROOP_LEVEL_LSB+:THROTTLE_W] = ldo_cfg_r.droop_level;
      end
      LDO_HEADROOM: rd_value[VID_W-1:0] = ldo_cfg_r.headroom;
      LDO_SWITCH:   rd_value[LDO_SWITCH_W-1:0] = ldo_cfg_r.switch_time;
      LDO_VID_MIN:  rd_value[VID_W-1:0] = ldo_cfg_r.vid_min;
      LDO_FAULT, LDO_FAULT_HI: begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if ((core >= FAULT_WORD) == (reg_sel_r == LDO_FAULT_HI)) begin
            rd_value[core%FAULT_WORD] = fault_bits[core];
          end
        end
      end
      LDO_HELD_VID: begin
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          if (32'(index_r) == domain) begin
            rd_value[VID_W-1:0] = i_held_vid[domain];
          end
        end
      end
      LDO_CORE: begin
        rd_value[0]                    = core_cfg_read.enable;
        rd_value[TRIM_LSB+:LDO_TRIM_W] = core_cfg_read.trim;
      end
      LDO_CORE_STATE: begin
        rd_value[VID_W-1:0]       = core_status_read.setpoint;
        rd_value[REGULATE_BIT]    = core_status_read.regulate;
        rd_value[FAULT_BIT]       = core_status_read.fault;
        rd_value[SWITCHED_BIT]    = core_status_read.switched;
        rd_value[HELD_LSB+:VID_W] = core_status_read.held;
      end
      default:      ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_read) begin
      rdata_r <= rd_value;
    end
  end

  assign o_rdata = rdata_r;

  // Write the settings at the edge of the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ldo_cfg_r  <= '0;
      core_cfg_r <= '0;
    end else begin
      if (i_write) begin
        unique case (reg_sel_r)
          LDO_CTRL: begin
            ldo_cfg_r.enable      <= i_wdata[0];
            ldo_cfg_r.droop_level <= i_wdata[DROOP_LEVEL_LSB+:THROTTLE_W];
          end
          LDO_HEADROOM: ldo_cfg_r.headroom <= i_wdata[VID_W-1:0];
          LDO_SWITCH:   ldo_cfg_r.switch_time <= i_wdata[LDO_SWITCH_W-1:0];
          LDO_VID_MIN:  ldo_cfg_r.vid_min <= i_wdata[VID_W-1:0];
          default:      ;
        endcase
      end

      for (int core = 0; core < NUM_CORES; core++) begin
        if (i_write && reg_sel_r == LDO_CORE && 32'(index_r) == core) begin
          core_cfg_r[core].enable <= i_wdata[0];
          core_cfg_r[core].trim   <= i_wdata[TRIM_LSB+:LDO_TRIM_W];
        end
      end
    end
  end

  assign o_ldo_cfg      = ldo_cfg_r;
  assign o_ldo_core_cfg = core_cfg_r;

  // Pulse the fault clears in the completing access cycle
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      o_fault_clear[core] = i_write && i_wdata[core%FAULT_WORD] &&
          reg_sel_r == ((core < FAULT_WORD) ? LDO_FAULT : LDO_FAULT_HI);
    end
  end

`ifndef SYNTHESIS
  // Writes land only on mapped, writable registers
  property p_write_mapped;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> (reg_sel_r inside {LDO_CTRL, LDO_HEADROOM, LDO_SWITCH, LDO_VID_MIN, LDO_FAULT,
                                     LDO_FAULT_HI, LDO_CORE});
  endproperty
  a_write_mapped :
  assert property (p_write_mapped);

  // The answers follow the offset alone, since every value is legal and no state refuses a write
  property p_answer_offset;
    @(posedge i_clk) disable iff (!i_rst_n) $stable(
        i_offset
    ) |-> ($stable(
        o_mapped
    ) && $stable(
        o_write_legal
    ));
  endproperty
  a_answer_offset :
  assert property (p_answer_offset);

  // Fault clears come only from a write to a fault register
  property p_fault_clear_write;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_fault_clear != '0) |-> (i_write && reg_sel_r inside {LDO_FAULT, LDO_FAULT_HI});
  endproperty
  a_fault_clear_write :
  assert property (p_fault_clear_write);

  // Clear pulses last one cycle
  property p_fault_clear_single;
    @(posedge i_clk) disable iff (!i_rst_n) (o_fault_clear != '0) |=> (o_fault_clear == '0);
  endproperty
  a_fault_clear_single :
  assert property (p_fault_clear_single);

  // Core and domain selects stay inside the build
  property p_core_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      (reg_sel_r inside {LDO_CORE, LDO_CORE_STATE}) |-> (32'(index_r) < NUM_CORES);
  endproperty
  a_core_index :
  assert property (p_core_index);

  property p_fault_hi_build;
    @(posedge i_clk) disable iff (!i_rst_n) (reg_sel_r != LDO_FAULT_HI) || (NUM_CORES > FAULT_WORD);
  endproperty
  a_fault_hi_build :
  assert property (p_fault_hi_build);
`endif

endmodule
