module tb_netlist;

  localparam int NUM_SLICES = 2;
  localparam int NUM_CHANNELS = 96 * NUM_SLICES;
  localparam int CLOCK_HALF_PS = 1563;
  localparam int TCK_HALF_CYCLES = 10;
  localparam int RESET_CYCLES = 40;

  // instructions and addresses
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_ADDRESS = 4'h2;
  localparam logic [3:0] IR_WRITE = 4'h3;
  localparam logic [3:0] IR_READ = 4'h4;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_SCRATCH = 16'h0001;
  localparam logic [15:0] ADDR_STATUS = 16'h0002;
  localparam logic [15:0] ADDR_COMMAND = 16'h0003;
  localparam logic [15:0] ADDR_INJECT_CTRL = 16'h0011;
  localparam logic [15:0] ADDR_CNT_LCT = 16'h0301;
  localparam logic [15:0] ADDR_CNT_UPSET = 16'h0307;

  // expected values from the interface specification
  localparam logic [31:0] IDCODE = {4'h1, 16'hA1C7, 11'h000, 1'b1};
  localparam logic [31:0] ID_WORD = {8'h4C, 8'h41, 8'(NUM_SLICES), 8'h01};
  localparam int STATUS_UPSET = 8;
  localparam int DRIFT_DELAY = 3;
  localparam int INJECT_KEY = 5;
  // six layers hit
  localparam logic [1:0] TRACK_QUALITY = 2'd3;
  localparam logic [31:0] SCRATCH_WORD = 32'hA5A5_5A5A;

  logic i_clk;
  logic i_rst_n = 1'b0;
  logic [NUM_CHANNELS-1:0] i_wire = '0;
  logic i_bx0 = 1'b0;
  logic i_bc_reset = 1'b0;
  logic i_l1a = 1'b0;
  logic i_resync = 1'b0;
  logic i_test_pulse = 1'b0;
  logic i_tck = 1'b0;
  logic i_tms = 1'b1;
  logic i_tdi = 1'b0;
  logic i_trst_n = 1'b1;
  logic i_daq_ready = 1'b1;
  logic o_tdo;
  logic o_tdo_en;
  logic [31:0] o_lct;
  logic o_bx_strobe;
  logic [31:0] o_daq_data;
  logic o_daq_valid;
  logic o_daq_last;
  logic o_busy;

  int edge_count;
  int cycle;
  int errors = 0;
  int lct_bx = -1;
  logic [31:0] lct_word = '0;
  int lct_cycles_seen;
  logic upset_value;

  // SCRATCH bit 3 in copies a and b, by the names that synthesis gives the
  // flops, so a new netlist may need new names here
  wire upset_peer_q = dut.\u_cfg.u_regs.u_scratch.u_copy_a .\copy_r[3]$_SDFF_PP0_ .QN;
  wire upset_copy_q = dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .QN;
  wire upset_copy_d = dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .D;

  lia_alct dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wire(i_wire),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_l1a(i_l1a),
      .i_resync(i_resync),
      .i_test_pulse(i_test_pulse),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .o_lct(o_lct),
      .o_bx_strobe(o_bx_strobe),
      .o_daq_data(o_daq_data),
      .o_daq_valid(o_daq_valid),
      .o_daq_last(o_daq_last),
      .i_daq_ready(i_daq_ready),
      .o_busy(o_busy)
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
      if ($isunknown({o_lct, o_bx_strobe, o_daq_valid, o_daq_last, o_busy, o_tdo_en})) begin
        fail($sformatf(
             "control output unknown: lct %h strobe %b valid %b last %b busy %b tdo_en %b",
             o_lct,
             o_bx_strobe,
             o_daq_valid,
             o_daq_last,
             o_busy,
             o_tdo_en
             ));
      end
      if (o_bx_strobe !== (cycle < 0 || cycle % 8 == 0)) begin
        fail($sformatf("bx strobe %b", o_bx_strobe));
      end
      if (o_busy !== 1'b0) fail("busy without events");
      if (o_daq_valid !== 1'b0) fail($sformatf("readout word %h without L1A", o_daq_data));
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

  function automatic logic [15:0] lct_field(input logic [4:0] bxn, input logic [6:0] key,
                                            input logic [1:0] quality);
    return {bxn, key, 1'b0, quality, 1'b1};
  endfunction

  // a collision track injected by a test pulse in every slice
  task automatic check_injected_track();
    logic [31:0] count_before;
    int strobe_bx;
    int pretrig_bx;

    read_register(ADDR_CNT_LCT, count_before);
    write_register(ADDR_INJECT_CTRL, {8'h00, 8'h00, 1'b0, 7'h7F, 4'(INJECT_KEY), 1'b0, 1'b1, 2'd1});
    wait_cycles(16);

    // a pre-trigger BX whose five BXN bits are neither all zero nor all one
    while (cycle % 8 != 0 || (cycle / 8 + 1) % 32 != 13) wait_cycles(1);
    strobe_bx = cycle / 8;
    pretrig_bx = strobe_bx + 1;
    lct_word = {
      lct_field(5'(pretrig_bx), 7'(INJECT_KEY), TRACK_QUALITY),
      lct_field(5'(pretrig_bx), 7'(16 + INJECT_KEY), TRACK_QUALITY)
    };
    lct_bx = pretrig_bx + DRIFT_DELAY + 4;
    i_test_pulse = 1'b1;
    wait_cycles(4);
    i_test_pulse = 1'b0;

    while (cycle / 8 <= lct_bx) wait_cycles(1);
    if (lct_cycles_seen != 8) fail($sformatf("lct word held %0d cycles", lct_cycles_seen));
    $display("lct %h in BX %0d, test pulse in BX %0d", lct_word, lct_bx, strobe_bx);
    expect_register(ADDR_CNT_LCT, '1, count_before + 2);
    write_register(ADDR_INJECT_CTRL, {8'h00, 8'h00, 1'b0, 7'h7F, 4'(INJECT_KEY), 1'b0, 1'b0, 2'd0});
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
    write_register(ADDR_COMMAND, 32'h4);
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
    expect_register(ADDR_STATUS, 32'h7F, 0);

    check_injected_track();
    check_upset();

    wait_cycles(64);
    if (errors == 0) $display("PASS tb_netlist");
    else $fatal(1, "FAIL tb_netlist: %0d errors", errors);
    $finish;
  end

  initial begin
    wait_cycles(200000);
    $fatal(1, "watchdog");
  end

endmodule
