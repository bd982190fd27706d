// upset flag clear timing, resets of one clock edge and forced single copies

localparam bit [31:0] IDCODE_VALUE = 32'h1A1C_7001;
localparam bit [31:0] TRIG_CTRL_RESET = 32'h0002_4342;
localparam int STATUS_UPSET = 8;

// cycles from the start of a register write from Run-Test/Idle to the sample of its falling TCK
int upsets_write_lead = -1;
bit upsets_traffic_on = 0;

task automatic upsets_measure_lead();
  int previous = u_sb.last_write_bx;
  int start;
  u_jtag.goto_idle();
  @(posedge clk);
  start = cycle;
  u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, 32'h0C1E_A4ED);
  wait (u_sb.last_write_bx != previous);
  upsets_write_lead = u_sb.last_write_cycle - start;
  wait_bx(3);
endtask

task automatic upsets_traffic();
  while (upsets_traffic_on) traffic(1, 20, 5);
endtask

// one copy of SCRATCH, TRIG_CTRL or ORBIT flipped for the cycle given
task automatic upsets_flip(int unit, int target, output int at);
  int widths[3] = '{32, 16, 24};
  int copy = $urandom_range(2, 0);
  int bit_index = $urandom_range(widths[unit] - 1, 0);
  do @(negedge clk); while (cycle < target - 1);
  case (unit)
    0: `LIA_TB_UPSET_ANY(FORCE_SCRATCH, dut.u_cfg.u_regs.u_scratch, 32, copy, bit_index, at)
    1: `LIA_TB_UPSET_ANY(FORCE_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl, 16, copy, bit_index, at)
    default: `LIA_TB_UPSET_ANY(FORCE_ORBIT, dut.u_cfg.u_regs.u_fast.u_orbit, 24, copy, bit_index, at)
  endcase
  u_sb.upset_event(at, 1);
  check(at == target, $sformatf("upset in cycle %0d, aimed at %0d", at, target));
endtask

// a clear of the upset flag, and one correction offset cycles from the cycle in which it acts
task automatic upsets_clear_round(int offset, int unit, output int at, output int clear_cycle);
  int previous = u_sb.last_write_bx;
  int start;
  int landing;
  int margin = $urandom_range(6, 2);
  // The lead can vary by a cycle, so the falling TCK is aimed away from the BX boundaries.
  @(posedge clk);
  while ((cycle + upsets_write_lead + 5) % 8 != margin) @(posedge clk);
  start = cycle;
  landing = (start + upsets_write_lead + 12) / 8;
  clear_cycle = 8 * landing;
  fork
    u_jtag.reg_write(u_sb.regs.ADDR_COMMAND, 32'h1 << u_sb.regs.COMMAND_CLEAR_UPSET);
    upsets_flip(unit, clear_cycle + offset, at);
  join
  check(u_sb.last_write_bx == landing && u_sb.last_write_bx != previous, $sformatf(
        "clear in effect from BX %0d, aimed at BX %0d", u_sb.last_write_bx, landing));
  clear_cycle = 8 * u_sb.last_write_bx;
endtask

// The flag read afterwards is set exactly when the correction came in the cycle of the clear or
// later, and CNT_UPSET counts every correction.
task automatic test_cfg_upset_clear_timing();
  int offsets[8] = '{-9, -5, -2, -1, 0, 1, 2, 7};
  int rounds[$];
  int corrections = 0;
  chamber.noise_on = 1;
  upsets_measure_lead();
  check(upsets_write_lead > 0, $sformatf("write lead of %0d cycles", upsets_write_lead));
  clear_counters();
  foreach (offsets[i]) begin
    rounds.push_back(offsets[i]);
    rounds.push_back(offsets[i]);
  end
  rounds.shuffle();
  traffic(40, 20, 5);

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      foreach (rounds[i]) begin
        int at;
        int clear_cycle;
        bit expected;
        bit [31:0] status;
        bit [31:0] count;
        upsets_clear_round(rounds[i], i % 3, at, clear_cycle);
        expected = at >= clear_cycle;
        corrections++;
        wait_bx(2);
        read_reg(u_sb.regs.ADDR_STATUS, status);
        check(status[STATUS_UPSET] === expected, $sformatf(
              "upset flag %b after a correction in cycle %0d and a clear in cycle %0d, expected %b",
              status[STATUS_UPSET],
              at,
              clear_cycle,
              expected
              ));
        check(u_sb.upset_at(cycle) == expected, $sformatf(
              "model upset flag %b after a correction %0d cycles from the clear",
              u_sb.upset_at(
                  cycle
              ),
              at - clear_cycle
              ));
        read_reg(u_sb.regs.ADDR_CNT_UPSET, count);
        check(count === 32'(corrections), $sformatf(
              "CNT_UPSET %0d after %0d corrections", count, corrections));
        check(u_sb.counter_expected(u_sb.regs.ADDR_CNT_UPSET) == 32'(corrections), $sformatf(
              "model CNT_UPSET %0d after %0d corrections",
              u_sb.counter_expected(
                  u_sb.regs.ADDR_CNT_UPSET
              ),
              corrections
              ));
        wait_bx($urandom_range(20, 2));
      end
      upsets_traffic_on = 0;
    end
  join
  drain();
  expect_counters();
  finish_test(1, 1);
endtask

// i_rst_n low for the one rising edge that ends a cycle of the given phase, with an L1A from
// cycle 0 when asked
task automatic upsets_one_edge_reset(int phase, bit l1a_first);
  do @(negedge clk); while ((cycle + 1) % 8 != phase);
  reset_left = 1;
  @(negedge clk);
  check(rst_n === 1'b0 && cycle == -1, $sformatf("i_rst_n %b in the reset cycle", rst_n));
  $display("reset of one edge in phase %0d, reset cycle at time %0t", phase, $time);
  if (l1a_first) strobes.pulse(STROBE_L1A, 0, 4);
  @(negedge clk);
  check(rst_n === 1'b1 && cycle == 0, $sformatf("i_rst_n %b in cycle %0d", rst_n, cycle));
  check(lct === '0 && busy === 1'b0 && jtag_tdo_en === 1'b0 && daq_valid === 1'b0, $sformatf(
        "after a reset of one edge in phase %0d: o_lct %08x, o_busy %b, o_tdo_en %b, o_daq_valid %b",
        phase,
        lct,
        busy,
        jtag_tdo_en,
        daq_valid
        ));
endtask

// traffic and a set upset flag, then a reset of one edge in each phase in turn, then traffic again
task automatic test_reset_one_edge();
  chamber.noise_on = 1;
  for (int phase = 0; phase < 8; phase++) begin
    bit [31:0] data;
    bit tdo_bit;
    int at;
    bit l1a_first;
    l1a_first = phase % 2 == 0;

    // state to be reset
    write_reg(u_sb.regs.ADDR_SCRATCH, $urandom() | 32'h1);
    write_reg(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_4343);
    for (int i = 0; i < 12; i++) l1a_at(current_bx() + 3 + 3 * i, $urandom_range(7, 0));
    traffic(60, 20, 0);
    upsets_flip(0, cycle + 4, at);
    read_reg(u_sb.regs.ADDR_STATUS, data);
    check(data[STATUS_UPSET] === 1'b1, $sformatf("STATUS %08x without the upset flag", data));
    for (int i = 0; i < 6; i++) l1a_at(current_bx() + 3 + 3 * i, $urandom_range(7, 0));
    traffic(6 + $urandom_range(8, 0), 20, 0);

    // TAP left in Shift-DR in odd phases
    if (phase % 2 == 1) begin
      u_jtag.goto_idle();
      u_jtag.tms_sequence('{1, 0, 0});
      repeat (5) u_jtag.clock_bit(1'b0, 1'($urandom()), tdo_bit);
      check(jtag_tdo_en === 1'b1, "TAP not in Shift-DR before the reset");
    end

    upsets_one_edge_reset(phase, l1a_first);

    u_jtag.scan_dr(32, '0, data);
    check(data === IDCODE_VALUE, $sformatf("IDCODE %08x after a reset in phase %0d", data, phase));
    read_reg(u_sb.regs.ADDR_SCRATCH, data);
    check(data === 32'h0, $sformatf("SCRATCH %08x after a reset in phase %0d", data, phase));
    expect_config(u_sb.regs.ADDR_SCRATCH);
    read_reg(u_sb.regs.ADDR_TRIG_CTRL, data);
    check(data === TRIG_CTRL_RESET, $sformatf(
          "TRIG_CTRL %08x after a reset in phase %0d", data, phase));
    expect_config(u_sb.regs.ADDR_TRIG_CTRL);
    read_reg(u_sb.regs.ADDR_STATUS, data);
    check(data[STATUS_UPSET] === 1'b0, $sformatf(
          "STATUS %08x keeps the upset flag after a reset in phase %0d", data, phase));
    read_reg(u_sb.regs.ADDR_CNT_UPSET, data);
    check(data === 32'h0, $sformatf("CNT_UPSET %0d after a reset in phase %0d", data, phase));
    expect_counter(u_sb.regs.ADDR_CNT_UPSET);

    traffic(80, 20, 6);
    if (l1a_first)
      check(u_sb.fast.l1a_bx.size() > 0 && u_sb.fast.l1a_bx[0] == 0, $sformatf(
            "L1A of cycle 0 not in the model after a reset in phase %0d", phase));
  end
  drain();
  expect_counters();
  finish_test(1, 1);
endtask

// a forced voter output or load enable of one copy, as seen in the cycles that follow
typedef struct {
  bit wrong;
  bit held;
  bit agree;
} copy_force_t;

// The voter output of one copy with one bit flipped (kind 0), or its load enable asserted (kind 1),
// from a falling edge to the next, so that exactly one rising edge sees it. The output vote is
// compared with an untouched copy until the copies are compared again one edge later.
`define LIA_TB_COPY_FORCE(unit, copy, path, forced, other, width, kind, bit_index, cycle_var, \
                          result) \
    begin \
      upset_value = '0; \
      upset_value[width-1:0] = path.forced.vote; \
      upset_value[bit_index] ^= 1'b1; \
      if ((kind) == 0) `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_VOTE, upset_value) \
      else `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_LOAD, upset_value) \
      cycle_var = cycle + 1; \
      #1; \
      result.held = path.o_q === path.other.copy_r; \
      @(negedge clk); \
      `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_RELEASE, upset_value) \
      #1; \
      result.wrong = path.forced.copy_r !== path.other.copy_r; \
      result.held &= path.o_q === path.other.copy_r; \
      @(negedge clk); \
      result.held &= path.o_q === path.other.copy_r; \
      result.agree = `LIA_TB_COPIES_AGREE(path); \
    end

