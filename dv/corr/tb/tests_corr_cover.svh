// every free slot of the words of aligned BX t filled, each with the chance given in percent
function automatic void fill_words(longint t, int percent, mix_t mix);
  for (int slot = 0; slot < SEGMENTS_PER_BX; slot++) begin
    if (source.free_slot(INPUT_ALCT, sender_for(INPUT_ALCT, t)) >= 0 && chance(percent))
      send_alct(t, mix);
    if (source.free_slot(INPUT_CLCT, sender_for(INPUT_CLCT, t)) >= 0 && chance(percent))
      send_clct(t, mix);
  end
endfunction

// segments in the word that aligned BX t takes from input n
function automatic int word_segments(int n, longint t);
  bit [CLCT_WORD_W-1:0] word = source.word_of(n, sender_for(n, t));
  int width = (n == INPUT_ALCT) ? 16 : 20;
  return int'(word[0]) + int'(word[width]);
endfunction

// Two segments on each input in most BX, at h = 0, h = 7 and two other half-widths, against the
// model in every BX. The words of aligned BX t are complete once the tracks of t + 2 are placed,
// because the ALCT jitter is at most two BX, and only then are their free slots filled.
task automatic test_corr_random_full();
  int widths[4] = '{0, MAX_HALF_WIDTH, $urandom_range(3, 1), $urandom_range(6, 4)};
  int round_bx = 300;
  int fill = 97;
  longint full_bx = 0;
  longint traffic_bx = 0;
  longint delivered[NUM_INPUTS];
  longint sent[NUM_INPUTS];
  longint shared = 0;
  void'($value$plusargs("ROUND_BX=%d", round_bx));
  void'($value$plusargs("FILL=%d", fill));
  foreach (sent[n]) begin
    sent[n] = 0;
    delivered[n] = 0;
  end
  foreach (widths[round]) begin
    mix_t mix = '{
        track: 100,
        jitter: 30,
        missing: 10,
        noise: 20,
        malformed: 1,
        bxn_error: 1,
        garbage: 0,
        moved: 1,
        resync: 2,
        bx0: 1,
        bc_reset: 0
    };
    longint first_full = full_bx;
    if (round > 0) start_reset();
    random_input(INPUT_ALCT, $urandom_range(1, 0));
    random_input(INPUT_CLCT, $urandom_range(1, 0));
    set_match(widths[round], $urandom_range(1, 0), $urandom_range(1, 0));
    $display("round %0d: MATCH_CTRL %08x, ALCT_CTRL %08x, CLCT_CTRL %08x", round, match_ctrl,
             input_ctrl[INPUT_ALCT], input_ctrl[INPUT_CLCT]);
    for (int i = 0; i < round_bx; i++) begin
      longint t = current_bx() + TRACK_LEAD;
      tracks_at(t, mix);
      fill_words(t - 2, fill, mix);
      if (word_segments(INPUT_ALCT, t - 2) == 2 && word_segments(INPUT_CLCT, t - 2) == 2) full_bx++;
      foreach (sent[n]) sent[n] += word_segments(n, t - 2);
      finish_words(t - 2, mix);
      if (chance(mix.resync))
        strobes.nominal(STROBE_RESYNC, current_bx() + 3, $urandom_range(7, 0));
      if (chance(mix.bx0)) strobes.nominal(STROBE_BX0, current_bx() + 3, $urandom_range(7, 0));
      wait_bx(1);
    end
    drain();
    expect_counters();
    check_clct_balance();
    traffic_bx += round_bx;
    shared += sb.model.formed_shared;
    foreach (delivered[n]) delivered[n] += sb.model.count_segments_in[n];
    $display("round %0d: h %0d, %0d of %0d BX with a full pair on both inputs", round,
             widths[round], full_bx - first_full, round_bx);
  end
  $display("FIGURE %s_bx_compared %0d", test_name, sb.compared_bx);
  $display("FIGURE %s_lcts_checked %0d", test_name, sb.lcts_seen);
  $display("FIGURE %s_full_pair_bx_percent %0.1f", test_name, 100.0 * full_bx / traffic_bx);
  $display("FIGURE %s_alct_sent_delivered_per_bx %0.2f %0.2f", test_name,
           real'(sent[INPUT_ALCT]) / traffic_bx, real'(delivered[INPUT_ALCT]) / traffic_bx);
  $display("FIGURE %s_clct_sent_delivered_per_bx %0.2f %0.2f", test_name,
           real'(sent[INPUT_CLCT]) / traffic_bx, real'(delivered[INPUT_CLCT]) / traffic_bx);
  $display("FIGURE %s_shared %0d", test_name, shared);
  check(full_bx * 10 > traffic_bx * 8, $sformatf(
        "a full pair on both inputs in only %0d of %0d BX", full_bx, traffic_bx));
  finish_test(1);
endtask

task automatic corr_cover_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corr_random_full": test_corr_random_full();
    default: handled = 0;
  endcase
endtask
