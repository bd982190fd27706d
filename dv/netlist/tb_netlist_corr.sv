module tb_netlist_corr;

  localparam int ORBIT_LENGTH = 3564;

  // expected values from the interface specification
  localparam logic [31:0] IDCODE = {4'h1, 16'hC022, 11'h000, 1'b1};
  localparam logic [31:0] ID_WORD = {8'h43, 8'h52, 8'h00, 8'h01};
  localparam int STATUS_UPSET = 1;
  localparam logic [31:0] STATUS_RESET_MASK = 32'hF;
  localparam logic [31:0] STATUS_ERROR_MASK = 32'hD;
  localparam logic [31:0] COMMAND_CLEAR_UPSET = 32'h1;
  localparam logic [15:0] ADDR_CNT_UPSET = 16'h030A;
  localparam logic [15:0] ADDR_CNT_ALCT_IN = 16'h0300;
  localparam logic [15:0] ADDR_CNT_CLCT_IN = 16'h0301;
  localparam logic [15:0] ADDR_CNT_LCT_MATCHED = 16'h0302;
  localparam logic [15:0] ADDR_CNT_TRANSITIONS = 16'h0340;
  localparam int TRANSITIONS_STRIDE = 8;

  // register defaults: sample phase 0, no BX delay, half-width 1
  localparam int HALF_WIDTH = 1;
  localparam int LATENCY = 2 * HALF_WIDTH + 3;

  // the sender changes its word at this phase, far from sample phase 0
  localparam int CHANGE_PHASE = 4;

  // one track, both segments in slot 0
  localparam int ALCT_KEY = 57;
  localparam logic ALCT_ACCEL = 1'b0;
  localparam int ALCT_QUALITY = 2;
  localparam int ALCT_LATENCY = 3;
  localparam int CLCT_KEY = 150;
  localparam int CLCT_PATTERN = 3;
  localparam int CLCT_LAYERS = 5;
  localparam int CLCT_LATENCY = 2;

  `include "tb_netlist_common.svh"

  logic [31:0] i_alct = '0;
  logic [39:0] i_clct = '0;
  logic [63:0] o_lct;

  int lct_bx = -1;
  logic [63:0] lct_word = '0;
  int lct_cycles_seen;

  lia_corr dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alct(i_alct),
      .i_clct(i_clct),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_resync(i_resync),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .o_lct(o_lct),
      .o_bx_strobe(o_bx_strobe)
  );

  // trigger checks, taken in the middle of each cycle
  always @(negedge i_clk) begin
    if (cycle >= -2) begin
      if ($isunknown({o_lct, o_tdo})) begin
        fail($sformatf("control output unknown: lct %h tdo %b", o_lct, o_tdo));
      end
    end
    // from the first edge in reset
    if (cycle > -RESET_CYCLES && cycle < 0) begin
      if (o_tdo_en !== 1'b0) fail("tdo enable in reset");
      if (o_lct !== '0) fail($sformatf("lct %h in reset", o_lct));
    end
    if (cycle >= 0) begin
      if (cycle / 8 == lct_bx) begin
        if (o_lct !== lct_word) fail($sformatf("lct %h, expected %h", o_lct, lct_word));
        else lct_cycles_seen <= lct_cycles_seen + 1;
      end else if (o_lct !== '0) begin
        fail($sformatf("lct %h in BX %0d, expected none", o_lct, cycle / 8));
      end
    end
  end

  function automatic logic [4:0] bxn_bits(input int bx);
    return 5'((bx % ORBIT_LENGTH) % 32);
  endfunction

  function automatic logic [15:0] alct_field(input int sender_bx);
    return {bxn_bits(sender_bx), 7'(ALCT_KEY), ALCT_ACCEL, 2'(ALCT_QUALITY), 1'b1};
  endfunction

  function automatic logic [19:0] clct_field(input int sender_bx);
    return {bxn_bits(sender_bx), 8'(CLCT_KEY), 3'(CLCT_PATTERN), 3'(CLCT_LAYERS), 1'b1};
  endfunction

  // quality table of the specification
  function automatic logic [3:0] matched_quality();
    int anode;
    int cathode;
    if (ALCT_ACCEL) return 4'd3;
    anode   = (ALCT_QUALITY > 1 ? ALCT_QUALITY : 1) - 1;
    cathode = (CLCT_LAYERS < 3 ? 3 : (CLCT_LAYERS > 6 ? 6 : CLCT_LAYERS)) - 3;
    return 4'(4 + 4 * anode + cathode);
  endfunction

  // lct word of a matched pair, no sync error
  function automatic logic [31:0] matched_lct(input int aligned_bx);
    return {
      1'b1,
      matched_quality(),
      7'(ALCT_KEY),
      8'(CLCT_KEY),
      3'(CLCT_PATTERN),
      ALCT_ACCEL,
      bxn_bits(aligned_bx - CLCT_LATENCY),
      1'b0,
      2'b00
    };
  endfunction

  // both words from the change phase of the BX before capture to that of the capture BX
  task automatic drive_track(input int capture_bx);
    while (cycle != 8 * (capture_bx - 1) + CHANGE_PHASE) wait_cycles(1);
    i_alct = {16'h0, alct_field(capture_bx - ALCT_LATENCY)};
    i_clct = {20'h0, clct_field(capture_bx - CLCT_LATENCY)};
    wait_cycles(8);
    i_alct = '0;
    i_clct = '0;
  endtask

  // one ALCT and one CLCT of the same aligned BX, sent 2h + 3 BX later
  task automatic check_track();
    logic [31:0] alct_in_before;
    logic [31:0] clct_in_before;
    logic [31:0] matched_before;
    logic [31:0] alct_transitions_before;
    logic [31:0] clct_transitions_before;
    int capture_bx;

    read_register(ADDR_CNT_ALCT_IN, alct_in_before);
    read_register(ADDR_CNT_CLCT_IN, clct_in_before);
    read_register(ADDR_CNT_LCT_MATCHED, matched_before);
    read_register(ADDR_CNT_TRANSITIONS + 16'(CHANGE_PHASE), alct_transitions_before);
    read_register(ADDR_CNT_TRANSITIONS + 16'(TRANSITIONS_STRIDE + CHANGE_PHASE),
                  clct_transitions_before);

    // a capture BX whose five CLCT BXN bits are neither all zero nor all one
    capture_bx = cycle / 8 + 4;
    while (bxn_bits(capture_bx - CLCT_LATENCY) != 5'd13) capture_bx++;
    lct_word = {32'h0, matched_lct(capture_bx)};
    lct_bx   = capture_bx + LATENCY;
    drive_track(capture_bx);

    while (cycle / 8 <= lct_bx) wait_cycles(1);
    if (lct_cycles_seen != 8) fail($sformatf("lct word held %0d cycles", lct_cycles_seen));
    $display("lct %h in BX %0d, aligned BX %0d", lct_word, lct_bx, capture_bx);
    expect_register(ADDR_CNT_ALCT_IN, '1, alct_in_before + 1);
    expect_register(ADDR_CNT_CLCT_IN, '1, clct_in_before + 1);
    expect_register(ADDR_CNT_LCT_MATCHED, '1, matched_before + 1);
    expect_register(ADDR_CNT_TRANSITIONS + 16'(CHANGE_PHASE), '1, alct_transitions_before + 2);
    expect_register(ADDR_CNT_TRANSITIONS + 16'(TRANSITIONS_STRIDE + CHANGE_PHASE), '1,
                    clct_transitions_before + 2);
    expect_register(ADDR_STATUS, STATUS_ERROR_MASK, 0);
  endtask

  initial begin
    start_block();
    check_track();
    check_upset();
    finish_run("tb_netlist_corr");
  end

endmodule