`define LIA_TB_COPY_FORCE_ANY(unit, path, width, copy, kind, bit_index, cycle_var, result) \
    case (copy) \
      0: \
      `LIA_TB_COPY_FORCE(unit, 0, path, u_copy_a, u_copy_b, width, kind, bit_index, cycle_var, \
                         result) \
      1: \
      `LIA_TB_COPY_FORCE(unit, 1, path, u_copy_b, u_copy_c, width, kind, bit_index, cycle_var, \
                         result) \
      default: \
      `LIA_TB_COPY_FORCE(unit, 2, path, u_copy_c, u_copy_a, width, kind, bit_index, cycle_var, \
                         result) \
    endcase

function automatic void copy_force_check(copy_force_t result, string name, int copy, int kind,
                                         int at);
  string what = (kind == 0) ? "voter output" : "load enable";
  check(result.wrong, $sformatf(
        "%s copy %0d %s forced for the edge before cycle %0d left the copy unchanged",
        name,
        copy,
        what,
        at
        ));
  check(result.held, $sformatf(
        "%s output vote moved after copy %0d %s was forced for the edge before cycle %0d",
        name,
        copy,
        what,
        at
        ));
  check(result.agree, $sformatf(
        "%s copy %0d not corrected one edge after its %s was forced", name, copy, what));
