`include "lia_defines.svh"
`include "lia_tb_pins.svh"

module tb_chamber;

  import lia_common_pkg::*;
  import lia_corr_pkg::*;

  localparam int NUM_SLICES = `LIA_NUM_SLICES;
  localparam int NUM_CFEBS = `LIA_NUM_CFEBS;
  localparam int NUM_CHANNELS = 96 * NUM_SLICES;
  localparam int NUM_LINES = lia_clct_pkg::CFEB_LINES * NUM_CFEBS;
  localparam int NUM_WIRE_GROUPS = 16 * NUM_SLICES;
  localparam int NUM_HALF_STRIPS = lia_clct_pkg::CFEB_HALF_STRIPS * NUM_CFEBS;
  localparam int MAX_CHANNELS = 672;
  localparam int MAX_LINES = lia_clct_pkg::CFEB_LINES * lia_clct_pkg::MAX_CFEBS;

  localparam int ANODE = 0;
  localparam int CATHODE = 1;
  localparam int CORRELATOR = 2;
  localparam int NUM_BLOCKS = 3;

  string test_name = "none";
  int test_errors = 0;

  // clock and reset
  logic clk = 0;
  logic rst_n = 0;
  int cycle = -1;
  int reset_left = 12;
  bit reset_entered = 0;
  bit reset_edge_seen = 0;
  longint watchdog_limit = 2_000_000;
  longint cycles_run = 0;

  always begin
    #5 clk = 1;
    #5 clk = 0;
  end

  // chip pins
  logic [NUM_CHANNELS-1:0] wire_pins = '0;
  logic [NUM_LINES-1:0] comparator = '0;
  logic bx0 = 0;
  logic bc_reset = 0;
  logic l1a = 0;
  logic resync = 0;
  logic test_pulse = 0;
  logic [NUM_BLOCKS-1:0] jtag_tck;
  logic [NUM_BLOCKS-1:0] jtag_tms;
  logic [NUM_BLOCKS-1:0] jtag_tdi;
  logic [NUM_BLOCKS-1:0] jtag_trst_n;
  logic [NUM_BLOCKS-1:0] jtag_tdo;
  logic [NUM_BLOCKS-1:0] jtag_tdo_en;
  logic [31:0] alct;
  logic [39:0] clct;
  logic [63:0] lct;
  logic [NUM_BLOCKS-1:0] bx_strobe;
  logic [31:0] daq_data;
  logic daq_valid;
  logic daq_last;
  logic daq_ready;
  logic busy;

  lia_tb_chamber_blocks #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_CFEBS (NUM_CFEBS)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wire(wire_pins),
      .i_comparator(comparator),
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
      .o_alct(alct),
      .o_clct(clct),
      .o_lct(lct),
      .o_bx_strobe(bx_strobe),
      .o_daq_data(daq_data),
      .o_daq_valid(daq_valid),
      .o_daq_last(daq_last),
      .i_daq_ready(daq_ready),
      .o_busy(busy)
  );

  // anode readout sink and scoreboard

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
  ) u_alct_sb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .i_wire(wire_pins),
      .i_bx0(bx0),
      .i_bc_reset(bc_reset),
      .i_l1a(l1a),
      .i_resync(resync),
      .i_test_pulse(test_pulse),
      .i_lct(alct),
      .i_bx_strobe(bx_strobe[ANODE]),
      .i_busy(busy),
      .i_tdo_en(jtag_tdo_en[ANODE])
  );

  // the driver class lives here, beside its pins
  `include "lia_tb_jtag.svh"

lia_tb_pkg::lia_tb_discriminator discriminator;
  lia_tb_pkg::lia_tb_chamber wires;
  lia_clct_tb_pkg::lia_clct_tb_frontend front;
  lia_clct_tb_pkg::lia_clct_tb_chamber strips;
  lia_clct_tb_pkg::lia_clct_tb_scoreboard clct_sb;
  lia_corr_tb_pkg::lia_corr_tb_scoreboard lct_sb;
  lia_tb_pkg::lia_tb_fast_driver strobes;
  lia_tb_jtag jtag[NUM_BLOCKS];

  initial begin
    discriminator = new(NUM_CHANNELS);
    wires = new(discriminator, NUM_SLICES);
    front = new(NUM_CFEBS);
    strips = new(front);
    clct_sb = new(NUM_CFEBS, front);
    lct_sb = new(NUM_WIRE_GROUPS, NUM_HALF_STRIPS);
    strobes = new();
  end

  `LIA_TB_JTAG_PINS(jtag[ANODE], jtag, [ANODE])
  `LIA_TB_JTAG_PINS(jtag[CATHODE], jtag, [CATHODE])
  `LIA_TB_JTAG_PINS(jtag[CORRELATOR], jtag, [CORRELATOR])

  // segment words that the anode and cathode models predict, as the correlator model's pins
  int prediction_errors = 0;

  function automatic bit [31:0] predicted_alct(int bx);
    bit [31:0] word;
    int pretrig;
    if (u_alct_sb.trigger.get_lct(bx, word, pretrig)) return word;
    prediction_errors++;
    if (prediction_errors <= 10) $display("ERROR anode model has no LCT word for BX %0d yet", bx);
    return '0;
  endfunction

  // pins of the next cycle, random in reset, and the same pins to the models
  always @(posedge clk) begin
    `LIA_TB_WATCHDOG
    take_writes();
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      cycle <= -1;
      wire_pins <= NUM_CHANNELS'({$urandom(), $urandom(), $urandom()});
      comparator <= NUM_LINES'({$urandom(), $urandom(), $urandom()});
      {bx0, bc_reset, resync} <= 3'($urandom());
      if (!reset_entered) begin
        discriminator.restart();
        wires.bad.delete();
        front.restart();
        strips.restart();
        strobes.clear();
        clct_sb.reset();
        lct_sb.reset();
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
    bit [MAX_CHANNELS-1:0] levels;
    bit [MAX_LINES-1:0] lines;
    bit [NUM_STROBES-1:0] strobe_levels = strobes.level_at(t);
    if (t % 8 == 0) begin
      wires.step_bx(t / 8 + 3);
      strips.step_bx(t / 8 + 3);
    end
    levels = discriminator.level_at(t);
    lines  = front.level_at(t);
    wire_pins <= levels[NUM_CHANNELS-1:0];
    comparator <= lines[NUM_LINES-1:0];
    bx0 <= strobe_levels[STROBE_BX0];
    bc_reset <= strobe_levels[STROBE_BC_RESET];
    resync <= strobe_levels[STROBE_RESYNC];
    clct_sb.cycle(lines & MAX_LINES'({NUM_LINES{1'b1}}), strobe_levels[STROBE_BX0],
                  strobe_levels[STROBE_BC_RESET], strobe_levels[STROBE_RESYNC]);
    lct_sb.cycle(predicted_alct(t / 8), clct_sb.model.expected_clct(t / 8),
                 strobe_levels[STROBE_BX0], strobe_levels[STROBE_BC_RESET],
                 strobe_levels[STROBE_RESYNC]);
  endfunction

  // committed TAP writes go to the models before the cycle in which they take effect
  function automatic void take_writes();
    while (jtag[ANODE].writes.size() > 0) begin
      u_alct_sb.tap_write(jtag[ANODE].writes[0].addr, jtag[ANODE].writes[0].data,
                          jtag[ANODE].writes[0].at_cycle);
      void'(jtag[ANODE].writes.pop_front());
    end
    while (jtag[CATHODE].writes.size() > 0) begin
      clct_sb.write(jtag[CATHODE].writes[0].addr, jtag[CATHODE].writes[0].data,
                    jtag[CATHODE].writes[0].at_cycle);
      void'(jtag[CATHODE].writes.pop_front());
    end
    while (jtag[CORRELATOR].writes.size() > 0) begin
      lct_sb.write(jtag[CORRELATOR].writes[0].addr, jtag[CORRELATOR].writes[0].data,
                   jtag[CORRELATOR].writes[0].at_cycle);
      void'(jtag[CORRELATOR].writes.pop_front());
    end
  endfunction

  // words on the three outputs, kept by BX for the track checks
  bit [31:0] alct_seen[int];
  bit [39:0] clct_seen[int];
  bit [63:0] lct_seen [int];

  always @(negedge clk) begin
    if (!rst_n) begin
      if (reset_edge_seen) begin
        clct_sb.check_reset(clct, bx_strobe[CATHODE], jtag_tdo_en[CATHODE]);
        lct_sb.check_reset(lct, bx_strobe[CORRELATOR], jtag_tdo_en[CORRELATOR]);
      end
      reset_edge_seen = 1;
    end else begin
      reset_edge_seen = 0;
      if (cycle >= 0) begin
        clct_sb.check_output(cycle, clct, bx_strobe[CATHODE]);
        lct_sb.check_output(cycle, lct, bx_strobe[CORRELATOR]);
        if (cycle % 8 == 0) begin
          if (alct != '0) alct_seen[cycle/8] = alct;
          if (clct != '0) clct_seen[cycle/8] = clct;
          if (lct != '0) lct_seen[cycle/8] = lct;
        end
      end
    end
  end

  `include "tests_chamber.svh"

  initial begin
    `LIA_TB_PLUSARGS
    run_test(test_name);
  end

endmodule
