`include "lia_defines.svh"

module tb_pattern;
  import lia_pkg::*;
  import lia_ref_pkg::*;

  localparam int NUM_SLICES = `LIA_NUM_SLICES;
  localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS;
  localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS;
  localparam int TAIL_BX = 24;
  localparam int WATCHDOG_CYCLES = 50_000_000;

  `include "tb_pattern_stim.svh"

  logic                         clk;
  logic                         rst_n;
  logic      [     PHASE_W-1:0] phase;
  logic      [   BX_FREE_W-1:0] bx_free;
  bx_rec_t                      bx_rec;
  cfg_t                         cfg;
  logic      [NUM_CHANNELS-1:0] stretched;
  cand_t     [    NUM_KEYS-1:0] cand;
  logic      [   LCT_BXN_W-1:0] cand_bxn;
  logic      [   BX_FREE_W-1:0] cand_bx_free;
  logic                         cand_changed;
  logic                         pretrig;
  lct_word_t                    lct;
  logic      [   BX_FREE_W-1:0] lct_bx_free;
  logic      [             1:0] lct_count;

  // pattern finder and ghost cancellation, wired as in the top level
  lia_pattern #(
      .NUM_SLICES(NUM_SLICES)
  ) u_pattern (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_phase       (phase),
      .i_bx_free     (bx_free),
      .i_bx_rec      (bx_rec),
      .i_cfg         (cfg),
      .i_phase_delay ('0),
      .i_stretched   (stretched),
      .o_cand        (cand),
      .o_cand_bxn    (cand_bxn),
      .o_cand_bx_free(cand_bx_free),
      .o_cand_changed(cand_changed),
      .o_pretrig     (pretrig)
  );

  lia_ghost_sort #(
      .NUM_SLICES(NUM_SLICES)
  ) u_ghost_sort (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_phase       (phase),
      .i_cfg         (cfg),
      .i_cand        (cand),
      .i_cand_bxn    (cand_bxn),
      .i_cand_bx_free(cand_bx_free),
      .i_cand_changed(cand_changed),
      .o_lct         (lct),
      .o_lct_bx_free (lct_bx_free),
      .o_lct_count   (lct_count)
  );

  // run state
  lia_ref_cfg model_cfg;
  lia_ref_trigger model;
  tb_pattern_stim stim;
  int cycle;
  int pretrig_pulses;
  int lct_count_sum;
  int expected_lcts;
  int lct_bx_count;
  int watchdog;
  string test_name;
  string segment_name;
  bit [31:0] seen_words[$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  task automatic fail(string reason);
    $display("TEST %s FAILED: %s: %s", test_name, segment_name, reason);
    $fatal(1, "TEST %s FAILED", test_name);
  endtask

  // inputs of cycle t, driven at the edge that ends cycle t-1
  task automatic drive_cycle(int t);
    int rec_bx = (t - 12) / 8;
    int stretch_bx = (t - 14) / 8;
    cycle   <= t;
    phase   <= PHASE_W'(t % 8);
    bx_free <= BX_FREE_W'(t / 8);
    bx_rec  <= '0;
    if (t >= 12 && rec_bx < stim.num_bx) begin
      bx_rec.bx_free <= BX_FREE_W'(rec_bx);
      bx_rec.bxn <= BXN_W'(stim.bxn[rec_bx]);
    end
    if (t >= 14 && stretch_bx < stim.num_bx)
      stretched <= stim.stretched[stretch_bx][NUM_CHANNELS-1:0];
    else stretched <= '0;
  endtask

  // outputs in the middle of the cycle
  task automatic check_cycle();
    bit [31:0] expected;
    int pretrig_bx;
    int bx = cycle / 8;
    begin
      if (!model.get_lct(bx, expected, pretrig_bx))
        fail($sformatf("model has no word for BX %0d", bx));
      if (lct !== expected)
        fail($sformatf(
             "o_lct in cycle %0d (BX %0d phase %0d): expected %08h, seen %08h",
             cycle,
             bx,
             cycle % 8,
             expected,
             lct
             ));
      if (expected != 0 && lct_bx_free !== BX_FREE_W'(pretrig_bx))
        fail($sformatf(
             "o_lct_bx_free in BX %0d: expected %0d, seen %0d", bx, pretrig_bx % 1024, lct_bx_free
             ));
      if (pretrig === 1'b1) pretrig_pulses++;
      if (lct_count !== 2'd0) lct_count_sum += int'(lct_count);
      if (cycle % 8 == 7) seen_words.push_back(expected);
    end
  endtask

  // one reset and run with fixed configuration; the model is computed ahead of the design
  task automatic run_segment(string name, cfg_t setting, tb_pattern_stim stimulus);
    segment_name = name;
    stim = stimulus;
    stim.quiet_tail(TAIL_BX);
    model_cfg = new();
    model_cfg.cfg = setting;
    model_cfg.num_slices = NUM_SLICES;
    model = new(model_cfg);
    for (int m = 0; m < stim.num_bx; m++) begin
      model.set_bx(m, stim.bxn[m], 1'b0);
      model.pattern_bx(m, stim.stretched[m]);
    end

    seen_words.delete();
    pretrig_pulses = 0;
    lct_count_sum = 0;
    cfg = setting;
    stretched = '0;
    bx_rec = '0;
    phase = '0;
    bx_free = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int t = 0; t < 8 * stim.num_bx; t++) begin
      drive_cycle(t);
      @(negedge clk);
      check_cycle();
      @(posedge clk);
    end

    expected_lcts = 0;
    foreach (seen_words[i]) expected_lcts += int'(seen_words[i][0]) + int'(seen_words[i][16]);
    if (pretrig_pulses != model.pretrig_bx_count)
      fail($sformatf(
           "o_pretrig pulses: expected %0d, seen %0d", model.pretrig_bx_count, pretrig_pulses));
    if (lct_count_sum != expected_lcts)
      fail($sformatf("o_lct_count sum: expected %0d, seen %0d", expected_lcts, lct_count_sum));
    lct_bx_count += expected_lcts;
  endtask

  function automatic int lcts_at_key(int key);
    int result = 0;
    foreach (seen_words[i])
    for (int j = 0; j < 2; j++)
    if (seen_words[i][16*j] && int'(seen_words[i][16*j+4+:7]) == key) result++;
    return result;
  endfunction

  function automatic cfg_t random_trigger_cfg();
    cfg_t result = CFG_DEFAULT;
    result.pretrig_threshold = 3'($urandom_range(1, 4));
    result.valid_threshold = 3'($urandom_range(result.pretrig_threshold, 6));
    result.drift_delay = 4'($urandom_range(0, 15));
    result.trig_mode = trig_mode_e'($urandom_range(0, 3));
    result.pref_mode = pref_mode_e'($urandom_range(0, 3));
    result.ghost_distance = 2'($urandom_range(0, 3));
    return result;
  endfunction

  function automatic bit [NUM_LAYERS-1:0][ENV_OFFSETS-1:0] random_envelope();
    bit [NUM_LAYERS-1:0][ENV_OFFSETS-1:0] result;
    for (int layer = 0; layer < NUM_LAYERS; layer++) result[layer] = 5'($urandom_range(0, 31));
    return result;
  endfunction

  // random tracks spaced so some overlap, plus noise
  function automatic tb_pattern_stim random_stim(int bx_count, int tracks, int noise_ppm,
                                                 int length);
    tb_pattern_stim result = new(NUM_SLICES, bx_count);
    for (int i = 0; i < tracks; i++)
    result.random_track($urandom_range(0, NUM_KEYS - 1), $urandom_range(0, bx_count - TAIL_BX),
                        length, 10);
    result.noise(noise_ppm, length);
    return result;
  endfunction

  // tests
  task automatic test_keys();
    tb_pattern_stim s = new(NUM_SLICES, NUM_KEYS * 8 + TAIL_BX);
    for (int k = 0; k < NUM_KEYS; k++) s.straight_track(k, 8 * k, 6);
    run_segment("straight", CFG_DEFAULT, s);
    for (int k = 0; k < NUM_KEYS; k++)
      if (lcts_at_key(k) != 1)
        fail($sformatf("straight track at key %0d gave %0d LCTs", k, lcts_at_key(k)));
    s = new(NUM_SLICES, NUM_KEYS * 8 + TAIL_BX);
    for (int k = 0; k < NUM_KEYS; k++) s.collision_track(k, 8 * k, 6);
    run_segment("collision", CFG_DEFAULT, s);
    for (int k = 0; k < NUM_KEYS; k++)
      if (lcts_at_key(k) != 1)
        fail($sformatf("collision track at key %0d gave %0d LCTs", k, lcts_at_key(k)));
  endtask

  task automatic test_seams();
    for (int round = 0; round < 3; round++) begin
      tb_pattern_stim s = new(NUM_SLICES, 400);
      cfg_t setting = CFG_DEFAULT;
      setting.ghost_distance = 2'(round);
      if (round == 2) setting.collision_envelope = {NUM_LAYERS{5'b11111}};
      for (int seam = 0; seam <= NUM_SLICES; seam++) begin
        for (int key = 16 * seam - 3; key <= 16 * seam + 2; key++) begin
          s.random_track(key, 10 + 2 * (key - 16 * seam + 3) + 40 * (seam % 8), 3 + round, 0);
        end
      end
      run_segment($sformatf("seam%0d", round), setting, s);
    end
  endtask

  task automatic test_envelopes();
    for (int round = 0; round < 6; round++) begin
      cfg_t setting = CFG_DEFAULT;
      tb_pattern_stim s = random_stim(600, 80, 300, 4);
      setting.collision_envelope = random_envelope();
      setting.accel_envelope = random_envelope();
      if (round == 0) setting.collision_envelope = '0;
      if (round == 1) setting.accel_envelope = {NUM_LAYERS{5'b11111}};
      run_segment($sformatf("envelope%0d", round), setting, s);
    end
  endtask

  task automatic test_trig_modes();
    for (int mode = 0; mode < 4; mode++) begin
      for (int round = 0; round < 2; round++) begin
        cfg_t setting = CFG_DEFAULT;
        tb_pattern_stim s = random_stim(600, 100, 200, 5);
        setting.trig_mode = trig_mode_e'(mode);
        setting.pref_mode = pref_mode_e'(round == 0 ? 1 : $urandom_range(0, 3));
        if (round == 1) setting.accel_envelope = random_envelope();
        run_segment($sformatf("mode%0d_%0d", mode, round), setting, s);
      end
    end
  endtask

  task automatic test_pref_modes();
    for (int mode = 0; mode < 4; mode++) begin
      for (int round = 0; round < 2; round++) begin
        cfg_t setting = CFG_DEFAULT;
        tb_pattern_stim s = random_stim(600, 100, 200, 5);
        setting.pref_mode = pref_mode_e'(mode);
        setting.trig_mode = trig_mode_e'(round == 0 ? 0 : $urandom_range(0, 3));
        // equal counts on both envelopes exercise the tie rule
        for (int i = 0; i < 20; i++)
        s.straight_track($urandom_range(0, NUM_KEYS - 1), 20 * i + 5, 4);
        run_segment($sformatf("pref%0d_%0d", mode, round), setting, s);
      end
    end
  endtask

  // equal layers on two types in one BX: the preferred type ranks above a higher key
  task automatic test_sort_preference();
    for (int mode = 1; mode <= 2; mode++) begin
      cfg_t setting = CFG_DEFAULT;
      tb_pattern_stim s = new(NUM_SLICES, 300);
      setting.pref_mode = pref_mode_e'(mode);
      if (mode == 1) setting.collision_envelope[0] = 5'b00011;
      for (int i = 0; i < 20; i++) begin
        int low = $urandom_range(2, NUM_KEYS / 2 - 4);
        int high = $urandom_range(NUM_KEYS / 2, NUM_KEYS - 3);
        if (mode == 1) begin
          s.collision_track(low, 10 * i + 5, 6);
          s.straight_track(high, 10 * i + 5, 6);
        end else begin
          s.straight_track(low, 10 * i + 5, 6);
          s.collision_track(high, 10 * i + 5, 6);
        end
      end
      run_segment($sformatf("sort_pref%0d", mode), setting, s);
      for (int i = 0; i < 20; i++) begin
        bit [31:0] word = seen_words[10*i+5+3+4];
        if (!word[0] || !word[16] || word[3] != (mode == 2) || word[19] != (mode == 1))
          fail($sformatf("pair %0d: expected the preferred type first, seen %08h", i, word));
      end
    end
  endtask

  task automatic test_thresholds();
    for (int pretrig_threshold = 0; pretrig_threshold < 8; pretrig_threshold++) begin
      cfg_t setting = CFG_DEFAULT;
      tb_pattern_stim s = random_stim(500, 90, 800, 4);
      setting.pretrig_threshold = 3'(pretrig_threshold);
      setting.valid_threshold   = 3'($urandom_range(0, 7));
      run_segment($sformatf("threshold%0d_%0d", pretrig_threshold, setting.valid_threshold),
                  setting, s);
    end
  endtask

  task automatic test_drift();
    int delays[5] = '{0, 3, 15, $urandom_range(0, 15), $urandom_range(0, 15)};
    foreach (delays[i]) begin
      cfg_t setting = CFG_DEFAULT;
      tb_pattern_stim s = random_stim(600, 100, 300, $urandom_range(1, 15));
      setting.drift_delay = 4'(delays[i]);
      run_segment($sformatf("drift%0d", delays[i]), setting, s);
    end
  endtask

  // neighbours within and beyond G, in the same and the next BX
  task automatic test_ghosts();
    for (int distance = 0; distance < 4; distance++) begin
      cfg_t setting = CFG_DEFAULT;
      tb_pattern_stim s = new(NUM_SLICES, 700);
      int bx = 5;
      setting.ghost_distance = 2'(distance);
      for (int separation = 1; separation <= 4; separation++) begin
        for (int next_bx = 0; next_bx < 2; next_bx++) begin
          for (int drop = 0; drop < 3; drop++) begin
            int key = $urandom_range(4, NUM_KEYS - 9);
            int offset[6] = '{0, 0, 0, 0, 0, 0};
            int delay[6] = '{0, 0, 0, 0, 0, 0};
            bit [5:0] layers = 6'b111111;
            s.straight_track(key, bx, 6);
            if (drop == 1) layers[5] = 1'b0;
            if (drop == 2) layers[0] = 1'b0;
            s.track(key + separation, bx + next_bx, 6, offset, delay, layers);
            bx += 12;
          end
        end
      end
      s.noise(100, 3);
      run_segment($sformatf("ghost%0d", distance), setting, s);
    end
  endtask

  task automatic test_random();
    int occupancy[5] = '{0, 1000, 10_000, 50_000, 200_000};
    foreach (occupancy[i]) begin
      for (int round = 0; round < 2; round++) begin
        cfg_t setting = (round == 0) ? CFG_DEFAULT : random_trigger_cfg();
        tb_pattern_stim s = random_stim(800, 120, occupancy[i], $urandom_range(1, 8));
        if (round == 1 && $urandom_range(0, 1) == 1) setting.collision_envelope = random_envelope();
        run_segment($sformatf("occupancy%0d_%0d", occupancy[i], round), setting, s);
      end
    end
  endtask

  // the collision count reaches the threshold two BX before the accelerator count
  task automatic test_dr1();
    cfg_t setting = CFG_DEFAULT;
    tb_pattern_stim s = new(NUM_SLICES, 200);
    int key = NUM_KEYS / 2 + 5;
    s.hit(key - 2, 0, 20, 6);
    s.hit(key - 1, 1, 20, 6);
    s.hit(key, 2, 22, 6);
    s.hit(key, 3, 22, 6);
    run_segment("dr1", setting, s);
    if (lcts_at_key(key) != 1)
      fail($sformatf("expected one LCT at key %0d, seen %0d", key, lcts_at_key(key)));
    for (int i = 0; i < seen_words.size(); i++)
      if (seen_words[i][0] && i != 20 + 3 + 4)
        fail($sformatf("LCT in BX %0d, expected only in BX %0d", i, 27));
  endtask

  initial begin
    automatic int seed = 1;
    automatic string selected = "all";
    cycle = -1;
    lct_bx_count = 0;
    rst_n = 1'b0;
    cfg = CFG_DEFAULT;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", selected));
    void'($urandom(seed));
    test_name = selected;
    if (!(selected inside {"all", "keys", "seams", "envelopes", "trig_modes", "pref_modes",
                           "thresholds", "drift", "ghosts", "random", "dr1"}))
      fail("unknown test");

    if (selected == "all" || selected == "keys") test_keys();
    if (selected == "all" || selected == "seams") test_seams();
    if (selected == "all" || selected == "envelopes") test_envelopes();
    if (selected == "all" || selected == "trig_modes") test_trig_modes();
    if (selected == "all" || selected == "pref_modes") begin
      test_pref_modes();
      test_sort_preference();
    end
    if (selected == "all" || selected == "thresholds") test_thresholds();
    if (selected == "all" || selected == "drift") test_drift();
    if (selected == "all" || selected == "ghosts") test_ghosts();
    if (selected == "all" || selected == "random") test_random();
    if (selected == "all" || selected == "dr1") test_dr1();
    if (lct_bx_count == 0) fail("no LCT was checked");
    $display("checked %0d LCTs", lct_bx_count);
    $display("TEST %s PASSED", selected);
    $finish;
  end

endmodule
