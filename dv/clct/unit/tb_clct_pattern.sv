`include "lia_defines.svh"

module tb_clct_pattern;
  import lia_common_pkg::*;
  import lia_clct_pkg::*;

  localparam int NUM_CFEBS = `LIA_NUM_CFEBS;
  localparam int NUM_KEYS = NUM_CFEBS * CFEB_HALF_STRIPS;
  localparam int WATCHDOG_CYCLES = 20_000_000;

  // aligned BX j is on i_persist from phase 5 of BX j + 3 to phase 4 of BX j + 4
  localparam int PERSIST_BX = 3;
  localparam int PERSIST_PHASE = 5;
  // the BX record carries BX m from phase 4 of BX m + 1 to phase 3 of BX m + 2
  localparam int RECORD_BX = 1;
  localparam int RECORD_PHASE = 4;
  // validation BX v is on o_cand from phase 1 of BX v + 4 to phase 0 of BX v + 5
  localparam int VALID_BX = 4;
  localparam int VALID_PHASE = 1;

  typedef logic [NUM_LAYERS-1:0][NUM_KEYS-1:0] persist_t;
  typedef logic [NUM_KEYS-1:0][LAYERS_W-1:0] key_layers_t;
  typedef logic [NUM_KEYS-1:0][PATTERN_W-1:0] key_pattern_t;
  typedef clct_cand_t [NUM_KEYS-1:0] cands_t;

  logic clk;
  logic rst_n;
  logic [PHASE_W-1:0] phase;
  bx_rec_t bx_rec;
  clct_cfg_t cfg;
  persist_t persist;
  cands_t cand;
  logic [CLCT_BXN_W-1:0] cand_bxn;
  logic pretrig;
  logic skipped;

  lia_clct_pattern #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_pattern (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_phase   (phase),
      .i_bx_rec  (bx_rec),
      .i_cfg     (cfg),
      .i_persist (persist),
      .o_cand    (cand),
      .o_cand_bxn(cand_bxn),
      .o_pretrig (pretrig),
      .o_skipped (skipped)
  );

  // stimulus of one segment: persisted hits by aligned BX, settings and counter by BX
  int num_bx;
  persist_t hits[];
  clct_cfg_t settings[];
  logic [BXN_W-1:0] counter[];

  // expected results by aligned BX
  key_layers_t model_layers[];
  key_pattern_t model_pattern[];
  logic [NUM_KEYS-1:0] model_pretrig[];
  cands_t model_cand[];
  logic [CLCT_BXN_W-1:0] model_cand_bxn[];
  bit model_skipped[];

  // run totals
  string test_name;
  string segment_name;
  int watchdog;
  int total_pretrig_bx;
  int total_cands;
  int total_skipped;
  int total_raised_in_flight;
  int total_lowered_lost;
  int total_zero_delay_cands;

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

  function automatic int clamp_threshold(logic [2:0] value);
    return (value == 0) ? 1 : int'(value);
  endfunction

  // reference model, written from the specification's pattern finder rules
  function automatic void model_run();
    logic [NUM_KEYS-1:0] qualified_prev;
    bit validated[];
    model_layers = new[num_bx];
    model_pattern = new[num_bx];
    model_pretrig = new[num_bx];
    model_cand = new[num_bx];
    model_cand_bxn = new[num_bx];
    model_skipped = new[num_bx];
    validated = new[num_bx];

    // layer counts, best pattern and pre-trigger of aligned BX j, settings of BX j + 3
    qualified_prev = '0;
    for (int j = 0; j < num_bx; j++) begin
      clct_cfg_t setting = settings[j+PERSIST_BX];
      logic [NUM_PATTERNS-1:0][NUM_LAYERS-1:0][NUM_KEYS-1:0] bits;
      logic [NUM_KEYS-1:0] qualified;
      int tp = clamp_threshold(setting.pretrig_threshold);
      for (int n = 0; n < NUM_PATTERNS; n++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          bits[n][l] = '0;
          for (int o = -PATTERN_REACH; o <= PATTERN_REACH; o++) begin
            if (setting.patterns[n][l][o+PATTERN_REACH]) begin
              bits[n][l] |= (o >= 0) ? (hits[j][l] >> o) : (hits[j][l] << -o);
            end
          end
        end
      end
      for (int k = 0; k < NUM_KEYS; k++) begin
        int best_count = -1;
        int best_number = 0;
        for (int n = 0; n < NUM_PATTERNS; n++) begin
          int count = 0;
          for (int l = 0; l < NUM_LAYERS; l++) count += int'(bits[n][l][k]);
          if (count >= best_count) begin
            best_count  = count;
            best_number = n;
          end
        end
        model_layers[j][k] = LAYERS_W'(best_count);
        model_pattern[j][k] = PATTERN_W'(best_number);
        qualified[k] = best_count >= tp && best_number >= int'(setting.pretrig_min_pattern);
      end
      model_pretrig[j] = qualified & ~qualified_prev;
      qualified_prev   = qualified;
      if (model_pretrig[j] != '0) total_pretrig_bx++;
    end

    // validation BX v, settings of BX v + 4
    for (int v = 0; v < num_bx; v++) begin
      clct_cfg_t setting = settings[v+VALID_BX];
      int delay = int'(setting.drift_delay);
      int tv = clamp_threshold(setting.valid_threshold);
      int source = v - delay;
      model_cand[v] = '0;
      model_cand_bxn[v] = '0;
      if (source >= 0 && !validated[source]) begin
        validated[source] = 1'b1;
        model_cand_bxn[v] = counter[source][CLCT_BXN_W-1:0];
        for (int k = 0; k < NUM_KEYS; k++) begin
          if (model_pretrig[source][k] && int'(model_layers[v][k]) >= tv
              && int'(model_pattern[v][k]) >= int'(setting.valid_min_pattern)) begin
            model_cand[v][k].valid   = 1'b1;
            model_cand[v][k].layers  = model_layers[v][k];
            model_cand[v][k].pattern = model_pattern[v][k];
            total_cands++;
            if (delay == 0) total_zero_delay_cands++;
          end
        end
      end

      // an entry still holding pre-triggers when BX v rewrites it
      model_skipped[v] = v >= DRIFT_SLOTS && model_pretrig[v-DRIFT_SLOTS] != '0
          && !validated[v-DRIFT_SLOTS];
      if (model_skipped[v]) total_skipped++;

      // drift delay changes with pre-triggers waiting
      if (v > 0) begin
        int previous = int'(settings[v+VALID_BX-1].drift_delay);
        if (delay > previous) begin
          for (int n = v - previous; n < v; n++) begin
            if (n >= 0 && model_pretrig[n] != '0) begin
              total_raised_in_flight++;
              break;
            end
          end
        end
        if (delay < previous) begin
          for (int n = v - previous; n < v - delay; n++) begin
            if (n >= 0 && model_pretrig[n] != '0) begin
              total_lowered_lost++;
              break;
            end
          end
        end
      end
    end
  endfunction

  // inputs of cycle t, driven at the edge that ends cycle t - 1
  task automatic drive_cycle(int t);
    int bx = t / 8;
    int aligned = (t >= PERSIST_PHASE) ? (t - PERSIST_PHASE) / 8 - PERSIST_BX : -1;
    int record = (t >= RECORD_PHASE) ? (t - RECORD_PHASE) / 8 - RECORD_BX : -1;
    bx_rec_t record_value;
    phase <= PHASE_W'(t % 8);
    cfg   <= settings[bx];

    // before aligned BX 0 the input carries junk, which must not qualify
    if (aligned >= 0 && aligned < num_bx) persist <= hits[aligned];
    else persist <= random_persist(500_000);

    record_value = random_record();
    if (record >= 0) record_value.bxn = counter[record];
    bx_rec <= record_value;
  endtask

  // outputs in the middle of cycle t
  task automatic check_cycle(int t);
    int bx = t / 8;
    int phase_now = t % 8;
    int v = (phase_now >= VALID_PHASE) ? bx - VALID_BX : bx - VALID_BX - 1;
    int event_bx = bx - VALID_BX;
    cands_t expected;
    bit expected_pretrig;
    bit expected_skipped;

    if (v < num_bx) begin
      expected = (v >= 0) ? model_cand[v] : '0;
      if (cand !== expected) begin
        for (int k = 0; k < NUM_KEYS; k++) begin
          if (cand[k] !== expected[k]) begin
            fail($sformatf(
                 "o_cand[%0d] in cycle %0d (validation BX %0d, phase %0d): expected %b, seen %b",
                 k,
                 t,
                 v,
                 phase_now,
                 expected[k],
                 cand[k]
                 ));
          end
        end
      end
      if (v >= 0 && expected != '0 && cand_bxn !== model_cand_bxn[v]) begin
        fail($sformatf(
             "o_cand_bxn in cycle %0d (validation BX %0d): expected %0d, seen %0d",
             t,
             v,
             model_cand_bxn[v],
             cand_bxn
             ));
      end
    end

    if (event_bx < num_bx) begin
      expected_pretrig = phase_now == VALID_PHASE && event_bx >= 0 && model_pretrig[event_bx] != '0;
      expected_skipped = phase_now == VALID_PHASE && event_bx >= 0 && model_skipped[event_bx];
      if (pretrig !== expected_pretrig) begin
        fail($sformatf(
             "o_pretrig in cycle %0d (BX %0d): expected %b, seen %b",
             t,
             event_bx,
             expected_pretrig,
             pretrig
             ));
      end
      if (skipped !== expected_skipped) begin
        fail($sformatf(
             "o_skipped in cycle %0d (BX %0d): expected %b, seen %b",
             t,
             event_bx,
             expected_skipped,
             skipped
             ));
      end
    end
  endtask

  function automatic persist_t random_persist(int ppm);
    persist_t result;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int h = 0; h < NUM_KEYS; h++) result[l][h] = $urandom_range(0, 999_999) < ppm;
    end
    return result;
  endfunction

  function automatic bx_rec_t random_record();
    logic [$bits(bx_rec_t)-1:0] bits;
    for (int i = 0; i < $bits(bx_rec_t); i++) bits[i] = 1'($urandom_range(0, 1));
    return bx_rec_t'(bits);
  endfunction

  function automatic clct_cfg_t random_cfg();
    logic [$bits(clct_cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(clct_cfg_t); i++) bits[i] = 1'($urandom_range(0, 1));
    return clct_cfg_t'(bits);
  endfunction

  // pattern masks, either the power-up set or random masks with a few offsets per layer
  function automatic pattern_t random_pattern(int density);
    pattern_t result;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int i = 0; i < PATTERN_OFFSETS; i++) result[l][i] = $urandom_range(0, 99) < density;
    end
    return result;
  endfunction

  function automatic void random_patterns(ref clct_cfg_t setting);
    int density = $urandom_range(10, 60);
    for (int n = 0; n < NUM_PATTERNS; n++) setting.patterns[n] = random_pattern(density);
  endfunction

  // hits persisted for a random length, as noise plus tracks with a bend
  function automatic void make_hits(int noise_ppm, int tracks_per_100_bx, int max_length);
    int remaining[NUM_LAYERS][NUM_KEYS];
    hits = new[num_bx];
    foreach (remaining[l, h]) remaining[l][h] = 0;
    for (int j = 0; j < num_bx; j++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        for (int h = 0; h < NUM_KEYS; h++) begin
          if ($urandom_range(0, 999_999) < noise_ppm)
            remaining[l][h] = $urandom_range(1, max_length);
        end
      end
      for (int i = 0; i < 4; i++) begin
        if ($urandom_range(0, 399) < tracks_per_100_bx) begin
          int key = $urandom_range(0, NUM_KEYS - 1);
          int bend = $urandom_range(0, 8) - 4;
          int length = $urandom_range(1, max_length);
          for (int l = 0; l < NUM_LAYERS; l++) begin
            int h = key + ((l - CLCT_KEY_LAYER) * bend) / 2 + $urandom_range(0, 2) - 1;
            if (l == CLCT_KEY_LAYER) h = key;
            if (h >= 0 && h < NUM_KEYS && $urandom_range(0, 99) < 85) remaining[l][h] = length;
          end
        end
      end
      for (int l = 0; l < NUM_LAYERS; l++) begin
        for (int h = 0; h < NUM_KEYS; h++) begin
          hits[j][l][h] = remaining[l][h] > 0;
          if (remaining[l][h] > 0) remaining[l][h]--;
        end
      end
    end
  endfunction

  // settings of every BX start from one value, the counter takes random values
  function automatic void hold_settings(clct_cfg_t setting);
    settings = new[num_bx + VALID_BX + 2];
    counter  = new[num_bx + VALID_BX + 2];
    foreach (settings[m]) settings[m] = setting;
    foreach (counter[m]) counter[m] = BXN_W'($urandom_range(0, (1 << BXN_W) - 1));
  endfunction

  // from BX m on, the drift delay changes with the given chance per BX
  function automatic void vary_drift(int percent, int max_step);
    int delay = int'(settings[0].drift_delay);
    for (int m = 1; m < settings.size(); m++) begin
      if ($urandom_range(0, 99) < percent) begin
        if (max_step >= 15) delay = $urandom_range(0, 15);
        else delay = delay + $urandom_range(0, 2 * max_step) - max_step;
        if (delay < 0) delay = 0;
        if (delay > 15) delay = 15;
      end
      settings[m].drift_delay = 4'(delay);
    end
  endfunction

  // every trigger setting changes now and then, fields the unit ignores change every BX
  function automatic void vary_all(int percent);
    clct_cfg_t current = settings[0];
    for (int m = 0; m < settings.size(); m++) begin
      clct_cfg_t junk = random_cfg();
      if ($urandom_range(0, 99) < percent) random_patterns(current);
      if ($urandom_range(0, 99) < percent) begin
        current.pretrig_threshold = 3'($urandom_range(0, 7));
        current.pretrig_min_pattern =
            3'($urandom_range(0, 7) < 5 ? $urandom_range(0, 2) : $urandom_range(0, 7));
      end
      if ($urandom_range(0, 99) < percent) begin
        current.valid_threshold = 3'($urandom_range(0, 7));
        current.valid_min_pattern =
            3'($urandom_range(0, 7) < 5 ? $urandom_range(0, 2) : $urandom_range(0, 7));
      end
      if ($urandom_range(0, 99) < 2 * percent) current.drift_delay = 4'($urandom_range(0, 15));
      junk.patterns = current.patterns;
      junk.pretrig_threshold = current.pretrig_threshold;
      junk.pretrig_min_pattern = current.pretrig_min_pattern;
      junk.valid_threshold = current.valid_threshold;
      junk.valid_min_pattern = current.valid_min_pattern;
      junk.drift_delay = current.drift_delay;
      settings[m] = junk;
    end
  endfunction

  // one reset and run; stop_cycle cuts the run short, and the next segment resets from there
  task automatic run_segment(string name, int stop_cycle = -1);
    int cycles = 8 * (num_bx + VALID_BX + 1);
    if (stop_cycle >= 0 && stop_cycle < cycles) cycles = stop_cycle;
    segment_name = name;
    model_run();

    rst_n <= 1'b0;
    repeat ($urandom_range(
        1, 6
    )) begin
      phase <= PHASE_W'($urandom_range(0, 7));
      cfg <= random_cfg();
      persist <= random_persist(500_000);
      bx_rec <= random_record();
      @(posedge clk);
    end
    rst_n <= 1'b1;
    for (int t = 0; t < cycles; t++) begin
      drive_cycle(t);
      @(negedge clk);
      check_cycle(t);
      @(posedge clk);
    end
  endtask

  function automatic clct_cfg_t default_setting();
    clct_cfg_t setting = CLCT_CFG_DEFAULT;
    return setting;
  endfunction

  // tests
  task automatic test_defaults();
    for (int round = 0; round < 3; round++) begin
      num_bx = 300;
      make_hits(2_000 * round, 40, 8);
      hold_settings(default_setting());
      run_segment($sformatf("defaults%0d", round));
    end
  endtask

  task automatic test_drift_fixed();
    for (int delay = 0; delay < DRIFT_SLOTS; delay++) begin
      clct_cfg_t setting = default_setting();
      setting.drift_delay = 4'(delay);
      setting.pretrig_threshold = 3'($urandom_range(1, 3));

      // at drift delay 0 every pre-trigger validates, so the bypass sees candidates on any seed
      setting.valid_threshold = (delay == 0) ? 3'd1 : 3'($urandom_range(1, 4));
      num_bx = 120;
      make_hits(20_000, 100, $urandom_range(1, 16));
      hold_settings(setting);
      run_segment($sformatf("drift%0d", delay));
    end
  endtask

  // drift delay raised and lowered with pre-triggers waiting in the ring
  task automatic test_drift_changes();
    for (int round = 0; round < 6; round++) begin
      clct_cfg_t setting = default_setting();
      setting.pretrig_threshold = 3'($urandom_range(1, 3));
      setting.valid_threshold = 3'($urandom_range(0, 3));
      setting.drift_delay = 4'($urandom_range(0, 15));
      num_bx = 400;
      make_hits(30_000, 100, $urandom_range(2, 12));
      hold_settings(setting);
      vary_drift((round < 3) ? 10 : 40, (round % 3 == 0) ? 1 : (round % 3 == 1) ? 4 : 15);
      run_segment($sformatf("drift_changes%0d", round));
    end
  endtask

  task automatic test_settings();
    for (int round = 0; round < 6; round++) begin
      clct_cfg_t setting = default_setting();
      num_bx = 400;
      make_hits(5_000 + 10_000 * round, 60, $urandom_range(1, 10));
      hold_settings(setting);
      vary_all(5 + 3 * round);
      run_segment($sformatf("settings%0d", round));
    end
  endtask

  task automatic test_thresholds();
    for (int threshold = 0; threshold < 8; threshold++) begin
      clct_cfg_t setting = default_setting();
      setting.pretrig_threshold = 3'(threshold);
      setting.valid_threshold = 3'($urandom_range(0, 7));
      setting.pretrig_min_pattern = 3'($urandom_range(0, 7));
      setting.valid_min_pattern = 3'($urandom_range(0, 7));
      setting.drift_delay = 4'($urandom_range(0, 15));
      if (threshold % 2 == 1) random_patterns(setting);
      num_bx = 150;
      make_hits(30_000, 100, $urandom_range(1, 10));
      hold_settings(setting);
      run_segment($sformatf(
                  "threshold%0d_%0d_%0d_%0d",
                  threshold,
                  setting.valid_threshold,
                  setting.pretrig_min_pattern,
                  setting.valid_min_pattern
                  ));
    end
  endtask

  // a reset in any phase with pre-triggers in flight
  task automatic test_reset();
    for (int round = 0; round < 8; round++) begin
      clct_cfg_t setting = default_setting();
      setting.drift_delay = 4'($urandom_range(0, 15));
      num_bx = 80;
      make_hits(30_000, 100, $urandom_range(1, 10));
      hold_settings(setting);
      vary_all(10);
      run_segment($sformatf("reset%0d", round), $urandom_range(8, 8 * 60));
    end
    num_bx = 200;
    make_hits(20_000, 100, 6);
    hold_settings(default_setting());
    vary_drift(20, 15);
    run_segment("after_reset");
  endtask

  // the run must have exercised what it checks
  task automatic require(string what, int value, int minimum);
    $display("  %s = %0d", what, value);
    if (value < minimum) fail($sformatf("%s: %0d seen, at least %0d needed", what, value, minimum));
  endtask

  initial begin
    automatic int seed = 1;
    automatic string selected = "defaults";
    rst_n = 1'b0;
    watchdog = 0;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", selected));
    void'($urandom(seed));
    test_name = selected;
    segment_name = "start";
    total_pretrig_bx = 0;
    total_cands = 0;
    total_skipped = 0;
    total_raised_in_flight = 0;
    total_lowered_lost = 0;
    total_zero_delay_cands = 0;

    case (selected)
      "defaults": test_defaults();
      "drift_fixed": test_drift_fixed();
      "drift_changes": test_drift_changes();
      "settings": test_settings();
      "thresholds": test_thresholds();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", selected));
    endcase

    segment_name = "totals";
    require("BX with pre-triggers", total_pretrig_bx, 1);
    require("candidates", total_cands, 1);
    if (selected inside {"drift_fixed", "drift_changes", "reset"}) begin
      require("candidates at drift delay 0", total_zero_delay_cands, 1);
    end
    if (selected == "drift_changes") begin
      require("ring entries lost", total_skipped, 1);
      require("raises with pre-triggers waiting", total_raised_in_flight, 1);
      require("lowerings that lose pre-triggers", total_lowered_lost, 1);
    end
    $display("TEST %s PASSED", test_name);
    $finish;
  end

endmodule
