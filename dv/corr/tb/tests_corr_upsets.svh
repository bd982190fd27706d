// configuration and control registers with three copies
localparam int UPSET_SCRATCH = 0;
localparam int UPSET_ALCT_CTRL = 1;
localparam int UPSET_CLCT_CTRL = 2;
localparam int UPSET_MATCH_CTRL = 3;
localparam int UPSET_FAST_CTRL = 4;
localparam int UPSET_ORBIT = 5;
localparam int UPSET_PHASE = 6;
localparam int UPSET_BXN = 7;

logic [31:0] upsets_value;

`LIA_TB_FLIP_AGENT(UPSET_SCRATCH, dut.u_cfg.u_regs.u_scratch)
`LIA_TB_FLIP_AGENT(UPSET_ALCT_CTRL, dut.u_cfg.u_regs.g_input[0].u_input_ctrl)
`LIA_TB_FLIP_AGENT(UPSET_CLCT_CTRL, dut.u_cfg.u_regs.g_input[1].u_input_ctrl)
`LIA_TB_FLIP_AGENT(UPSET_MATCH_CTRL, dut.u_cfg.u_regs.u_match_ctrl)
`LIA_TB_FLIP_AGENT(UPSET_FAST_CTRL, dut.u_cfg.u_regs.u_fast.u_fast_ctrl)
`LIA_TB_FLIP_AGENT(UPSET_ORBIT, dut.u_cfg.u_regs.u_fast.u_orbit)
`LIA_TB_FLIP_AGENT(UPSET_PHASE, dut.u_fast.u_phase)
`LIA_TB_FLIP_AGENT(UPSET_BXN, dut.u_fast.u_bxn)

// one copy flipped in one bit between two edges, so that exactly one cycle corrects it
`define LIA_CORR_TB_FLIP(target, copy, path, width, bit_index, cycle_var) \
    begin \
      @(negedge clk); \
      upsets_value = '0; \
      upsets_value[width-1:0] = path; \
      upsets_value[(bit_index)%(width)] ^= 1'b1; \
      `LIA_TB_FORCE_REQUEST(target, copy, FORCE_FLIP, upsets_value) \
      cycle_var = cycle; \
      #1; \
    end

`define LIA_CORR_TB_FLIP_COPY(target, path, width, copy, bit_index, cycle_var) \
    case (copy) \
      0: `LIA_CORR_TB_FLIP(target, 0, path.u_copy_a.copy_r, width, bit_index, cycle_var) \
      1: `LIA_CORR_TB_FLIP(target, 1, path.u_copy_b.copy_r, width, bit_index, cycle_var) \
      default: `LIA_CORR_TB_FLIP(target, 2, path.u_copy_c.copy_r, width, bit_index, cycle_var) \
    endcase

