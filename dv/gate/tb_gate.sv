// Gate-level testbench of the top level

`timescale 1ns / 1ps

module tb_gate;

  // Build of the netlist under test
  localparam int NUM_CORES = 4;
  localparam int NUM_SITES = 1;
  localparam int NUM_BINS = 2;
  localparam int NUM_DOMAINS = 8;

  // Port widths
  localparam int SENSE_CODE_W = 10;
  localparam int EVENTS_W = 8;
  localparam int LEVEL_W = 3;
  localparam int THROTTLE_W = 2;
  localparam int POWER_W = 16;
  localparam int TEMP_W = 10;
  localparam int VID_W = 8;
  localparam int RATIO_W = 6;
  localparam int ADDR_W = 16;
  localparam int DATA_W = 32;
  localparam int STRB_W = 4;
  localparam int SOCKET_W = 4;
  localparam int LINK_W = 16;
  localparam int CONTROL_W = NUM_CORES * (THROTTLE_W + 2) + 3 * NUM_DOMAINS + 5;
  localparam int DATA_OUT_W = NUM_CORES * (POWER_W + VID_W) + NUM_DOMAINS * (VID_W + RATIO_W) + DATA_W +
      LINK_W;

  // Run lengths, in cycles
  localparam int RESET_CYCLES = 4;
  localparam int SETTLE_CYCLES = 16;
  localparam int DROOP_BOUND = 5;
  localparam int APB_TIMEOUT = 8;
  localparam int WATCHDOG_CYCLES = 5000;

  // Registers
  localparam logic [ADDR_W-1:0] ID = 16'h0000;
  localparam logic [ADDR_W-1:0] BUILD = 16'h0004;
  localparam logic [ADDR_W-1:0] IRQ_STATUS = 16'h0008;
  localparam logic [ADDR_W-1:0] IRQ_ENABLE = 16'h000C;
  localparam logic [ADDR_W-1:0] SITE_CTRL = 16'h1000;
  localparam logic [ADDR_W-1:0] SITE_CAL = 16'h1004;
  localparam logic [ADDR_W-1:0] SITE_THRESH = 16'h1008;
  localparam logic [ADDR_W-1:0] SITE_HYST = 16'h100C;
  localparam logic [ADDR_W-1:0] SITE_MASK = 16'h2000;
  localparam logic [ADDR_W-1:0] DROOP_LEVEL = 16'h2108;
  localparam logic [ADDR_W-1:0] SPEC_CTRL = 16'h3000;
  localparam logic [ADDR_W-1:0] RES_SET = 16'h4004;
  localparam logic [ADDR_W-1:0] DAMP_PULSE = 16'h5004;
  localparam logic [ADDR_W-1:0] DVFS_CTRL = 16'h9000;
  localparam logic [ADDR_W-1:0] DVFS_BOOT_VID = 16'h9018;
  localparam logic [ADDR_W-1:0] LDO_CTRL = 16'hB000;
  localparam logic [ADDR_W-1:0] LDO_FAULT = 16'hB010;
  localparam logic [ADDR_W-1:0] LDO_HELD_VID = 16'hB020;
  localparam logic [ADDR_W-1:0] LDO_CORE_STATE = 16'hB200;
  localparam logic [ADDR_W-1:0] PHASE_CTRL = 16'hC000;
  localparam logic [ADDR_W-1:0] STRETCH_WIDTH = 16'hC00C;
  localparam logic [ADDR_W-1:0] PHASE_LOOP = 16'hC010;
  localparam logic [ADDR_W-1:0] PHASE_STATE = 16'hC100;
  localparam logic [ADDR_W-1:0] PHASE_HOLE = 16'hC10C;
  localparam logic [ADDR_W-1:0] SHARE_CTRL = 16'hD000;
  localparam logic [ADDR_W-1:0] SHARE_PLATFORM = 16'hD004;
  localparam logic [ADDR_W-1:0] SHARE_STRAPS = 16'hD020;
  localparam logic [ADDR_W-1:0] UNMAPPED = 16'hE000;

  // Droop settings: reference 16 * BOOT_VID, trip points below it
  localparam int BOOT_VID = 50;
  localparam int REFERENCE = 16 * BOOT_VID;
  localparam int THRESH1 = 32;
  localparam int THRESH2 = 64;
  localparam int HYST = 8;
  localparam logic [NUM_DOMAINS-1:0] DOMAIN_MASK = 8'b0000_0101;
  localparam int CODE_NOMINAL = REFERENCE;
  localparam int CODE_LEVEL1 = REFERENCE - THRESH1 - 8;
  localparam int CODE_LEVEL2 = REFERENCE - THRESH2 - 8;

  // LDO fault pins while reset is held, inverted for the last two reset edges and low from the
  // release. A synchronizer left out of reset would carry a fault out of it.
  localparam logic [NUM_CORES-1:0] LDO_FAULT_IN_RESET = 4'b0101;

  logic i_clk;
  logic i_rst_n;
  logic [NUM_SITES*SENSE_CODE_W-1:0] i_sense_code;
  logic [NUM_SITES-1:0] i_sense_valid;
  logic [NUM_CORES*EVENTS_W-1:0] i_core_events;
  logic [NUM_CORES*LEVEL_W-1:0] i_core_req_level;
  logic [NUM_CORES-1:0] i_core_boost_req;
  logic [NUM_CORES-1:0] o_core_boost_ack;
  logic [NUM_CORES*THROTTLE_W-1:0] o_core_throttle;
  logic [NUM_CORES*POWER_W-1:0] o_core_grant;
  logic [NUM_DOMAINS*TEMP_W-1:0] i_domain_temp;
  logic i_therm_trip;
  logic [NUM_DOMAINS-1:0] o_clk_stretch;
  logic [NUM_CORES-1:0] o_ldo_regulate;
  logic [NUM_CORES*VID_W-1:0] o_ldo_vid;
  logic [NUM_CORES-1:0] i_ldo_fault;
  logic [NUM_DOMAINS-1:0] o_vr_cmd_valid;
  logic [NUM_DOMAINS*VID_W-1:0] o_vr_cmd_vid;
  logic [NUM_DOMAINS-1:0] i_vr_cmd_ready;
  logic [NUM_DOMAINS-1:0] i_vr_rsp_valid;
  logic [NUM_DOMAINS*VID_W-1:0] i_vr_rsp_vid;
  logic [NUM_DOMAINS-1:0] i_vr_rsp_error;
  logic [NUM_DOMAINS-1:0] o_cg_cmd_valid;
  logic [NUM_DOMAINS*RATIO_W-1:0] o_cg_cmd_ratio;
  logic [NUM_DOMAINS-1:0] i_cg_cmd_ready;
  logic [NUM_DOMAINS-1:0] i_cg_rsp_valid;
  logic [NUM_DOMAINS*RATIO_W-1:0] i_cg_rsp_ratio;
  logic [NUM_DOMAINS-1:0] i_cg_rsp_error;
  logic i_psel;
  logic i_penable;
  logic i_pwrite;
  logic [ADDR_W-1:0] i_paddr;
  logic [DATA_W-1:0] i_pwdata;
  logic [STRB_W-1:0] i_pstrb;
  logic [2:0] i_pprot;
  logic [DATA_W-1:0] o_prdata;
  logic o_pready;
  logic o_pslverr;
  logic o_irq;
  logic [SOCKET_W-1:0] i_socket_id;
  logic [SOCKET_W-1:0] i_socket_count;
  logic i_share_strap;
  logic o_link_tx_valid;
  logic o_link_tx_sof;
  logic [LINK_W-1:0] o_link_tx_data;
  logic i_link_tx_ready;
  logic i_link_rx_valid;
  logic i_link_rx_sof;
  logic [LINK_W-1:0] i_link_rx_data;

  wk_pcu u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sense_code    (i_sense_code),
      .i_sense_valid   (i_sense_valid),
      .i_core_events   (i_core_events),
      .i_core_req_level(i_core_req_level),
      .i_core_boost_req(i_core_boost_req),
      .o_core_boost_ack(o_core_boost_ack),
      .o_core_throttle (o_core_throttle),
      .o_core_grant    (o_core_grant),
      .i_domain_temp   (i_domain_temp),
      .i_therm_trip    (i_therm_trip),
      .o_clk_stretch   (o_clk_stretch),
      .o_ldo_regulate  (o_ldo_regulate),
      .o_ldo_vid       (o_ldo_vid),
      .i_ldo_fault     (i_ldo_fault),
      .o_vr_cmd_valid  (o_vr_cmd_valid),
      .o_vr_cmd_vid    (o_vr_cmd_vid),
      .i_vr_cmd_ready  (i_vr_cmd_ready),
      .i_vr_rsp_valid  (i_vr_rsp_valid),
      .i_vr_rsp_vid    (i_vr_rsp_vid),
      .i_vr_rsp_error  (i_vr_rsp_error),
      .o_cg_cmd_valid  (o_cg_cmd_valid),
      .o_cg_cmd_ratio  (o_cg_cmd_ratio),
      .i_cg_cmd_ready  (i_cg_cmd_ready),
      .i_cg_rsp_valid  (i_cg_rsp_valid),
      .i_cg_rsp_ratio  (i_cg_rsp_ratio),
      .i_cg_rsp_error  (i_cg_rsp_error),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .i_socket_id     (i_socket_id),
      .i_socket_count  (i_socket_count),
      .i_share_strap   (i_share_strap),
      .o_link_tx_valid (o_link_tx_valid),
      .o_link_tx_sof   (o_link_tx_sof),
      .o_link_tx_data  (o_link_tx_data),
      .i_link_tx_ready (i_link_tx_ready),
      .i_link_rx_valid (i_link_rx_valid),
      .i_link_rx_sof   (i_link_rx_sof),
      .i_link_rx_data  (i_link_rx_data)
  );

  int cycle;
  int errors;
  bit check_known;
  bit check_data_known;
  bit check_ldo_vid_zero;
  bit check_stretch_low;

  // Clock, 400 MHz
  initial begin
    i_clk = 1'b0;
    forever #1.25 i_clk = ~i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  // Stop a hung run
  always @(posedge i_clk) begin
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "gate: FAIL watchdog at cycle %0d", cycle);
    end
  end

  // Group the outputs
  function automatic logic [CONTROL_W-1:0] control_outputs();
    return {
      o_core_throttle,
      o_clk_stretch,
      o_core_boost_ack,
      o_ldo_regulate,
      o_vr_cmd_valid,
      o_cg_cmd_valid,
      o_pready,
      o_pslverr,
      o_irq,
      o_link_tx_valid,
      o_link_tx_sof
    };
  endfunction

  function automatic logic [DATA_OUT_W-1:0] data_outputs();
    return {o_core_grant, o_ldo_vid, o_vr_cmd_vid, o_cg_cmd_ratio, o_prdata, o_link_tx_data};
  endfunction

  // Check every output between the edges
  always @(negedge i_clk) begin
    if (check_known && $isunknown(control_outputs())) begin
      errors++;
      $error(
          "gate: cycle %0d control output unknown: throttle %b stretch %b boost %b regulate %b vr %b cg %b pready %b pslverr %b irq %b link %b%b",
          cycle, o_core_throttle, o_clk_stretch, o_core_boost_ack, o_ldo_regulate, o_vr_cmd_valid,
          o_cg_cmd_valid, o_pready, o_pslverr, o_irq, o_link_tx_valid, o_link_tx_sof);
    end
    if (check_data_known && $isunknown(data_outputs())) begin
      errors++;
      $error(
          "gate: cycle %0d data output unknown: grant %h ldo vid %h vid %h ratio %h prdata %h link %h",
          cycle, o_core_grant, o_ldo_vid, o_vr_cmd_vid, o_cg_cmd_ratio, o_prdata, o_link_tx_data);
    end

    // LDO control stays disabled, so every core stays in bypass
    if (check_known && o_ldo_regulate !== '0) begin
      errors++;
      $error("gate: cycle %0d ldo regulate %b, expected bypass", cycle, o_ldo_regulate);
    end

    // Phase tracking stays off, so nothing stretches without a level-2 droop
    if (check_stretch_low && o_clk_stretch !== '0) begin
      errors++;
      $error("gate: cycle %0d clock stretch %b, expected low", cycle, o_clk_stretch);
    end

    // Setpoint follows a nominal VID of 0 until the boot VID is written
    if (check_ldo_vid_zero && o_ldo_vid !== '0) begin
      errors++;
      $error("gate: cycle %0d ldo vid %h, expected 0", cycle, o_ldo_vid);
    end
  end

  // Wait for edges, leaving inputs to change between them
  task automatic wait_edges(input int count);
    repeat (count) @(posedge i_clk);
    @(negedge i_clk);
  endtask

  // Compare one value
  task automatic expect_value(input string what, input logic [DATA_W-1:0] seen,
                              input logic [DATA_W-1:0] expected);
    if (seen !== expected) begin
      errors++;
      $error("gate: %s: expected 0x%08h, seen 0x%08h", what, expected, seen);
    end else begin
      $display("gate: %s = 0x%08h", what, seen);
    end
  endtask

  // Run one APB transfer and count its wait states
  task automatic apb_transfer(input logic write, input logic [ADDR_W-1:0] address,
                              input logic [DATA_W-1:0] wdata, output logic [DATA_W-1:0] rdata,
                              output logic error, output int waits);
    i_psel = 1'b1;
    i_penable = 1'b0;
    i_pwrite = write;
    i_paddr = address;
    i_pwdata = wdata;
    i_pstrb = '1;
    wait_edges(1);
    i_penable = 1'b1;
    waits = 0;
    while (o_pready !== 1'b1) begin
      if (o_pready !== 1'b0) begin
        errors++;
        $error("gate: pready unknown at 0x%04h", address);
      end
      if (waits == APB_TIMEOUT) begin
        $fatal(1, "gate: FAIL no pready at 0x%04h after %0d wait states", address, waits);
      end
      waits++;
      wait_edges(1);
    end
    rdata = o_prdata;
    error = o_pslverr;
    wait_edges(1);
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] data);
    logic [DATA_W-1:0] rdata;
    logic error;
    int waits;
    apb_transfer(1'b1, address, data, rdata, error, waits);
    if (error !== 1'b0 || waits != 0) begin
      errors++;
      $error("gate: write 0x%04h: pslverr %b after %0d wait states, expected 0 after 0", address,
             error, waits);
    end
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] address, output logic [DATA_W-1:0] data,
                          output logic error);
    int waits;
    apb_transfer(1'b0, address, '0, data, error, waits);
    if (waits != 1) begin
      errors++;
      $error("gate: read 0x%04h took %0d wait states, expected 1", address, waits);
    end
  endtask

  task automatic check_read(input string name, input logic [ADDR_W-1:0] address,
                            input logic [DATA_W-1:0] expected);
    logic [DATA_W-1:0] data;
    logic error;
    apb_read(address, data, error);
    if (error !== 1'b0) begin
      errors++;
      $error("gate: read %s: pslverr %b", name, error);
    end
    expect_value(name, data, expected);
  endtask

  // Expected throttle of every core for a level in the masked domains
  function automatic logic [NUM_CORES*THROTTLE_W-1:0] throttle_for(input int level);
    logic [NUM_CORES*THROTTLE_W-1:0] value;
    value = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (DOMAIN_MASK[core*NUM_DOMAINS/NUM_CORES]) begin
        value[core*THROTTLE_W+:THROTTLE_W] = THROTTLE_W'(level);
      end
    end
    return value;
  endfunction

  // Present a code and check the throttle it gives after the bound
  task automatic droop_step(input string name, input int code, input int level);
    logic [NUM_CORES*THROTTLE_W-1:0] expected_throttle;
    logic [NUM_DOMAINS-1:0] expected_stretch;
    int edges;
    expected_throttle = throttle_for(level);
    expected_stretch  = (level >= 2) ? DOMAIN_MASK : '0;
    $display("gate: %s, code %0d at cycle %0d", name, code, cycle);
    i_sense_code = SENSE_CODE_W'(code);
    edges = 0;
    while (edges < DROOP_BOUND && !(o_core_throttle === expected_throttle
                                    && o_clk_stretch === expected_stretch)) begin
      wait_edges(1);
      edges++;
    end
    if (o_core_throttle !== expected_throttle || o_clk_stretch !== expected_stretch) begin
      errors++;
      $error("gate: %s: after %0d edges throttle %b stretch %b, expected %b and %b", name, edges,
             o_core_throttle, o_clk_stretch, expected_throttle, expected_stretch);
    end else begin
      $display("gate: %s: throttle %b stretch %b after %0d edges", name, o_core_throttle,
               o_clk_stretch, edges);
    end
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic error;

    // Hold the inputs idle, with reset low from time 0
    cycle = 0;
    errors = 0;
    check_known = 1'b0;
    check_data_known = 1'b0;
    check_ldo_vid_zero = 1'b0;
    check_stretch_low = 1'b0;
    i_rst_n = 1'b0;
    i_sense_code = '0;
    i_sense_valid = '0;
    i_core_events = '0;
    i_core_req_level = '0;
    i_core_boost_req = '0;
    i_domain_temp = '0;
    i_therm_trip = 1'b0;
    i_ldo_fault = LDO_FAULT_IN_RESET;
    i_vr_cmd_ready = '0;
    i_vr_rsp_valid = '0;
    i_vr_rsp_vid = '0;
    i_vr_rsp_error = '0;
    i_cg_cmd_ready = '0;
    i_cg_rsp_valid = '0;
    i_cg_rsp_ratio = '0;
    i_cg_rsp_error = '0;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;

    // Straps at 0, which are in error and keep sharing disabled, and the link idle
    i_socket_id = '0;
    i_socket_count = '0;
    i_share_strap = 1'b0;
    i_link_tx_ready = 1'b0;
    i_link_rx_valid = 1'b0;
    i_link_rx_sof = 1'b0;
    i_link_rx_data = '0;

    // Reset from unknown state
    $display("gate: reset for %0d cycles from unknown state", RESET_CYCLES);
    #0.5;
    $display("gate: before the first edge: throttle %b stretch %b regulate %b pready %b irq %b",
             o_core_throttle, o_clk_stretch, o_ldo_regulate, o_pready, o_irq);
    if (!$isunknown(control_outputs())) begin
      $warning("gate: control outputs already known before the first edge");
    end
    wait_edges(1);
    check_known = 1'b1;
    check_ldo_vid_zero = 1'b1;
    check_stretch_low = 1'b1;
    if (control_outputs() !== '0) begin
      errors++;
      $error(
          "gate: control outputs not low after the first reset edge: throttle %b stretch %b boost %b regulate %b vr %b cg %b pready %b pslverr %b irq %b link %b%b",
          o_core_throttle, o_clk_stretch, o_core_boost_ack, o_ldo_regulate, o_vr_cmd_valid,
          o_cg_cmd_valid, o_pready, o_pslverr, o_irq, o_link_tx_valid, o_link_tx_sof);
    end
    wait_edges(RESET_CYCLES - 3);
    i_ldo_fault = ~LDO_FAULT_IN_RESET;
    wait_edges(2);
    i_ldo_fault = '0;
    i_rst_n = 1'b1;
    check_data_known = 1'b1;
    $display("gate: reset released at cycle %0d, every output checked known from here on", cycle);
    $display(
        "gate: clock stretch checked low from the first reset edge until the second threshold");

    // Read reset values
    check_read("ID", ID, 32'h574B_5043);
    check_read("BUILD", BUILD, {4'd1, 4'd3, 8'(NUM_BINS), 8'(NUM_SITES), 8'(NUM_CORES)});
    check_read("IRQ_STATUS", IRQ_STATUS, 32'h0000_0000);
    check_read("IRQ_ENABLE", IRQ_ENABLE, 32'h0000_0000);
    check_read("SITE_CAL", SITE_CAL, 32'h1000_0000);
    check_read("SPEC_CTRL", SPEC_CTRL, 32'h0000_040A);
    check_read("RES_SET", RES_SET, 32'h0004_7FFF);
    check_read("DAMP_PULSE", DAMP_PULSE, 32'h003F_0F10);
    check_read("DVFS_CTRL", DVFS_CTRL, 32'h0000_0000);
    check_read("DROOP_LEVEL", DROOP_LEVEL, 32'h0000_0000);
    check_read("LDO_CTRL", LDO_CTRL, 32'h0000_0000);
    check_read("LDO_FAULT", LDO_FAULT, 32'h0000_0000);
    check_read("LDO_HELD_VID", LDO_HELD_VID, 32'h0000_00FF);
    check_read("LDO_CORE_STATE", LDO_CORE_STATE, 32'h00FF_0400);
    check_read("PHASE_CTRL", PHASE_CTRL, 32'h0000_0000);
    check_read("STRETCH_WIDTH", STRETCH_WIDTH, 32'h0000_0040);
    check_read("PHASE_LOOP", PHASE_LOOP, 32'h0B06_0308);
    check_read("PHASE_STATE", PHASE_STATE, 32'h0000_0000);
    check_read("SHARE_CTRL", SHARE_CTRL, 32'h0000_0000);
    check_read("SHARE_PLATFORM", SHARE_PLATFORM, 32'h0000_0000);
    check_read("SHARE_STRAPS", SHARE_STRAPS, 32'h0008_0200);

    // Read an unmapped region and the hole after the phase registers of site 0
    apb_read(UNMAPPED, data, error);
    if (error !== 1'b1 || data !== '0) begin
      errors++;
      $error("gate: unmapped read: pslverr %b data 0x%08h, expected 1 and 0", error, data);
    end else begin
      $display("gate: unmapped read gives pslverr");
    end
    apb_read(PHASE_HOLE, data, error);
    if (error !== 1'b1 || data !== '0) begin
      errors++;
      $error("gate: phase hole read: pslverr %b data 0x%08h, expected 1 and 0", error, data);
    end else begin
      $display("gate: phase hole read gives pslverr");
    end

    // Set up site 0 on domains 0 and 2
    $display("gate: droop set-up, reference %0d, trip points %0d and %0d", REFERENCE,
             REFERENCE - THRESH1, REFERENCE - THRESH2);
    i_sense_code = SENSE_CODE_W'(CODE_NOMINAL);
    i_sense_valid = '1;
    check_ldo_vid_zero = 1'b0;
    apb_write(DVFS_BOOT_VID, BOOT_VID);
    apb_write(SITE_THRESH, {4'd0, 12'(THRESH2), 4'd0, 12'(THRESH1)});
    apb_write(SITE_HYST, {4'd0, 12'(HYST), 4'd0, 12'(HYST)});
    apb_write(SITE_MASK, 32'(DOMAIN_MASK));
    apb_write(SITE_CTRL, 32'h0000_0001);
    wait_edges(SETTLE_CYCLES);
    expect_value("throttle before the droop", 32'(o_core_throttle), 32'h0);
    expect_value("stretch before the droop", 32'(o_clk_stretch), 32'h0);
    expect_value("ldo vid at the boot VID", 32'(o_ldo_vid), {NUM_CORES{8'(BOOT_VID)}});

    // Cross the first and then the second threshold
    droop_step("first threshold", CODE_LEVEL1, 1);
    wait_edges(SETTLE_CYCLES);
    check_read("DROOP_LEVEL at level 1", DROOP_LEVEL, 32'h0000_0011);
    check_stretch_low = 1'b0;
    droop_step("second threshold", CODE_LEVEL2, 2);
    wait_edges(SETTLE_CYCLES);

    // Recover and check the release
    i_sense_code = SENSE_CODE_W'(CODE_NOMINAL);
    wait_edges(SETTLE_CYCLES);
    expect_value("throttle after recovery", 32'(o_core_throttle), 32'h0);
    expect_value("stretch after recovery", 32'(o_clk_stretch), 32'h0);
    check_stretch_low = 1'b1;
    wait_edges(SETTLE_CYCLES);
    expect_value("ldo vid after recovery", 32'(o_ldo_vid), {NUM_CORES{8'(BOOT_VID)}});

    if (errors == 0) begin
      $display("gate: PASS after %0d cycles", cycle);
    end else begin
      $error("gate: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
