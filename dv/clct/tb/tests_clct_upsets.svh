// upset flag clear timing and resets of one clock edge

localparam int CLCT_STATUS_UPSET = 1;
localparam int CLCT_COMMAND_CLEAR_UPSET = 0;

logic [31:0] upsets_value;
bit upsets_traffic_on = 0;

// one copy flipped for the cycle in which the macro's negedge falls
`define LIA_CLCT_TB_UPSET_COPY(path, bit_index, cycle_var) \
    begin \
      @(negedge clk); \
      upsets_value = '0; \
      upsets_value[$bits(path)-1:0] = path; \
      upsets_value[(bit_index)%$bits(path)] ^= 1'b1; \
      force path = upsets_value[$bits(path)-1:0]; \
      cycle_var = cycle; \
      #1; \
      release path; \
    end

`define LIA_CLCT_TB_UPSET_ANY_COPY(path, copy, bit_index, cycle_var) \
    case (copy) \
      0: `LIA_CLCT_TB_UPSET_COPY(path.u_copy_a.copy_r, bit_index, cycle_var) \
      1: `LIA_CLCT_TB_UPSET_COPY(path.u_copy_b.copy_r, bit_index, cycle_var) \
      default: `LIA_CLCT_TB_UPSET_COPY(path.u_copy_c.copy_r, bit_index, cycle_var) \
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
    0: `LIA_CLCT_TB_UPSET_ANY_COPY(dut.u_cfg.u_regs.u_scratch, copy, bit_index, at)
    1: `LIA_CLCT_TB_UPSET_ANY_COPY(dut.u_cfg.u_regs.u_trig_ctrl, copy, bit_index, at)
    default: `LIA_CLCT_TB_UPSET_ANY_COPY(dut.u_cfg.u_regs.u_orbit, copy, bit_index, at)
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
    default: handled = 0;
  endcase
endtask
