// counter clears around the BX in which a pre-trigger and a CLCT are counted

localparam int CLCT_BOUNDARY_FIRST = -3;
localparam int CLCT_BOUNDARY_LAST = 11;
localparam int CLCT_BOUNDARY_KEY = 16;
localparam int CLCT_BOUNDARY_LEAD = 240;

// One straight six-layer track per round, pre-triggered in aligned BX j, and a clear of CNT_PRETRIG
// or CNT_CLCT that takes effect in BX j + offset. The pre-trigger is counted in BX j + 4 and the CLCT
// in its BX on o_clct, so a clear keeps each exactly when it takes effect in that BX or earlier.
task automatic clct_boundary_round(int addr, int offset);
  int cfeb = CLCT_BOUNDARY_KEY / 32;
  longint landing = current_bx() + CLCT_BOUNDARY_LEAD;
  longint pretrig = landing - offset;
  longint output_bx = pretrig + drift_delay() + 6;
  longint counted_bx;
  lia_clct_pkg::clct_word_t word;
  int found;
  int expected;
  int modelled;
  bit first;
  string name = reg_name(addr);

  track_at(pretrig - aligned_bx(0, cfeb), CLCT_BOUNDARY_KEY, 4);
  write_at(addr, '0, landing);
  wait_until_bx(output_bx + 4);

  // the counts of the track as the model found them
  first = sb.model.pretriggers(pretrig) != '0 && sb.model.pretriggers(pretrig - 1) == '0;
  check(first, $sformatf("track not pre-triggered first in aligned BX %0d", pretrig));
  word = sb.model.expected_clct(output_bx);
  check(word.clct0.valid && int'(word.clct0.key) == CLCT_BOUNDARY_KEY, $sformatf(
        "no CLCT at key %0d on o_clct in BX %0d", CLCT_BOUNDARY_KEY, output_bx));
  if (addr == ADDR_CNT_PRETRIG) begin
    counted_bx = pretrig + 4;
    found = 1;
  end else begin
    counted_bx = output_bx;
    found = int'(word.clct0.valid) + int'(word.clct1.valid);
  end
  expected = (counted_bx >= landing) ? found : 0;
  modelled = int'(sb.read(addr));
  check(modelled == expected, $sformatf(
        "model %s %0d after a clear in BX %0d and a count in BX %0d, expected %0d",
        name,
        modelled,
        landing,
        counted_bx,
        expected
        ));
  expect_reg(ADDR_CNT_PRETRIG);
  expect_reg(ADDR_CNT_CLCT);
endtask

task automatic test_clct_counter_clear_boundary();
  chamber.noise_on = 0;
  calibrate_writes();
  write_reg(ADDR_CNT_PRETRIG, '0);
  write_reg(ADDR_CNT_CLCT, '0);
  for (int offset = CLCT_BOUNDARY_FIRST; offset <= CLCT_BOUNDARY_LAST; offset++) begin
    clct_boundary_round(ADDR_CNT_PRETRIG, offset);
    clct_boundary_round(ADDR_CNT_CLCT, offset);
  end
  drain();
  expect_block(ADDR_CNT_PRETRIG, 6);
  finish_test(1);
endtask

task automatic clct_counter_boundary_test(string name, output bit handled);
  handled = 1;
  case (name)
    "clct_counter_clear_boundary":
    fork
      test_clct_counter_clear_boundary();
    join
    default: handled = 0;
  endcase
endtask
