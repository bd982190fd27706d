// A change of setting while both delay rings hold segments. CNT_FLUSHED adds the segments of both
// rings and of the match unit, so the CLCT ring is made deeper than any other wait.
task automatic test_corr_flush_delay_rings();
  localparam int ALCT_DELAY = 1;
  localparam int CLCT_DELAY = 5;
  longint c;
  int in_clct_ring = 0;
  bit [31:0] flushed;
  bit [31:0] modelled;
  directed_setup(1);
  set_input(INPUT_ALCT, 2, ALCT_DELAY);
  set_input(INPUT_CLCT, 3, CLCT_DELAY);
  clear_hand_counters();
  if (write_span < 0) calibrate_writes();

  // a track in every sender BX around the change
  c = current_bx() + 230;
  for (longint b = c - 14; b <= c + 4; b++) begin
    longint m = source.capture_bx(INPUT_CLCT, b, 3);
    source.set_alct(b, 0, alct_seg(int'(b % 100), 3, 0, b));
    source.set_clct(b, 0, clct_seg(int'(b % 200), 2, 5, b));

    // a CLCT of capture BX c - 2 or earlier aligned after BX c cannot be in an LCT yet
    if (m <= c - 2 && m + CLCT_DELAY > c) in_clct_ring++;
  end
  write_at(REG_MATCH_CTRL, 32'h0000_0002, c);
  drain();

  // counts against the model
  read_reg(REG_CNT_FLUSHED, flushed);
  modelled = sb.read(REG_CNT_FLUSHED);
  check(flushed === modelled, $sformatf("CNT_FLUSHED %0d, model %0d", flushed, modelled));
  check(modelled >= 32'(in_clct_ring), $sformatf(
        "model flushed %0d, fewer than the %0d CLCTs in the ring", modelled, in_clct_ring));
  check(in_clct_ring >= CLCT_DELAY - 2, $sformatf("only %0d CLCTs in the ring", in_clct_ring));
  expect_counters();
  finish_test(1);
endtask

task automatic corr_mutant_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corr_flush_delay_rings":
    fork
      test_corr_flush_delay_rings();
    join
    default: handled = 0;
  endcase
endtask