`define LIA_CORR_TB_AGREE(path) \
    (path.u_copy_a.copy_r === path.u_copy_b.copy_r && path.u_copy_b.copy_r === path.u_copy_c.copy_r)

function automatic string upsets_name(int target);
  case (target)
    UPSET_SCRATCH: return "SCRATCH";
    UPSET_ALCT_CTRL: return "ALCT_CTRL";
    UPSET_CLCT_CTRL: return "CLCT_CTRL";
    UPSET_MATCH_CTRL: return "MATCH_CTRL";
    UPSET_FAST_CTRL: return "FAST_CTRL";
    UPSET_ORBIT: return "ORBIT";
    UPSET_PHASE: return "phase counter";
    default: return "BX counter";
  endcase
endfunction

// stored widths: the fields of each register, and the counters
function automatic int upsets_bits(int target);
  case (target)
    UPSET_SCRATCH: return 32;
    UPSET_ALCT_CTRL, UPSET_CLCT_CTRL: return $bits(input_cfg_t);
    UPSET_MATCH_CTRL: return $bits(match_cfg_t);
    UPSET_FAST_CTRL: return 9;
    UPSET_ORBIT: return 24;
    UPSET_PHASE: return PHASE_W;
    default: return BXN_W;
  endcase
endfunction

// one copy of a target flipped; at the next negedge every copy must agree again
task automatic upsets_flip(int target, int copy, int bit_index, output int at);
  bit agree;
  case (target)
    UPSET_SCRATCH:
    `LIA_CORR_TB_FLIP_COPY(UPSET_SCRATCH, dut.u_cfg.u_regs.u_scratch, 32, copy, bit_index, at)
    UPSET_ALCT_CTRL:
    `LIA_CORR_TB_FLIP_COPY(UPSET_ALCT_CTRL, dut.u_cfg.u_regs.g_input[0].u_input_ctrl, 15, copy,
                           bit_index, at)
    UPSET_CLCT_CTRL:
    `LIA_CORR_TB_FLIP_COPY(UPSET_CLCT_CTRL, dut.u_cfg.u_regs.g_input[1].u_input_ctrl, 15, copy,
                           bit_index, at)
    UPSET_MATCH_CTRL:
    `LIA_CORR_TB_FLIP_COPY(UPSET_MATCH_CTRL, dut.u_cfg.u_regs.u_match_ctrl, 5, copy, bit_index, at)
    UPSET_FAST_CTRL:
    `LIA_CORR_TB_FLIP_COPY(UPSET_FAST_CTRL, dut.u_cfg.u_regs.u_fast.u_fast_ctrl, 9, copy, bit_index,
                           at)
    UPSET_ORBIT:
    `LIA_CORR_TB_FLIP_COPY(UPSET_ORBIT, dut.u_cfg.u_regs.u_fast.u_orbit, 24, copy, bit_index, at)
    UPSET_PHASE: `LIA_CORR_TB_FLIP_COPY(UPSET_PHASE, dut.u_fast.u_phase, 3, copy, bit_index, at)
    default: `LIA_CORR_TB_FLIP_COPY(UPSET_BXN, dut.u_fast.u_bxn, 12, copy, bit_index, at)
  endcase
  @(negedge clk);
  case (target)
    UPSET_SCRATCH: agree = `LIA_CORR_TB_AGREE(dut.u_cfg.u_regs.u_scratch);
    UPSET_ALCT_CTRL: agree = `LIA_CORR_TB_AGREE(dut.u_cfg.u_regs.g_input[0].u_input_ctrl);
    UPSET_CLCT_CTRL: agree = `LIA_CORR_TB_AGREE(dut.u_cfg.u_regs.g_input[1].u_input_ctrl);
    UPSET_MATCH_CTRL: agree = `LIA_CORR_TB_AGREE(dut.u_cfg.u_regs.u_match_ctrl);
    UPSET_FAST_CTRL: agree = `LIA_CORR_TB_AGREE(dut.u_cfg.u_regs.u_fast.u_fast_ctrl);
    UPSET_ORBIT: agree = `LIA_CORR_TB_AGREE(dut.u_cfg.u_regs.u_fast.u_orbit);
    UPSET_PHASE: agree = `LIA_CORR_TB_AGREE(dut.u_fast.u_phase);
    default: agree = `LIA_CORR_TB_AGREE(dut.u_fast.u_bxn);
  endcase
  check(agree, $sformatf(
        "%s copy %0d bit %0d flipped in cycle %0d, copies differ a cycle later",
        upsets_name(
            target
        ),
        copy,
        bit_index % upsets_bits(
            target
        ),
        at
        ));
endtask

// random tracks, lone segments and noise while upsets_running is set
bit upsets_running = 0;

task automatic upsets_traffic();
  source.sender_phase[INPUT_ALCT] = 4;
  source.sender_phase[INPUT_CLCT] = 4;
  while (upsets_running) begin
    longint b = current_bx() + 4;
    int pick = $urandom_range(99, 0);
    if (pick < 30) begin
      longint c = b + $urandom_range(1, 0);
      void'(source.add_alct(b, source.random_alct(segment_bxn(INPUT_ALCT, b))));
      void'(source.add_clct(c, source.random_clct(segment_bxn(INPUT_CLCT, c))));
    end else if (pick < 40)
      void'(source.add_alct(b, source.random_alct(segment_bxn(INPUT_ALCT, b))));
    else if (pick < 50) void'(source.add_clct(b, source.random_clct(segment_bxn(INPUT_CLCT, b))));
    wait_bx(1);
  end
endtask

// a setting other than the reset value for every configuration register
function automatic bit [31:0] upsets_config(int target);
  case (target)
    UPSET_SCRATCH: return $urandom();
    UPSET_ALCT_CTRL, UPSET_CLCT_CTRL:
    return {
      10'h0,
      6'($urandom_range(63, 0)),
      6'h0,
      1'($urandom()),
      1'b1,
      4'($urandom_range(2, 0)),
      1'b0,
      3'($urandom_range(3, 0))
    };
    UPSET_MATCH_CTRL: return {26'h0, 2'($urandom()), 1'b0, 3'($urandom_range(4, 1))};
    UPSET_FAST_CTRL: return 32'h0000_0053;
    default: return {4'h0, 12'($urandom_range(100, 0)), 4'h0, 12'd3564};
  endcase
endfunction

function automatic int upsets_addr(int target);
  case (target)
    UPSET_SCRATCH: return REG_SCRATCH;
    UPSET_ALCT_CTRL: return REG_ALCT_CTRL;
    UPSET_CLCT_CTRL: return REG_CLCT_CTRL;
    UPSET_MATCH_CTRL: return REG_MATCH_CTRL;
    UPSET_FAST_CTRL: return REG_FAST_CTRL;
    default: return REG_ORBIT;
  endcase
endfunction

// one copy of every configuration register upset in every bit under traffic: corrected in a
// cycle, counted once each, settings and outputs unchanged
task automatic test_corr_tmr_force();
  bit [31:0] written[int];
  bit [31:0] value;
  int upsets = 0;
  for (int target = UPSET_SCRATCH; target <= UPSET_ORBIT; target++) begin
    written[upsets_addr(target)] = upsets_config(target);
    write_reg(upsets_addr(target), written[upsets_addr(target)]);
  end
  u_jtag.reg_write(REG_CNT_UPSET, '0);
  wait_bx(2);
  upsets_running = 1;
  fork
    upsets_traffic();
    begin
      wait_bx(40);
      for (int target = UPSET_SCRATCH; target <= UPSET_ORBIT; target++) begin
        for (int bit_index = 0; bit_index < upsets_bits(target); bit_index++) begin
          int at;
          repeat ($urandom_range(30, 3)) @(posedge clk);
          upsets_flip(target, (bit_index + target) % 3, bit_index, at);
          sb.upsets(1);
          upsets++;
        end
        read_reg(REG_CNT_UPSET, value);
        check(value === 32'(upsets), $sformatf(
              "CNT_UPSET %0d after %0d upsets, the last in %s", value, upsets, upsets_name(target)
              ));
      end
      upsets_running = 0;
    end
  join
  wait_bx(40);
  foreach (written[addr]) begin
    read_reg(addr, value);
    check(value === (written[addr] & map_entry(addr).mask), $sformatf(
          "%s %08x after upsets, written %08x", map_name(addr), value, written[addr]));
  end
  check_status(32'h2, 32'h2, "after configuration upsets");
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_UPSET);
  check_status(32'h0, 32'h2, "after clear upset");
  expect_counters();
  $display("FIGURE corr_tmr_force_upsets %0d", upsets);
  finish_test(1);
endtask

// one copy of the phase and BX counters upset in every bit under traffic: corrected, not counted
task automatic test_corr_tmr_control();
  bit [31:0] value;
  int upsets = 0;
  write_reg(REG_ALCT_CTRL, 32'h0003_0300);
  write_reg(REG_CLCT_CTRL, 32'h0005_0300);
  upsets_running = 1;
  fork
    upsets_traffic();
    begin
      wait_bx(40);
      for (int target = UPSET_PHASE; target <= UPSET_BXN; target++) begin
        int width = upsets_bits(target);
        for (int round = 0; round < 2; round++)
        for (int bit_index = 0; bit_index < width; bit_index++) begin
          int at;
          repeat ($urandom_range(40, 3)) @(posedge clk);
          upsets_flip(target, $urandom_range(2, 0), bit_index, at);
          upsets++;
        end
      end
      upsets_running = 0;
    end
  join
  wait_bx(40);
  read_reg(REG_CNT_UPSET, value);
  check(value === 32'h0, $sformatf("CNT_UPSET %0d after upsets of the counters only", value));
  check_status(32'h0, 32'h6, "after counter upsets");
  read_reg(REG_CNT_BXN_ERROR, value);
  check(value === 32'h0, $sformatf("CNT_BXN_ERROR[0] %0d after counter upsets", value));
  expect_counters();
  $display("FIGURE corr_tmr_control_upsets %0d", upsets);
  finish_test(1);
endtask

// a correction in the cycle in which the upset flag's clear takes effect leaves the flag set,
// one a cycle earlier does not
task automatic test_corr_upset_clear();
  int offsets[6] = '{-9, -1, 0, 1, 3, 8};
  int corrections = 0;
  if (write_span < 0) calibrate_writes();
  u_jtag.reg_write(REG_CNT_UPSET, '0);
  wait_bx(2);
  foreach (offsets[i]) begin
    longint landing = current_bx() + 220;
    int at;
    bit expected;
    bit [31:0] value;
    fork
      write_at(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_UPSET, landing);
      begin
        while (cycle < 8 * landing + offsets[i] - 1) @(negedge clk);
        upsets_flip(i % 2 == 0 ? UPSET_SCRATCH : UPSET_MATCH_CTRL, i % 3, i, at);
        sb.upsets_at(1, at);
      end
    join
    corrections++;
    check(at == 8 * landing + offsets[i], $sformatf(
          "upset in cycle %0d, aimed at %0d", at, 8 * landing + offsets[i]));
    expected = at >= 8 * landing;
    wait_bx(2);
    check_status(expected ? 32'h2 : 32'h0, 32'h2, $sformatf(
                 "correction in cycle %0d, clear in effect from cycle %0d", at, 8 * landing));
    read_reg(REG_CNT_UPSET, value);
    check(value === 32'(corrections), $sformatf(
          "CNT_UPSET %0d after %0d corrections", value, corrections));
    expect_reg(REG_CNT_UPSET);
  end
  expect_counters();
  finish_test();
endtask

// i_rst_n in mid-traffic, and in cycle 0 a segment word, a strobe glitch and a TCK edge
task automatic test_corr_reset_mid();
  bit [31:0] value;
  bit tdo_bit;
  int cycles = $urandom_range(30, 5);
  write_reg(REG_SCRATCH, 32'h0000_BEEF);
  write_reg(REG_MATCH_CTRL, 32'h0000_0032);
  upsets_running = 1;
  fork
    upsets_traffic();
    begin
      wait_bx(150);
      upsets_running = 0;
    end
  join
  u_jtag.set_pins(1'b0, 1'b0);
  @(negedge clk);
  reset_left = cycles;
  @(posedge clk);
  #1;
  source.set_alct(-1, 0, alct_seg(17, 2, 0, 0));
  strobes.pulse(STROBE_BX0, 0, 1);
  repeat (cycles - 1) @(posedge clk);
  u_jtag.release_edge = 1;
  u_jtag.clock_bit(1'b0, 1'b0, tdo_bit, 0);
  u_jtag.release_edge = 0;
  forget_settings();
  u_jtag.scan_dr(32, '0, value);
  check(value === SPEC_IDCODE, $sformatf("IDCODE from the first cycle after reset %08x", value));
  wait_bx(2);
  read_reg(REG_SCRATCH, value);
  check(value === 32'h0, $sformatf("SCRATCH %08x after reset", value));
  read_reg(REG_MATCH_CTRL, value);
  check(value === SPEC_MATCH_CTRL_RESET, $sformatf("MATCH_CTRL %08x after reset", value));
  read_reg(REG_CNT_CAPTURE_ERROR + INPUT_ALCT, value);
  check(value === 32'd1, $sformatf(
        "CNT_CAPTURE_ERROR[0] %0d after a word in cycle 0 against a zero sample -1", value));
  read_reg(REG_CNT_GLITCH + STROBE_BX0, value);
  check(value === 32'd1, $sformatf("CNT_GLITCH[0] %0d after a glitch in cycle 0", value));
  read_reg(REG_CNT_TRANSITIONS + 0, value);
  check(value === 32'd1, $sformatf("CNT_TRANSITIONS[0][0] %0d after a word from cycle 0", value));
  read_reg(REG_CNT_ALCT_IN, value);
  check(value === 32'd0, $sformatf("CNT_ALCT_IN %0d, the word of cycle 0 was caught", value));
  check_status(32'h4, 32'hF, "after the reset");
  upsets_running = 1;
  fork
    upsets_traffic();
    begin
      wait_bx(200);
      upsets_running = 0;
    end
  join
  wait_bx(40);
  expect_counters();
  finish_test(1);
endtask

// i_rst_n low for one edge in each phase, after traffic, an upset and a TAP left in Shift-DR
task automatic test_corr_reset_one_edge();
  for (int phase = 0; phase < 8; phase++) begin
    bit [31:0] value;
    bit tdo_bit;
    int at;
    write_reg(REG_SCRATCH, $urandom() | 32'h1);
    write_reg(REG_MATCH_CTRL, 32'h0000_0033);
    upsets_running = 1;
    fork
      upsets_traffic();
      begin
        wait_bx(30);
        upsets_flip(UPSET_SCRATCH, phase % 3, phase, at);
        sb.upsets(1);
        wait_bx(10 + $urandom_range(8, 0));
        upsets_running = 0;
      end
    join
    if (phase % 2 == 1) begin
      u_jtag.goto_idle();
      u_jtag.tms_sequence('{1, 0, 0});
      repeat (5) u_jtag.clock_bit(1'b0, 1'($urandom()), tdo_bit);
      check(jtag_tdo_en === 1'b1, "TAP not in Shift-DR before the reset");
    end

    do @(negedge clk); while ((cycle + 1) % 8 != phase);
    reset_left = 1;
    @(negedge clk);
    check(rst_n === 1'b0 && cycle == -1, $sformatf("i_rst_n %b in the reset cycle", rst_n));
    @(negedge clk);
    check(rst_n === 1'b1 && cycle == 0, $sformatf("i_rst_n %b in cycle %0d", rst_n, cycle));
    check(lct === '0 && jtag_tdo_en === 1'b0 && bx_strobe === 1'b1, $sformatf(
          "after a reset of one edge in phase %0d: o_lct %016x, o_tdo_en %b, o_bx_strobe %b",
          phase,
          lct,
          jtag_tdo_en,
          bx_strobe
          ));
    forget_settings();

    u_jtag.dut_reset();
    u_jtag.tms_sequence('{1, 1, 1, 1, 1, 0});
    u_jtag.scan_dr(32, '0, value);
    check(value === SPEC_IDCODE, $sformatf("IDCODE %08x after a reset in phase %0d", value, phase));
    read_reg(REG_SCRATCH, value);
    check(value === 32'h0, $sformatf("SCRATCH %08x after a reset in phase %0d", value, phase));
    read_reg(REG_MATCH_CTRL, value);
    check(value === SPEC_MATCH_CTRL_RESET, $sformatf(
          "MATCH_CTRL %08x after a reset in phase %0d", value, phase));
    check_status(32'h0, 32'hF, $sformatf("after a reset in phase %0d", phase));
    read_reg(REG_CNT_UPSET, value);
    check(value === 32'h0, $sformatf("CNT_UPSET %0d after a reset in phase %0d", value, phase));
  end
  upsets_running = 1;
  fork
    upsets_traffic();
    begin
      wait_bx(100);
      upsets_running = 0;
    end
  join
  wait_bx(40);
  expect_counters();
  finish_test(1);
endtask

// TAP reset by i_trst_n and by five TMS high in mid-traffic, each followed by an access at once
task automatic test_corr_trst_mid();
  bit [ 3:0] captured;
  bit [31:0] out;
  write_reg(REG_SCRATCH, 32'h1234_5678);
  upsets_running = 1;
  fork
    upsets_traffic();
    begin
      for (int i = 0; i < 4; i++) begin
        u_jtag.scan_ir(TAP_IR_ADDRESS, captured);
        u_jtag.scan_dr(16, REG_SCRATCH, out);
        u_jtag.scan_ir(TAP_IR_WRITE, captured);
        u_jtag.tms_sequence('{1, 0, 0});
        for (int b = 0; b < 20; b++) begin
          bit tdo_bit;
          u_jtag.clock_bit(1'b0, 1'($urandom()), tdo_bit);
        end
        if (i % 2 == 0) u_jtag.trst_then_edge($urandom_range(40, 3));
        else u_jtag.tms_sequence('{1, 1, 1, 1, 1, 0});
        u_jtag.scan_dr(32, '0, out);
        check(out === SPEC_IDCODE, $sformatf("IDCODE after the TAP reset %08x", out));
        expect_reg(REG_SCRATCH);
        write_reg(REG_SCRATCH, 32'(i + 1) * 32'h0101_0101);
        expect_reg(REG_SCRATCH);
      end
      upsets_running = 0;
    end
  join
  wait_bx(40);
  expect_counters();
  finish_test(1);
endtask

task automatic corr_upsets_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corr_tmr_force":
    fork
      test_corr_tmr_force();
    join
    "corr_tmr_control":
    fork
      test_corr_tmr_control();
    join
    "corr_upset_clear":
    fork
      test_corr_upset_clear();
    join
    "corr_reset_mid":
    fork
      test_corr_reset_mid();
    join
    "corr_reset_one_edge":
    fork
      test_corr_reset_one_edge();
    join
    "corr_trst_mid":
    fork
      test_corr_trst_mid();
    join
    default: handled = 0;
  endcase
endtask
