// Register address decode

module wk_regs_decode
  import wk_pkg::*;
  import wk_regs_pkg::*;
#(
    parameter int NUM_CORES = 32,
    parameter int NUM_SITES = 8
) (
    input  logic     [APB_ADDR_W-1:2] i_word_addr,
    output reg_sel_e                  o_sel,
    output logic     [   INDEX_W-1:0] o_index,
    output logic                      o_writable
);

  logic     [        3:0] addr_region;
  logic     [       11:0] addr_offset;
  reg_sel_e               sel;
  logic     [INDEX_W-1:0] sel_index;
  logic                   sel_writable;

  assign addr_region = i_word_addr[15:12];
  assign addr_offset = {i_word_addr[11:2], 2'b00};

  always_comb begin
    sel          = SEL_NONE;
    sel_index    = '0;
    sel_writable = 1'b0;

    unique case (addr_region)
      REGION_GLOBAL: begin
        unique case (addr_offset)
          REG_ID:           sel = SEL_ID;
          REG_BUILD:        sel = SEL_BUILD;
          REG_IRQ_STATUS:   sel = SEL_IRQ_STATUS;
          REG_IRQ_ENABLE:   sel = SEL_IRQ_ENABLE;
          REG_COMMIT:       sel = SEL_COMMIT;
          REG_TIMESTAMP_LO: sel = SEL_TIMESTAMP_LO;
          REG_TIMESTAMP_HI: sel = SEL_TIMESTAMP_HI;
          REG_THERMAL:      sel = SEL_THERMAL;
          default:          sel = SEL_NONE;
        endcase
      end

      REGION_SENSE: begin
        if (!addr_offset[11]) begin
          sel_index = addr_offset[10:5];
          if (32'(sel_index) < NUM_SITES) begin
            unique case (addr_offset[4:0])
              REG_SITE_CTRL[4:0]:   sel = SEL_SITE_CTRL;
              REG_SITE_CAL[4:0]:    sel = SEL_SITE_CAL;
              REG_SITE_THRESH[4:0]: sel = SEL_SITE_THRESH;
              REG_SITE_HYST[4:0]:   sel = SEL_SITE_HYST;
              REG_SITE_STATUS[4:0]: sel = SEL_SITE_STATUS;
              default:              sel = SEL_NONE;
            endcase
          end
        end else begin
          unique case (addr_offset)
            REG_FAULT_MISS_LIMIT:   sel = SEL_FAULT_MISS_LIMIT;
            REG_FAULT_STUCK_LIMIT:  sel = SEL_FAULT_STUCK_LIMIT;
            REG_FAULT_GOOD_LIMIT:   sel = SEL_FAULT_GOOD_LIMIT;
            REG_FAULT_MISS_STATUS:  sel = SEL_FAULT_MISS_STATUS;
            REG_FAULT_STUCK_STATUS: sel = SEL_FAULT_STUCK_STATUS;
            REG_FAULT_LIVE:         sel = SEL_FAULT_LIVE;
            default:                sel = SEL_NONE;
          endcase
        end
      end

      REGION_DROOP: begin
        if (addr_offset[11:8] == REG_SITE_MASK[11:8]) begin
          sel_index = addr_offset[7:2];
          if (32'(sel_index) < NUM_SITES) begin
            sel = SEL_SITE_MASK;
          end
        end else begin
          unique case (addr_offset)
            REG_DROOP_ESC_TIME:   sel = SEL_DROOP_ESC_TIME;
            REG_DROOP_HOLD_TIME:  sel = SEL_DROOP_HOLD_TIME;
            REG_DROOP_LEVEL:      sel = SEL_DROOP_LEVEL;
            REG_DROOP_ESC_STATUS: sel = SEL_DROOP_ESC_STATUS;
            default:              sel = SEL_NONE;
          endcase
        end
      end

      REGION_ALLOC: begin
        unique case (addr_offset[11:8])
          REG_CORE_MIN[11:8], REG_CORE_WEIGHT[11:8], REG_CORE_GRANT[11:8]: begin
            sel_index = addr_offset[7:2];
            if (32'(sel_index) < NUM_CORES) begin
              unique case (addr_offset[11:8])
                REG_CORE_MIN[11:8]:    sel = SEL_CORE_MIN;
                REG_CORE_WEIGHT[11:8]: sel = SEL_CORE_WEIGHT;
                default:               sel = SEL_CORE_GRANT;
              endcase
            end
          end
          REG_DOMAIN_TARGET[11:8]: begin
            sel_index = INDEX_W'(addr_offset[4:2]);
            if (addr_offset[7:5] == REG_DOMAIN_TARGET[7:5]) begin
              sel = SEL_DOMAIN_TARGET;
            end
          end
          default: begin
            unique case (addr_offset)
              REG_BUDGET_CEIL:   sel = SEL_BUDGET_CEIL;
              REG_BOOST_QUANTUM: sel = SEL_BOOST_QUANTUM;
              REG_ALLOC_STATUS:  sel = SEL_ALLOC_STATUS;
              REG_GRANT_SUM:     sel = SEL_GRANT_SUM;
              REG_BUDGET:        sel = SEL_BUDGET;
              default:           sel = SEL_NONE;
            endcase
          end
        endcase
      end

      REGION_DVFS: begin
        if (addr_offset[11:5] == REG_DOMAIN_STATE[11:5]) begin
          sel_index = INDEX_W'(addr_offset[4:2]);
          sel       = SEL_DOMAIN_STATE;
        end else if (addr_offset[11:6] == REG_VF_ENTRY[11:6]) begin
          sel_index = INDEX_W'(addr_offset[5:3]);
          sel       = addr_offset[2] ? SEL_VF_POWER : SEL_VF_LEVEL;
        end else begin
          unique case (addr_offset)
            REG_DVFS_CTRL:             sel = SEL_DVFS_CTRL;
            REG_DVFS_STATUS:           sel = SEL_DVFS_STATUS;
            REG_DVFS_FAULT:            sel = SEL_DVFS_FAULT;
            REG_DVFS_STRAY:            sel = SEL_DVFS_STRAY;
            REG_DVFS_ACCEPT_TIMEOUT:   sel = SEL_DVFS_ACCEPT_TIMEOUT;
            REG_DVFS_RESPONSE_TIMEOUT: sel = SEL_DVFS_RESPONSE_TIMEOUT;
            REG_DVFS_BOOT_VID:         sel = SEL_DVFS_BOOT_VID;
            REG_VF_COMMIT:             sel = SEL_VF_COMMIT;
            default:                   sel = SEL_NONE;
          endcase
        end
      end

      default: sel = SEL_NONE;
    endcase

    unique case (sel)
      SEL_ID, SEL_BUILD, SEL_TIMESTAMP_LO, SEL_TIMESTAMP_HI, SEL_THERMAL, SEL_SITE_STATUS,
          SEL_FAULT_LIVE, SEL_DROOP_LEVEL, SEL_ALLOC_STATUS, SEL_GRANT_SUM, SEL_BUDGET,
          SEL_CORE_GRANT, SEL_DOMAIN_TARGET, SEL_DVFS_STATUS, SEL_DOMAIN_STATE, SEL_NONE:
      sel_writable = 1'b0;
      default: sel_writable = 1'b1;
    endcase
  end

  assign o_sel      = sel;
  assign o_index    = sel_index;
  assign o_writable = sel_writable;

`ifndef SYNTHESIS
  // Array selects stay inside the build
  always_comb begin
    if (sel inside {SEL_SITE_CTRL, SEL_SITE_CAL, SEL_SITE_THRESH, SEL_SITE_HYST, SEL_SITE_STATUS,
                    SEL_SITE_MASK}) begin
      a_site_index : assert final (32'(sel_index) < NUM_SITES);
    end
    if (sel inside {SEL_CORE_MIN, SEL_CORE_WEIGHT, SEL_CORE_GRANT}) begin
      a_core_index : assert final (32'(sel_index) < NUM_CORES);
    end
  end
`endif

endmodule
