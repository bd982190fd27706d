`include "lia_tb_pins.svh"

module tb_corr;

  import lia_common_pkg::*;
  import lia_corr_pkg::*;
  import lia_corr_ref_pkg::*;
  import lia_corr_tb_pkg::*;

  localparam int NUM_WIRE_GROUPS = 112;
  localparam int NUM_HALF_STRIPS = 224;

  string test_name = "none";
  int test_errors = 0;

  // clock and reset
  logic clk = 0;
  logic rst_n = 0;
  int cycle = -1;
  int reset_left = 12;
  bit reset_entered = 0;
  bit reset_edge_seen = 0;
  longint watchdog_limit = 400_000;
  longint cycles_run = 0;

  always begin
    #5 clk = 1;
    #5 clk = 0;
  end

  // block pins
  logic [ALCT_WORD_W-1:0] alct = '0;
  logic [CLCT_WORD_W-1:0] clct = '0;
  logic bx0 = 0;
  logic bc_reset = 0;
  logic resync = 0;
  logic jtag_tck;
  logic jtag_tms;
  logic jtag_tdi;
  logic jtag_trst_n;
  logic jtag_tdo;
  logic jtag_tdo_en;
  logic [63:0] lct;
  logic bx_strobe;

  lia_corr #(
      .NUM_WIRE_GROUPS(NUM_WIRE_GROUPS),
      .NUM_HALF_STRIPS(NUM_HALF_STRIPS)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_alct(alct),
      .i_clct(clct),
      .i_bx0(bx0),
      .i_bc_reset(bc_reset),
      .i_resync(resync),
      .i_tck(jtag_tck),
      .i_tms(jtag_tms),
      .i_tdi(jtag_tdi),
      .i_trst_n(jtag_trst_n),
      .o_tdo(jtag_tdo),
      .o_tdo_en(jtag_tdo_en),
      .o_lct(lct),
      .o_bx_strobe(bx_strobe)
  );

  // the driver class lives here, beside its pins
  `include "lia_tb_jtag.svh"

lia_corr_tb_source source;
  lia_tb_fast_driver strobes;
  lia_corr_tb_scoreboard sb;
  lia_tb_jtag u_jtag;

  initial begin
    source = new(NUM_WIRE_GROUPS, NUM_HALF_STRIPS);
    strobes = new();
    sb = new(NUM_WIRE_GROUPS, NUM_HALF_STRIPS);
  end

  `LIA_TB_JTAG_PINS(u_jtag, jtag)

  // pins of the next cycle, random in reset, and the same pins to the model
  always @(posedge clk) begin
    `LIA_TB_WATCHDOG
    take_writes();
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      cycle <= -1;
      alct <= ALCT_WORD_W'($urandom());
      clct <= CLCT_WORD_W'({$urandom(), $urandom()});
      {bx0, bc_reset, resync} <= 3'($urandom());
      if (!reset_entered) begin
        source.restart();
        strobes.clear();
        sb.reset();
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
    bit [NUM_STROBES-1:0] strobe_levels = strobes.level_at(t);
    bit [CLCT_WORD_W-1:0] alct_level = source.level_at(INPUT_ALCT, t);
    bit [CLCT_WORD_W-1:0] clct_level = source.level_at(INPUT_CLCT, t);
    if (t % 8 == 0) source.forget(t / 8);
    alct <= alct_level[ALCT_WORD_W-1:0];
    clct <= clct_level;
    bx0 <= strobe_levels[STROBE_BX0];
    bc_reset <= strobe_levels[STROBE_BC_RESET];
    resync <= strobe_levels[STROBE_RESYNC];
    sb.cycle(alct_level[ALCT_WORD_W-1:0], clct_level, strobe_levels[STROBE_BX0],
             strobe_levels[STROBE_BC_RESET], strobe_levels[STROBE_RESYNC]);
  endfunction

  // committed TAP writes go to the model before the cycle in which they take effect
  function automatic void take_writes();
    while (u_jtag.writes.size() > 0) begin
      sb.write(u_jtag.writes[0].addr, u_jtag.writes[0].data, u_jtag.writes[0].at_cycle);
      void'(u_jtag.writes.pop_front());
    end
  endfunction

  // outputs in the middle of every cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      if (reset_edge_seen) sb.check_reset(lct, bx_strobe, jtag_tdo_en);
      reset_edge_seen = 1;
    end else begin
      reset_edge_seen = 0;
      if (cycle >= 0) sb.check_output(cycle, lct, bx_strobe);
    end
  end

  `include "lia_tb_force.svh"
  `LIA_TB_FORCE_STATE(32)

  `include "lia_corr_tb_tasks.svh"
  `include "tests_corr_random.svh"
  `include "tests_corr_directed.svh"
  `include "tests_corr_mutants.svh"
  `include "lia_corr_tb_cover.svh"

  task automatic run_test(string name);
    bit handled = 0;
    forget_settings();
    start_reset(12);
    corr_random_test(name, handled);
    if (!handled) corr_directed_test(name, handled);
    if (!handled) corr_mutant_test(name, handled);
    if (!handled) corr_cover_test(name, handled);
    if (!handled) begin
      $display("TEST %s FAILED: unknown test", name);
      $fatal(1, "unknown test");
    end
  endtask

  initial begin
    `LIA_TB_PLUSARGS
    run_test(test_name);
  end

endmodule
