`include "lia_defines.svh"
`include "lia_tb_pins.svh"

module tb_clct;

  import lia_common_pkg::*;
  import lia_clct_pkg::*;
  import lia_clct_ref_pkg::*;
  import lia_clct_tb_pkg::*;

  localparam int NUM_CFEBS = `LIA_NUM_CFEBS;
  localparam int NUM_LINES = CFEB_LINES * NUM_CFEBS;
  localparam int NUM_HALF_STRIPS = CFEB_HALF_STRIPS * NUM_CFEBS;
  localparam int MAX_LINES = CFEB_LINES * MAX_CFEBS;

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

  // block pins
  logic [NUM_LINES-1:0] comparator = '0;
  logic bx0 = 0;
  logic bc_reset = 0;
  logic resync = 0;
  logic jtag_tck;
  logic jtag_tms;
  logic jtag_tdi;
  logic jtag_trst_n;
  logic jtag_tdo;
  logic jtag_tdo_en;
  logic [39:0] clct;
  logic bx_strobe;

  lia_clct #(
      .NUM_CFEBS(NUM_CFEBS)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_comparator(comparator),
      .i_bx0(bx0),
      .i_bc_reset(bc_reset),
      .i_resync(resync),
      .i_tck(jtag_tck),
      .i_tms(jtag_tms),
      .i_tdi(jtag_tdi),
      .i_trst_n(jtag_trst_n),
      .o_tdo(jtag_tdo),
      .o_tdo_en(jtag_tdo_en),
      .o_clct(clct),
      .o_bx_strobe(bx_strobe)
  );

  // the driver class lives here, beside its pins
  `include "lia_tb_jtag.svh"

lia_clct_tb_frontend front;
  lia_clct_tb_chamber chamber;
  lia_tb_fast_driver strobes;
  lia_clct_tb_scoreboard sb;
  lia_tb_jtag u_jtag;

  initial begin
    front = new(NUM_CFEBS);
    chamber = new(front);
    strobes = new();
    sb = new(NUM_CFEBS, front);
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
      comparator <= NUM_LINES'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      {bx0, bc_reset, resync} <= 3'($urandom());
      if (!reset_entered) begin
        front.restart();
        chamber.restart();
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
    bit [  MAX_LINES-1:0] levels;
    bit [NUM_STROBES-1:0] strobe_levels = strobes.level_at(t);
    if (t % 8 == 0) chamber.step_bx(t / 8 + 3);
    levels = front.level_at(t);
    comparator <= levels[NUM_LINES-1:0];
    bx0 <= strobe_levels[STROBE_BX0];
    bc_reset <= strobe_levels[STROBE_BC_RESET];
    resync <= strobe_levels[STROBE_RESYNC];
    sb.cycle(levels & MAX_LINES'({NUM_LINES{1'b1}}), strobe_levels[STROBE_BX0],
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
      if (reset_edge_seen) sb.check_reset(clct, bx_strobe, jtag_tdo_en);
      reset_edge_seen = 1;
    end else begin
      reset_edge_seen = 0;
      if (cycle >= 0) sb.check_output(cycle, clct, bx_strobe);
    end
  end

  `include "tests_clct.svh"
  `include "tests_clct_upsets.svh"
  `include "tests_clct_hardening.svh"
  `include "tests_clct_counter_boundary.svh"
  `include "lia_clct_tb_cover.svh"

  // One copy of a triplicated register is flipped between two edges when a test asks for it, so that
  // exactly one cycle is corrected. These paths and those of control_width are the only names inside
  // the design that the testbench uses.
  //
  // The flip is a force released at once, which leaves the flipped value in the copy until its next
  // clock edge. The processes never wait and wake on a count of falling edges rather than on the
  // clock, because Verilator evaluates the logic behind a forced signal again at every step on which
  // the forcing process can run, which made coverage runs several times slower.
  `define LIA_CLCT_TB_FLIP(path) \
      begin \
        upset_width = $bits(path); \
        upset_value = '0; \
        upset_value[$bits(path)-1:0] = path; \
        upset_value[upset_bit%upset_width] = !upset_value[upset_bit%upset_width]; \
        force path = upset_value[$bits(path)-1:0]; \
        release path; \
        upset_cycle = cycle; \
        upset_taken = (path === upset_value[$bits(path)-1:0]); \
      end

  bit upset_flipped = 0;
  int upset_edges = 0;

  always @(negedge clk) if (upset_target != -1) upset_edges++;

  `define LIA_CLCT_TB_UPSET_TARGET(id, path) \
      always @(upset_edges) \
        if (upset_target == (id) && !upset_flipped) begin \
          case (upset_copy) \
            0: `LIA_CLCT_TB_FLIP(path.u_copy_a.copy_r) \
            1: `LIA_CLCT_TB_FLIP(path.u_copy_b.copy_r) \
            default: `LIA_CLCT_TB_FLIP(path.u_copy_c.copy_r) \
          endcase \
          upset_flipped = 1; \
        end else if (upset_target == (id)) begin \
          upset_repaired = path.u_copy_a.copy_r === path.u_copy_b.copy_r && \
              path.u_copy_b.copy_r === path.u_copy_c.copy_r; \
          upset_flipped = 0; \
          upset_target = -1; \
        end

  `LIA_CLCT_TB_UPSET_TARGET(UPSET_SCRATCH, dut.u_cfg.u_regs.u_scratch)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_INPUT_CTRL, dut.u_cfg.u_regs.u_input_ctrl)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_AUTOMASK_CTRL, dut.u_cfg.u_regs.u_automask_ctrl)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_FAST_CTRL, dut.u_cfg.u_regs.u_fast.u_fast_ctrl)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_ORBIT, dut.u_cfg.u_regs.u_fast.u_orbit)

  for (genvar f = 0; f < NUM_CFEBS; f++) begin : g_upset_cfeb
    `LIA_CLCT_TB_UPSET_TARGET(UPSET_CFEB_CTRL + f, dut.u_cfg.u_regs.g_cfeb[f].u_cfeb_ctrl)
  end

  for (genvar n = 0; n < NUM_PATTERNS; n++) begin : g_upset_pattern
    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_upset_layer
      `LIA_CLCT_TB_UPSET_TARGET(UPSET_PATTERN + NUM_LAYERS * n + l,
                                dut.u_cfg.u_regs.g_pattern[n].g_layer[l].u_mask)
    end
  end

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_upset_hot_mask
    `LIA_CLCT_TB_UPSET_TARGET(UPSET_HOT_MASK + w, dut.u_cfg.u_regs.g_hot_mask[w].u_word)
  end

  `LIA_CLCT_TB_UPSET_TARGET(UPSET_PHASE, dut.u_fast.u_phase)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_BXN, dut.u_fast.u_bxn)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_BX_FREE, dut.u_fast.u_bx_free)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_DATING, dut.u_fast.u_dating)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_CANDIDATE, dut.u_fast.u_cand)
  `LIA_CLCT_TB_UPSET_TARGET(UPSET_AUTOMASK, dut.u_input.u_automask.u_automask)

  initial begin
    `LIA_TB_PLUSARGS
    if (test_name.substr(0, 10) == "clct_cover_") run_cover_test(test_name);
    else run_test(test_name);
  end

endmodule
