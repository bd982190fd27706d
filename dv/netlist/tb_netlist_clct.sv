module tb_netlist_clct;

  localparam int NUM_CFEBS = 2;
  localparam int NUM_LINES = 48 * NUM_CFEBS;
  localparam int NUM_LAYERS = 6;
  localparam int CLOCK_HALF_PS = 1563;
  localparam int TCK_HALF_CYCLES = 10;
  localparam int RESET_CYCLES = 40;
  localparam int ORBIT_LENGTH = 3564;

  // instructions and addresses
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_ADDRESS = 4'h2;
  localparam logic [3:0] IR_WRITE = 4'h3;
  localparam logic [3:0] IR_READ = 4'h4;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_SCRATCH = 16'h0001;
  localparam logic [15:0] ADDR_STATUS = 16'h0002;
  localparam logic [15:0] ADDR_COMMAND = 16'h0003;
  localparam logic [15:0] ADDR_CNT_PRETRIG = 16'h0300;
  localparam logic [15:0] ADDR_CNT_CLCT = 16'h0301;
  localparam logic [15:0] ADDR_CNT_UPSET = 16'h0304;
  localparam logic [15:0] ADDR_CNT_TRIADS = 16'h0320;

  // expected values from the interface specification
  localparam logic [31:0] IDCODE = {4'h1, 16'hC1C7, 11'h000, 1'b1};
  localparam logic [31:0] ID_WORD = {8'h43, 8'h4C, 8'(NUM_CFEBS), 8'h01};
  localparam int STATUS_UPSET = 1;
  localparam int DRIFT_DELAY = 2;
  localparam int LATENCY = 6;
  localparam logic [2:0] STRAIGHT_PATTERN = 3'd4;
  localparam logic [31:0] SCRATCH_WORD = 32'hA5A5_5A5A;

  // track on half-strip 4 (8 f + q) + 2 s + t of every layer
  localparam int TRACK_CFEB = 1;
  localparam int TRACK_DISTRIP = 3;
  localparam logic TRACK_STRIP = 1'b1;
  localparam logic TRACK_HALF = 1'b0;
  localparam int TRACK_KEY = 4 * (8 * TRACK_CFEB + TRACK_DISTRIP) + 2 * TRACK_STRIP + TRACK_HALF;

  logic i_clk;
  logic i_rst_n = 1'b0;
  logic [NUM_LINES-1:0] i_comparator = '0;
  logic i_bx0 = 1'b0;
  logic i_bc_reset = 1'b0;
  logic i_resync = 1'b0;
  logic i_tck = 1'b0;
  logic i_tms = 1'b1;
  logic i_tdi = 1'b0;
  logic i_trst_n = 1'b1;
  logic o_tdo;
  logic o_tdo_en;
  logic [39:0] o_clct;
  logic o_bx_strobe;

  int edge_count;
  int cycle;
  int errors = 0;
  int clct_bx = -1;
  logic [39:0] clct_word = '0;
  int clct_cycles_seen;
  logic upset_value;

  // SCRATCH bit 3 in copies a and b, by the names that synthesis gives the
  // flops, so a new netlist may need new names here
  wire upset_peer_q = dut.\u_cfg.u_regs.u_scratch.u_copy_a .\copy_r[3]$_SDFF_PP0_ .QN;
  wire upset_copy_q = dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .QN;
  wire upset_copy_d = dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .D;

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

  always #(CLOCK_HALF_PS * 1ps) i_clk = ~i_clk;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // cycle t is the one ended by the rising edge that samples pin sample t
  always @(posedge i_clk) edge_count <= edge_count + 1;
  assign cycle = edge_count - RESET_CYCLES;

  // port checks, taken in the middle of each cycle
  always @(negedge i_clk) begin
    if (cycle >= -2) begin
      if ($isunknown({o_clct, o_bx_strobe, o_tdo, o_tdo_en})) begin
        fail($sformatf(
             "control output unknown: clct %h strobe %b tdo %b tdo_en %b",
             o_clct,
             o_bx_strobe,
             o_tdo,
             o_tdo_en
             ));
      end
      if (o_bx_strobe !== (cycle < 0 || cycle % 8 == 0)) begin
        fail($sformatf("bx strobe %b", o_bx_strobe));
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

  // returns just after the edge, once the cycle count has moved on
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge i_clk);
    #1ps;
  endtask

  // pins change just after a rising edge
  task automatic tck_pulse(input logic tms, input logic tdi, output logic tdo);
    i_tms = tms;
    i_tdi = tdi;
    wait_cycles(TCK_HALF_CYCLES);
    tdo   = o_tdo;
    i_tck = 1'b1;
    wait_cycles(TCK_HALF_CYCLES);
    i_tck = 1'b0;
  endtask

  task automatic tap_reset();
    logic unused_tdo;
    repeat (6) tck_pulse(1'b1, 1'b0, unused_tdo);
    tck_pulse(1'b0, 1'b0, unused_tdo);
  endtask

  // from and back to Run-Test/Idle
  task automatic shift(input logic is_ir, input int length, input logic [31:0] data_in,
                       output logic [31:0] data_out);
    logic tdo;
    data_out = '0;
    tck_pulse(1'b1, 1'b0, tdo);
    if (is_ir) tck_pulse(1'b1, 1'b0, tdo);
    tck_pulse(1'b0, 1'b0, tdo);
    tck_pulse(1'b0, 1'b0, tdo);
    for (int bit_index = 0; bit_index < length; bit_index++) begin
      tck_pulse(bit_index == length - 1, data_in[bit_index], tdo);
      data_out[bit_index] = tdo;
    end
    tck_pulse(1'b1, 1'b0, tdo);
    tck_pulse(1'b0, 1'b0, tdo);
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    shift(1'b1, 4, 32'(IR_ADDRESS), unused);
    shift(1'b0, 16, 32'(address), unused);
    shift(1'b1, 4, 32'(IR_WRITE), unused);
    shift(1'b0, 32, data, unused);
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    logic [31:0] unused;
    shift(1'b1, 4, 32'(IR_ADDRESS), unused);
    shift(1'b0, 16, 32'(address), unused);
    shift(1'b1, 4, 32'(IR_READ), unused);
    shift(1'b0, 32, '0, data);
  endtask

  task automatic expect_register(input logic [15:0] address, input logic [31:0] mask,
                                 input logic [31:0] expected);
    logic [31:0] data;
    read_register(address, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "register %h reads %h, expected %h under mask %h", address, data, expected, mask));
    end
  endtask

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

  // one copy of SCRATCH bit 3 takes a wrong value at one clock edge
  task automatic check_upset();
    write_register(ADDR_SCRATCH, SCRATCH_WORD);
    expect_register(ADDR_SCRATCH, '1, SCRATCH_WORD);
    expect_register(ADDR_CNT_UPSET, '1, 0);
    expect_register(ADDR_STATUS, 32'h1 << STATUS_UPSET, 0);

    @(negedge i_clk);
    if (upset_copy_q !== upset_peer_q) begin
      fail("copies differ before the upset");
    end
    upset_value = ~upset_copy_d;
    force dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .D = upset_value;
    @(negedge i_clk);
    release dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .D;
    if (upset_copy_q === upset_peer_q) begin
      fail("forced copy did not take the wrong value");
    end
    @(negedge i_clk);
    if (upset_copy_q !== upset_peer_q) begin
      fail("forced copy not corrected in the next cycle");
    end

    expect_register(ADDR_SCRATCH, '1, SCRATCH_WORD);
    expect_register(ADDR_CNT_UPSET, '1, 1);
    expect_register(ADDR_STATUS, 32'h1 << STATUS_UPSET, 32'h1 << STATUS_UPSET);
    $display("upset of SCRATCH bit 3 copy b corrected and counted once");
    write_register(ADDR_COMMAND, 32'h1);
    expect_register(ADDR_STATUS, 32'h1 << STATUS_UPSET, 0);
    expect_register(ADDR_CNT_UPSET, '1, 1);
  endtask

  initial begin
    logic [31:0] data;
    i_clk = 1'b0;

    wait_cycles(RESET_CYCLES);
    i_rst_n = 1'b1;
    wait_cycles(20);

    tap_reset();
    shift(1'b0, 32, '0, data);
    if (data !== IDCODE) fail($sformatf("IDCODE %h after TAP reset", data));
    shift(1'b1, 4, 32'(IR_IDCODE), data);
    shift(1'b0, 32, '0, data);
    if (data !== IDCODE) fail($sformatf("IDCODE %h", data));
    expect_register(ADDR_ID, '1, ID_WORD);
    expect_register(ADDR_STATUS, 32'h3, 0);

    check_track();
    check_upset();

    wait_cycles(64);
    if (errors == 0) $display("PASS tb_netlist_clct");
    else $fatal(1, "FAIL tb_netlist_clct: %0d errors", errors);
    $finish;
  end

  initial begin
    wait_cycles(200000);
    $fatal(1, "watchdog");
  end

endmodule
