module tb_corr_input;
  import lia_common_pkg::*;
  import lia_corr_pkg::*;

  localparam int NUM_WIRE_GROUPS = DEFAULT_WIRE_GROUPS;
  localparam int NUM_HALF_STRIPS = DEFAULT_HALF_STRIPS;
  localparam int MAX_RESET_CYCLES = 6;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SYNC_CYCLES = 3;

  typedef bit [CLCT_WORD_W-1:0] word_t;

  // stimulus knobs
  typedef struct {
    int num_bx;
    int change_permille;
    int flush_only_permille;
    int glitch_permille;
    int valid_percent;
    int malformed_percent;
    int wrong_bxn_percent;
    int bc_reset_permille;
  } knobs_t;

  // model results of one capture bx
  typedef struct {
    bit capture_error;
    int format_errors;
    int bxn_errors;
    int segments;
    word_t pair;
    int out_bx;
  } capture_t;

  logic clk;
  logic rst_n;
  logic [PHASE_W-1:0] phase;
  bx_rec_t bx_rec;
  input_cfg_t [NUM_INPUTS-1:0] cfg;
  logic flush;
  logic [NUM_INPUTS-1:0][SEG_BXN_W-1:0] expected_bxn;
  logic [NUM_INPUTS-1:0] covered;
  logic [ALCT_WORD_W-1:0] alct_async;
  logic [CLCT_WORD_W-1:0] clct_async;
  logic [ALCT_WORD_W-1:0] alct_pair;
  logic [CLCT_WORD_W-1:0] clct_pair;
  input_events_t [NUM_INPUTS-1:0] events;
  logic [NUM_INPUTS-1:0][PHASES-1:0] transitions;

  lia_corr_history u_history (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_phase(phase),
      .i_bx_rec(bx_rec),
      .i_alct_diff(cfg[INPUT_ALCT].bxn_diff),
      .i_clct_diff(cfg[INPUT_CLCT].bxn_diff),
      .o_expected_bxn(expected_bxn),
      .o_covered(covered)
  );

  lia_corr_input #(
      .KIND(INPUT_ALCT),
      .WIDTH(ALCT_WORD_W),
      .NUM_WIRE_GROUPS(NUM_WIRE_GROUPS),
      .NUM_HALF_STRIPS(NUM_HALF_STRIPS)
  ) u_alct (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_phase(phase),
      .i_async(alct_async),
      .i_cfg(cfg[INPUT_ALCT]),
      .i_flush(flush),
      .i_expected_bxn(expected_bxn[INPUT_ALCT]),
      .i_bxn_covered(covered[INPUT_ALCT]),
      .o_pair(alct_pair),
      .o_events(events[INPUT_ALCT]),
      .o_transitions(transitions[INPUT_ALCT])
  );

  lia_corr_input #(
      .KIND(INPUT_CLCT),
      .WIDTH(CLCT_WORD_W),
      .NUM_WIRE_GROUPS(NUM_WIRE_GROUPS),
      .NUM_HALF_STRIPS(NUM_HALF_STRIPS)
  ) u_clct (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_phase(phase),
      .i_async(clct_async),
      .i_cfg(cfg[INPUT_CLCT]),
      .i_flush(flush),
      .i_expected_bxn(expected_bxn[INPUT_CLCT]),
      .i_bxn_covered(covered[INPUT_CLCT]),
      .o_pair(clct_pair),
      .o_events(events[INPUT_CLCT]),
      .o_transitions(transitions[INPUT_CLCT])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  string test_name;
  int watchdog;
  knobs_t knobs;

  // stimulus, by bx or by pin sample
  input_cfg_t settings[$][NUM_INPUTS];
  bit flush_at[$];
  bit [BXN_W-1:0] bxn_of[$];
  word_t pins[NUM_INPUTS][$];

  // model
  capture_t captures[NUM_INPUTS][$];
  word_t expected_pair[NUM_INPUTS][int];
  int expected_flushed[NUM_INPUTS][int];
  longint model_transitions[NUM_INPUTS][PHASES];

  // observations
  int seen_flushed[NUM_INPUTS][int];
  longint seen_transitions[NUM_INPUTS][PHASES];
  longint checked_pairs;
  longint checked_segments;
  longint checked_errors[3];

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  function automatic void fail(string reason);
    $display("TEST %s FAILED: %s", test_name, reason);
    $fatal(1, "TEST %s FAILED", test_name);
  endfunction

  function automatic bit chance(int permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic int segment_width(int n);
    return (n == INPUT_ALCT) ? $bits(alct_t) : $bits(clct_t);
  endfunction

  function automatic word_t segment_mask(int n);
    return (word_t'(1) << segment_width(n)) - 1;
  endfunction

  function automatic word_t pair_mask(int n);
    return (word_t'(1) << (SEGMENTS_PER_BX * segment_width(n))) - 1;
  endfunction

  function automatic word_t pin(int n, int t);
    return (t < 0) ? '0 : pins[n][t];
  endfunction

  // stimulus

  function automatic bit [19:0] make_segment(int n, bit [SEG_BXN_W-1:0] bxn);
    bit malformed = ($urandom_range(99) < knobs.malformed_percent);
    if (n == INPUT_ALCT) begin
      alct_t a;
      int key = $urandom_range(NUM_WIRE_GROUPS - 1);
      if (malformed) key = $urandom_range(NUM_WIRE_GROUPS, 127);
      a.bxn = bxn;
      a.key = WG_KEY_W'(key);
      a.accel = 1'($urandom_range(1));
      a.quality = ALCT_QUALITY_W'($urandom_range(3));
      a.valid = 1'b1;
      return 20'(a);
    end else begin
      clct_t c;
      int rule = $urandom_range(3);
      c.bxn = bxn;
      c.key = HS_KEY_W'($urandom_range(NUM_HALF_STRIPS - 1));
      c.pattern = CLCT_PATTERN_W'($urandom_range(4));
      c.layers = CLCT_LAYERS_W'($urandom_range(1, 6));
      c.valid = 1'b1;
      if (malformed) begin
        case (rule)
          0: c.key = HS_KEY_W'($urandom_range(NUM_HALF_STRIPS, 255));
          1: c.pattern = CLCT_PATTERN_W'($urandom_range(5, 7));
          2: c.layers = '0;
          default: c.layers = 3'd7;
        endcase
      end
      return c;
    end
  endfunction

  // the capture bx that will take a word driven from sample 8b+q is known from the planned settings
  function automatic void make_stimulus();
    input_cfg_t current[NUM_INPUTS];
    for (int n = 0; n < NUM_INPUTS; n++) begin
      current[n] = INPUT_CFG_DEFAULT;
      current[n].sample_phase = PHASE_W'($urandom_range(7));
      current[n].bx_delay = BX_DELAY_W'($urandom_range(15));
      current[n].bxn_check = 1'b1;
      current[n].bxn_diff = BXN_DIFF_W'($urandom_range(63));
    end
    bxn_of.push_back(12'($urandom_range(4095)));
    for (int b = 0; b < knobs.num_bx + 2; b++) begin
      bit changed = 1'b0;
      if (b > 0) begin
        bit [BXN_W-1:0] jump = BXN_W'($urandom_range(4095));
        bxn_of.push_back(chance(knobs.bc_reset_permille) ? jump : bxn_of[b-1] + 12'd1);
      end
      for (int n = 0; n < NUM_INPUTS; n++) begin
        if (b > 0 && chance(knobs.change_permille)) begin
          input_cfg_t next = current[n];
          int field = $urandom_range(5);
          case (field)
            0: next.sample_phase = PHASE_W'($urandom_range(7));
            1: next.bx_delay = BX_DELAY_W'($urandom_range(15));
            2: next.enable = !next.enable;
            3: next.bxn_check = !next.bxn_check;
            default: next.bxn_diff = BXN_DIFF_W'($urandom_range(63));
          endcase
          changed |= (next.sample_phase != current[n].sample_phase) ||
              (next.bx_delay != current[n].bx_delay) || (next.enable != current[n].enable);
          current[n] = next;
        end
      end
      flush_at.push_back(changed || (b > 0 && chance(knobs.flush_only_permille)));
      settings.push_back(current);
    end

    for (int n = 0; n < NUM_INPUTS; n++) begin
      word_t held = '0;
      for (int b = 0; b < knobs.num_bx; b++) begin
        int q = $urandom_range(7);
        int target = (q < settings[b+1][n].sample_phase) ? b : b + 1;
        input_cfg_t s = settings[target+1][n];
        word_t next = '0;
        for (int i = 0; i < SEGMENTS_PER_BX; i++) begin
          bit [SEG_BXN_W-1:0] bxn = SEG_BXN_W'($urandom_range(31));
          if (target >= s.bxn_diff && $urandom_range(99) >= knobs.wrong_bxn_percent) begin
            bxn = bxn_of[target-s.bxn_diff][SEG_BXN_W-1:0];
          end
          if ($urandom_range(99) < knobs.valid_percent) begin
            next |= word_t'(make_segment(n, bxn)) << (i * segment_width(n));
          end else if (chance(300)) begin
            // absent, with junk in the other bits
            next |= (word_t'($urandom) & segment_mask(n) & ~word_t'(1)) << (i * segment_width(n));
          end
        end
        next &= pair_mask(n);
        for (int k = 0; k < PHASES; k++) begin
          if (k == q) held = next;
          pins[n].push_back(held);
          if (chance(knobs.glitch_permille)) begin
            pins[n][$] = word_t'({$urandom, $urandom}) & pair_mask(n);
          end
        end
      end
    end
  endfunction

  // model

  function automatic bit malformed_segment(int n, bit [19:0] segment);
    if (n == INPUT_ALCT) begin
      return segment[10:4] >= NUM_WIRE_GROUPS;
    end
    return segment[14:7] >= NUM_HALF_STRIPS || segment[6:4] > 4 || segment[3:1] == 0 ||
        segment[3:1] > 6;
  endfunction

  function automatic void run_model();
    for (int n = 0; n < NUM_INPUTS; n++) begin
      for (int m = 0; m + 1 < knobs.num_bx; m++) begin
        input_cfg_t s = settings[m+1][n];
        int w = segment_width(n);
        word_t taken = pin(n, 8 * m + s.sample_phase);
        word_t earlier = pin(n, 8 * m + s.sample_phase - 1);
        capture_t c = '{default: 0};
        int slot = 0;
        c.out_bx = m + s.bx_delay + 2;
        if (!s.enable) begin
          captures[n].push_back(c);
          continue;
        end
        if (taken != earlier) begin
          c.capture_error = 1'b1;
          taken = '0;
        end
        for (int i = 0; i < SEGMENTS_PER_BX; i++) begin
          bit [19:0] segment = 20'((taken >> (i * w)) & segment_mask(n));
          if (!segment[0]) continue;
          if (malformed_segment(n, segment)) begin
            c.format_errors++;
            continue;
          end
          if (s.bxn_check && m >= s.bxn_diff &&
              segment[w-1-:SEG_BXN_W] != bxn_of[m-s.bxn_diff][SEG_BXN_W-1:0]) begin
            c.bxn_errors++;
          end
          c.pair |= word_t'(segment) << (slot * w);
          slot++;
        end
        c.segments = slot;
        captures[n].push_back(c);
      end

      // a flush in bx m+2 .. out_bx-1 drops the word, and the first such flush counts it
      for (int m = 0; m < captures[n].size(); m++) begin
        int dropped_by = -1;
        for (int f = m + 2; f < captures[n][m].out_bx && f < flush_at.size(); f++) begin
          if (flush_at[f]) begin
            dropped_by = f;
            break;
          end
        end
        if (dropped_by >= 0) begin
          if (!expected_flushed[n].exists(dropped_by)) expected_flushed[n][dropped_by] = 0;
          expected_flushed[n][dropped_by] += captures[n][m].segments;
        end else if (captures[n][m].pair != '0) begin
          if (expected_pair[n].exists(captures[n][m].out_bx)) fail("model: two words in one BX");
          expected_pair[n][captures[n][m].out_bx] = captures[n][m].pair;
        end
      end
    end
  endfunction

  // run

  // one run from reset, which may end in any phase of its last bx
  task automatic run(int last_phase);
    int cycles = 8 * (knobs.num_bx - 1) + last_phase + 1;
    int want_flushed[int];
    int got_flushed[int];
    settings.delete();
    flush_at.delete();
    bxn_of.delete();
    for (int n = 0; n < NUM_INPUTS; n++) begin
      pins[n].delete();
      captures[n].delete();
      expected_pair[n].delete();
      expected_flushed[n].delete();
      seen_flushed[n].delete();
      for (int q = 0; q < PHASES; q++) begin
        model_transitions[n][q] = 0;
        seen_transitions[n][q]  = 0;
      end
    end
    make_stimulus();
    run_model();

    rst_n  = 1'b0;
    phase  = '0;
    flush  = 1'b0;
    bx_rec = '0;
    for (int i = $urandom_range(MAX_RESET_CYCLES - 1); i < MAX_RESET_CYCLES; i++) begin
      @(negedge clk);
      alct_async = ALCT_WORD_W'({$urandom, $urandom});
      clct_async = CLCT_WORD_W'({$urandom, $urandom});
      cfg = {settings[0][INPUT_CLCT], settings[0][INPUT_ALCT]};
    end

    for (int t = 0; t < cycles; t++) begin
      int b = t / 8;
      int ph = t % 8;
      @(negedge clk);

      // outputs of cycle t
      begin
        for (int n = 0; n < NUM_INPUTS; n++) begin
          word_t pair = (n == INPUT_ALCT) ? word_t'(alct_pair) : word_t'(clct_pair);
          word_t want = expected_pair[n].exists(b) ? expected_pair[n][b] : '0;
          input_events_t e = events[n];
          capture_t c = '{default: 0};
          if (pair != want)
            fail($sformatf("input %0d BX %0d phase %0d: pair %h, expected %h", n, b, ph, pair, want
                 ));
          if (ph == 7 && b >= 1 && b - 1 < captures[n].size()) c = captures[n][b-1];
          if (e.capture_error != c.capture_error || e.format_errors != c.format_errors ||
              e.bxn_errors != c.bxn_errors || e.segments != c.segments)
            fail($sformatf(
                 "input %0d BX %0d phase %0d: events %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                 n,
                 b,
                 ph,
                 e.capture_error,
                 e.format_errors,
                 e.bxn_errors,
                 e.segments,
                 c.capture_error,
                 c.format_errors,
                 c.bxn_errors,
                 c.segments
                 ));
          if (e.flushed != 0) begin
            if (!seen_flushed[n].exists(b)) seen_flushed[n][b] = 0;
            seen_flushed[n][b] += e.flushed;
          end
          for (int q = 0; q < PHASES; q++) seen_transitions[n][q] += transitions[n][q];
          if (ph == 0 && want != '0) checked_pairs++;
          if (ph == 7) begin
            checked_segments += c.segments;
            checked_errors[0] += c.capture_error;
            checked_errors[1] += c.format_errors;
            checked_errors[2] += c.bxn_errors;
          end
        end
      end

      // inputs of cycle t
      rst_n = 1'b1;
      phase = PHASE_W'(ph);
      alct_async = ALCT_WORD_W'(pins[INPUT_ALCT][t]);
      clct_async = CLCT_WORD_W'(pins[INPUT_CLCT][t]);
      cfg = {settings[b][INPUT_CLCT], settings[b][INPUT_ALCT]};
      flush = (ph == 1) && flush_at[b];
      bx_rec = '0;
      if (b >= 1 && (ph >= 4 || b >= 2)) begin
        bx_rec.bxn = bxn_of[(ph>=4)?b-1 : b-2];
        bx_rec.bx_free = BX_FREE_W'($urandom);
        bx_rec.resync = 1'($urandom);
      end
    end

    // a transition of sample t shows in cycle t+3
    for (int n = 0; n < NUM_INPUTS; n++) begin
      for (int t = 0; t + SYNC_CYCLES < cycles; t++) begin
        if (pin(n, t) != pin(n, t - 1)) model_transitions[n][t%8]++;
      end
      for (int q = 0; q < PHASES; q++) begin
        if (seen_transitions[n][q] != model_transitions[n][q])
          fail($sformatf(
               "input %0d phase %0d: %0d transitions, expected %0d",
               n,
               q,
               seen_transitions[n][q],
               model_transitions[n][q]
               ));
      end
      want_flushed = expected_flushed[n];
      got_flushed  = seen_flushed[n];
      foreach (want_flushed[b]) begin
        int seen = got_flushed.exists(b) ? got_flushed[b] : 0;
        if (b < knobs.num_bx - 1 && seen != want_flushed[b])
          fail($sformatf("input %0d BX %0d: %0d flushed, expected %0d", n, b, seen, want_flushed[b]
               ));
      end
      foreach (got_flushed[b]) begin
        if (!want_flushed.exists(b) && got_flushed[b] != 0)
          fail($sformatf("input %0d BX %0d: %0d flushed, none expected", n, b, got_flushed[b]));
      end
    end
  endtask

  initial begin
    automatic int seed = 1;
    automatic string selected = "random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", selected));
    void'($urandom(seed));
    test_name = selected;
    watchdog = 0;
    knobs = '{
        num_bx: 4000,
        change_permille: 15,
        flush_only_permille: 5,
        glitch_permille: 3,
        valid_percent: 60,
        malformed_percent: 10,
        wrong_bxn_percent: 10,
        bc_reset_permille: 10
    };
    case (selected)
      "random": ;
      "settings": begin
        knobs.change_permille = 80;
        knobs.flush_only_permille = 30;
      end
      "resets": begin
        // short runs, each ended by a reset in any phase
        knobs.num_bx = 300;
        for (int i = 0; i < 5; i++) run($urandom_range(PHASES - 1));
      end
      default:  fail("unknown test");
    endcase
    if (selected != "resets") run(PHASES - 1);

    if (checked_pairs == 0 || checked_errors[0] == 0 || checked_errors[1] == 0 ||
        checked_errors[2] == 0)
      fail("nothing was checked");
    $display("checked %0d pairs, %0d segments, %0d capture, %0d format, %0d BXN errors",
             checked_pairs, checked_segments, checked_errors[0], checked_errors[1],
             checked_errors[2]);
    $display("TEST %s PASSED", selected);
    $finish;
  end

endmodule
