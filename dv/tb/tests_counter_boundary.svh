// counter clears around the BX in which a pre-trigger and an LCT are counted

// collision track at key 5 of slice 0, fired by test pulses
localparam bit [31:0] BOUNDARY_INJECT_CTRL = 32'h0000_0155;
localparam int BOUNDARY_FIRST = -3;
localparam int BOUNDARY_LAST = 10;

// One injected collision track per round, pre-triggered in BX n, and a clear of CNT_PRETRIG or
// CNT_LCT that takes effect in BX n + offset. The pre-trigger is counted in BX n + 2 and the LCT in
// its BX on o_lct, so a clear keeps each exactly when it takes effect in that BX or earlier.
task automatic boundary_round(int addr, int offset);
  int margin = $urandom_range(6, 2);
  int start;
  int landing;
  int pretrig;
  int output_bx;
  int drift = int'(u_sb.cfg.cfg.drift_delay);
  int counted_bx;
  bit [31:0] word;
  int word_pretrig;
  int found;
  int expected;
  int modelled;
  bit first;
  int previous = u_sb.last_write_bx;
  string name = u_sb.regs.name(addr);

  // the falling TCK is aimed away from the BX boundaries, because the lead can vary by a cycle
  @(posedge clk);
  while ((cycle + upsets_write_lead + 5) % 8 != margin) @(posedge clk);
  start = cycle;
  landing = (start + upsets_write_lead + 12) / 8;
  pretrig = landing - offset;
  output_bx = pretrig + drift + 4;
  check(pretrig - 1 > current_bx() + 4, $sformatf(
        "test pulse for BX %0d placed too late in BX %0d", pretrig - 1, current_bx()));

  // a test pulse of BX n - 1 fires the injector for BX n
  strobe_at(STROBE_TEST_PULSE, pretrig - 1, 1);
  u_jtag.reg_write(addr, '0);
  check(u_sb.last_write_bx == landing && u_sb.last_write_bx != previous, $sformatf(
        "clear of %s in effect from BX %0d, aimed at BX %0d", name, u_sb.last_write_bx, landing));
  while (current_bx() < output_bx + 4) wait_bx(1);

  // the counts of the track as the model found them
  first = u_sb.trigger.pretrig_keys.exists(pretrig - 1) &&
      u_sb.trigger.pretrig_keys[pretrig-1] == '0;
  first &= u_sb.trigger.pretrig_keys.exists(pretrig) && u_sb.trigger.pretrig_keys[pretrig] != '0;
  check(first, $sformatf("injected track not pre-triggered first in BX %0d", pretrig));
  check(u_sb.trigger.get_lct(output_bx, word, word_pretrig) && word_pretrig == pretrig && word[0],
        $sformatf("no LCT of pre-trigger BX %0d on o_lct in BX %0d", pretrig, output_bx));
  if (addr == u_sb.regs.ADDR_CNT_PRETRIG) begin
    counted_bx = pretrig + 2;
    found = 1;
  end else begin
    counted_bx = output_bx;
    found = int'(word[0]) + int'(word[16]);
  end
  expected = (counted_bx >= landing) ? found : 0;
  modelled = int'(u_sb.counter_expected(addr));
  check(modelled == expected, $sformatf(
        "model %s %0d after a clear in BX %0d and a count in BX %0d, expected %0d",
        name,
        modelled,
        landing,
        counted_bx,
        expected
        ));
  expect_counter(u_sb.regs.ADDR_CNT_PRETRIG);
  expect_counter(u_sb.regs.ADDR_CNT_LCT);
endtask

task automatic test_cfg_counter_clear_boundary();
  chamber.noise_on = 0;
  write_reg(u_sb.regs.ADDR_INJECT_CTRL, BOUNDARY_INJECT_CTRL);
  upsets_measure_lead();
  check(upsets_write_lead > 8 * (BOUNDARY_LAST + 8), $sformatf(
        "write lead of %0d cycles", upsets_write_lead));
  clear_counters();
  for (int offset = BOUNDARY_FIRST; offset <= BOUNDARY_LAST; offset++) begin
    boundary_round(u_sb.regs.ADDR_CNT_PRETRIG, offset);
    boundary_round(u_sb.regs.ADDR_CNT_LCT, offset);
  end
  drain(40);
  expect_counters();
  finish_test(1, 0);
endtask

task automatic counter_boundary_test(string name, output bit handled);
  handled = 1;
  case (name)
    "cfg_counter_clear_boundary":
    fork
      test_cfg_counter_clear_boundary();
    join
    default: handled = 0;
  endcase
endtask
