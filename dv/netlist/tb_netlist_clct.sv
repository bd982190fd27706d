module tb_netlist_clct;

  localparam int NUM_CFEBS = 2;
  localparam int NUM_LINES = 48 * NUM_CFEBS;
  localparam int NUM_LAYERS = 6;
  localparam int ORBIT_LENGTH = 3564;

  // expected values from the interface specification
  localparam logic [31:0] IDCODE = {4'h1, 16'hC1C7, 11'h000, 1'b1};
  localparam logic [31:0] ID_WORD = {8'h43, 8'h4C, 8'(NUM_CFEBS), 8'h01};
  localparam int STATUS_UPSET = 1;
  localparam logic [31:0] STATUS_RESET_MASK = 32'h3;
  localparam logic [31:0] COMMAND_CLEAR_UPSET = 32'h1;
  localparam logic [15:0] ADDR_CNT_UPSET = 16'h0304;
  localparam logic [15:0] ADDR_CNT_PRETRIG = 16'h0300;
  localparam logic [15:0] ADDR_CNT_CLCT = 16'h0301;
  localparam logic [15:0] ADDR_CNT_TRIADS = 16'h0320;
  localparam int DRIFT_DELAY = 2;
  localparam int LATENCY = 6;
  localparam logic [2:0] STRAIGHT_PATTERN = 3'd4;

  // track on half-strip 4 (8 f + q) + 2 s + t of every layer
  localparam int TRACK_CFEB = 1;
  localparam int TRACK_DISTRIP = 3;
  localparam logic TRACK_STRIP = 1'b1;
  localparam logic TRACK_HALF = 1'b0;
  localparam int TRACK_KEY = 4 * (8 * TRACK_CFEB + TRACK_DISTRIP) + 2 * TRACK_STRIP + TRACK_HALF;

  `include "tb_netlist_common.svh"

  logic [NUM_LINES-1:0] i_comparator = '0;
  logic [39:0] o_clct;

  int clct_bx = -1;
  logic [39:0] clct_word = '0;
  int clct_cycles_seen;

  lia_clct dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_comparator(i_comparator),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_resync(i_resync),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .o_clct(o_clct),
      .o_bx_strobe(o_bx_strobe)
  );

  // trigger checks, taken in the middle of each cycle
  always @(negedge i_clk) begin
    if (cycle >= -2) begin
      if ($isunknown({o_clct, o_tdo})) begin
        fail($sformatf("control output unknown: clct %h tdo %b", o_clct, o_tdo));
      end
    end
    // from the first edge in reset
    if (cycle > -RESET_CYCLES && cycle < 0) begin
      if (o_tdo_en !== 1'b0) fail("tdo enable in reset");
      if (o_clct !== '0) fail($sformatf("clct %h in reset", o_clct));
    end
    if (cycle >= 0) begin
      if (cycle / 8 == clct_bx) begin
        if (o_clct !== clct_word) fail($sformatf("clct %h, expected %h", o_clct, clct_word));
        else clct_cycles_seen <= clct_cycles_seen + 1;
      end else if (o_clct !== '0) begin
        fail($sformatf("clct %h in BX %0d, expected none", o_clct, cycle / 8));
      end
    end
  end

  function automatic logic [19:0] clct_field(input int bx, input int key, input logic [2:0] pattern,
                                             input int layers);
    logic [11:0] bxn;
    bxn = 12'(bx % ORBIT_LENGTH);
    return {bxn[4:0], 8'(key), pattern, 3'(layers), 1'b1};
  endfunction

  // line of layer L of the track's distrip
  function automatic int track_line(input int layer);
    return (6 * TRACK_CFEB + layer) * 8 + TRACK_DISTRIP;
  endfunction

  // one triad in every layer, each bit held for a whole BX from phase 0
  task automatic drive_track(input int start_bx);
    logic [2:0] triad;
    triad = {TRACK_HALF, TRACK_STRIP, 1'b1};
    while (cycle != 8 * start_bx) wait_cycles(1);
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        i_comparator[track_line(layer)] = (bit_index < 3) ? triad[bit_index] : 1'b0;
      end
      wait_cycles(8);
    end
  endtask

  // a straight six-layer track, validated d BX after its start bits
  task automatic check_track();
    logic [31:0] pretrig_before;
    logic [31:0] clct_before;
    logic [31:0] triads_before;
    int start_bx;

    read_register(ADDR_CNT_PRETRIG, pretrig_before);
    read_register(ADDR_CNT_CLCT, clct_before);
    read_register(ADDR_CNT_TRIADS + 16'(TRACK_CFEB), triads_before);

    // a start BX whose five BXN bits are neither all zero nor all one
    start_bx = cycle / 8 + 4;
    while (start_bx % 32 != 13) start_bx++;
    clct_word = {20'h0, clct_field(start_bx, TRACK_KEY, STRAIGHT_PATTERN, NUM_LAYERS)};
    clct_bx   = start_bx + DRIFT_DELAY + LATENCY;
    drive_track(start_bx);

    while (cycle / 8 <= clct_bx) wait_cycles(1);
    if (clct_cycles_seen != 8) fail($sformatf("clct word held %0d cycles", clct_cycles_seen));
    $display("clct %h in BX %0d, start bits in BX %0d", clct_word, clct_bx, start_bx);
    expect_register(ADDR_CNT_PRETRIG, '1, pretrig_before + 1);
    expect_register(ADDR_CNT_CLCT, '1, clct_before + 1);
    expect_register(ADDR_CNT_TRIADS + 16'(TRACK_CFEB), '1, triads_before + NUM_LAYERS);
  endtask

  initial begin
    start_block();
    check_track();
    check_upset();
    finish_run("tb_netlist_clct");
  end

endmodule
