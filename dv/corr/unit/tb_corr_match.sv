module tb_corr_match;
  import lia_common_pkg::*;
  import lia_corr_pkg::*;

  localparam int RUNS = 24;
  localparam int RUN_BX = 160;
  localparam int TAIL_BX = 40;
  localparam int TOTAL_BX = RUNS * RUN_BX + TAIL_BX;
  localparam int NO_CUT = 1 << 30;

  typedef struct {
    int first_bx;
    int half_width;
    bit alct_only;
    bit clct_only;
  } run_t;

  typedef struct {
    int clct_unmatched;
    int alct_unmatched;
    int flushed;
    int lost;
    int matched;
    int alct_only;
    int clct_only;
  } counts_t;

  logic                                i_clk;
  logic                                i_rst_n;
  logic          [        PHASE_W-1:0] i_phase;
  match_cfg_t                          i_cfg;
  logic                                i_flush;
  logic                                i_sync_error;
  alct_word_t                          i_alct_pair;
  clct_word_t                          i_clct_pair;
  lct_t          [SEGMENTS_PER_BX-1:0] clct_lcts;
  lct_t          [SEGMENTS_PER_BX-1:0] alct_lcts;
  match_events_t                       match_events;
  lct_word_t                           o_lct;
  merge_events_t                       merge_events;

  lia_corr_match u_match (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_cfg(i_cfg),
      .i_flush(i_flush),
      .i_alct_pair(i_alct_pair),
      .i_clct_pair(i_clct_pair),
      .o_clct_lcts(clct_lcts),
      .o_alct_lcts(alct_lcts),
      .o_events(match_events)
  );

  lia_corr_merge u_merge (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_half_width(i_cfg.half_width),
      .i_flush(i_flush),
      .i_sync_error(i_sync_error),
      .i_clct_lcts(clct_lcts),
      .i_alct_lcts(alct_lcts),
      .o_lct(o_lct),
      .o_events(merge_events)
  );

  // stimulus by aligned BX, driven in BX t + 2
  alct_t alct_in[TOTAL_BX][2];
  clct_t clct_in[TOTAL_BX][2];
  bit sync_in[TOTAL_BX];
  run_t runs[RUNS];

  // expectation and observation by BX
  lct_t expected_lct[TOTAL_BX][2];
  counts_t expected[TOTAL_BX];
  counts_t seen[TOTAL_BX];

  // how often the reference met the corner cases
  int shared_alcts = 0;
  int edge_matches = 0;
  int neighbour_matches = 0;
  int total_lost = 0;
  int total_flushed = 0;

  string test_name = "random";
  int lcts_checked = 0;

  task automatic fail(string reason);
    $display("TEST %s FAILED: %s", test_name, reason);
    $fatal(1, "TEST %s FAILED", test_name);
  endtask

  function automatic bit counts_equal(counts_t a, counts_t b);
    return a.clct_unmatched == b.clct_unmatched && a.alct_unmatched == b.alct_unmatched
        && a.flushed == b.flushed && a.lost == b.lost && a.matched == b.matched
        && a.alct_only == b.alct_only && a.clct_only == b.clct_only;
  endfunction

  // reference model of the matching rule, one run at a time

  function automatic int spec_quality(clct_t clct, alct_t alct);
    int a;
    int c;
    if (alct.accel) return 3;
    a = ((alct.quality > 1) ? int'(alct.quality) : 1) - 1;
    c = int'(clct.layers);
    if (c < 3) c = 3;
    if (c > 6) c = 6;
    return 4 + 4 * a + c - 3;
  endfunction

  function automatic lct_t ref_matched(clct_t clct, alct_t alct);
    lct_t lct = '0;
    lct.valid = 1;
    lct.quality = 4'(spec_quality(clct, alct));
    lct.wg_key = alct.key;
    lct.hs_key = clct.key;
    lct.pattern = clct.pattern;
    lct.accel = alct.accel;
    lct.bxn = clct.bxn;
    return lct;
  endfunction

  function automatic lct_t ref_clct_only(clct_t clct);
    lct_t lct = '0;
    lct.valid = 1;
    lct.quality = 4'd2;
    lct.hs_key = clct.key;
    lct.pattern = clct.pattern;
    lct.bxn = clct.bxn;
    return lct;
  endfunction

  function automatic lct_t ref_alct_only(alct_t alct);
    lct_t lct = '0;
    lct.valid = 1;
    lct.quality = 4'd1;
    lct.wg_key = alct.key;
    lct.accel = alct.accel;
    lct.bxn = alct.bxn;
    return lct;
  endfunction

  // aligned BX first .. last belong to the run, cut is the BX of the flush that ends it
  function automatic void reference_run(int first, int last, int cut, int h, bit alct_only,
                                        bit clct_only);
    bit free[TOTAL_BX][2];
    lct_t clct_lct[TOTAL_BX][2];
    lct_t alct_lct[TOTAL_BX][2];
    for (int s = first; s <= last; s++) begin
      for (int a = 0; a < 2; a++) begin
        free[s][a] = alct_in[s][a].valid;
        clct_lct[s][a] = '0;
        alct_lct[s][a] = '0;
      end
    end

    // clcts in order of aligned BX, clct0 first
    for (int t = first; t <= last; t++) begin
      int match_bx = t + h + 2;
      int took_s = -1;
      int took_a = -1;
      for (int c = 0; c < 2; c++) begin
        int found_s = -1;
        int found_a = -1;
        if (!clct_in[t][c].valid) continue;
        if (match_bx >= cut) begin
          expected[cut].flushed++;
          continue;
        end
        for (int k = 0; k <= 2 * h && found_s < 0; k++) begin
          int s = (k == 0) ? t : (k % 2 == 1) ? t - (k + 1) / 2 : t + k / 2;
          if (s < first || s > last) continue;
          for (int a = 0; a < 2 && found_s < 0; a++) begin
            if (free[s][a]) begin
              found_s = s;
              found_a = a;
            end
          end
        end
        if (found_s >= 0) begin
          free[found_s][found_a] = 0;
          if (h > 0 && (found_s == t - h || found_s == t + h)) edge_matches++;
          if (found_s != t) neighbour_matches++;
          clct_lct[t][c] = ref_matched(clct_in[t][c], alct_in[found_s][found_a]);
          if (c == 0) begin
            took_s = found_s;
            took_a = found_a;
          end
        end else if (c == 1 && took_s >= 0) begin
          clct_lct[t][c] = ref_matched(clct_in[t][c], alct_in[took_s][took_a]);
          shared_alcts++;
        end else if (clct_only) begin
          clct_lct[t][c] = ref_clct_only(clct_in[t][c]);
        end else begin
          expected[match_bx].clct_unmatched++;
        end
      end
    end

    // ALCTs that leave free, after the last clcts that may take them
    for (int s = first; s <= last; s++) begin
      int exit_bx = s + 2 * h + 2;
      for (int a = 0; a < 2; a++) begin
        if (!free[s][a]) continue;
        if (exit_bx >= cut) expected[cut].flushed++;
        else if (alct_only) alct_lct[s][a] = ref_alct_only(alct_in[s][a]);
        else expected[exit_bx].alct_unmatched++;
      end
    end

    // merge: best two by quality, ties in the order clct0, clct1, alct0, alct1
    for (int t = first; t <= last; t++) begin
      int merge_bx = t + 2 * h + 2;
      lct_t cand[4];
      bit taken[4];
      lct_t sent[2];
      int count = 0;
      cand[0] = clct_lct[t][0];
      cand[1] = clct_lct[t][1];
      cand[2] = alct_lct[t][0];
      cand[3] = alct_lct[t][1];
      foreach (cand[i]) if (cand[i].valid) count++;
      if (count == 0) continue;
      if (merge_bx >= cut) begin
        expected[cut].lost += count;
        continue;
      end
      if (count > 2) begin
        $display("TEST %s FAILED: reference formed %0d LCTs for aligned BX %0d", test_name, count,
                 t);
        $fatal(1, "TEST %s FAILED", test_name);
      end
      taken = '{default: 0};
      for (int n = 0; n < 2; n++) begin
        int pick = -1;
        for (int i = 0; i < 4; i++) begin
          if (!cand[i].valid || taken[i]) continue;
          if (pick < 0 || cand[i].quality > cand[pick].quality) pick = i;
        end
        sent[n] = '0;
        if (pick >= 0) begin
          taken[pick] = 1;
          sent[n] = cand[pick];
          sent[n].sync_error = sync_in[merge_bx];
          if (sent[n].quality == 1) expected[merge_bx+1].alct_only++;
          else if (sent[n].quality == 2) expected[merge_bx+1].clct_only++;
          else expected[merge_bx+1].matched++;
        end
        expected_lct[merge_bx+1][n] = sent[n];
      end
    end
  endfunction

  // stimulus

  function automatic alct_t random_alct();
    alct_t alct;
    alct.valid = 1;
    alct.bxn = 5'($urandom);
    alct.key = 7'($urandom_range(DEFAULT_WIRE_GROUPS - 1));
    alct.accel = ($urandom_range(3) == 0);
    alct.quality = 2'($urandom);
    return alct;
  endfunction

  function automatic clct_t random_clct();
    clct_t clct;
    clct.valid = 1;
    clct.bxn = 5'($urandom);
    clct.key = 8'($urandom_range(DEFAULT_HALF_STRIPS - 1));
    clct.pattern = 3'($urandom_range(MAX_CLCT_PATTERN));
    clct.layers = 3'($urandom_range(MAX_CLCT_LAYERS, 1));
    return clct;
  endfunction

  // segments per BX: none, one or two, the share of empty BX set per run
  function automatic int random_count(int empty_percent);
    if ($urandom_range(99) < empty_percent) return 0;
    return $urandom_range(2, 1);
  endfunction

  function automatic void make_stimulus();
    for (int r = 0; r < RUNS; r++) begin
      runs[r].first_bx   = r * RUN_BX;
      runs[r].half_width = (r < 8) ? (r + 1) % 8 : $urandom_range(MAX_HALF_WIDTH);
      runs[r].alct_only  = 1'($urandom_range(1));
      runs[r].clct_only  = 1'($urandom_range(1));
    end
    // the reset values come first, so that the first run needs no flush
    runs[0].half_width = 1;
    runs[0].alct_only  = 0;
    runs[0].clct_only  = 0;
    for (int t = 0; t < TOTAL_BX; t++) begin
      int empty_alct = 10 + 30 * ((t / RUN_BX) % 3);
      int empty_clct = 10 + 30 * ((t / RUN_BX + 1) % 3);
      int alcts = (t < TOTAL_BX - TAIL_BX) ? random_count(empty_alct) : 0;
      int clcts = (t < TOTAL_BX - TAIL_BX) ? random_count(empty_clct) : 0;
      for (int i = 0; i < 2; i++) begin
        alct_in[t][i] = (i < alcts) ? random_alct() : '0;
        clct_in[t][i] = (i < clcts) ? random_clct() : '0;
      end
      sync_in[t] = ($urandom_range(7) == 0);
    end
  endfunction

  // a run takes the segments driven from BX first_bx + 1 on, which are of aligned BX first_bx - 1
  function automatic void make_reference();
    for (int j = 0; j < TOTAL_BX; j++) begin
      expected[j] = '{default: 0};
      seen[j] = '{default: 0};
      expected_lct[j][0] = '0;
      expected_lct[j][1] = '0;
    end
    for (int r = 0; r < RUNS; r++) begin
      int first = (r == 0) ? 0 : runs[r].first_bx - 1;
      int last = (r == RUNS - 1) ? TOTAL_BX - 3 : runs[r+1].first_bx - 2;
      int cut = (r == RUNS - 1) ? NO_CUT : runs[r+1].first_bx;
      reference_run(first, last, cut, runs[r].half_width, runs[r].alct_only, runs[r].clct_only);
    end
  endfunction

  // clock, phase and drive, inputs change half a cycle after each edge
  int cycle;

  initial begin
    i_clk = 0;
    forever #2 i_clk = ~i_clk;
  end

  function automatic int run_of(int bx);
    int r = 0;
    while (r + 1 < RUNS && runs[r+1].first_bx <= bx) r++;
    return r;
  endfunction

  task automatic drive_cycle();
    int bx = cycle / 8;
    int phase = cycle % 8;
    int r = run_of(bx);
    i_phase = PHASE_W'(phase);
    i_cfg.half_width = HALF_WIDTH_W'(runs[r].half_width);
    i_cfg.alct_only = runs[r].alct_only;
    i_cfg.clct_only = runs[r].clct_only;
    i_flush = (r > 0 && bx == runs[r].first_bx && phase == 1);
    i_sync_error = sync_in[bx];
    for (int i = 0; i < 2; i++) begin
      i_alct_pair[16*i+:16] = (bx >= 2) ? alct_in[bx-2][i] : '0;
      i_clct_pair[20*i+:20] = (bx >= 2) ? clct_in[bx-2][i] : '0;
    end
  endtask

  task automatic observe_cycle();
    int bx = cycle / 8;
    if (cycle % 8 == 4) begin
      for (int n = 0; n < 2; n++) begin
        lct_t got = (n == 0) ? o_lct.lct0 : o_lct.lct1;
        if (got !== expected_lct[bx][n])
          fail($sformatf("BX %0d lct%0d expected %h seen %h", bx, n, expected_lct[bx][n], got));
        if (got.valid) lcts_checked++;
      end
    end
    seen[bx].clct_unmatched += int'(match_events.clct_unmatched);
    seen[bx].alct_unmatched += int'(match_events.alct_unmatched);
    seen[bx].flushed += int'(match_events.flushed);
    seen[bx].lost += int'(merge_events.lost);
    seen[bx].matched += int'(merge_events.matched);
    seen[bx].alct_only += int'(merge_events.alct_only);
    seen[bx].clct_only += int'(merge_events.clct_only);
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    make_stimulus();
    make_reference();

    i_rst_n = 0;
    cycle   = 0;
    drive_cycle();
    repeat (5) @(posedge i_clk);
    #1 i_rst_n = 1;
    drive_cycle();
    observe_cycle();
    while (cycle < TOTAL_BX * 8 - 1) begin
      @(posedge i_clk);
      #1 cycle++;
      observe_cycle();
      drive_cycle();
    end

    for (int j = 0; j < TOTAL_BX; j++) begin
      if (!counts_equal(seen[j], expected[j]))
        fail($sformatf("BX %0d counts expected %p seen %p", j, expected[j], seen[j]));
      total_lost += expected[j].lost;
      total_flushed += expected[j].flushed;
    end
    if (lcts_checked == 0) fail("no LCT was checked");
    $display("checked %0d LCTs over %0d BX", lcts_checked, TOTAL_BX);
    $display("shared ALCTs %0d, matches at the window edge %0d, from a neighbouring BX %0d",
             shared_alcts, edge_matches, neighbour_matches);
    $display("lost LCTs %0d, flushed segments %0d", total_lost, total_flushed);
    if (shared_alcts == 0 || edge_matches == 0 || total_lost == 0 || total_flushed == 0)
      fail("a corner case of the rule never occurred");
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
