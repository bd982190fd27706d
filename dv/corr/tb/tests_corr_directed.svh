`include "tests_corr_regs.svh"
`include "tests_corr_upsets.svh"
`include "tests_corr_hardening.svh"

// segments and LCTs with the fields written out
function automatic alct_t alct_seg(int key, int quality, bit accel, longint bxn);
  alct_t a;
  a.bxn = 5'(bxn);
  a.key = 7'(key);
  a.accel = accel;
  a.quality = 2'(quality);
  a.valid = 1'b1;
  return a;
endfunction

function automatic clct_t clct_seg(int key, int pattern, int layers, longint bxn);
  clct_t c;
  c.bxn = 5'(bxn);
  c.key = 8'(key);
  c.pattern = 3'(pattern);
  c.layers = 3'(layers);
  c.valid = 1'b1;
  return c;
endfunction

function automatic lct_t lct_of(int quality, int wg, int hs, int pattern, bit accel, longint bxn,
                                bit sync = 0);
  lct_t l = '0;
  l.valid = 1'b1;
  l.quality = 4'(quality);
  l.wg_key = 7'(wg);
  l.hs_key = 8'(hs);
  l.pattern = 3'(pattern);
  l.accel = accel;
  l.bxn = 5'(bxn);
  l.sync_error = sync;
  return l;
endfunction

// segments by aligned BX, placed in the sender BX that the current settings capture there
function automatic void alct_at(longint t, int slot, alct_t a);
  source.set_alct(sender_for(INPUT_ALCT, t), slot, a);
endfunction

function automatic void clct_at(longint t, int slot, clct_t c);
  source.set_clct(sender_for(INPUT_CLCT, t), slot, c);
endfunction

// o_lct expected by hand, zero in every BX of the span without an entry
lct_word_t hand_lct[longint];
longint hand_first = -1;
longint hand_last = -1;
longint hand_compared = 0;
longint hand_counts[int];

function automatic void hand_begin(longint first_bx);
  hand_lct.delete();
  hand_first = first_bx;
  hand_last  = first_bx;
endfunction

function automatic void expect_sent(longint bx, lct_t lct0, lct_t lct1 = '0);
  lct_word_t w;
  w.lct0 = lct0;
  w.lct1 = lct1;
  hand_lct[bx] = w;
  if (bx > hand_last) hand_last = bx;
endfunction

function automatic void expect_quiet_until(longint bx);
  if (bx > hand_last) hand_last = bx;
endfunction

function automatic void hand_count(int addr, int count = 1);
  if (!hand_counts.exists(addr)) hand_counts[addr] = 0;
  hand_counts[addr] += count;
endfunction

// every BX of the span against the values worked out by hand
task automatic hand_check(string label);
  wait_until_bx(hand_last + 2);
  for (longint bx = hand_first; bx <= hand_last; bx++) begin
    lct_word_t expected = hand_lct.exists(bx) ? hand_lct[bx] : '0;
    lct_word_t seen = sb.seen_at(bx);
    hand_compared++;
    check(seen === expected, $sformatf(
          "%s: BX %0d o_lct %016x, by hand %016x (seen %s | %s, by hand %s | %s)",
          label,
          bx,
          seen,
          expected,
          lia_corr_tb_scoreboard::show(
              seen.lct0
          ),
          lia_corr_tb_scoreboard::show(
              seen.lct1
          ),
          lia_corr_tb_scoreboard::show(
              expected.lct0
          ),
          lia_corr_tb_scoreboard::show(
              expected.lct1
          )
          ));
  end
endtask

// counters cleared by one block write each, and the values expected by hand since then
localparam int HAND_FIRST = 'h0300;
localparam int HAND_ERRORS = 'h0320;

task automatic clear_hand_counters();
  bit [31:0] zeros[$];
  for (int i = 0; i < 11; i++) zeros.push_back('0);
  u_jtag.reg_write_block(HAND_FIRST, zeros);
  zeros = '{0, 0, 0, 0, 0, 0};
  u_jtag.reg_write_block(HAND_ERRORS, zeros);
  hand_counts.delete();
  wait_bx(2);
endtask

task automatic check_hand_counters(string label);
  bit [31:0] data[$];
  u_jtag.reg_read_block(HAND_FIRST, 11, data);
  foreach (data[i]) begin
    longint expected = hand_counts.exists(HAND_FIRST + i) ? hand_counts[HAND_FIRST+i] : 0;
    if (HAND_FIRST + i == REG_CNT_BX0_ERROR || HAND_FIRST + i == REG_CNT_UPSET) continue;
    check(data[i] === 32'(expected), $sformatf(
          "%s: %s %0d, by hand %0d", label, map_name(HAND_FIRST + i), data[i], expected));
    check(data[i] === sb.read(HAND_FIRST + i), $sformatf(
          "%s: %s %0d, model %0d", label, map_name(HAND_FIRST + i), data[i], sb.read(HAND_FIRST + i)
          ));
  end
  u_jtag.reg_read_block(HAND_ERRORS, 6, data);
  foreach (data[i]) begin
    longint expected = hand_counts.exists(HAND_ERRORS + i) ? hand_counts[HAND_ERRORS+i] : 0;
    check(data[i] === 32'(expected), $sformatf(
          "%s: %s %0d, by hand %0d", label, map_name(HAND_ERRORS + i), data[i], expected));
    check(
        data[i] === sb.read(HAND_ERRORS + i), $sformatf(
        "%s: %s %0d, model %0d", label, map_name(HAND_ERRORS + i), data[i], sb.read(HAND_ERRORS + i)
        ));
  end
endtask

task automatic check_status(bit [31:0] expected, bit [31:0] care, string label);
  bit [31:0] status;
  read_reg(REG_STATUS, status);
  check((status & care) === (expected & care), $sformatf(
        "%s: STATUS %08x, by hand %08x in %08x", label, status, expected, care));
  check(status === sb.read(REG_STATUS), $sformatf(
        "%s: STATUS %08x, model %08x", label, status, sb.read(REG_STATUS)));
endtask

// senders change their words in phase 4, so sample phases 0 to 3 take the word of the BX before
task automatic directed_setup(int h, bit alct_only = 0, bit clct_only = 0);
  source.sender_phase[INPUT_ALCT] = 4;
  source.sender_phase[INPUT_CLCT] = 4;
  set_match(h, alct_only, clct_only);
endtask

// a directed test passes only with BX compared by hand
task automatic directed_finish();
  $display("FIGURE %s_hand_bx %0d", test_name, hand_compared);
  check(hand_compared > 0, "no BX compared by hand");
  finish_test(1);
endtask

function automatic longint next_start(int lead = 12);
  return current_bx() + lead;
endfunction

// ALCTs at the window edges s = t - h and t + h and one BX beyond, for h = 1 and 3
task automatic test_corr_window_edges();
  int widths[2] = '{1, 3};
  foreach (widths[w]) begin
    int h = widths[w];
    longint t;
    for (int only = 0; only < 2; only++) begin
      directed_setup(h, only, only);
      clear_hand_counters();
      t = next_start();
      hand_begin(t);

      // s = t - h and s = t + h are taken
      alct_at(t - h, 0, alct_seg(10, 3, 0, t - h));
      clct_at(t, 0, clct_seg(20, 2, 6, t));
      expect_sent(t + 2 * h + 3, lct_of(15, 10, 20, 2, 0, t));
      t += 4 * h + 8;
      alct_at(t + h, 0, alct_seg(11, 1, 1, t + h));
      clct_at(t, 0, clct_seg(21, 4, 3, t));
      expect_sent(t + 2 * h + 3, lct_of(3, 11, 21, 4, 1, t));
      hand_count(REG_CNT_LCT_MATCHED, 2);

      // s = t - h - 1 and s = t + h + 1 are not
      t += 4 * h + 8;
      alct_at(t - h - 1, 0, alct_seg(12, 2, 0, t - h - 1));
      clct_at(t, 0, clct_seg(22, 1, 4, t));
      if (only) begin
        expect_sent(t - h - 1 + 2 * h + 3, lct_of(1, 12, 0, 0, 0, t - h - 1));
        expect_sent(t + 2 * h + 3, lct_of(2, 0, 22, 1, 0, t));
      end
      t += 4 * h + 8;
      alct_at(t + h + 1, 0, alct_seg(13, 0, 1, t + h + 1));
      clct_at(t, 0, clct_seg(23, 0, 2, t));
      if (only) begin
        expect_sent(t + 2 * h + 3, lct_of(2, 0, 23, 0, 0, t));
        expect_sent(t + h + 1 + 2 * h + 3, lct_of(1, 13, 0, 0, 1, t + h + 1));
        hand_count(REG_CNT_LCT_ALCT_ONLY, 2);
        hand_count(REG_CNT_LCT_CLCT_ONLY, 2);
      end else begin
        hand_count(REG_CNT_ALCT_UNMATCHED, 2);
        hand_count(REG_CNT_CLCT_UNMATCHED, 2);
      end
      hand_count(REG_CNT_ALCT_IN, 4);
      hand_count(REG_CNT_CLCT_IN, 4);
      expect_quiet_until(t + 4 * h + 8);
      hand_check($sformatf("window edges h %0d, only-enables %0d", h, only));
      check_hand_counters($sformatf("window edges h %0d, only-enables %0d", h, only));
    end
  end
  expect_counters();
  directed_finish();
endtask

// one ALCT wanted by the CLCTs of two neighbouring aligned BX
task automatic test_corr_neighbour_bx();
  longint t;
  directed_setup(1);
  clear_hand_counters();
  t = next_start();
  hand_begin(t - 1);

  // ALCT at t: the CLCT of t takes it before the CLCT of t + 1
  alct_at(t, 0, alct_seg(30, 2, 0, t));
  clct_at(t, 0, clct_seg(60, 3, 5, t));
  clct_at(t + 1, 0, clct_seg(62, 3, 5, t + 1));
  expect_sent(t + 5, lct_of(10, 30, 60, 3, 0, t));

  // ALCT at t + 1: the CLCT of t still takes it, from its third window BX
  t += 12;
  alct_at(t + 1, 0, alct_seg(31, 1, 0, t + 1));
  clct_at(t, 0, clct_seg(70, 1, 4, t));
  clct_at(t + 1, 0, clct_seg(72, 2, 6, t + 1));
  expect_sent(t + 5, lct_of(5, 31, 70, 1, 0, t));

  // ALCT at t between CLCTs at t - 1 and t + 1
  t += 12;
  alct_at(t, 0, alct_seg(32, 3, 1, t));
  clct_at(t - 1, 0, clct_seg(80, 0, 3, t - 1));
  clct_at(t + 1, 0, clct_seg(82, 4, 6, t + 1));
  expect_sent(t - 1 + 5, lct_of(3, 32, 80, 0, 1, t - 1));
  hand_count(REG_CNT_ALCT_IN, 3);
  hand_count(REG_CNT_CLCT_IN, 6);
  hand_count(REG_CNT_LCT_MATCHED, 3);
  hand_count(REG_CNT_CLCT_UNMATCHED, 3);
  expect_quiet_until(t + 12);
  hand_check("neighbour BX");

  // the later CLCT as a CLCT-only LCT
  directed_setup(1, 0, 1);
  t = next_start();
  hand_begin(t);
  alct_at(t + 1, 0, alct_seg(33, 1, 0, t + 1));
  clct_at(t, 0, clct_seg(90, 1, 4, t));
  clct_at(t + 1, 0, clct_seg(92, 2, 6, t + 1));
  expect_sent(t + 5, lct_of(5, 33, 90, 1, 0, t));
  expect_sent(t + 6, lct_of(2, 0, 92, 2, 0, t + 1));
  hand_count(REG_CNT_ALCT_IN, 1);
  hand_count(REG_CNT_CLCT_IN, 2);
  hand_count(REG_CNT_LCT_MATCHED, 1);
  hand_count(REG_CNT_LCT_CLCT_ONLY, 1);
  expect_quiet_until(t + 12);
  hand_check("neighbour BX, CLCT-only");
  check_hand_counters("neighbour BX");
  expect_counters();
  directed_finish();
endtask

// two CLCTs with one ALCT, and two ALCTs with one CLCT
task automatic test_corr_shared_alct();
  longint t;
  directed_setup(1);
  clear_hand_counters();
  t = next_start();
  hand_begin(t);

  // clct1 shares the ALCT of clct0 and is the better LCT
  alct_at(t, 0, alct_seg(40, 3, 0, t));
  clct_at(t, 0, clct_seg(100, 1, 4, t));
  clct_at(t, 1, clct_seg(150, 3, 6, t));
  expect_sent(t + 5, lct_of(15, 40, 150, 3, 0, t), lct_of(13, 40, 100, 1, 0, t));

  // equal quality: clct0 first
  t += 10;
  alct_at(t, 0, alct_seg(41, 3, 0, t));
  clct_at(t, 0, clct_seg(101, 2, 5, t));
  clct_at(t, 1, clct_seg(151, 4, 5, t));
  expect_sent(t + 5, lct_of(14, 41, 101, 2, 0, t), lct_of(14, 41, 151, 4, 0, t));

  // a free ALCT at t + 1 goes to clct1 instead
  t += 10;
  alct_at(t, 0, alct_seg(42, 0, 0, t));
  alct_at(t + 1, 0, alct_seg(43, 2, 0, t + 1));
  clct_at(t, 0, clct_seg(102, 0, 1, t));
  clct_at(t, 1, clct_seg(152, 1, 2, t));
  expect_sent(t + 5, lct_of(8, 43, 152, 1, 0, t), lct_of(4, 42, 102, 0, 0, t));
  hand_count(REG_CNT_ALCT_IN, 4);
  hand_count(REG_CNT_CLCT_IN, 6);
  hand_count(REG_CNT_LCT_MATCHED, 6);

  // two ALCTs with one CLCT: alct1 is left
  t += 10;
  alct_at(t, 0, alct_seg(60, 2, 0, t));
  alct_at(t, 1, alct_seg(61, 1, 1, t));
  clct_at(t, 0, clct_seg(110, 2, 5, t));
  expect_sent(t + 5, lct_of(10, 60, 110, 2, 0, t));
  hand_count(REG_CNT_ALCT_IN, 2);
  hand_count(REG_CNT_CLCT_IN, 1);
  hand_count(REG_CNT_LCT_MATCHED, 1);
  hand_count(REG_CNT_ALCT_UNMATCHED, 1);
  expect_quiet_until(t + 10);
  hand_check("shared ALCT");

  // and with alct_only the left ALCT is sent beside the matched LCT
  directed_setup(1, 1, 0);
  t = next_start();
  hand_begin(t);
  alct_at(t, 0, alct_seg(62, 2, 0, t));
  alct_at(t, 1, alct_seg(63, 1, 1, t));
  clct_at(t, 0, clct_seg(111, 2, 5, t));
  expect_sent(t + 5, lct_of(10, 62, 111, 2, 0, t), lct_of(1, 63, 0, 0, 1, t));
  hand_count(REG_CNT_ALCT_IN, 2);
  hand_count(REG_CNT_CLCT_IN, 1);
  hand_count(REG_CNT_LCT_MATCHED, 1);
  hand_count(REG_CNT_LCT_ALCT_ONLY, 1);
  expect_quiet_until(t + 10);
  hand_check("two ALCTs with one CLCT, alct_only");
  check_hand_counters("shared ALCT");
  expect_counters();
  directed_finish();
endtask

// a malformed first segment with a good second one, on each input and on both, with the key,
// pattern and layer limits on either side
task automatic test_corr_malformed_first();
  longint t;
  alct_t  a;
  clct_t  c;
  directed_setup(1);
  clear_hand_counters();
  t = next_start();
  hand_begin(t);

  // alct0 key 115
  alct_at(t, 0, alct_seg(115, 2, 0, t));
  alct_at(t, 1, alct_seg(50, 2, 0, t));
  clct_at(t, 0, clct_seg(80, 1, 6, t));
  expect_sent(t + 5, lct_of(11, 50, 80, 1, 0, t));

  // clct0 pattern 5
  t += 8;
  alct_at(t, 0, alct_seg(30, 1, 0, t));
  clct_at(t, 0, clct_seg(85, 5, 4, t));
  clct_at(t, 1, clct_seg(90, 2, 4, t));
  expect_sent(t + 5, lct_of(5, 30, 90, 2, 0, t));

  // both inputs, at the limits: key 112 and layers 0 dropped, key 111 and key 223 kept
  t += 8;
  alct_at(t, 0, alct_seg(112, 3, 0, t));
  alct_at(t, 1, alct_seg(111, 0, 0, t));
  clct_at(t, 0, clct_seg(10, 2, 0, t));
  clct_at(t, 1, clct_seg(223, 4, 6, t));
  expect_sent(t + 5, lct_of(7, 111, 223, 4, 0, t));

  // layers 7 and key 224: no CLCT is left, so the ALCT is unmatched
  t += 8;
  alct_at(t, 0, alct_seg(5, 1, 0, t));
  clct_at(t, 0, clct_seg(12, 2, 7, t));
  clct_at(t, 1, clct_seg(224, 2, 3, t));

  // absent first segments with stray bits are no format errors
  t += 8;
  a = alct_seg(127, 3, 1, t);
  a.valid = 1'b0;
  alct_at(t, 0, a);
  alct_at(t, 1, alct_seg(0, 3, 0, t));
  c = clct_seg(255, 7, 0, t);
  c.valid = 1'b0;
  clct_at(t, 0, c);
  clct_at(t, 1, clct_seg(200, 0, 1, t));
  expect_sent(t + 5, lct_of(12, 0, 200, 0, 0, t));
  hand_count(REG_CNT_ALCT_IN, 5);
  hand_count(REG_CNT_CLCT_IN, 4);
  hand_count(REG_CNT_LCT_MATCHED, 4);
  hand_count(REG_CNT_ALCT_UNMATCHED, 1);
  hand_count(REG_CNT_FORMAT_ERROR + INPUT_ALCT, 2);
  hand_count(REG_CNT_FORMAT_ERROR + INPUT_CLCT, 4);
  expect_quiet_until(t + 10);
  hand_check("malformed first segment");
  check_hand_counters("malformed first segment");
  check_status(32'h8, 32'hC, "after malformed segments");

  // compacted slots as ALCT-only and CLCT-only LCTs
  directed_setup(1, 1, 1);
  t = next_start();
  hand_begin(t);
  alct_at(t, 0, alct_seg(120, 1, 0, t));
  alct_at(t, 1, alct_seg(7, 2, 1, t));
  clct_at(t + 6, 0, clct_seg(30, 6, 3, t + 6));
  clct_at(t + 6, 1, clct_seg(31, 3, 2, t + 6));
  expect_sent(t + 5, lct_of(1, 7, 0, 0, 1, t));
  expect_sent(t + 11, lct_of(2, 0, 31, 3, 0, t + 6));
  hand_count(REG_CNT_ALCT_IN, 1);
  hand_count(REG_CNT_CLCT_IN, 1);
  hand_count(REG_CNT_LCT_ALCT_ONLY, 1);
  hand_count(REG_CNT_LCT_CLCT_ONLY, 1);
  hand_count(REG_CNT_FORMAT_ERROR + INPUT_ALCT, 1);
  hand_count(REG_CNT_FORMAT_ERROR + INPUT_CLCT, 1);
  expect_quiet_until(t + 16);
  hand_check("malformed first segment, only-enables");
  check_hand_counters("malformed first segment, only-enables");

  // the format flag is cleared by its own command only
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR);
  check_status(32'h8, 32'hC, "after clear_sync_error");
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_FORMAT_ERROR);
  check_status(32'h0, 32'hC, "after clear_format_error");

  // a malformed segment of capture BX k - 1 and the clear in BX k: the flag stays set
  if (write_span < 0) calibrate_writes();
  t = current_bx() + 220;
  alct_at(t - 1, 0, alct_seg(126, 1, 0, t - 1));
  hand_count(REG_CNT_FORMAT_ERROR + INPUT_ALCT, 1);
  write_at(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_FORMAT_ERROR, t);
  wait_bx(2);
  check_status(32'h8, 32'hC, "format error and its clear in one BX");
  t = current_bx() + 220;
  alct_at(t - 2, 0, alct_seg(126, 1, 0, t - 2));
  hand_count(REG_CNT_FORMAT_ERROR + INPUT_ALCT, 1);
  write_at(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_FORMAT_ERROR, t);
  wait_bx(2);
  check_status(32'h0, 32'hC, "format error one BX before its clear");
  check_hand_counters("format flag clears");
  expect_counters();
  directed_finish();
endtask

// a one-BX-late ALCT taken from the next window BX, with the BXN of every LCT around it
task automatic test_corr_late_alct();
  longint t;
  directed_setup(1, 1, 1);
  clear_hand_counters();
  for (int round = 0; round < 3; round++) begin
    t = next_start();
    hand_begin(t);

    // CLCT-only at t - 1, CLCT of t with the ALCTs of t + 1, alct1 of t + 1 left alone
    clct_at(t - 1, 0, clct_seg(40, 2, 4, t - 1));
    clct_at(t, 0, clct_seg(50, 3, 5, t));
    alct_at(t + 1, 0, alct_seg(33, 2, 0, t + 1));
    alct_at(t + 1, 1, alct_seg(34, 3, 1, t + 1));
    expect_sent(t - 1 + 5, lct_of(2, 0, 40, 2, 0, t - 1));
    expect_sent(t + 5, lct_of(10, 33, 50, 3, 0, t));
    expect_sent(t + 1 + 5, lct_of(1, 34, 0, 0, 1, t + 1));

    // one BX early: the ALCT of t + 7 for the CLCT of t + 8, which has a CLCT-only neighbour
    clct_at(t + 8, 0, clct_seg(60, 4, 6, t + 8));
    alct_at(t + 7, 0, alct_seg(35, 0, 0, t + 7));
    clct_at(t + 10, 0, clct_seg(70, 1, 3, t + 10));
    expect_sent(t + 8 + 5, lct_of(7, 35, 60, 4, 0, t + 8));
    expect_sent(t + 10 + 5, lct_of(2, 0, 70, 1, 0, t + 10));
    hand_count(REG_CNT_ALCT_IN, 3);
    hand_count(REG_CNT_CLCT_IN, 4);
    hand_count(REG_CNT_LCT_MATCHED, 2);
    hand_count(REG_CNT_LCT_ALCT_ONLY, 1);
    hand_count(REG_CNT_LCT_CLCT_ONLY, 2);
    expect_quiet_until(t + 20);
    hand_check($sformatf("late ALCT round %0d", round));
  end
  check_hand_counters("late ALCT");
  expect_counters();
  directed_finish();
endtask

// ALCTs P and Q in one BX, with Q's CLCT one BX late and one BX early
task automatic test_corr_p_and_q();
  longint t;
  directed_setup(1);
  clear_hand_counters();
  t = next_start();
  hand_begin(t);

  // Q's CLCT late: P to its own CLCT, Q to the late one
  alct_at(t, 0, alct_seg(70, 2, 0, t));
  alct_at(t, 1, alct_seg(71, 1, 0, t));
  clct_at(t, 0, clct_seg(140, 2, 6, t));
  clct_at(t + 1, 0, clct_seg(142, 3, 6, t + 1));
  expect_sent(t + 5, lct_of(11, 70, 140, 2, 0, t));
  expect_sent(t + 6, lct_of(7, 71, 142, 3, 0, t + 1));

  // Q's CLCT early: the earlier CLCT takes slot 0, P's own CLCT then takes slot 1
  t += 10;
  alct_at(t, 0, alct_seg(72, 2, 0, t));
  alct_at(t, 1, alct_seg(73, 1, 0, t));
  clct_at(t, 0, clct_seg(144, 2, 6, t));
  clct_at(t - 1, 0, clct_seg(146, 3, 6, t - 1));
  expect_sent(t + 4, lct_of(11, 72, 146, 3, 0, t - 1));
  expect_sent(t + 5, lct_of(7, 73, 144, 2, 0, t));
  hand_count(REG_CNT_ALCT_IN, 4);
  hand_count(REG_CNT_CLCT_IN, 4);
  hand_count(REG_CNT_LCT_MATCHED, 4);
  expect_quiet_until(t + 10);
  hand_check("P and Q");

  // Q's CLCT missing: Q is an ALCT-only LCT and P's CLCT is in one LCT only
  directed_setup(1, 1, 0);
  t = next_start();
  hand_begin(t);
  alct_at(t, 0, alct_seg(74, 3, 0, t));
  alct_at(t, 1, alct_seg(75, 3, 1, t));
  clct_at(t, 0, clct_seg(148, 0, 4, t));
  expect_sent(t + 5, lct_of(13, 74, 148, 0, 0, t), lct_of(1, 75, 0, 0, 1, t));
  hand_count(REG_CNT_ALCT_IN, 2);
  hand_count(REG_CNT_CLCT_IN, 1);
  hand_count(REG_CNT_LCT_MATCHED, 1);
  hand_count(REG_CNT_LCT_ALCT_ONLY, 1);
  expect_quiet_until(t + 10);
  hand_check("P and Q, Q's CLCT missing");
  check_hand_counters("P and Q");
  expect_counters();
  directed_finish();
endtask

// an ALCT pair whose last CLCTs come in the BX in which it leaves the window
task automatic test_corr_window_leave();
  longint s;
  directed_setup(2, 1, 0);
  clear_hand_counters();
  s = next_start();
  hand_begin(s);

  // both ALCTs taken by the CLCTs of s + 2: no ALCT-only LCT at s + 7
  alct_at(s, 0, alct_seg(90, 1, 0, s));
  alct_at(s, 1, alct_seg(91, 2, 0, s));
  clct_at(s + 2, 0, clct_seg(10, 1, 3, s + 2));
  clct_at(s + 2, 1, clct_seg(12, 2, 4, s + 2));
  expect_sent(s + 2 + 7, lct_of(9, 91, 12, 2, 0, s + 2), lct_of(4, 90, 10, 1, 0, s + 2));

  // one CLCT: alct1 leaves as an ALCT-only LCT in the BX of the match
  s += 14;
  alct_at(s, 0, alct_seg(92, 1, 0, s));
  alct_at(s, 1, alct_seg(93, 2, 1, s));
  clct_at(s + 2, 0, clct_seg(14, 1, 3, s + 2));
  expect_sent(s + 7, lct_of(1, 93, 0, 0, 1, s));
  expect_sent(s + 2 + 7, lct_of(4, 92, 14, 1, 0, s + 2));
  hand_count(REG_CNT_ALCT_IN, 4);
  hand_count(REG_CNT_CLCT_IN, 3);
  hand_count(REG_CNT_LCT_MATCHED, 3);
  hand_count(REG_CNT_LCT_ALCT_ONLY, 1);
  expect_quiet_until(s + 16);
  hand_check("window leave");

  // without alct_only the left ALCT is counted
  directed_setup(2);
  s = next_start();
  hand_begin(s);
  alct_at(s, 0, alct_seg(94, 1, 0, s));
  alct_at(s, 1, alct_seg(95, 2, 1, s));
  clct_at(s + 2, 0, clct_seg(16, 1, 3, s + 2));
  expect_sent(s + 2 + 7, lct_of(4, 94, 16, 1, 0, s + 2));
  hand_count(REG_CNT_ALCT_IN, 2);
  hand_count(REG_CNT_CLCT_IN, 1);
  hand_count(REG_CNT_LCT_MATCHED, 1);
  hand_count(REG_CNT_ALCT_UNMATCHED, 1);
  expect_quiet_until(s + 16);
  hand_check("window leave, unmatched");
  check_hand_counters("window leave");
  expect_counters();
  directed_finish();
endtask

// h = 0 and h = 7, at the edges and with the order of the search
task automatic test_corr_half_width_0_7();
  longint t;
  directed_setup(0);
  clear_hand_counters();
  t = next_start();
  hand_begin(t);

  // h = 0: the same aligned BX only
  alct_at(t, 0, alct_seg(20, 1, 0, t));
  clct_at(t, 0, clct_seg(40, 1, 5, t));
  expect_sent(t + 3, lct_of(6, 20, 40, 1, 0, t));
  t += 6;
  alct_at(t + 1, 0, alct_seg(21, 1, 0, t + 1));
  clct_at(t, 0, clct_seg(41, 1, 5, t));
  t += 6;
  alct_at(t - 1, 0, alct_seg(22, 1, 0, t - 1));
  clct_at(t, 0, clct_seg(42, 1, 5, t));
  hand_count(REG_CNT_ALCT_IN, 3);
  hand_count(REG_CNT_CLCT_IN, 3);
  hand_count(REG_CNT_LCT_MATCHED, 1);
  hand_count(REG_CNT_ALCT_UNMATCHED, 2);
  hand_count(REG_CNT_CLCT_UNMATCHED, 2);
  expect_quiet_until(t + 8);
  hand_check("h 0");

  // h = 7: s = t - 7 and s = t + 7 are taken, t - 8 and t + 8 are not
  directed_setup(7);
  t = next_start(16);
  hand_begin(t);
  alct_at(t - 7, 0, alct_seg(30, 2, 0, t - 7));
  clct_at(t, 0, clct_seg(50, 2, 6, t));
  expect_sent(t + 17, lct_of(11, 30, 50, 2, 0, t));
  t += 40;
  alct_at(t + 7, 0, alct_seg(31, 2, 0, t + 7));
  clct_at(t, 0, clct_seg(51, 2, 6, t));
  expect_sent(t + 17, lct_of(11, 31, 51, 2, 0, t));
  t += 40;
  alct_at(t - 8, 0, alct_seg(32, 2, 0, t - 8));
  alct_at(t + 8, 0, alct_seg(33, 2, 0, t + 8));
  clct_at(t, 0, clct_seg(52, 2, 6, t));

  // search order: t + 6 before t - 7, and t - 3 before t + 3
  t += 40;
  alct_at(t - 7, 0, alct_seg(34, 0, 0, t - 7));
  alct_at(t + 6, 0, alct_seg(35, 3, 0, t + 6));
  clct_at(t, 0, clct_seg(53, 0, 3, t));
  expect_sent(t + 17, lct_of(12, 35, 53, 0, 0, t));
  t += 40;
  alct_at(t + 3, 0, alct_seg(36, 0, 0, t + 3));
  alct_at(t - 3, 0, alct_seg(37, 3, 0, t - 3));
  clct_at(t, 0, clct_seg(54, 0, 3, t));
  expect_sent(t + 17, lct_of(12, 37, 54, 0, 0, t));
  hand_count(REG_CNT_ALCT_IN, 8);
  hand_count(REG_CNT_CLCT_IN, 5);
  hand_count(REG_CNT_LCT_MATCHED, 4);
  hand_count(REG_CNT_ALCT_UNMATCHED, 4);
  hand_count(REG_CNT_CLCT_UNMATCHED, 1);
  expect_quiet_until(t + 30);
  hand_check("h 7");
  check_hand_counters("h 0 and 7");
  expect_counters();
  directed_finish();
endtask

// a lone ALCT and a lone CLCT under each setting of the two only-enables
task automatic test_corr_only_enables();
  clear_hand_counters();
  for (int setting = 0; setting < 4; setting++) begin
    bit alct_only = setting[0];
    bit clct_only = setting[1];
    longint t;
    directed_setup(1, alct_only, clct_only);
    t = next_start();
    hand_begin(t);
    alct_at(t, 0, alct_seg(44, 2, 0, t));
    clct_at(t + 5, 0, clct_seg(88, 4, 6, t + 5));
    if (alct_only) begin
      expect_sent(t + 5, lct_of(1, 44, 0, 0, 0, t));
      hand_count(REG_CNT_LCT_ALCT_ONLY, 1);
    end else hand_count(REG_CNT_ALCT_UNMATCHED, 1);
    if (clct_only) begin
      expect_sent(t + 10, lct_of(2, 0, 88, 4, 0, t + 5));
      hand_count(REG_CNT_LCT_CLCT_ONLY, 1);
    end else hand_count(REG_CNT_CLCT_UNMATCHED, 1);
    hand_count(REG_CNT_ALCT_IN, 1);
    hand_count(REG_CNT_CLCT_IN, 1);
    expect_quiet_until(t + 14);
    hand_check($sformatf("alct_only %0d clct_only %0d", alct_only, clct_only));
  end
  check_hand_counters("only-enables");
  expect_counters();
  directed_finish();
endtask

// the most LCTs that one aligned BX can have, with the tie order of the merge
task automatic test_corr_many_candidates();
  longint t;
  directed_setup(1, 1, 1);
  clear_hand_counters();
  t = next_start();
  hand_begin(t);

  // two ALCTs and two CLCTs: each CLCT takes one ALCT, no ALCT-only LCT is left
  alct_at(t, 0, alct_seg(10, 1, 0, t));
  alct_at(t, 1, alct_seg(11, 1, 0, t));
  clct_at(t, 0, clct_seg(20, 1, 3, t));
  clct_at(t, 1, clct_seg(21, 1, 6, t));
  expect_sent(t + 5, lct_of(7, 11, 21, 1, 0, t), lct_of(4, 10, 20, 1, 0, t));

  // two ALCT-only LCTs of equal quality: slot 0 first
  t += 10;
  alct_at(t, 0, alct_seg(12, 3, 1, t));
  alct_at(t, 1, alct_seg(13, 0, 0, t));
  expect_sent(t + 5, lct_of(1, 12, 0, 0, 1, t), lct_of(1, 13, 0, 0, 0, t));

  // two CLCT-only LCTs: clct0 first
  t += 10;
  clct_at(t, 0, clct_seg(24, 0, 1, t));
  clct_at(t, 1, clct_seg(25, 4, 6, t));
  expect_sent(t + 5, lct_of(2, 0, 24, 0, 0, t), lct_of(2, 0, 25, 4, 0, t));

  // two ALCTs, the CLCT of t and one of t + 1 share them out over two BX
  t += 10;
  alct_at(t, 0, alct_seg(14, 2, 0, t));
  alct_at(t, 1, alct_seg(15, 3, 0, t));
  clct_at(t, 0, clct_seg(26, 2, 5, t));
  clct_at(t + 1, 0, clct_seg(27, 3, 4, t + 1));
  expect_sent(t + 5, lct_of(10, 14, 26, 2, 0, t));
  expect_sent(t + 6, lct_of(13, 15, 27, 3, 0, t + 1));
  hand_count(REG_CNT_ALCT_IN, 6);
  hand_count(REG_CNT_CLCT_IN, 6);
  hand_count(REG_CNT_LCT_MATCHED, 4);
  hand_count(REG_CNT_LCT_ALCT_ONLY, 2);
  hand_count(REG_CNT_LCT_CLCT_ONLY, 2);
  expect_quiet_until(t + 12);
  hand_check("many candidates");
  check_hand_counters("many candidates");
  expect_counters();
  directed_finish();
endtask

// pin changes by input and sample phase since cycle 0, counted beside the block
longint pin_changes[NUM_INPUTS][PHASES];
bit [CLCT_WORD_W-1:0] pin_before[NUM_INPUTS];

always @(negedge clk) begin
  if (!rst_n || cycle < 0) begin
    foreach (pin_changes[n, q]) pin_changes[n][q] = 0;
    pin_before[INPUT_ALCT] = '0;
    pin_before[INPUT_CLCT] = '0;
  end else begin
    if (CLCT_WORD_W'(alct) != pin_before[INPUT_ALCT]) pin_changes[INPUT_ALCT][cycle%8]++;
    if (clct != pin_before[INPUT_CLCT]) pin_changes[INPUT_CLCT][cycle%8]++;
    pin_before[INPUT_ALCT] = CLCT_WORD_W'(alct);
    pin_before[INPUT_CLCT] = clct;
  end
end

task automatic check_transition_counters(string label);
  bit [31:0] data[$];
  u_jtag.reg_read_block(REG_CNT_TRANSITIONS, 16, data);
  foreach (data[i]) begin
    check(data[i] === 32'(pin_changes[i/8][i%8]), $sformatf(
          "%s: %s %0d, pins changed %0d times",
          label,
          map_name(
              REG_CNT_TRANSITIONS + i
          ),
          data[i],
          pin_changes[i/8][i%8]
          ));
    check(data[i] === sb.read(REG_CNT_TRANSITIONS + i), $sformatf(
          "%s: %s %0d, model %0d",
          label,
          map_name(
              REG_CNT_TRANSITIONS + i
          ),
          data[i],
          sb.read(
              REG_CNT_TRANSITIONS + i
          )
          ));
  end
endtask

// the CLCT word of capture BX m caught in transition, by a change of its pins at sample 8 m
function automatic void clct_transition_at(longint m, clct_t word0);
  source.set_clct(m - 1, 0, word0);
  source.move_transition(INPUT_CLCT, m, 8 * m);
endfunction

// words caught in transition, next to it, with stray bits only and on a disabled input, and the
// sync error flag set and cleared in one BX
task automatic test_corr_capture_transition();
  longint t;
  longint k;
  clct_t  stray;
  directed_setup(1, 1, 0);
  clear_hand_counters();
  t = next_start();
  hand_begin(t);

  // change one sample after the sample: the word is taken
  alct_at(t, 0, alct_seg(20, 2, 0, t));
  clct_at(t, 0, clct_seg(60, 2, 5, t));
  source.move_transition(INPUT_CLCT, t, 8 * t + 1);
  expect_sent(t + 5, lct_of(10, 20, 60, 2, 0, t));

  // change one sample before: the next, empty word is taken and no error is counted
  t += 8;
  alct_at(t, 0, alct_seg(21, 2, 0, t));
  clct_at(t, 0, clct_seg(61, 2, 5, t));
  source.move_transition(INPUT_CLCT, t, 8 * t - 1);
  expect_sent(t + 5, lct_of(1, 21, 0, 0, 0, t));
  hand_count(REG_CNT_ALCT_IN, 2);
  hand_count(REG_CNT_CLCT_IN, 1);
  hand_count(REG_CNT_LCT_MATCHED, 1);
  hand_count(REG_CNT_LCT_ALCT_ONLY, 1);
  expect_quiet_until(t + 8);
  hand_check("transitions next to the sample");
  check_status(32'h0, 32'h4, "transitions next to the sample");

  // change at the sample: zero word, capture error, flag from the next BX
  t = next_start();
  hand_begin(t);
  alct_at(t, 0, alct_seg(22, 2, 0, t));
  clct_transition_at(t, clct_seg(62, 2, 5, t));
  alct_at(t - 3, 0, alct_seg(23, 1, 1, t - 3));
  alct_at(t - 2, 0, alct_seg(24, 1, 1, t - 2));
  expect_sent(t - 3 + 5, lct_of(1, 23, 0, 0, 1, t - 3, 0));
  expect_sent(t - 2 + 5, lct_of(1, 24, 0, 0, 1, t - 2, 1));
  expect_sent(t + 5, lct_of(1, 22, 0, 0, 0, t, 1));

  // stray bits of an absent CLCT are enough
  t += 10;
  stray = clct_seg(255, 7, 7, 31);
  stray.valid = 1'b0;
  clct_transition_at(t, stray);
  hand_count(REG_CNT_ALCT_IN, 3);
  hand_count(REG_CNT_LCT_ALCT_ONLY, 3);
  hand_count(REG_CNT_CAPTURE_ERROR + INPUT_CLCT, 2);
  expect_quiet_until(t + 8);
  hand_check("transition at the sample");
  check_status(32'h4, 32'hC, "after capture errors");

  // a disabled input counts transitions only and sets no flag
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR);
  set_input(INPUT_CLCT, 0, 0, 0);
  t = next_start();
  hand_begin(t);
  clct_transition_at(t, clct_seg(63, 2, 5, t));
  clct_at(t + 4, 0, clct_seg(230, 2, 5, t + 4));
  expect_quiet_until(t + 10);
  hand_check("disabled CLCT input");
  check_status(32'h0, 32'hC, "disabled CLCT input");
  set_input(INPUT_CLCT, 0, 0, 1);
  check_hand_counters("capture in transition");
  check_transition_counters("capture in transition");

  // clear and set in one BX: set wins; a clear alone acts in its own BX
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR);
  check_status(32'h0, 32'h4, "after clear_sync_error");
  if (write_span < 0) calibrate_writes();
  for (int round = 0; round < 2; round++) begin
    k = current_bx() + 220;
    hand_begin(k - 2);
    if (round == 0) clct_transition_at(k - 1, stray);
    for (longint a = k - 6; a <= k - 2; a++) begin
      bit sync = (round == 0) ? (a + 5 >= k + 2) : (a + 5 <= k + 1);
      alct_at(a, 0, alct_seg(int'(a % 100), 0, 0, a));
      expect_sent(a + 5, lct_of(1, int'(a % 100), 0, 0, 0, a, sync));
    end
    expect_quiet_until(k + 6);
    write_at(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR, k);
    hand_check($sformatf("sync error clear round %0d", round));
    check_status((round == 0) ? 32'h4 : 32'h0, 32'h4, $sformatf("sync error clear round %0d", round
                 ));
  end
  expect_counters();
  directed_finish();
endtask

// BX counter by hand: from each anchor (a BC reset or a realignment) it counts from its value
typedef struct {
  longint bx;
  int value;
  int orbit;
} bxn_anchor_t;

bxn_anchor_t bxn_anchors[$];

function automatic int hand_bxn(longint k);
  bxn_anchor_t a = '{bx: 0, value: 0, orbit: DEFAULT_ORBIT};
  foreach (bxn_anchors[i]) if (bxn_anchors[i].bx <= k) a = bxn_anchors[i];
  return int'((longint'(a.value) + k - a.bx) % longint'(a.orbit));
endfunction

// one matched track per sender BX, captured one BX later, with the BXN fields the check expects
// and the ALCT BXN one BX behind in the slip span; the LCTs sent from BX flagged_from to
// flagged_to carry the sync error flag
function automatic void bxn_tracks(longint first, longint last, longint slip_first,
                                   longint slip_last, longint flagged_from,
                                   longint flagged_to = 64'h7FFF_FFFF_FFFF);
  for (longint b = first; b <= last; b++) begin
    longint m = b + 1;
    bit slipped = b >= slip_first && b <= slip_last;
    int alct_bxn = hand_bxn(m - bxn_diff(INPUT_ALCT) - (slipped ? 1 : 0));
    int clct_bxn = hand_bxn(m - bxn_diff(INPUT_CLCT));
    longint j = m + bx_delay(INPUT_CLCT) + 5;
    source.set_alct(b, 0, alct_seg(int'(b % 100), 2, 0, alct_bxn));
    source.set_clct(b, 0, clct_seg(int'(b % 200), 2, 5, clct_bxn));
    expect_sent(
        j, lct_of(
        10, int'(b % 100), int'(b % 200), 2, 0, clct_bxn, j >= flagged_from && j <= flagged_to));
    hand_count(REG_CNT_ALCT_IN, 1);
    hand_count(REG_CNT_CLCT_IN, 1);
    hand_count(REG_CNT_LCT_MATCHED, 1);
    if (slipped) hand_count(REG_CNT_BXN_ERROR + INPUT_ALCT, 1);
  end
endfunction

localparam longint NEVER = 64'h7FFF_FFFF_FFFF;

// BC reset and automatic resync with segments in flight, a real slip, orbit wraps and an orbit
// shorter than the expected difference
task automatic test_corr_bxn_resync();
  longint r;
  longint b1;
  longint b2;
  longint s;
  bit [31:0] count;
  bxn_anchors.delete();
  directed_setup(1);
  write_reg(REG_ORBIT, {4'h0, 12'd7, 4'h0, 12'd3564});
  set_input(INPUT_ALCT, 0, 0, 1, 1, 3);
  set_input(INPUT_CLCT, 0, 0, 1, 1, 6);
  clear_hand_counters();

  // BC reset to offset 7 in mid-traffic
  r = current_bx() + 40;
  strobes.nominal(STROBE_BC_RESET, int'(r), 2);
  bxn_anchors.push_back('{r, 7, DEFAULT_ORBIT});
  hand_begin(r - 25 + 6);
  bxn_tracks(r - 25, r + 25, NEVER, NEVER, NEVER);
  expect_quiet_until(r + 40);
  hand_check("BC reset in flight");
  check_status(32'h0, 32'h5, "BC reset in flight");

  // a real slip of one BX on the ALCT input
  s = next_start(20);
  hand_begin(s - 10 + 6);
  bxn_tracks(s - 10, s + 15, s, s + 4, s + 1 + 1 + 2);
  expect_quiet_until(s + 30);
  hand_check("slip");
  check_status(32'h4, 32'h5, "slip");
  check_hand_counters("BC reset and slip");

  // automatic resync on an orbit of 64, many wraps between a segment's BX and its capture
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR);
  write_reg(REG_FAST_CTRL, 32'h0000_0162);
  write_reg(REG_ORBIT, {4'h0, 12'd7, 4'h0, 12'd64});
  r = current_bx() + 20;
  strobes.nominal(STROBE_BC_RESET, int'(r), 2);
  bxn_anchors.push_back('{r, 7, 64});
  b1 = r + 2 * 64 + 10;
  b2 = b1 + 64;
  strobes.nominal(STROBE_BX0, int'(b1), 3);
  strobes.nominal(STROBE_BX0, int'(b2), 3);
  strobes.nominal(STROBE_BX0, int'(b2 + 17), 3);
  bxn_anchors.push_back('{b2, 7, 64});
  hand_begin(r + 8 + 6);
  bxn_tracks(r + 8, b2 + 30, NEVER, NEVER, b1 + 1 + 2);
  hand_count(REG_CNT_BX0_ERROR, 3);
  expect_quiet_until(b2 + 40);
  hand_check("automatic resync");
  check_status(32'h5, 32'h5, "automatic resync");
  check_hand_counters("automatic resync");
  read_reg(REG_CNT_BX0_ERROR, count);
  check(count === 32'd3, $sformatf(
        "CNT_BX0_ERROR %0d after three mismatching BX0s, the last a stray one", count));

  // orbit of 20 below the expected difference of 40
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR);
  set_input(INPUT_CLCT, 0, 0, 1, 1, 40);
  write_reg(REG_ORBIT, {4'h0, 12'd0, 4'h0, 12'd20});
  r = current_bx() + 20;
  strobes.nominal(STROBE_BC_RESET, int'(r), 2);
  bxn_anchors.push_back('{r, 0, 20});
  hand_begin(r + 40 + 6);
  bxn_tracks(r + 40, r + 100, NEVER, NEVER, NEVER);
  expect_quiet_until(r + 110);
  hand_check("orbit below the difference");
  check_status(32'h1, 32'h5, "orbit below the difference");
  check_hand_counters("orbit below the difference");

  // delays of 4: the check still takes the capture BX
  set_input(INPUT_ALCT, 0, 4, 1, 1, 3);
  set_input(INPUT_CLCT, 0, 4, 1, 1, 40);

  // a slip sets the flag again and a resync in mid-traffic clears it with the BX0 error flag:
  // the LCTs of BX s + 3 on carry it no more
  s = next_start(40);
  strobes.nominal(STROBE_RESYNC, int'(s), 2);
  hand_begin(s - 20 + 6);
  bxn_tracks(s - 20, s + 15, s - 15, s - 13, s - 15 + 1 + 1 + 2, s + 2);
  expect_quiet_until(s + 30);
  hand_check("resync in mid-traffic");
  check_hand_counters("resync in mid-traffic");
  check_status(32'h0, 32'h5, "resync");
  s = current_bx() + 10;
  while (hand_bxn(s) == 0) s++;
  strobes.nominal(STROBE_RESYNC, int'(s), 1);
  strobes.nominal(STROBE_BX0, int'(s), 5);
  wait_until_bx(s + 4);
  check_status(32'h5, 32'h5, "resync and BX0 error in one BX");

  // BC reset and BX0 dated to one BX: the BX0 is checked after the reset and matches
  read_reg(REG_CNT_BX0_ERROR, count);
  s = current_bx() + 10;
  while (hand_bxn(s) == 0) s++;
  strobes.nominal(STROBE_BC_RESET, int'(s), 1);
  strobes.nominal(STROBE_BX0, int'(s), 6);
  bxn_anchors.push_back('{s, 0, 20});
  wait_until_bx(s + 4);
  begin
    bit [31:0] after;
    read_reg(REG_CNT_BX0_ERROR, after);
    check(after === count, $sformatf(
          "CNT_BX0_ERROR %0d after a BC reset and a BX0 of one BX, %0d before", after, count));
  end
  expect_counters();
  directed_finish();
endtask

// One round on an orbit of 27 with offset 1, as fast_candidate_round of the anode testbench, with a
// matched track in every BX whose segments carry the BXN of the specification. A resync four BX
// after the realignment clears both flags, so the LCTs sent from three BX after it must carry no
// sync error.
int candidate_bx0_errors = 0;

task automatic corr_candidate_round(int lead, int bx0_phase, int resync_phase);
  localparam int ORBIT = 27;
  localparam int OFFSET = 1;
  string label = $sformatf("resync lead %0d", lead);
  longint r = current_bx() + 20;
  longint first = r + 32;
  int count = (lead == ORBIT) ? 3 : 2;
  longint realign = first + (count - 1) * ORBIT;
  longint clear = realign + 4;
  int realignments = sb.model.fast.realignments;
  bit [31:0] errors;

  // strobes
  strobes.nominal(STROBE_BC_RESET, int'(r), $urandom_range(7, 0));
  for (int i = 0; i < count; i++) strobes.nominal(STROBE_BX0, int'(first + i * ORBIT), bx0_phase);
  strobes.nominal(STROBE_RESYNC, int'(first + lead), resync_phase);
  strobes.nominal(STROBE_RESYNC, int'(clear), $urandom_range(7, 0));
  bxn_anchors.push_back('{r, OFFSET, ORBIT});
  bxn_anchors.push_back('{realign, OFFSET, ORBIT});
  candidate_bx0_errors += count;

  // tracks and LCTs by hand
  hand_begin(r + 8 + 6);
  bxn_tracks(r + 8, clear + 20, NEVER, NEVER, first + 1 + 2, clear + 2);
  expect_quiet_until(clear + 30);
  hand_check(label);

  // counter by the specification, while the model still holds the BX of the first BX0
  for (int i = 0; i < count; i++) begin
    lia_ref_fast_pkg::lia_ref_bx_t rec;
    int bxn = hand_bxn(first + i * ORBIT);
    check(sb.model.fast.get_bx(int'(first + i * ORBIT), rec) && rec.bxn == bxn, $sformatf(
          "%s: model BXN %0d in the BX of BX0 %0d, specification %0d", label, rec.bxn, i, bxn));
  end
  check(sb.model.fast.realignments == realignments + 1, $sformatf(
        "%s: model realigned %0d times", label, sb.model.fast.realignments - realignments));

  // flags and counters
  check_status(32'h0, 32'h5, label);
  check_hand_counters(label);
  read_reg(REG_CNT_BX0_ERROR, errors);
  check(errors === 32'(candidate_bx0_errors), $sformatf(
        "%s: CNT_BX0_ERROR %0d, by hand %0d", label, errors, candidate_bx0_errors));
endtask

// auto resync with a resync in the BX of a mismatching BX0, before it, and in the BX of the next,
// under the BXN check of both inputs
task automatic test_corr_fast_resync_bx0_candidate();
  bxn_anchors.delete();
  candidate_bx0_errors = 0;
  directed_setup(1);
  write_reg(REG_ORBIT, {4'h0, 12'd1, 4'h0, 12'd27});
  write_reg(REG_FAST_CTRL, 32'h0000_0162);
  set_input(INPUT_ALCT, 0, 0, 1, 1, 3);
  set_input(INPUT_CLCT, 0, 0, 1, 1, 6);
  clear_hand_counters();
  corr_candidate_round(0, 1, 6);
  corr_candidate_round(0, 6, 1);
  corr_candidate_round(-1, $urandom_range(7, 0), $urandom_range(7, 0));
  corr_candidate_round(-2, $urandom_range(7, 0), $urandom_range(7, 0));
  corr_candidate_round(27, $urandom_range(7, 0), $urandom_range(7, 0));
  expect_counters();
  directed_finish();
endtask

// one matched track per sender BX, ALCT and CLCT captured in the next BX, quality 14
// with steady_clct_only the ALCTs are left out and every LCT is CLCT-only
bit steady_clct_only = 0;

function automatic void steady_tracks(longint first, longint last);
  for (longint b = first; b <= last; b++) begin
    if (!steady_clct_only) source.set_alct(b, 0, alct_seg(int'(b % 100), 3, 0, b));
    source.set_clct(b, 0, clct_seg(int'(b % 200), 2, 5, b));
  end
endfunction

function automatic lct_t steady_lct(longint clct_sender, int alct_shift = 0);
  if (steady_clct_only) return lct_of(2, 0, int'(clct_sender % 200), 2, 0, clct_sender);
  return lct_of(
      14, int'((clct_sender + alct_shift) % 100), int'(clct_sender % 200), 2, 0, clct_sender
  );
endfunction

typedef struct {
  string     label;
  int        addr;
  bit [31:0] value;
  int        old_h;           // old half-width; old LCTs sent only when old_sends
  bit        old_sends;
  int        new_delay;       // new LCT of CLCT sender b in BX b + new_delay, none when 0
  int        alct_shift;      // its ALCT from sender b + alct_shift
  bit        last_unmatched;  // the last CLCT and the first new ALCT are left
  int        alct_in;
  int        clct_in;
  int        clct_unmatched;
  int        alct_unmatched;
  int        lost;
  int        flushed;
} change_case_t;

longint change_lost = 0;
longint change_flushed = 0;
int change_old_shift = 0;

// steady tracks from sender BX c - 30 to c + 20 and one change in effect from BX c. The old LCTs
// are sent up to BX c, then nothing until the first LCT of capture BX c - 1.
task automatic change_round(change_case_t k);
  longint c;
  longint first;
  longint last;
  int old_sent;
  int new_sent = 0;
  bit [31:0] data[$];
  if (write_span < 0) calibrate_writes();
  c = current_bx() + 230;
  first = c - 30;
  last = c + 20;
  steady_tracks(first, last);
  hand_begin(c - 3);
  old_sent = k.old_sends ? int'(c - 3 - 2 * k.old_h - first) : 0;
  if (k.old_sends)
    for (longint j = c - 3; j <= c; j++)
      expect_sent(j, steady_lct(j - 4 - 2 * k.old_h, change_old_shift));

  // a write that changes no flushing setting leaves the stream whole
  if (k.flushed == 0 && k.old_sends) begin
    for (longint j = c + 1; j <= c + 14; j++) expect_sent(j, steady_lct(j - 6));
    old_sent = int'(last - first + 1);
  end else if (k.new_delay > 0)
    for (longint b = c - 2; b <= last - (k.last_unmatched ? 1 : 0); b++) begin
      if (b + k.new_delay <= c + 14) expect_sent(b + k.new_delay, steady_lct(b, k.alct_shift));
      new_sent++;
    end
  expect_quiet_until(c + 14);
  hand_count(REG_CNT_ALCT_IN, k.alct_in);
  hand_count(REG_CNT_CLCT_IN, k.clct_in);
  hand_count(steady_clct_only ? REG_CNT_LCT_CLCT_ONLY : REG_CNT_LCT_MATCHED, old_sent + new_sent);
  hand_count(REG_CNT_ALCT_UNMATCHED, k.alct_unmatched);
  hand_count(REG_CNT_CLCT_UNMATCHED, k.clct_unmatched);
  hand_count(REG_CNT_LCT_LOST, k.lost);
  hand_count(REG_CNT_FLUSHED, k.flushed);
  change_lost += k.lost;
  change_flushed += k.flushed;
  write_at(k.addr, k.value, c);
  hand_check(k.label);
  wait_until_bx(last + 20);
  u_jtag.reg_read_block(REG_CNT_LCT_LOST, 2, data);
  check(data[0] === 32'(change_lost) && data[1] === 32'(change_flushed), $sformatf(
        "%s: CNT_LCT_LOST %0d and CNT_FLUSHED %0d, by hand %0d and %0d",
        k.label,
        data[0],
        data[1],
        change_lost,
        change_flushed
        ));
endtask

// every change of an input setting under traffic on both inputs
task automatic test_corr_changes_inputs();
  change_case_t k;
  directed_setup(1);
  clear_hand_counters();
  change_lost = 0;
  change_flushed = 0;

  // sample phases within 0 to 3 take the same sender BX
  k = '{"ALCT sample phase", REG_ALCT_CTRL, 32'h0000_0102, 1, 1, 6, 0, 0, 51, 51, 0, 0, 1, 4};
  change_round(k);
  k = '{"CLCT sample phase", REG_CLCT_CTRL, 32'h0000_0103, 1, 1, 6, 0, 0, 51, 51, 0, 0, 1, 4};
  change_round(k);

  // ALCT delay 1: each CLCT takes the ALCT of its own track from t + 1
  k = '{"ALCT delay", REG_ALCT_CTRL, 32'h0000_0112, 1, 1, 6, 0, 0, 51, 51, 0, 0, 1, 4};
  change_round(k);
  set_input(INPUT_ALCT, 2, 0);

  // CLCT delay 1: each CLCT takes the ALCT of the next track, the first new ALCT and the last
  // CLCT are left
  k = '{"CLCT delay", REG_CLCT_CTRL, 32'h0000_0113, 1, 1, 7, 1, 1, 51, 51, 1, 1, 1, 4};
  change_round(k);
  set_input(INPUT_CLCT, 3, 0);

  // ALCT sample phase 6, after the senders' change: the ALCT word of sender BX c - 2 is never
  // taken, each CLCT takes the ALCT of the next track and the last CLCT is left
  k = '{
      "ALCT phase past the change",
      REG_ALCT_CTRL,
      32'h0000_0106,
      1,
      1,
      6,
      1,
      1,
      50,
      51,
      1,
      0,
      1,
      4
  };
  change_round(k);

  // and back to 2: the word of sender BX c - 2 is taken again in capture BX c - 1 and used there
  change_old_shift = 1;
  k = '{"ALCT phase back", REG_ALCT_CTRL, 32'h0000_0102, 1, 1, 6, 0, 0, 52, 51, 0, 1, 1, 4};
  change_round(k);
  change_old_shift = 0;

  // ALCT input off, then on again, then the CLCT input off
  k = '{"ALCT off", REG_ALCT_CTRL, 32'h0000_0002, 1, 1, 0, 0, 0, 28, 51, 23, 0, 1, 4};
  change_round(k);
  k = '{"ALCT on", REG_ALCT_CTRL, 32'h0000_0102, 1, 0, 6, 0, 0, 23, 51, 26, 0, 0, 2};
  change_round(k);
  k = '{"CLCT off", REG_CLCT_CTRL, 32'h0000_0003, 1, 1, 0, 0, 0, 51, 28, 0, 23, 1, 4};
  change_round(k);
  k = '{"CLCT on", REG_CLCT_CTRL, 32'h0000_0103, 1, 0, 6, 0, 0, 51, 23, 0, 25, 0, 3};
  change_round(k);
  check_hand_counters("changes of input settings");
  expect_counters();
  directed_finish();
endtask

// a change at BX c with a lone CLCT of capture BX c - 2, then the ALCT of capture BX c - 1 and its
// CLCT of capture BX c; the old CLCT must not take the new ALCT
task automatic change_across(string label, int addr, bit [31:0] value, bit pair_first);
  longint c;
  if (write_span < 0) calibrate_writes();
  c = current_bx() + 230;
  hand_begin(c - 3);
  if (pair_first) begin
    source.set_clct(c - 3, 0, clct_seg(170, 2, 6, c - 3));
    source.set_alct(c - 2, 0, alct_seg(77, 1, 0, c - 2));
    source.set_clct(c - 1, 0, clct_seg(177, 1, 6, c - 1));
    expect_sent(c + 5, lct_of(7, 77, 177, 1, 0, c - 1));
    hand_count(REG_CNT_ALCT_IN, 1);
    hand_count(REG_CNT_CLCT_IN, 2);
    hand_count(REG_CNT_LCT_MATCHED, 1);
  end else begin
    // an old ALCT and a new CLCT that would have taken it
    source.set_alct(c - 3, 0, alct_seg(78, 1, 0, c - 3));
    source.set_clct(c - 2, 0, clct_seg(178, 0, 3, c - 2));
    if (value[5]) begin
      expect_sent(c + 4, lct_of(2, 0, 178, 0, 0, c - 2));
      hand_count(REG_CNT_LCT_CLCT_ONLY, 1);
    end else hand_count(REG_CNT_CLCT_UNMATCHED, 1);
    hand_count(REG_CNT_ALCT_IN, 1);
    hand_count(REG_CNT_CLCT_IN, 1);
  end
  hand_count(REG_CNT_FLUSHED, 1);
  change_flushed++;
  expect_quiet_until(c + 14);
  write_at(addr, value, c);
  hand_check(label);
endtask

// every change of a matching setting under traffic, changes that flush nothing, and segments
// on both sides of a change
task automatic test_corr_changes_match();
  change_case_t k;
  bit [31:0] data[$];
  directed_setup(1);
  clear_hand_counters();
  change_lost = 0;
  change_flushed = 0;

  // half-width 1 to 3, then 3 to 0
  k = '{"half-width 1 to 3", REG_MATCH_CTRL, 32'h0000_0003, 1, 1, 10, 0, 0, 51, 51, 0, 0, 1, 4};
  change_round(k);
  k = '{"half-width 3 to 0", REG_MATCH_CTRL, 32'h0000_0000, 3, 1, 4, 0, 0, 51, 51, 0, 0, 3, 8};
  change_round(k);
  k = '{"half-width 0 to 7", REG_MATCH_CTRL, 32'h0000_0007, 0, 1, 18, 0, 0, 51, 51, 0, 0, 0, 2};
  change_round(k);
  k = '{"half-width 7 to 0", REG_MATCH_CTRL, 32'h0000_0000, 7, 1, 4, 0, 0, 51, 51, 0, 0, 7, 16};
  change_round(k);
  set_match(1);

  // only-enables, each on and then off again without traffic
  k = '{"alct_only on", REG_MATCH_CTRL, 32'h0000_0011, 1, 1, 6, 0, 0, 51, 51, 0, 0, 1, 4};
  change_round(k);
  set_match(1);
  k = '{"clct_only on", REG_MATCH_CTRL, 32'h0000_0021, 1, 1, 6, 0, 0, 51, 51, 0, 0, 1, 4};
  change_round(k);
  set_match(1);

  // CLCT-only LCTs formed before a change and not yet sent are lost
  set_match(1, 0, 1);
  steady_clct_only = 1;
  k = '{
      "alct_only on with CLCT-only LCTs",
      REG_MATCH_CTRL,
      32'h0000_0031,
      1,
      1,
      6,
      0,
      0,
      0,
      51,
      0,
      0,
      1,
      2
  };
  change_round(k);
  steady_clct_only = 0;
  set_match(1);

  // the same matching settings again, and a BXN setting alone, flush nothing
  k = '{"MATCH_CTRL unchanged", REG_MATCH_CTRL, 32'h0000_0001, 1, 1, 6, 0, 0, 51, 51, 0, 0, 0, 0};
  change_round(k);
  k = '{"ALCT bxn_diff", REG_ALCT_CTRL, 32'h0009_0100, 1, 1, 6, 0, 0, 51, 51, 0, 0, 0, 0};
  change_round(k);

  // segments on both sides of a change
  change_across("alct_only on, CLCT before", REG_MATCH_CTRL, 32'h0000_0011, 1);
  set_match(1);
  change_across("clct_only on, ALCT before", REG_MATCH_CTRL, 32'h0000_0021, 0);
  set_match(1);
  change_across("alct_only on, ALCT before", REG_MATCH_CTRL, 32'h0000_0011, 0);
  set_match(1);
  change_across("ALCT sample phase, CLCT before", REG_ALCT_CTRL, 32'h0000_0101, 1);
  wait_bx(20);
  u_jtag.reg_read_block(REG_CNT_LCT_LOST, 2, data);
  check(data[0] === 32'(change_lost) && data[1] === 32'(change_flushed), $sformatf(
        "changes across: CNT_LCT_LOST %0d and CNT_FLUSHED %0d, by hand %0d and %0d",
        data[0],
        data[1],
        change_lost,
        change_flushed
        ));
  check_hand_counters("changes of matching settings");
  expect_counters();
  directed_finish();
endtask

// delays of 15 and h = 7: the latency m + D + 2h + 3 at full occupancy of every delay slot
task automatic test_corr_max_delay();
  longint b;
  directed_setup(7);
  set_input(INPUT_ALCT, 0, 15);
  set_input(INPUT_CLCT, 0, 15);
  clear_hand_counters();

  // a track in each of 24 consecutive sender BX, captured in the next BX
  b = next_start();
  hand_begin(b + 33);
  for (longint i = 0; i < 24; i++) begin
    source.set_alct(b + i, 0, alct_seg(int'(i), 1, 0, b + i));
    source.set_clct(b + i, 0, clct_seg(int'(100 + i), 3, 4, b + i));
    expect_sent(b + i + 33, lct_of(5, int'(i), int'(100 + i), 3, 0, b + i));
  end
  hand_count(REG_CNT_ALCT_IN, 24);
  hand_count(REG_CNT_CLCT_IN, 24);
  hand_count(REG_CNT_LCT_MATCHED, 24);
  expect_quiet_until(b + 24 + 40);
  hand_check("delays 15, h 7");

  // ALCT delay 15 and CLCT delay 0: the CLCT sent 15 BX later meets the ALCT
  set_input(INPUT_CLCT, 0, 0);
  b = next_start();
  hand_begin(b + 33);
  for (longint i = 0; i < 6; i++) begin
    source.set_alct(b + 3 * i, 0, alct_seg(int'(50 + i), 2, 1, b + 3 * i));
    source.set_clct(b + 3 * i + 15, 0, clct_seg(int'(200 + i), 0, 6, b + 3 * i + 15));
    expect_sent(b + 3 * i + 33, lct_of(3, int'(50 + i), int'(200 + i), 0, 1, b + 3 * i + 15));
  end
  hand_count(REG_CNT_ALCT_IN, 6);
  hand_count(REG_CNT_CLCT_IN, 6);
  hand_count(REG_CNT_LCT_MATCHED, 6);
  expect_quiet_until(b + 18 + 50);
  hand_check("ALCT delay 15, CLCT delay 0");
  check_hand_counters("delays of 15");
  expect_counters();
  directed_finish();
endtask

// malformed segments, absent ones with stray bits, wrong BXNs and words caught in transition
// under random traffic, every LCT checked for its form by the scoreboard
task automatic test_corr_robust();
  longint first;
  int wrong[NUM_INPUTS] = '{0, 0};
  int malformed[NUM_INPUTS] = '{0, 0};
  int delivered[NUM_INPUTS] = '{0, 0};
  int caught[NUM_INPUTS] = '{0, 0};
  int length = 600;
  bit [31:0] counted[6];
  void'($value$plusargs("ROBUST_BX=%d", length));
  directed_setup($urandom_range(3, 0), 1'($urandom()), 1'($urandom()));
  set_input(INPUT_ALCT, 1, 0, 1, 1, 2);
  set_input(INPUT_CLCT, 2, 0, 1, 1, 4);
  clear_hand_counters();
  first = current_bx() + 8;
  if ($test$plusargs("WATCH_FORM"))
    fork
      watch_form();
    join_none
  for (longint b = first; b < first + length; b++) begin
    // words made a few BX ahead, because dating a segment far ahead is slow
    while (b > current_bx() + 30) wait_bx(1);
    for (int n = 0; n < NUM_INPUTS; n++) begin
      bit [CLCT_WORD_W-1:0] word = '0;
      bit quiet_before = source.word_of(n, b - 1) == '0;
      for (int slot = 0; slot < 2; slot++) begin
        int pick = $urandom_range(99, 0);
        if (pick < 30) begin
          int bxn = segment_bxn(n, b);
          if ($urandom_range(19, 0) == 0) begin
            bxn++;
            wrong[n]++;
          end
          if (n == INPUT_ALCT) source.set_alct(b, slot, source.random_alct(bxn));
          else source.set_clct(b, slot, source.random_clct(bxn));
          delivered[n]++;
        end else if (pick < 40) begin
          if (n == INPUT_ALCT) source.set_alct(b, slot, source.malformed_alct(b));
          else source.set_clct(b, slot, source.malformed_clct(b));
          malformed[n]++;
        end else if (pick < 50) begin
          if (n == INPUT_ALCT) source.set_alct(b, slot, lia_corr_tb_source::absent_alct());
          else source.set_clct(b, slot, lia_corr_tb_source::absent_clct());
        end
      end
      // a nonzero word after an empty one, caught at the sample of the BX before its own capture
      if (quiet_before && source.word_of(
              n, b
          ) != '0 && $urandom_range(
              9, 0
          ) == 0 && !(n == INPUT_ALCT && b == first)) begin
        source.move_transition(n, b, 8 * b + sample_phase(n));
        caught[n]++;
      end
    end
  end
  for (int n = 0; n < NUM_INPUTS; n++) begin
    hand_count(REG_CNT_ALCT_IN + n, delivered[n]);
    hand_count(REG_CNT_FORMAT_ERROR + n, malformed[n]);
    hand_count(REG_CNT_BXN_ERROR + n, wrong[n]);
    hand_count(REG_CNT_CAPTURE_ERROR + n, caught[n]);
  end
  wait_until_bx(first + length + 40);
  begin
    bit [31:0] data[$];
    u_jtag.reg_read_block(REG_CNT_ALCT_IN, 2, data);
    foreach (data[n])
    check(data[n] === 32'(delivered[n]), $sformatf(
          "%s %0d, %0d well-formed segments sent",
          map_name(
              REG_CNT_ALCT_IN + n
          ),
          data[n],
          delivered[n]
          ));
    u_jtag.reg_read_block(REG_CNT_CAPTURE_ERROR, 6, data);
    foreach (data[i]) begin
      int n = i % 2;
      int expected = (i < 2) ? caught[n] : (i < 4) ? malformed[n] : wrong[n];
      check(data[i] === 32'(expected), $sformatf(
            "%s %0d, by hand %0d", map_name(REG_CNT_CAPTURE_ERROR + i), data[i], expected));
      counted[i] = data[i];
    end
  end
  check_status(32'hC, 32'hC, "robustness");
  expect_counters();
  $display("FIGURE corr_robust_bx %0d", length);
  $display("FIGURE corr_robust_bx_compared %0d", sb.compared_bx);
  $display("FIGURE corr_robust_lcts_checked %0d", sb.lcts_seen);
  $display("FIGURE corr_robust_errors %0d", sb.errors + test_errors + u_jtag.errors);
  if ($test$plusargs("WATCH_FORM")) begin
    $display("FIGURE corr_robust_lcts_inspected %0d", lcts_inspected);
    $display("FIGURE corr_robust_malformed_lcts %0d", malformed_lcts);
  end
  for (int n = 0; n < NUM_INPUTS; n++)
    $display(
        "FIGURE corr_robust_%s_sent_capture_format_bxn_counted_capture_format_bxn %0d %0d %0d %0d %0d %0d",
        n == INPUT_ALCT ? "alct" : "clct",
        caught[n],
        malformed[n],
        wrong[n],
        counted[n],
        counted[2+n],
        counted[4+n]
    );
  finish_test(1);
endtask

task automatic corr_directed_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corr_window_edges":
    fork
      test_corr_window_edges();
    join
    "corr_neighbour_bx":
    fork
      test_corr_neighbour_bx();
    join
    "corr_shared_alct":
    fork
      test_corr_shared_alct();
    join
    "corr_malformed_first":
    fork
      test_corr_malformed_first();
    join
    "corr_late_alct":
    fork
      test_corr_late_alct();
    join
    "corr_p_and_q":
    fork
      test_corr_p_and_q();
    join
    "corr_window_leave":
    fork
      test_corr_window_leave();
    join
    "corr_half_width_0_7":
    fork
      test_corr_half_width_0_7();
    join
    "corr_only_enables":
    fork
      test_corr_only_enables();
    join
    "corr_many_candidates":
    fork
      test_corr_many_candidates();
    join
    "corr_capture_transition":
    fork
      test_corr_capture_transition();
    join
    "corr_bxn_resync":
    fork
      test_corr_bxn_resync();
    join
    "corr_fast_resync_bx0_candidate":
    fork
      test_corr_fast_resync_bx0_candidate();
    join
    "corr_changes_inputs":
    fork
      test_corr_changes_inputs();
    join
    "corr_changes_match":
    fork
      test_corr_changes_match();
    join
    "corr_robust":
    fork
      test_corr_robust();
    join
    "corr_max_delay":
    fork
      test_corr_max_delay();
    join
    default: begin
      corr_regs_test(name, handled);
      if (!handled) corr_upsets_test(name, handled);
      if (!handled) corr_hardening_test(name, handled);
    end
  endcase
endtask
