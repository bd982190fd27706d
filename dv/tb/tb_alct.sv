`include "lia_defines.svh"
`include "lia_tb_pins.svh"

module tb_alct;

  import lia_pkg::*;
  import lia_ref_pkg::*;
  import lia_tb_pkg::*;

  localparam int NUM_SLICES = `LIA_NUM_SLICES;
  localparam int NUM_CHANNELS = 96 * NUM_SLICES;
  localparam int MAX_CHANNELS = 672;

  string test_name = "none";
  int test_errors = 0;

  // clock and reset
  logic clk = 0;
  logic rst_n = 0;
  int cycle = -1;
  int reset_left = 12;
  bit reset_strobes_high = 0;
  bit reset_entered = 0;
  longint watchdog_limit = 2_000_000;
  longint cycles_run = 0;

  always begin
    #5 clk = 1;
    #5 clk = 0;
  end

  // block pins
  logic [NUM_CHANNELS-1:0] wire_pins = '0;
  logic bx0 = 0;
  logic bc_reset = 0;
  logic l1a = 0;
  logic resync = 0;
  logic test_pulse = 0;
  logic jtag_tck;
  logic jtag_tms;
  logic jtag_tdi;
  logic jtag_trst_n;
  logic jtag_tdo;
  logic jtag_tdo_en;
  logic [31:0] lct;
  logic bx_strobe;
  logic [31:0] daq_data;
  logic daq_valid;
  logic daq_last;
  logic daq_ready;
  logic busy;

  lia_alct #(
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wire(wire_pins),
      .i_bx0(bx0),
      .i_bc_reset(bc_reset),
      .i_l1a(l1a),
      .i_resync(resync),
      .i_test_pulse(test_pulse),
      .i_tck(jtag_tck),
      .i_tms(jtag_tms),
      .i_tdi(jtag_tdi),
      .i_trst_n(jtag_trst_n),
      .o_tdo(jtag_tdo),
      .o_tdo_en(jtag_tdo_en),
      .o_lct(lct),
      .o_bx_strobe(bx_strobe),
      .o_daq_data(daq_data),
      .o_daq_valid(daq_valid),
      .o_daq_last(daq_last),
      .i_daq_ready(daq_ready),
      .o_busy(busy)
  );

  // bus-functional models

  lia_tb_link_sink u_sink (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .i_data (daq_data),
      .i_valid(daq_valid),
      .i_last (daq_last),
      .o_ready(daq_ready)
  );

  lia_tb_scoreboard #(
      .NUM_SLICES(NUM_SLICES)
  ) u_sb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .i_wire(wire_pins),
      .i_bx0(bx0),
      .i_bc_reset(bc_reset),
      .i_l1a(l1a),
      .i_resync(resync),
      .i_test_pulse(test_pulse),
      .i_lct(lct),
      .i_bx_strobe(bx_strobe),
      .i_busy(busy),
      .i_tdo_en(jtag_tdo_en)
  );

  // the driver class lives here, beside its interface instance
  `include "lia_tb_jtag.svh"

lia_tb_discriminator discriminator;
  lia_tb_chamber chamber;
  lia_tb_fast_driver strobes;
  lia_tb_jtag u_jtag;

  initial begin
    discriminator = new(NUM_CHANNELS);
    chamber = new(discriminator, NUM_SLICES);
    strobes = new();
  end

  `LIA_TB_JTAG_PINS(u_jtag, jtag)

  // pins of the next cycle; random levels while in reset
  always @(posedge clk) begin
    `LIA_TB_WATCHDOG
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      cycle <= -1;
      wire_pins <= NUM_CHANNELS'({$urandom(), $urandom(), $urandom()});
      {bx0, bc_reset, l1a, resync, test_pulse} <= reset_strobes_high ? '1 : 5'($urandom());
      if (!reset_entered) begin
        discriminator.restart();
        strobes.clear();
        chamber.bad.delete();
        reset_entered = 1;
      end
    end else if (cycle < 0) begin
      reset_entered = 0;
      rst_n <= 1'b1;
      cycle <= 0;
      drive(0);
    end else begin
      cycle <= cycle + 1;
      drive(cycle + 1);
    end
  end

  function automatic void drive(int t);
    bit [MAX_CHANNELS-1:0] levels = discriminator.level_at(t);
    bit [ NUM_STROBES-1:0] strobe_levels = strobes.level_at(t);
    if (t % 8 == 0) chamber.step_bx(t / 8 + 3);
    wire_pins <= levels[NUM_CHANNELS-1:0];
    bx0 <= strobe_levels[STROBE_BX0];
    bc_reset <= strobe_levels[STROBE_BC_RESET];
    l1a <= strobe_levels[STROBE_L1A];
    resync <= strobe_levels[STROBE_RESYNC];
    test_pulse <= strobe_levels[STROBE_TEST_PULSE];
  endfunction

  // TAP writes and received events into the scoreboard
  int events_taken = 0;
  always @(posedge clk) begin
    while (u_jtag.writes.size() > 0) begin
      u_sb.tap_write(u_jtag.writes[0].addr, u_jtag.writes[0].data, u_jtag.writes[0].at_cycle);
      void'(u_jtag.writes.pop_front());
    end
    if (!rst_n) events_taken = u_sink.events.size();
    while (events_taken < u_sink.events.size()) begin
      u_sb.event_received(u_sink.events[events_taken], u_sink.done_cycles[events_taken],
                          u_sink.h0_cycles[events_taken], u_sink.t1_cycles[events_taken]);
      events_taken++;
    end
  end


  `include "lia_tb_cover.svh"

  `include "lia_tb_tests.svh"

  initial begin
    `LIA_TB_PLUSARGS
    run_test(test_name);
  end

endmodule
