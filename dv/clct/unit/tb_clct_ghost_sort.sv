`include "lia_defines.svh"

module tb_clct_ghost_sort;
  import lia_common_pkg::*;
  import lia_clct_pkg::*;

  localparam int NUM_CFEBS = `LIA_NUM_CFEBS;
  localparam int NUM_KEYS = NUM_CFEBS * CFEB_HALF_STRIPS;
  localparam int MAX_BX = 4096;
  localparam int LATENCY_BX = 6;
  localparam int WATCHDOG_CYCLES = 8 * (MAX_BX + 64);

  logic                        clk;
  logic                        rst_n;
  logic       [   PHASE_W-1:0] phase;
  logic       [           2:0] ghost_distance;
  clct_cand_t [  NUM_KEYS-1:0] cand;
  logic       [CLCT_BXN_W-1:0] cand_bxn;
  clct_word_t                  clct;
  logic       [           1:0] clct_count;

  lia_clct_ghost_sort #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_phase(phase),
      .i_ghost_distance(ghost_distance),
      .i_cand(cand),
      .i_cand_bxn(cand_bxn),
      .o_clct(clct),
      .o_clct_count(clct_count)
  );

  // stimulus per validation BX, and the distance in effect per BX
  clct_cand_t [NUM_KEYS-1:0] stim_cand[MAX_BX];
  logic [CLCT_BXN_W-1:0] stim_bxn[MAX_BX];
  int stim_distance[MAX_BX + 8];
  int num_bx;

  // expected word per validation BX
  clct_word_t expected[MAX_BX];
  int expected_clcts;
  int seen_clcts;
  int nonzero_words;
  int two_clct_words;
  int watchdog;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  task automatic fail(string reason);
    $display("TEST %s FAILED: %s", test_name, reason);
    $fatal(1, "TEST %s FAILED", test_name);
  endtask

  // reference, written from the rule: rank is {layers, pattern} among valid candidates
  function automatic int rank_of(clct_cand_t c);
    return c.valid ? 64 + 8 * int'(c.layers) + int'(c.pattern) : 0;
  endfunction

  task automatic compute_expected();
    int previous[NUM_KEYS];
    int current [NUM_KEYS];
    int survivor[NUM_KEYS];
    foreach (previous[k]) previous[k] = 0;
    expected_clcts = 0;
    for (int v = 0; v < num_bx; v++) begin
      int g = stim_distance[v+4];
      int best_key = -1;
      int second_key = -1;
      foreach (current[k]) current[k] = rank_of(stim_cand[v][k]);
      foreach (survivor[k]) begin
        bit suppressed = 0;
        for (int j = k - g; j <= k + g; j++) begin
          if (j < 0 || j >= NUM_KEYS) continue;
          if (j != k && (current[j] > current[k] || (current[j] == current[k] && j > k)))
            suppressed = 1;
          if (previous[j] != 0 && previous[j] >= current[k]) suppressed = 1;
        end
        survivor[k] = (current[k] != 0 && !suppressed) ? current[k] : 0;
      end
      foreach (survivor[k]) begin
        if (survivor[k] == 0) continue;
        if (best_key < 0 || survivor[k] >= survivor[best_key]) begin
          second_key = best_key;
          best_key   = k;
        end else if (second_key < 0 || survivor[k] >= survivor[second_key]) begin
          second_key = k;
        end
      end
      expected[v] = '0;
      if (best_key >= 0) begin
        expected[v].clct0 = '{
            bxn: stim_bxn[v],
            key: CLCT_KEY_W'(best_key),
            pattern: stim_cand[v][best_key].pattern,
            layers: stim_cand[v][best_key].layers,
            valid: 1'b1
        };
        expected_clcts++;
      end
      if (second_key >= 0) begin
        expected[v].clct1 = '{
            bxn: stim_bxn[v],
            key: CLCT_KEY_W'(second_key),
            pattern: stim_cand[v][second_key].pattern,
            layers: stim_cand[v][second_key].layers,
            valid: 1'b1
        };
        expected_clcts++;
      end
      previous = survivor;
    end
  endtask

  // inputs of cycle t: the candidates of v = (t - 1) / 8 - 4 arrive after phase 0 of BX v + 4
  task automatic drive_cycle(int t);
    int v = (t - 1) / 8 - 4;
    phase <= PHASE_W'(t % 8);
    ghost_distance <= 3'(stim_distance[t/8]);
    if (t >= 1 && v >= 0 && v < num_bx) begin
      cand <= stim_cand[v];
      cand_bxn <= stim_bxn[v];
    end else begin
      cand <= '0;
      cand_bxn <= '0;
    end
  endtask

  // o_clct of BX b carries validation BX b - 6
  task automatic check_cycle(int t);
    int bx = t / 8;
    int v = bx - LATENCY_BX;
    clct_word_t want = (v >= 0 && v < num_bx) ? expected[v] : '0;
    int count;
    if (clct !== want)
      fail($sformatf(
           "o_clct in cycle %0d (BX %0d phase %0d): expected %010h, seen %010h",
           t,
           bx,
           t % 8,
           want,
           clct
           ));
    count = (t % 8 == 0) ? int'(want.clct0.valid) + int'(want.clct1.valid) : 0;
    if (clct_count !== 2'(count))
      fail($sformatf("o_clct_count in cycle %0d: expected %0d, seen %0d", t, count, clct_count));
    seen_clcts += int'(clct_count);
    if (t % 8 == 0 && want != '0) nonzero_words++;
    if (t % 8 == 0 && want.clct1.valid) two_clct_words++;
  endtask

  task automatic run();
    seen_clcts = 0;
    nonzero_words = 0;
    two_clct_words = 0;
    for (int m = num_bx + 4; m < MAX_BX + 8; m++) stim_distance[m] = stim_distance[num_bx+3];
    compute_expected();
    phase = '0;
    ghost_distance = 3'(stim_distance[0]);
    cand = '0;
    cand_bxn = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int t = 0; t < 8 * (num_bx + LATENCY_BX + 2); t++) begin
      drive_cycle(t);
      @(negedge clk);
      check_cycle(t);
      @(posedge clk);
    end
    if (seen_clcts != expected_clcts)
      fail($sformatf("o_clct_count sum: expected %0d, seen %0d", expected_clcts, seen_clcts));
    $display("checked %0d BX at %0d keys, %0d CLCTs, %0d BX with a CLCT, %0d with two", num_bx,
             NUM_KEYS, expected_clcts, nonzero_words, two_clct_words);
  endtask

  // stimulus helpers
  task automatic clear_stim(int bx_count, int distance);
    num_bx = bx_count;
    for (int m = 0; m < MAX_BX + 8; m++) stim_distance[m] = distance;
    for (int v = 0; v < bx_count; v++) begin
      stim_cand[v] = '0;
      stim_bxn[v]  = CLCT_BXN_W'($urandom);
    end
  endtask

  function automatic clct_cand_t make_cand(int layers, int pattern);
    return '{valid: 1'b1, layers: LAYERS_W'(layers), pattern: PATTERN_W'(pattern)};
  endfunction

  // invalid entries carry junk, which must not reach a CLCT
  function automatic clct_cand_t junk();
    return '{valid: 1'b0, layers: LAYERS_W'($urandom), pattern: PATTERN_W'($urandom)};
  endfunction

  // tests
  task automatic test_directed();
    clear_stim(80, 3);
    // equal ranks two apart: the higher key wins
    stim_cand[0][10] = make_cand(4, 2);
    stim_cand[0][12] = make_cand(4, 2);
    // higher rank three apart wins, a fourth key away survives too
    stim_cand[2][20] = make_cand(5, 0);
    stim_cand[2][23] = make_cand(4, 4);
    stim_cand[2][27] = make_cand(6, 1);
    // the survivor of BX 4 suppresses an equal rank at its own key in BX 5, and the survivor of
    // BX 5 a lower rank three keys away in BX 6
    stim_cand[4][30] = make_cand(4, 3);
    stim_cand[5][30] = make_cand(4, 3);
    stim_cand[5][34] = make_cand(4, 4);
    stim_cand[6][31] = make_cand(4, 2);
    // previous survivor outside the distance has no effect
    stim_cand[7][40] = make_cand(3, 1);
    stim_cand[8][44] = make_cand(3, 1);
    // distance 0 lets neighbours through, best two by layers, pattern and key
    for (int m = 12; m < 20; m++) stim_distance[m] = 0;
    stim_cand[10][1] = make_cand(5, 3);
    stim_cand[10][2] = make_cand(5, 3);
    stim_cand[10][3] = make_cand(5, 4);
    stim_cand[10][4] = make_cand(2, 4);
    // distance 7 reaches seven keys and not eight
    for (int m = 20; m < 30; m++) stim_distance[m] = 7;
    stim_cand[18][50] = make_cand(6, 4);
    stim_cand[18][57] = make_cand(6, 3);
    stim_cand[18][43] = make_cand(6, 3);
    stim_cand[20][50] = make_cand(2, 0);
    stim_cand[20][58] = make_cand(2, 0);
    // ends of the key range
    stim_cand[24][0] = make_cand(1, 0);
    stim_cand[24][NUM_KEYS-1] = make_cand(1, 0);
    // junk in every empty entry of some BX
    for (int v = 30; v < 40; v++)
      for (int k = 0; k < NUM_KEYS; k++) if (!stim_cand[v][k].valid) stim_cand[v][k] = junk();
    stim_cand[35][17] = make_cand(3, 2);
    // a full BX: every key valid, equal rank
    for (int k = 0; k < NUM_KEYS; k++) stim_cand[45][k] = make_cand(6, 4);
    // back-to-back BX at the same keys
    for (int v = 50; v < 60; v++) stim_cand[v][5] = make_cand(1 + v % 6, v % 5);
    run();
  endtask

  // clusters of a few keys with ranks from a small set, so that ties and ghosts are common
  task automatic random_stim(int bx_count, int clusters_per_bx, int change_every);
    clear_stim(bx_count, $urandom_range(0, 7));
    for (int m = 0; m < bx_count + 8; m++)
      if (m % change_every == 0) begin
        int g = $urandom_range(0, 7);
        for (int n = m; n < MAX_BX + 8; n++) stim_distance[n] = g;
      end
    for (int v = 0; v < bx_count; v++) begin
      int clusters = $urandom_range(0, clusters_per_bx);
      if ($urandom_range(0, 3) == 0)
        for (int k = 0; k < NUM_KEYS; k++) if ($urandom_range(0, 15) == 0) stim_cand[v][k] = junk();
      for (int c = 0; c < clusters; c++) begin
        int centre = $urandom_range(0, NUM_KEYS - 1);
        int width = $urandom_range(1, 9);
        for (int k = centre - width / 2; k <= centre + width / 2; k++) begin
          if (k < 0 || k >= NUM_KEYS || $urandom_range(0, 2) == 0) continue;
          stim_cand[v][k] = make_cand($urandom_range(3, 6), $urandom_range(3, 4));
        end
      end
      // repeat part of the previous BX so that survivors of v - 1 matter
      if (v > 0 && $urandom_range(0, 1) == 0)
        for (int k = 0; k < NUM_KEYS; k++)
        if (stim_cand[v-1][k].valid && $urandom_range(0, 1) == 0)
          stim_cand[v][k] = make_cand($urandom_range(3, 6), $urandom_range(3, 4));
    end
    run();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    watchdog = 0;
    case (test_name)
      "directed": test_directed();
      "random": random_stim(1500, 4, 37);
      "dense": random_stim(600, 20, 11);
      default: fail("unknown test");
    endcase
    if (nonzero_words == 0) fail("no CLCT was checked");
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
