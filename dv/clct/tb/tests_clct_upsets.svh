// upset flag clear timing, resets of one clock edge and forced single copies

localparam int CLCT_STATUS_UPSET = 1;
localparam int CLCT_COMMAND_CLEAR_UPSET = 0;

logic [31:0] upsets_value;
bit upsets_traffic_on = 0;

`include "lia_tb_force.svh"
`LIA_TB_FORCE_STATE(32)

// forced registers
localparam int UPSETS_SCRATCH = 0;
localparam int UPSETS_TRIG_CTRL = 1;
localparam int UPSETS_ORBIT = 2;
localparam int UPSETS_HOLD_VALID = 3;
localparam int UPSETS_WRITE_REQUEST = 4;
localparam int UPSETS_PHASE = 5;
localparam int UPSETS_BXN = 6;

`LIA_TB_FLIP_AGENT(UPSETS_SCRATCH, dut.u_cfg.u_regs.u_scratch)
`LIA_TB_FLIP_AGENT(UPSETS_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl)
`LIA_TB_FLIP_AGENT(UPSETS_ORBIT, dut.u_cfg.u_regs.u_fast.u_orbit)
`LIA_TB_FLIP_AGENT(UPSETS_HOLD_VALID, dut.u_cfg.u_access.u_hold.u_valid)
`LIA_TB_FLIP_AGENT(UPSETS_WRITE_REQUEST, dut.u_cfg.u_access.u_tap.u_wr_req)
`LIA_TB_FORCE_AGENT(UPSETS_SCRATCH, dut.u_cfg.u_regs.u_scratch)
`LIA_TB_FORCE_AGENT(UPSETS_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl)
`LIA_TB_FORCE_AGENT(UPSETS_PHASE, dut.u_fast.u_phase)
`LIA_TB_FORCE_AGENT(UPSETS_BXN, dut.u_fast.u_bxn)

// one copy flipped for the cycle in which the macro's negedge falls
`define LIA_CLCT_TB_UPSET_COPY(unit, copy, path, bit_index, cycle_var) \
    begin \
      @(negedge clk); \
      upsets_value = '0; \
      upsets_value[$bits(path)-1:0] = path; \
      upsets_value[(bit_index)%$bits(path)] ^= 1'b1; \
      `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_FLIP, upsets_value) \
      cycle_var = cycle; \
      #1; \
    end

`define LIA_CLCT_TB_UPSET_ANY_COPY(unit, path, copy, bit_index, cycle_var) \
    case (copy) \
      0: `LIA_CLCT_TB_UPSET_COPY(unit, 0, path.u_copy_a.copy_r, bit_index, cycle_var) \
      1: `LIA_CLCT_TB_UPSET_COPY(unit, 1, path.u_copy_b.copy_r, bit_index, cycle_var) \
      default: `LIA_CLCT_TB_UPSET_COPY(unit, 2, path.u_copy_c.copy_r, bit_index, cycle_var) \
    endcase

task automatic upsets_traffic();
  while (upsets_traffic_on) traffic(1, 25);
endtask

// one copy of SCRATCH, TRIG_CTRL or ORBIT flipped for the cycle given
task automatic upsets_flip(int unit, longint target, output int at);
  int copy = $urandom_range(2, 0);
  int bit_index = $urandom_range(31, 0);
  do @(negedge clk); while (cycle < target - 1);
  case (unit)
    0: `LIA_CLCT_TB_UPSET_ANY_COPY(UPSETS_SCRATCH, dut.u_cfg.u_regs.u_scratch, copy, bit_index, at)
    1:
    `LIA_CLCT_TB_UPSET_ANY_COPY(UPSETS_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl, copy, bit_index, at)
    default:
    `LIA_CLCT_TB_UPSET_ANY_COPY(UPSETS_ORBIT, dut.u_cfg.u_regs.u_fast.u_orbit, copy, bit_index, at)
  endcase
  sb.upsets(1);
  check(at == target, $sformatf("upset in cycle %0d, aimed at %0d", at, target));
endtask

