module tb_clct_ref_selftest;

  import lia_clct_ref_pkg::*;

  localparam int NUM_CFEBS = 7;
  localparam int LAST_BX = 40;

  lia_clct_ref model;
  int errors = 0;
  int checks = 0;

  // comparator pins of every BX and BC reset samples, built per test
  bit [335:0] pins_of[int];
  bit bc_reset_at[int];

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %s", message);
    end
  endfunction

  function automatic int line_of(int layer, int half_strip);
    return (6 * (half_strip / 32) + layer) * 8 + (half_strip % 32) / 4;
  endfunction

  // triad of half-strip h on its layer's line, start bit in BX bx
  function automatic void put_triad(int layer, int half_strip, int bx);
    int c = line_of(layer, half_strip);
    bit [2:0] bits = {half_strip[0], half_strip[1], 1'b1};
    for (int i = 0; i < 3; i++) begin
      bit [335:0] word = pins_of.exists(bx + i) ? pins_of[bx+i] : '0;
      word[c] = bits[i];
      pins_of[bx+i] = word;
    end
  endfunction

  function automatic void run_to(int last_bx);
    for (int t = 0; t < 8 * (last_bx + 1); t++) begin
      bit [335:0] word = pins_of.exists(t / 8) ? pins_of[t/8] : '0;
      model.cycle(word, 1'b0, bc_reset_at.exists(t), 1'b0);
    end
  endfunction

  function automatic bit [19:0] clct_field(int bxn, int key, int pattern, int layers);
    return {5'(bxn), 8'(key), 3'(pattern), 3'(layers), 1'b1};
  endfunction

  // the given words in their BX and no CLCT in any other
  function automatic void expect_words(bit [39:0] words[int], string name);
    for (int m = 0; m <= LAST_BX - 2; m++) begin
      bit [39:0] seen = model.expected_clct(m);
      bit [39:0] wanted = words.exists(m) ? words[m] : '0;
      check(seen == wanted, $sformatf("%s: BX %0d CLCT %h, expected %h", name, m, seen, wanted));
    end
  endfunction

  function automatic void expect_only(int bx, bit [39:0] word, string name);
    bit [39:0] words[int];
    if (bx >= 0) words[bx] = word;
    expect_words(words, name);
  endfunction

  function automatic void start(string name);
    $display("case %s", name);
    pins_of.delete();
    bc_reset_at.delete();
    model.reset();
  endfunction

  // a straight six-layer track on key 50 starting in BX 10 gives one CLCT after d + 6
  function automatic void straight_track();
    start("straight_track");
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    run_to(LAST_BX);
    expect_only(18, {20'b0, clct_field(10, 50, 4, 6)}, "straight_track");
    check(model.read('h0300) == 1, $sformatf("CNT_PRETRIG %0d", model.read('h0300)));
    check(model.read('h0301) == 1, $sformatf("CNT_CLCT %0d", model.read('h0301)));
    check(model.read('h0321) == 6, $sformatf("CNT_TRIADS[1] %0d", model.read('h0321)));
    check(model.read('h0320) == 0, $sformatf("CNT_TRIADS[0] %0d", model.read('h0320)));
    check(model.read('h0348) == 2, $sformatf("CNT_TRANSITIONS[1][0] %0d", model.read('h0348)));
    check(model.read('h0349) == 0, $sformatf("CNT_TRANSITIONS[1][1] %0d", model.read('h0349)));
  endfunction

  // drift delay 0 from BX 1 moves the CLCT two BX earlier
  function automatic void drift_zero();
    start("drift_zero");
    model.write('h0020, 32'h0030_0403, 1);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    run_to(LAST_BX);
    expect_only(16, {20'b0, clct_field(10, 50, 4, 6)}, "drift_zero");
  endfunction

  // a hot-masked layer-0 line leaves five layers
  function automatic void masked_layer();
    int c = line_of(0, 50);
    start("masked_layer");
    model.write('h0200 + c / 32, 32'(1) << (c % 32), 1);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    run_to(LAST_BX);
    expect_only(18, {20'b0, clct_field(10, 50, 4, 5)}, "masked_layer");
    check(model.hit_masked(0, 50, 10) == 1'b1, "hit_masked of the masked line");
    check(model.hit_masked(1, 50, 10) == 1'b0, "hit_masked of an open line");
  endfunction

  // a triad in progress when reset is released is dropped, and two zeros re-frame the decoder
  function automatic void reset_framing();
    start("reset_framing");
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 0);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 70, 5);
    run_to(LAST_BX);
    expect_only(13, {20'b0, clct_field(5, 70, 4, 6)}, "reset_framing");
  endfunction

  // mild positive bend: centres -1, -1, 0, +1, +1, +2 around key 100
  function automatic void mild_bend();
    int centre[6] = '{-1, -1, 0, 1, 1, 2};
    start("mild_bend");
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 100 + centre[layer], 12);
    run_to(LAST_BX);
    expect_only(20, {20'b0, clct_field(12, 100, 3, 6)}, "mild_bend");
  endfunction

  // two tracks eight half-strips apart survive ghost cancellation and are sorted by rank
  function automatic void two_tracks();
    start("two_tracks");
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 30, 10);
    for (int layer = 0; layer < 5; layer++) put_triad(layer, 40, 10);
    run_to(LAST_BX);
    expect_only(18, {clct_field(10, 40, 4, 5), clct_field(10, 30, 4, 6)}, "two_tracks");
  endfunction

  // drift delay lowered from 4 to 1 for validation BX 12 loses the pre-trigger of BX 10
  function automatic void drift_lowered();
    start("drift_lowered");
    model.write('h0020, 32'h0034_0403, 1);
    model.write('h0020, 32'h0031_0403, 16);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    run_to(LAST_BX);
    expect_only(-1, '0, "drift_lowered");
    check(model.read('h0302) == 1, $sformatf("CNT_SKIPPED %0d", model.read('h0302)));
  endfunction

  // drift delay raised from 1 to 4 for validation BX 12 delays the pre-trigger of BX 11 by three BX
  function automatic void drift_raised();
    start("drift_raised");
    model.write('h0020, 32'h0031_0403, 1);
    model.write('h0020, 32'h0034_0403, 16);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 11);
    run_to(LAST_BX);
    expect_only(21, {20'b0, clct_field(11, 50, 4, 6)}, "drift_raised");
    check(model.read('h0302) == 0, $sformatf("CNT_SKIPPED %0d", model.read('h0302)));
  endfunction

  // Key 52 pre-triggers in BX 10 on three layers of the first track and is validated in BX 12 on the
  // second, where it wins the tie with key 50. Its survival then cancels key 53 of BX 11 in BX 13.
  function automatic void ghost_previous();
    start("ghost_previous");
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 52, 11);
    run_to(LAST_BX);
    check(model.pretriggers(10)[52] && model.pretriggers(11)[53], "pre-triggers of keys 52 and 53");
    expect_only(18, {20'b0, clct_field(10, 52, 4, 6)}, "ghost_previous");
  endfunction

  // a BC reset accepted in BX 5 makes bxn(5) zero
  function automatic void bc_reset();
    start("bc_reset");
    for (int t = 40; t < 44; t++) bc_reset_at[t] = 1'b1;
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    run_to(LAST_BX);
    expect_only(18, {20'b0, clct_field(5, 50, 4, 6)}, "bc_reset");
    check(model.bxn(4) == 4 && model.bxn(5) == 0, "bxn around the BC reset");
  endfunction

  // two start bits reach a hot threshold of 2 and mask the line from the next aligned BX
  function automatic void hot_line();
    int c = line_of(0, 50);
    start("hot_line");
    model.write('h0012, 32'h0102_0400, 1);
    put_triad(0, 50, 2);
    put_triad(0, 50, 5);
    put_triad(0, 50, 8);
    run_to(LAST_BX);
    check(model.hit_masked(0, 50, 5) == 1'b0, "hot line masked at its second start");
    check(model.hit_masked(0, 50, 6) == 1'b1, "hot line open after its second start");
    check(model.read('h0280 + c / 32) == 32'(1) << (c % 32), $sformatf("AUTOMASK[%0d] %h", c / 32,
                                                                      model.read('h0280 + c / 32)));
    check(model.read('h0305) == 1, $sformatf("CNT_AUTOMASKED %0d", model.read('h0305)));
    check(model.read('h0320 + 1) == 3, $sformatf("CNT_TRIADS[1] %0d", model.read('h0321)));
  endfunction

  // a sample phase change in BX 11 drops the triads that started in BX 10, and the decoders take
  // the next track once they have read two zeros
  function automatic void phase_change();
    start("phase_change");
    model.write('h0041, 32'h104, 11);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 16);
    run_to(LAST_BX);
    expect_only(24, {20'b0, clct_field(16, 50, 4, 6)}, "phase_change");
    check(model.read('h0321) == 6, $sformatf("CNT_TRIADS[1] %0d", model.read('h0321)));
  endfunction

  // With a BX delay of 2, a sample phase change in BX 14 holds the decoders from aligned bit 16, so the
  // triads of aligned BX 12 are kept, those of 16 are dropped and those of 22 are decoded again.
  function automatic void phase_hold_delayed();
    bit [39:0] words[int];
    start("phase_hold_delayed");
    model.write('h0041, 32'h120, 1);
    model.write('h0041, 32'h124, 14);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 10);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 14);
    for (int layer = 0; layer < 6; layer++) put_triad(layer, 50, 20);
    run_to(LAST_BX);
    words[20] = {20'b0, clct_field(12, 50, 4, 6)};
    words[30] = {20'b0, clct_field(22, 50, 4, 6)};
    expect_words(words, "phase_hold_delayed");
    check(model.read('h0321) == 12, $sformatf("CNT_TRIADS[1] %0d", model.read('h0321)));
  endfunction

  // a hot threshold lowered below a count already made sets nothing
  function automatic void hot_threshold_lowered();
    int c = line_of(0, 50);
    start("hot_threshold_lowered");
    put_triad(0, 50, 2);
    put_triad(0, 50, 5);
    put_triad(0, 50, 8);
    model.write('h0012, 32'h0101_0400, 12);
    run_to(LAST_BX);
    check(model.read('h0280 + c / 32) == 0, $sformatf("AUTOMASK[%0d] %h", c / 32,
                                                     model.read('h0280 + c / 32)));
    check(model.read('h0305) == 0, $sformatf("CNT_AUTOMASKED %0d", model.read('h0305)));
  endfunction

  // Enable cleared in BX 12 and set again in BX 13 holds from aligned bits 11 and 12. The second hold
  // restarts the run of zeros, so the triad starting at 13 is not framed.
  function automatic void hold_restart();
    start("hold_restart");
    model.write('h0041, 32'h000, 12);
    model.write('h0041, 32'h100, 13);
    put_triad(0, 50, 13);
    run_to(LAST_BX);
    check(model.read('h0321) == 0, $sformatf("CNT_TRIADS[1] %0d", model.read('h0321)));
  endfunction

  // register reset values
  function automatic void register_defaults();
    start("register_defaults");
    check(model.read('h0000) == 32'h434C_0701, $sformatf("ID %h", model.read('h0000)));
    check(model.read('h0010) == 32'h6, $sformatf("INPUT_CTRL %h", model.read('h0010)));
    check(model.read('h0012) == 32'h0114_0400, $sformatf("AUTOMASK_CTRL %h", model.read('h0012)));
    check(model.read('h0020) == 32'h0032_0403, $sformatf("TRIG_CTRL %h", model.read('h0020)));
    check(model.read('h0030) == 32'h0000_0062, $sformatf("FAST_CTRL %h", model.read('h0030)));
    check(model.read('h0031) == 32'd3564, $sformatf("ORBIT %h", model.read('h0031)));
    check(model.read('h0046) == 32'h100, $sformatf("CFEB_CTRL[6] %h", model.read('h0046)));
    check(model.read('h0047) == 32'h0, $sformatf("CFEB_CTRL[7] %h", model.read('h0047)));
    check(model.read('h0120) == 32'h070, $sformatf("PATTERN[4][0] %h", model.read('h0120)));
    check(model.read('h0122) == 32'h020, $sformatf("PATTERN[4][2] %h", model.read('h0122)));
    check(model.read('h010D) == 32'h700, $sformatf("PATTERN[1][5] %h", model.read('h010D)));
    check(model.read('h0100) == 32'h380, $sformatf("PATTERN[0][0] %h", model.read('h0100)));
    check(model.read('h0106) == 32'h0, $sformatf("PATTERN[0][6] %h", model.read('h0106)));
  endfunction

  initial begin
    model = new(NUM_CFEBS);
    register_defaults();
    straight_track();
    drift_zero();
    masked_layer();
    reset_framing();
    mild_bend();
    two_tracks();
    drift_lowered();
    drift_raised();
    ghost_previous();
    bc_reset();
    hot_line();
    phase_change();
    phase_hold_delayed();
    hot_threshold_lowered();
    hold_restart();
    if (errors == 0 && checks > 0) $display("TEST clct_ref_selftest PASSED (%0d checks)", checks);
    else $display("TEST clct_ref_selftest FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
