module tb_netlist;

  localparam int NUM_SLICES = 2;
  localparam int NUM_CHANNELS = 96 * NUM_SLICES;

  // expected values from the interface specification
  localparam logic [31:0] IDCODE = {4'h1, 16'hA1C7, 11'h000, 1'b1};
  localparam logic [31:0] ID_WORD = {8'h4C, 8'h41, 8'(NUM_SLICES), 8'h01};
  localparam int STATUS_UPSET = 8;
  localparam logic [31:0] STATUS_RESET_MASK = 32'h7F;
  localparam logic [31:0] COMMAND_CLEAR_UPSET = 32'h4;
  localparam logic [15:0] ADDR_CNT_UPSET = 16'h0307;
  localparam logic [15:0] ADDR_INJECT_CTRL = 16'h0011;
  localparam logic [15:0] ADDR_CNT_LCT = 16'h0301;
  localparam int DRIFT_DELAY = 3;
  localparam int INJECT_KEY = 5;
  // six layers hit
  localparam logic [1:0] TRACK_QUALITY = 2'd3;

  `include "tb_netlist_common.svh"

  logic [NUM_CHANNELS-1:0] i_wire = '0;
  logic i_l1a = 1'b0;
  logic i_test_pulse = 1'b0;
  logic i_daq_ready = 1'b1;
  logic [31:0] o_lct;
  logic [31:0] o_daq_data;
  logic o_daq_valid;
  logic o_daq_last;
  logic o_busy;

  int lct_bx = -1;
  logic [31:0] lct_word = '0;
  int lct_cycles_seen;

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

  // trigger and readout checks, taken in the middle of each cycle
  always @(negedge i_clk) begin
    if (cycle >= -2) begin
      if ($isunknown({o_lct, o_daq_valid, o_daq_last, o_busy})) begin
        fail($sformatf(
             "control output unknown: lct %h valid %b last %b busy %b",
             o_lct,
             o_daq_valid,
             o_daq_last,
             o_busy
             ));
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

  initial begin
    start_block();
    check_injected_track();
    check_upset();
    finish_run("tb_netlist");
  end

endmodule