// The flag read afterwards is set exactly when the correction came in the cycle of the clear or
// later, and CNT_UPSET counts every correction.
task automatic test_clct_upset_clear_timing();
  int offsets[8] = '{-9, -5, -2, -1, 0, 1, 2, 7};
  int rounds[$];
  int corrections = 0;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  if (write_span < 0) calibrate_writes();
  write_reg(ADDR_CNT_UPSET, '0);
  foreach (offsets[i]) begin
    rounds.push_back(offsets[i]);
    rounds.push_back(offsets[i]);
  end
  rounds.shuffle();
  traffic(40, 25);

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      foreach (rounds[i]) begin
        longint landing;
        int at;
        bit expected;
        bit [31:0] status;
        bit [31:0] count;
        landing = current_bx() + 200;
        fork
          write_at(ADDR_COMMAND, 32'h1 << CLCT_COMMAND_CLEAR_UPSET, landing);
          upsets_flip(i % 3, 8 * landing + rounds[i], at);
        join
        landing  = sb.last_write_bx;
        expected = at >= 8 * landing;
        corrections++;
        wait_bx(2);
        read_reg(ADDR_STATUS, status);
        check(status[CLCT_STATUS_UPSET] === expected, $sformatf(
              "upset flag %b after a correction in cycle %0d and a clear in cycle %0d, expected %b",
              status[CLCT_STATUS_UPSET],
              at,
              8 * landing,
              expected
              ));
        check(sb.read(ADDR_STATUS) == status, $sformatf(
              "STATUS %08x, model %08x", status, sb.read(ADDR_STATUS)));
        read_reg(ADDR_CNT_UPSET, count);
        check(count === 32'(corrections), $sformatf(
              "CNT_UPSET %0d after %0d corrections", count, corrections));
        check(sb.read(ADDR_CNT_UPSET) == 32'(corrections), $sformatf(
              "model CNT_UPSET %0d after %0d corrections", sb.read(ADDR_CNT_UPSET), corrections));
        wait_bx($urandom_range(20, 2));
      end
      upsets_traffic_on = 0;
    end
  join
  drain();
  expect_reg(ADDR_STATUS);
  expect_reg(ADDR_CNT_UPSET);
  finish_test(1);
endtask