endfunction

`define LIA_TB_FAST_AGREE \
    (`LIA_TB_COPIES_AGREE(dut.u_fast.u_phase) && `LIA_TB_COPIES_AGREE(dut.u_fast.u_bx_free) && \
     `LIA_TB_COPIES_AGREE(dut.u_fast.u_dating) && `LIA_TB_COPIES_AGREE(dut.u_fast.u_bxn) && \
     `LIA_TB_COPIES_AGREE(dut.u_fast.u_l1a_count) && `LIA_TB_COPIES_AGREE(dut.u_fast.u_cand))

// The voter output and the load enable of each copy of TRIG_CTRL and SCRATCH forced for one edge
// under traffic. A forced load enable takes the held data of the last write, the zero of a counter
// clear. Every correction is counted.
task automatic test_cfg_tmr_vote_load();
  bit [31:0] scratch = $urandom() | 32'h1;
  bit [31:0] status;
  bit [31:0] count;
  int corrections = 0;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_SCRATCH, scratch);
  clear_counters();
  check(dut.u_cfg.u_access.o_apply_data === '0, $sformatf(
        "held write data %08x after the counter clears", dut.u_cfg.u_access.o_apply_data));
  traffic(40, 20, 8);

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      for (int round = 0; round < 12; round++) begin
        copy_force_t result;
        int at;
        int copy = round % 3;
        int kind = (round / 2) % 2;
        repeat ($urandom_range(60, 5)) @(negedge clk);
        if (round % 2 == 0) begin
          `LIA_TB_COPY_FORCE_ANY(FORCE_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl, 16, copy, kind,
                                 $urandom_range(15, 0), at, result)
          copy_force_check(result, "TRIG_CTRL", copy, kind, at);
        end else begin
          `LIA_TB_COPY_FORCE_ANY(FORCE_SCRATCH, dut.u_cfg.u_regs.u_scratch, 32, copy, kind,
                                 $urandom_range(31, 0), at, result)
          copy_force_check(result, "SCRATCH", copy, kind, at);
        end
        u_sb.upset_event(at, 1);
        corrections++;
      end
      upsets_traffic_on = 0;
    end
  join
  drain();
  expect_config(u_sb.regs.ADDR_SCRATCH);
  expect_config(u_sb.regs.ADDR_TRIG_CTRL);
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  read_reg(u_sb.regs.ADDR_CNT_UPSET, count);
  check(count === 32'(corrections), $sformatf(
        "CNT_UPSET %0d after %0d corrections", count, corrections));
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_UPSET] === 1'b1, $sformatf("STATUS %08x without the upset flag", status));
  finish_test(1, 1);
endtask

// The voter output of each copy of the phase counter and the BX counter, and the load enable of
// each copy of the BX counter, forced for one edge under traffic. The BX counter is forced outside
// its loading phase, so that the forced copy takes a wrong value. Nothing is counted.
task automatic test_cfg_tmr_control_vote_load();
  localparam logic [2:0] DATE_PHASE = 3'd3;
  bit [31:0] status;
  chamber.noise_on = 1;
  clear_counters();
  traffic(40, 20, 8);

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      for (int round = 0; round < 9; round++) begin
        copy_force_t result;
        int at;
        int copy = round / 3;
        int target = round % 3;
        bit agree;
        repeat ($urandom_range(60, 5)) @(negedge clk);
        while (dut.u_fast.phase == DATE_PHASE) @(negedge clk);
        if (target == 0) begin
          `LIA_TB_COPY_FORCE_ANY(FORCE_PHASE, dut.u_fast.u_phase, 3, copy, 0, $urandom_range(2, 0),
                                 at, result)
          agree = `LIA_TB_FAST_AGREE;
          copy_force_check(result, "phase counter", copy, 0, at);
        end else begin
          `LIA_TB_COPY_FORCE_ANY(FORCE_BXN, dut.u_fast.u_bxn, 12, copy, target - 1,
                                 $urandom_range(11, 0), at, result)
          agree = `LIA_TB_FAST_AGREE;
          copy_force_check(result, "BX counter", copy, target - 1, at);
        end
        check(agree, $sformatf(
              "fast control copies differ two edges after the force of cycle %0d", at - 1));
      end
      upsets_traffic_on = 0;
    end
  join
  drain();
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_UPSET] === 1'b0, $sformatf(
        "STATUS %08x has the upset flag after control forces", status));
  finish_test(1, 1);
endtask

// one copy of the TAP write request or of the hold's pending flag flipped once it is high
`define LIA_TB_FLIP_HIGH(unit, path, copy, cycle_var) \
    case (copy) \
      0: begin \
        wait (path.u_copy_a.copy_r === 1'b1); \
        `LIA_TB_UPSET(unit, 0, path.u_copy_a.copy_r, 1, 0, cycle_var) \
      end \
      1: begin \
        wait (path.u_copy_b.copy_r === 1'b1); \
        `LIA_TB_UPSET(unit, 1, path.u_copy_b.copy_r, 1, 0, cycle_var) \
      end \
      default: begin \
        wait (path.u_copy_c.copy_r === 1'b1); \
        `LIA_TB_UPSET(unit, 2, path.u_copy_c.copy_r, 1, 0, cycle_var) \
      end \
    endcase