// i_rst_n low for the one rising edge that ends a cycle of the given phase, with a BX0 from cycle 0
// when asked
task automatic upsets_one_edge_reset(int phase, bit bx0_first);
  do @(negedge clk); while ((cycle + 1) % 8 != phase);
  reset_left = 1;
  @(negedge clk);
  check(rst_n === 1'b0 && cycle == -1, $sformatf("i_rst_n %b in the reset cycle", rst_n));
  $display("reset of one edge in phase %0d, reset cycle at time %0t", phase, $time);
  if (bx0_first) strobes.pulse(STROBE_BX0, 0, 4);
  @(negedge clk);
  check(rst_n === 1'b1 && cycle == 0, $sformatf("i_rst_n %b in cycle %0d", rst_n, cycle));
  check(clct === '0 && jtag_tdo_en === 1'b0 && bx_strobe === 1'b1, $sformatf(
        "after a reset of one edge in phase %0d: o_clct %010x, o_tdo_en %b, o_bx_strobe %b",
        phase,
        clct,
        jtag_tdo_en,
        bx_strobe
        ));
  forget_settings();
endtask

// traffic and a set upset flag, then a reset of one edge in each phase in turn, then traffic again
task automatic test_clct_reset_one_edge();
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  for (int phase = 0; phase < 8; phase++) begin
    bit [31:0] data;
    bit tdo_bit;
    int at;
    bit bx0_first;
    bx0_first = phase % 2 == 0;

    // state to be reset
    write_reg(ADDR_SCRATCH, $urandom() | 32'h1);
    write_reg(ADDR_TRIG_CTRL, 32'h0013_0303);
    traffic(60, 25);
    upsets_flip(0, cycle + 4, at);
    read_reg(ADDR_STATUS, data);
    check(data[CLCT_STATUS_UPSET] === 1'b1, $sformatf("STATUS %08x without the upset flag", data));
    traffic(6 + $urandom_range(8, 0), 25);

    // TAP left in Shift-DR in odd phases
    if (phase % 2 == 1) begin
      u_jtag.goto_idle();
      u_jtag.tms_sequence('{1, 0, 0});
      repeat (5) u_jtag.clock_bit(1'b0, 1'($urandom()), tdo_bit);
      check(jtag_tdo_en === 1'b1, "TAP not in Shift-DR before the reset");
    end

    upsets_one_edge_reset(phase, bx0_first);

    u_jtag.scan_dr(32, '0, data);
    check(data === IDCODE, $sformatf("IDCODE %08x after a reset in phase %0d", data, phase));
    read_reg(ADDR_SCRATCH, data);
    check(data === spec_reg(ADDR_SCRATCH).reset, $sformatf(
          "SCRATCH %08x after a reset in phase %0d", data, phase));
    expect_reg(ADDR_SCRATCH);
    read_reg(ADDR_TRIG_CTRL, data);
    check(data === TRIG_CTRL_DEFAULT, $sformatf(
          "TRIG_CTRL %08x after a reset in phase %0d", data, phase));
    expect_reg(ADDR_TRIG_CTRL);
    read_reg(ADDR_STATUS, data);
    check(data[CLCT_STATUS_UPSET] === 1'b0, $sformatf(
          "STATUS %08x keeps the upset flag after a reset in phase %0d", data, phase));
    expect_reg(ADDR_STATUS);
    read_reg(ADDR_CNT_UPSET, data);
    check(data === 32'h0, $sformatf("CNT_UPSET %0d after a reset in phase %0d", data, phase));
    expect_reg(ADDR_CNT_UPSET);
    traffic(80, 25);
  end
  drain();
  finish_test(1);
endtask

// a forced voter output or load enable of one copy, as seen in the cycles that follow
typedef struct {
  bit wrong;
  bit held;
  bit agree;
} upsets_force_t;

`define LIA_CLCT_TB_COPIES_AGREE(path) \
    (path.u_copy_a.copy_r === path.u_copy_b.copy_r && path.u_copy_b.copy_r === path.u_copy_c.copy_r)

// The voter output of one copy with one bit flipped (kind 0), or its load enable asserted (kind 1),
// from a falling edge to the next, so that exactly one rising edge sees it. The output vote is
// compared with an untouched copy until the copies are compared again one edge later.
`define LIA_CLCT_TB_COPY_FORCE(unit, copy, path, forced, other, width, kind, bit_index, result) \
    begin \
      upsets_value = '0; \
      upsets_value[width-1:0] = path.forced.vote; \
      upsets_value[bit_index] ^= 1'b1; \
      if ((kind) == 0) `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_VOTE, upsets_value) \
      else `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_LOAD, upsets_value) \
      #1; \
      result.held = path.o_q === path.other.copy_r; \
      @(negedge clk); \
      `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_RELEASE, upsets_value) \
      #1; \
      result.wrong = path.forced.copy_r !== path.other.copy_r; \
      result.held &= path.o_q === path.other.copy_r; \
      @(negedge clk); \
      result.held &= path.o_q === path.other.copy_r; \
      result.agree = `LIA_CLCT_TB_COPIES_AGREE(path); \
    end

`define LIA_CLCT_TB_COPY_FORCE_ANY(unit, path, width, copy, kind, bit_index, result) \
    case (copy) \
      0: \
      `LIA_CLCT_TB_COPY_FORCE(unit, 0, path, u_copy_a, u_copy_b, width, kind, bit_index, result) \
      1: \
      `LIA_CLCT_TB_COPY_FORCE(unit, 1, path, u_copy_b, u_copy_c, width, kind, bit_index, result) \
      default: \
      `LIA_CLCT_TB_COPY_FORCE(unit, 2, path, u_copy_c, u_copy_a, width, kind, bit_index, result) \
    endcase

function automatic void upsets_force_check(upsets_force_t result, string name, int copy, int kind);
  string what = (kind == 0) ? "voter output" : "load enable";
  check(result.wrong, $sformatf(
        "%s copy %0d %s forced for one edge left the copy unchanged", name, copy, what));
  check(result.held, $sformatf(
        "%s output vote moved after copy %0d %s was forced for one edge", name, copy, what));
  check(result.agree, $sformatf(
        "%s copy %0d not corrected one edge after its %s was forced", name, copy, what));
endfunction

`define LIA_CLCT_TB_FAST_AGREE \
    (`LIA_CLCT_TB_COPIES_AGREE(dut.u_fast.u_phase) && \
     `LIA_CLCT_TB_COPIES_AGREE(dut.u_fast.u_bx_free) && \
     `LIA_CLCT_TB_COPIES_AGREE(dut.u_fast.u_dating) && \
     `LIA_CLCT_TB_COPIES_AGREE(dut.u_fast.u_bxn) && \
     `LIA_CLCT_TB_COPIES_AGREE(dut.u_fast.u_l1a_count) && \
     `LIA_CLCT_TB_COPIES_AGREE(dut.u_fast.u_cand))

// The voter output and the load enable of each copy of TRIG_CTRL and SCRATCH forced for one edge
// under traffic. A forced load enable takes the held data of the last write, the zero of the
// CNT_UPSET clear. Every correction is counted.
task automatic test_clct_tmr_vote_load();
  bit [31:0] status;
  int corrections = 0;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  write_reg(ADDR_SCRATCH, $urandom() | 32'h1);
  write_reg(ADDR_CNT_UPSET, '0);
  check(dut.u_cfg.u_access.o_apply_data === '0, $sformatf(
        "held write data %08x after the CNT_UPSET clear", dut.u_cfg.u_access.o_apply_data));
  traffic(40, 25);

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      for (int round = 0; round < 12; round++) begin
        upsets_force_t result;
        int copy = round % 3;
        int kind = (round / 2) % 2;
        repeat ($urandom_range(60, 5)) @(negedge clk);
        if (round % 2 == 0) begin
          `LIA_CLCT_TB_COPY_FORCE_ANY(UPSETS_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl,
                                      $bits(dut.u_cfg.u_regs.u_trig_ctrl.o_q), copy, kind,
                                      $urandom_range($bits(dut.u_cfg.u_regs.u_trig_ctrl.o_q) - 1,
                                                     0), result)
          upsets_force_check(result, "TRIG_CTRL", copy, kind);
        end else begin
          `LIA_CLCT_TB_COPY_FORCE_ANY(UPSETS_SCRATCH, dut.u_cfg.u_regs.u_scratch, 32, copy, kind,
                                      $urandom_range(31, 0), result)
          upsets_force_check(result, "SCRATCH", copy, kind);
        end
        sb.upsets(1);
        corrections++;
      end
      upsets_traffic_on = 0;
    end
  join
  drain();
  expect_reg(ADDR_SCRATCH);
  expect_reg(ADDR_TRIG_CTRL);
  expect_reg(ADDR_CNT_UPSET);
  read_reg(ADDR_CNT_UPSET, status);
  check(status === 32'(corrections), $sformatf(
        "CNT_UPSET %0d after %0d corrections", status, corrections));
  expect_reg(ADDR_STATUS);
  read_reg(ADDR_STATUS, status);
  check(status[CLCT_STATUS_UPSET] === 1'b1, $sformatf("STATUS %08x without the upset flag", status
        ));
  finish_test(1);
endtask

// The voter output of each copy of the phase counter and the BX counter, and the load enable of
// each copy of the BX counter, forced for one edge under traffic. The BX counter is forced outside
// its loading phase, so that the forced copy takes a wrong value. Nothing is counted.
task automatic test_clct_tmr_control_vote_load();
  localparam logic [2:0] DATE_PHASE = 3'd3;
  bit [31:0] status;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  write_reg(ADDR_CNT_UPSET, '0);
  traffic(40, 25);

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      for (int round = 0; round < 9; round++) begin
        upsets_force_t result;
        int copy = round / 3;
        int target = round % 3;
        bit agree;
        repeat ($urandom_range(60, 5)) @(negedge clk);
        while (dut.u_fast.phase == DATE_PHASE) @(negedge clk);
        if (target == 0) begin
          `LIA_CLCT_TB_COPY_FORCE_ANY(UPSETS_PHASE, dut.u_fast.u_phase, 3, copy, 0,
                                      $urandom_range(2, 0), result)
          agree = `LIA_CLCT_TB_FAST_AGREE;
          upsets_force_check(result, "phase counter", copy, 0);
        end else begin
          `LIA_CLCT_TB_COPY_FORCE_ANY(UPSETS_BXN, dut.u_fast.u_bxn, 12, copy, target - 1,
                                      $urandom_range(11, 0), result)
          agree = `LIA_CLCT_TB_FAST_AGREE;
          upsets_force_check(result, "BX counter", copy, target - 1);
        end
        check(agree, $sformatf(
              "fast control copies differ two edges after a force of copy %0d", copy));
      end
      upsets_traffic_on = 0;
    end
  join
  drain();
  expect_reg(ADDR_CNT_UPSET);
  expect_reg(ADDR_STATUS);
  read_reg(ADDR_STATUS, status);
  check(status[CLCT_STATUS_UPSET] === 1'b0, $sformatf(
        "STATUS %08x has the upset flag after control forces", status));
  finish_test(1);
endtask

// one copy of the TAP write request or of the hold's pending flag flipped once it is high
`define LIA_CLCT_TB_FLIP_HIGH(unit, path, copy, cycle_var) \
    case (copy) \
      0: begin \
        wait (path.u_copy_a.copy_r === 1'b1); \
        `LIA_CLCT_TB_UPSET_COPY(unit, 0, path.u_copy_a.copy_r, 0, cycle_var) \
      end \
      1: begin \
        wait (path.u_copy_b.copy_r === 1'b1); \
        `LIA_CLCT_TB_UPSET_COPY(unit, 1, path.u_copy_b.copy_r, 0, cycle_var) \
      end \
      default: begin \
        wait (path.u_copy_c.copy_r === 1'b1); \
        `LIA_CLCT_TB_UPSET_COPY(unit, 2, path.u_copy_c.copy_r, 0, cycle_var) \
      end \
    endcase

// One copy of the TAP write request or of the write hold's pending flag flipped under traffic, either
// while idle after a clear of CNT_PRETRIG or while a write of SCRATCH is under way. No write may be
// lost or replayed, which a second clear of CNT_PRETRIG would show, and nothing is counted.
task automatic test_clct_tmr_write_request();
  bit [31:0] status;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  write_reg(ADDR_CNT_UPSET, '0);
  traffic(40, 25);
  for (int round = 0; round < 12; round++) begin
    int at;
    int copy = round % 3;
    bit pending = (round / 3) % 2 == 1;
    bit writing = round >= 6;
    string name = pending ? "pending flag" : "write request";
    if (writing) begin
      bit [31:0] value = $urandom();
      fork
        write_reg(ADDR_SCRATCH, value);
        if (pending)
          `LIA_CLCT_TB_FLIP_HIGH(UPSETS_HOLD_VALID, dut.u_cfg.u_access.u_hold.u_valid, copy, at)
        else
          `LIA_CLCT_TB_FLIP_HIGH(UPSETS_WRITE_REQUEST, dut.u_cfg.u_access.u_tap.u_wr_req, copy, at)
      join
      expect_reg(ADDR_SCRATCH);
      read_reg(ADDR_SCRATCH, status);
      check(status === value, $sformatf(
            "SCRATCH %08x after a write of %08x met a flip of %s copy %0d in cycle %0d",
            status,
            value,
            name,
            copy,
            at
            ));
    end else begin
      bit applied = 0;
      write_reg(ADDR_CNT_PRETRIG, '0);
      traffic(4, 60);
      if (pending)
        `LIA_CLCT_TB_UPSET_ANY_COPY(UPSETS_HOLD_VALID, dut.u_cfg.u_access.u_hold.u_valid, copy, 0,
                                    at)
      else
        `LIA_CLCT_TB_UPSET_ANY_COPY(UPSETS_WRITE_REQUEST, dut.u_cfg.u_access.u_tap.u_wr_req, copy,
                                    0, at)
      repeat (24) begin
        @(negedge clk);
        applied |= dut.u_cfg.u_access.o_apply !== 1'b0;
        applied |= dut.u_cfg.u_access.o_apply_copies !== 3'b000;
      end
      check(!applied, $sformatf(
            "write applied after %s copy %0d was set in cycle %0d", name, copy, at));
      traffic(4, 60);

      // A read under traffic returns the count at its capture, which the model has passed by the
      // end of the scan, so the chamber is quiet for the read.
      drain(20);
      expect_reg(ADDR_CNT_PRETRIG);
      chamber.noise_on = 1;
    end
    check(`LIA_CLCT_TB_COPIES_AGREE(dut.u_cfg.u_access.u_tap.u_wr_req) &&
          `LIA_CLCT_TB_COPIES_AGREE(dut.u_cfg.u_access.u_hold.u_valid), $sformatf(
          "%s copies differ after the flip of copy %0d in cycle %0d", name, copy, at));
    traffic($urandom_range(20, 4), 25);
  end
  drain();
  expect_reg(ADDR_CNT_UPSET);
  expect_reg(ADDR_CNT_PRETRIG);
  expect_reg(ADDR_STATUS);
  read_reg(ADDR_STATUS, status);
  check(status[CLCT_STATUS_UPSET] === 1'b0, $sformatf(
        "STATUS %08x has the upset flag after write request flips", status));
  finish_test(1);
endtask

task automatic clct_upsets_test(string name, output bit handled);
  handled = 1;
  case (name)
    "clct_upset_clear_timing":
    fork
      test_clct_upset_clear_timing();
    join
    "clct_reset_one_edge":
    fork
      test_clct_reset_one_edge();
    join
    "clct_tmr_vote_load":
    fork
      test_clct_tmr_vote_load();
    join
    "clct_tmr_control_vote_load":
    fork
      test_clct_tmr_control_vote_load();
    join
    "clct_tmr_write_request":
    fork
      test_clct_tmr_write_request();
    join
    default: handled = 0;
  endcase
endtask