// One copy of the TAP write request or of the write hold's pending flag flipped under traffic, either
// while idle after a clear of CNT_L1A or while a write of SCRATCH is under way. No write may be lost or
// replayed, which a second clear of CNT_L1A would show, and nothing is counted.
task automatic test_cfg_tmr_write_request();
  bit [31:0] status;
  chamber.noise_on = 1;
  clear_counters();
  traffic(40, 20, 8);
  for (int round = 0; round < 12; round++) begin
    int at;
    int copy = round % 3;
    bit pending = (round / 3) % 2 == 1;
    bit writing = round >= 6;
    string name = pending ? "pending flag" : "write request";
    if (writing) begin
      bit [31:0] value = $urandom();
      fork
        write_reg(u_sb.regs.ADDR_SCRATCH, value);
        if (pending)
          `LIA_TB_FLIP_HIGH(FORCE_HOLD_VALID, dut.u_cfg.u_access.u_hold.u_valid, copy, at)
        else `LIA_TB_FLIP_HIGH(FORCE_WRITE_REQUEST, dut.u_cfg.u_access.u_tap.u_wr_req, copy, at)
      join
      expect_config(u_sb.regs.ADDR_SCRATCH);
    end else begin
      bit applied = 0;
      u_jtag.reg_write(u_sb.regs.ADDR_CNT_L1A, '0);
      traffic(4, 20, 30);
      if (pending)
        `LIA_TB_UPSET_ANY(FORCE_HOLD_VALID, dut.u_cfg.u_access.u_hold.u_valid, 1, copy, 0, at)
      else
        `LIA_TB_UPSET_ANY(FORCE_WRITE_REQUEST, dut.u_cfg.u_access.u_tap.u_wr_req, 1, copy, 0, at)
      repeat (24) begin
        @(negedge clk);
        applied |= dut.u_cfg.u_access.o_apply !== 1'b0;
        applied |= dut.u_cfg.u_access.o_apply_copies !== 3'b000;
      end
      check(!applied, $sformatf(
            "write applied after %s copy %0d was set in cycle %0d", name, copy, at));
    end
    check(`LIA_TB_COPIES_AGREE(dut.u_cfg.u_access.u_tap.u_wr_req) &&
          `LIA_TB_COPIES_AGREE(dut.u_cfg.u_access.u_hold.u_valid), $sformatf(
          "%s copies differ after the flip of copy %0d in cycle %0d", name, copy, at));
    traffic($urandom_range(20, 4), 20, 8);
  end
  drain();
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_UPSET] === 1'b0, $sformatf(
        "STATUS %08x has the upset flag after write request flips", status));
  finish_test(1, 1);
endtask

task automatic upsets_test(string name, output bit handled);
  handled = 1;
  case (name)
    "cfg_upset_clear_timing":
    fork
      test_cfg_upset_clear_timing();
    join
    "reset_one_edge":
    fork
      test_reset_one_edge();
    join
    "cfg_tmr_vote_load":
    fork
      test_cfg_tmr_vote_load();
    join
    "cfg_tmr_control_vote_load":
    fork
      test_cfg_tmr_control_vote_load();
    join
    "cfg_tmr_write_request":
    fork
      test_cfg_tmr_write_request();
    join
    default: handled = 0;
  endcase
endtask
