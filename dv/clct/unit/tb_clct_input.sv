`include "lia_defines.svh"

module tb_clct_input;
  import lia_common_pkg::*;
  import lia_clct_pkg::*;

`ifdef LIA_NUM_CFEBS
  localparam int NUM_CFEBS = `LIA_NUM_CFEBS;
`else
  localparam int NUM_CFEBS = 7;
`endif
  localparam int NUM_LINES = CFEB_LINES * NUM_CFEBS;
  localparam int NUM_HALF_STRIPS = CFEB_HALF_STRIPS * NUM_CFEBS;
  localparam int TAIL_BX = 40;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  typedef logic [NUM_LAYERS-1:0][NUM_HALF_STRIPS-1:0] persist_t;

  // line behaviour of the front end
  typedef enum int {
    LINE_QUIET,
    LINE_TRIADS,
    LINE_HOT,
    LINE_STUCK,
    LINE_NOISE
  } line_mode_e;

  // settings in effect during one bx
  typedef struct {
    cfeb_cfg_t cfeb[NUM_CFEBS];
    bit [NUM_LINES-1:0] hot_mask;
    bit [NUM_LINES-1:0] clear;
    bit [3:0] persistence;
    bit automask_enable;
    bit [15:0] automask_window;
    bit [5:0] hot_threshold;
  } bx_setting_t;

  // stimulus knobs of a segment
  typedef struct {
    int num_bx;
    int cfeb_change_permille;
    int hot_change_permille;
    int clear_permille;
    int persistence_change_permille;
    int automask_change_permille;
    int max_window;
    int max_threshold;
    int triad_percent;
    int hot_percent;
    int stuck_percent;
    int noise_percent;
    int glitch_permille;
    int mode_change_permille;
    bit stuck_first_cfeb;
  } knobs_t;

  logic clk;
  logic rst_n;
  logic [PHASE_W-1:0] phase;
  logic [NUM_LINES-1:0] comparator;
  clct_cfg_t cfg;
  cfeb_cfg_t [NUM_CFEBS-1:0] cfeb_cfg;
  logic [NUM_LINES-1:0] hot_mask;
  logic [NUM_LINES-1:0] automask_clear;
  persist_t persist;
  logic [NUM_LINES-1:0] automask;
  logic [NUM_CFEBS-1:0][5:0] triads;
  logic [NUM_CFEBS-1:0][PHASES-1:0] transitions;
  logic [9:0] newly_masked;

  lia_clct_input #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_phase(phase),
      .i_comparator(comparator),
      .i_cfg(cfg),
      .i_cfeb_cfg(cfeb_cfg),
      .i_hot_mask(hot_mask),
      .i_automask_clear(automask_clear),
      .o_persist(persist),
      .o_automask(automask),
      .o_triads(triads),
      .o_transitions(transitions),
      .o_newly_masked(newly_masked)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // run state
  string test_name;
  int watchdog;
  knobs_t knobs;

  // stimulus state
  line_mode_e line_mode[NUM_LINES];
  int line_left[NUM_LINES];
  bit line_strip[NUM_LINES];
  bit line_half[NUM_LINES];
  bit [NUM_LINES-1:0] front_bits;
  int skew[NUM_CFEBS];
  bx_setting_t current;

  // model inputs, indexed by cycle and by bx since the last reset
  bit [NUM_LINES-1:0] pins[$];
  bx_setting_t settings[$];

  // model state
  typedef enum int {
    DECODER_IDLE,
    DECODER_STRIP,
    DECODER_HALF,
    DECODER_HELD
  } decoder_e;

  decoder_e decoder[NUM_LINES];
  int decoder_zeros[NUM_LINES];
  bit decoder_strip[NUM_LINES];
  int decoder_start[NUM_LINES];
  bit [NUM_LINES-1:0] model_automask;
  int hot_count[NUM_LINES];
  bit [NUM_LINES-1:0] seen_zero;
  int window_end;
  bit [NUM_LINES-1:0] mask_of[int];
  bit [NUM_LINES-1:0] automask_used[int];
  bit [NUM_LINES-1:0][DISTRIP_HALF_STRIPS-1:0] hits_of[int];
  int triads_of[int][NUM_CFEBS];
  int remaining[NUM_LINES][DISTRIP_HALF_STRIPS];
  persist_t expected_persist[int];
  longint model_transitions[NUM_CFEBS][PHASES];
  longint model_newly_masked;

  // observations waiting for the model
  bit [NUM_LINES-1:0] seen_automask[int];
  int seen_triads[int][NUM_CFEBS];
  persist_t persist_hold;
  longint seen_transitions[NUM_CFEBS][PHASES];
  longint seen_newly_masked;

  // figures
  longint checked_bx;
  longint persisted_bits;
  longint decoded_triads;
  longint automask_sets;
  longint hot_sets;
  longint stuck_sets;
  longint first_cfeb_triads;
  longint first_cfeb_front_bx;
  longint wrong_half_strips;
  longint holds;
  longint masked_triads;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  function automatic void fail(string reason);
    $display("TEST %s FAILED: cycle %0d: %s", test_name, pins.size() - 1, reason);
    $fatal(1, "TEST %s FAILED", test_name);
  endfunction

  function automatic bit chance(int permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic int line_cfeb(int c);
    return c / CFEB_LINES;
  endfunction

  function automatic int line_layer(int c);
    return (c / CFEB_DISTRIPS) % NUM_LAYERS;
  endfunction

  function automatic int line_half_strip(int c, bit s, bit t);
    return 4 * (CFEB_DISTRIPS * line_cfeb(c) + c % CFEB_DISTRIPS) + 2 * s + t;
  endfunction

  // stimulus

  function automatic line_mode_e pick_mode();
    int roll = $urandom_range(99);
    if (roll < knobs.stuck_percent) return LINE_STUCK;
    roll -= knobs.stuck_percent;
    if (roll < knobs.hot_percent) return LINE_HOT;
    roll -= knobs.hot_percent;
    if (roll < knobs.noise_percent) return LINE_NOISE;
    roll -= knobs.noise_percent;
    if (roll < knobs.triad_percent) return LINE_TRIADS;
    return LINE_QUIET;
  endfunction

  // next front-end bit of a line, held for one bx of its cfeb's own frame
  function automatic bit next_front_bit(int c, bit quiet);
    int start_percent;
    if (line_left[c] == 2) begin
      line_left[c] = 1;
      return line_strip[c];
    end
    if (line_left[c] == 1) begin
      line_left[c] = 0;
      return line_half[c];
    end
    if (!quiet && chance(knobs.mode_change_permille)) line_mode[c] = pick_mode();
    if (quiet) return 1'b0;
    case (line_mode[c])
      LINE_STUCK: return !knobs.stuck_first_cfeb || first_cfeb_front_bx >= 4;
      LINE_NOISE: return 1'($urandom_range(1));
      LINE_HOT: start_percent = 60;
      LINE_TRIADS: start_percent = 8;
      default: start_percent = 0;
    endcase
    if ($urandom_range(99) < start_percent) begin
      line_left[c]  = 2;
      line_strip[c] = 1'($urandom_range(1));
      line_half[c]  = 1'($urandom_range(1));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void new_settings(int bx, bit quiet);
    current.clear = '0;
    if (quiet) return;
    for (int f = 0; f < NUM_CFEBS; f++) begin
      if (chance(knobs.cfeb_change_permille)) begin
        case ($urandom_range(
            3
        ))
          0: current.cfeb[f].sample_phase = PHASE_W'($urandom_range(7));
          1: current.cfeb[f].bx_delay = 3'($urandom_range(7));
          2: current.cfeb[f].enable = ~current.cfeb[f].enable;
          default: begin
            current.cfeb[f].sample_phase = PHASE_W'($urandom_range(7));
            current.cfeb[f].bx_delay = 3'($urandom_range(7));
          end
        endcase
      end
      // keep a disabled cfeb from staying off for long
      if (!current.cfeb[f].enable && chance(50)) current.cfeb[f].enable = 1'b1;
    end
    if (chance(knobs.hot_change_permille)) begin
      for (int i = 0; i < 4; i++) begin
        int line = $urandom_range(NUM_LINES - 1);
        current.hot_mask[line] = !current.hot_mask[line];
      end
    end
    if (chance(knobs.clear_permille)) begin
      if (chance(300)) current.clear = '1;
      else for (int i = 0; i < 8; i++) current.clear[$urandom_range(NUM_LINES-1)] = 1'b1;
    end
    if (chance(knobs.persistence_change_permille)) current.persistence = 4'($urandom_range(15));
    if (chance(knobs.automask_change_permille)) begin
      case ($urandom_range(
          2
      ))
        0: current.automask_window = 16'($urandom_range(knobs.max_window));
        1: current.hot_threshold = 6'($urandom_range(knobs.max_threshold));
        default: current.automask_enable = ~current.automask_enable;
      endcase
    end
    if (bx == 0 || (bx % 500) == 0) current.automask_enable = !knobs.stuck_first_cfeb;
  endfunction

  // model from the specification

  function automatic void model_reset();
    pins.delete();
    settings.delete();
    for (int c = 0; c < NUM_LINES; c++) begin
      decoder[c] = DECODER_HELD;
      decoder_zeros[c] = 0;
      decoder_strip[c] = 1'b0;
      decoder_start[c] = 0;
      hot_count[c] = 0;
      for (int s = 0; s < DISTRIP_HALF_STRIPS; s++) remaining[c][s] = 0;
    end
    model_automask = '0;
    seen_zero = '0;
    window_end = -1;
    mask_of.delete();
    hits_of.delete();
    triads_of.delete();
    expected_persist.delete();
    automask_used.delete();
    seen_automask.delete();
    seen_triads.delete();
  endfunction

  // bit of line c taken in bx m: pin sample 8 m + p with p of bx m
  function automatic bit taken_bit(int c, int m);
    int t = 8 * m + int'(settings[m].cfeb[line_cfeb(c)].sample_phase);
    return pins[t][c];
  endfunction

  function automatic int clamp_half_window(bit [15:0] window);
    int half = int'(window) / 2;
    return (half < 1) ? 1 : half;
  endfunction

  // aligned bx j, once the settings of bx j + 1 are known
  function automatic void model_aligned(int j);
    bx_setting_t now = settings[j];
    bx_setting_t next = settings[j+1];
    bit [NUM_LINES-1:0] mask;
    bit [NUM_LINES-1:0] set_bits = '0;
    bit [NUM_LINES-1:0] started = '0;
    bit hold[NUM_CFEBS];
    int threshold = int'(next.hot_threshold);
    int length;

    for (int f = 0; f < NUM_CFEBS; f++) begin
      int source = j - int'(next.cfeb[f].bx_delay);
      int source_before = j - 1 - int'(now.cfeb[f].bx_delay);
      hold[f] = (j == 0) || (next.cfeb[f].bx_delay != now.cfeb[f].bx_delay)
          || (next.cfeb[f].enable != now.cfeb[f].enable);
      // a bit taken before reset has no sample phase
      if (source >= 0 && source_before >= 0 &&
          settings[source].cfeb[f].sample_phase != settings[source_before].cfeb[f].sample_phase)
        hold[f] = 1'b1;
      if (hold[f] && j > 0) holds++;
    end

    // a clear in effect during bx k applies from aligned bx k - 1
    model_automask &= ~next.clear;
    automask_used[j] = model_automask;
    for (int c = 0; c < NUM_LINES; c++)
    mask[c] = now.hot_mask[c] || !now.cfeb[line_cfeb(c)].enable || model_automask[c];
    mask_of[j] = mask;
    hits_of[j] = '0;
    for (int f = 0; f < NUM_CFEBS; f++) triads_of[j][f] = 0;

    for (int c = 0; c < NUM_LINES; c++) begin
      int f = line_cfeb(c);
      int delay = int'(next.cfeb[f].bx_delay);
      bit reset_bit = (j - delay < 0);
      bit b = reset_bit ? 1'b0 : taken_bit(c, j - delay);

      if (hold[f]) begin
        decoder[c] = DECODER_HELD;
        decoder_zeros[c] = 0;
      end
      case (decoder[c])
        DECODER_HELD: begin
          if (b) decoder_zeros[c] = 0;
          else if (!reset_bit) decoder_zeros[c]++;
          if (decoder_zeros[c] == 2) decoder[c] = DECODER_IDLE;
        end
        DECODER_IDLE: begin
          if (b) begin
            decoder[c] = DECODER_STRIP;
            decoder_start[c] = j;
            started[c] = 1'b1;
          end
        end
        DECODER_STRIP: begin
          decoder_strip[c] = b;
          decoder[c] = DECODER_HALF;
        end
        default: begin
          int start = decoder_start[c];
          decoder[c] = DECODER_IDLE;
          triads_of[start][f]++;
          decoded_triads++;
          if (!mask_of[start][c]) hits_of[start][c][2*decoder_strip[c]+b] = 1'b1;
          else masked_triads++;
        end
      endcase
      if (b == 1'b0) seen_zero[c] = 1'b1;
    end

    // automatic detection with the settings of the bx in which the bit is decoded
    if (window_end < 0) window_end = clamp_half_window(now.automask_window);
    for (int c = 0; c < NUM_LINES; c++) begin
      if (started[c]) begin
        if (next.automask_enable && threshold != 0 && hot_count[c] + 1 == threshold)
          set_bits[c] = 1'b1;
        if (hot_count[c] < 63) hot_count[c]++;
      end
    end
    hot_sets += $countones(set_bits & ~model_automask);
    if (j == window_end - 1) begin
      if (next.automask_enable) begin
        stuck_sets += $countones(~seen_zero & ~set_bits & ~model_automask);
        set_bits |= ~seen_zero;
      end
      seen_zero = '0;
      for (int c = 0; c < NUM_LINES; c++) hot_count[c] = 0;
      length = clamp_half_window(next.automask_window);
      window_end = j + 1 + length;
    end
    model_newly_masked += $countones(set_bits & ~model_automask);
    automask_sets += $countones(set_bits & ~model_automask);
    model_automask |= set_bits;
  endfunction

  // one-shots of aligned bx j, once its triads have ended
  function automatic void model_persist(int j);
    int length = int'(settings[j+3].persistence);
    persist_t expected = '0;
    if (length == 0) length = 1;
    for (int c = 0; c < NUM_LINES; c++) begin
      for (int s = 0; s < DISTRIP_HALF_STRIPS; s++) begin
        if (mask_of[j][c]) remaining[c][s] = 0;
        else if (hits_of[j][c][s]) remaining[c][s] = length;
        else if (remaining[c][s] > 0) remaining[c][s]--;
        if (remaining[c][s] > 0) expected[line_layer(c)][line_half_strip(c, s[1], s[0])] = 1'b1;
      end
    end
    expected_persist[j] = expected;
  endfunction

  // o_persist in phase 4 of bx n shows the one-shots of aligned bx n - 4
  function automatic void compare_persist(int n);
    int j = n - 4;
    persist_t expected = '0;
    if (j >= 0) begin
      if (!expected_persist.exists(j))
        fail($sformatf("model has no one-shots of aligned BX %0d", j));
      expected = expected_persist[j];
      expected_persist.delete(j);
    end
    if (persist !== expected)
      fail($sformatf(
           "o_persist for aligned BX %0d: %0d bits differ, first at layer*1000+hs %0d",
           j,
           $countones(
               persist ^ expected
           ),
           first_diff(
               persist, expected
           )
           ));
    persisted_bits += $countones(expected);
    // the last triads of a stuck line end on the low bits of the quiet tail
    if (knobs.stuck_first_cfeb && j < knobs.num_bx - 6) begin
      for (int l = 0; l < NUM_LAYERS; l++)
      for (int h = 0; h < CFEB_HALF_STRIPS; h++)
      if (persist[l][h] && h % 4 != 3) wrong_half_strips++;
    end
    checked_bx++;
  endfunction

  function automatic int first_diff(persist_t a, persist_t b);
    for (int l = 0; l < NUM_LAYERS; l++)
    for (int h = 0; h < NUM_HALF_STRIPS; h++) if (a[l][h] != b[l][h]) return l * 1000 + h;
    return -1;
  endfunction

  function automatic int first_line(bit [NUM_LINES-1:0] v);
    for (int c = 0; c < NUM_LINES; c++) if (v[c]) return c;
    return -1;
  endfunction

  // one cycle of stimulus, observation and model

  task automatic run_cycle(int t, bit quiet);
    int n = t / 8;
    int p = t % 8;
    bit [NUM_LINES-1:0] level;

    @(negedge clk);

    // observe the outputs of cycle t
    if (p == 5) persist_hold = persist;
    else if (persist !== persist_hold) fail("o_persist changed outside phase 5");
    if (p == 4) compare_persist(n);
    if (p == 3 && n >= 1) seen_automask[n-1] = automask;
    for (int f = 0; f < NUM_CFEBS; f++) begin
      if (!$onehot0(transitions[f])) fail($sformatf("CFEB %0d transitions not one-hot", f));
      for (int q = 0; q < PHASES; q++) if (transitions[f][q]) seen_transitions[f][q]++;
      if (p == 0) seen_triads[n][f] = 0;
      seen_triads[n][f] += int'(triads[f]);
      if (f == 0 && n < knobs.num_bx) first_cfeb_triads += longint'(triads[f]);
    end
    seen_newly_masked += longint'(newly_masked);

    // settings of bx n
    if (p == 0) begin
      new_settings(n, quiet);
      settings.push_back(current);
    end
    cfeb_cfg = '0;
    for (int f = 0; f < NUM_CFEBS; f++) cfeb_cfg[f] = current.cfeb[f];
    hot_mask = current.hot_mask;
    automask_clear = (p == 0) ? current.clear : '0;
    cfg.persistence = current.persistence;
    cfg.automask_enable = current.automask_enable;
    cfg.automask_window = current.automask_window;
    cfg.hot_threshold = current.hot_threshold;

    // pin levels, each line in its own cfeb's bx frame
    for (int f = 0; f < NUM_CFEBS; f++) begin
      if ((t - skew[f]) % 8 == 0) begin
        for (int c = f * CFEB_LINES; c < (f + 1) * CFEB_LINES; c++)
        front_bits[c] = next_front_bit(c, quiet);
        if (f == 0) first_cfeb_front_bx++;
      end
    end
    level = front_bits;
    if (!quiet && chance(knobs.glitch_permille)) begin
      int line = $urandom_range(NUM_LINES - 1);
      level[line] = !level[line];
    end
    comparator = level;
    phase = PHASE_W'(p);
    rst_n = 1'b1;

    // model
    pins.push_back(level);
    for (int f = 0; f < NUM_CFEBS; f++) begin
      bit [CFEB_LINES-1:0] previous = (t == 0) ? '0 : pins[t-1][f*CFEB_LINES+:CFEB_LINES];
      if (level[f*CFEB_LINES+:CFEB_LINES] != previous) model_transitions[f][p]++;
    end
    if (p == 0 && n >= 2) begin
      model_aligned(n - 2);
      if (n - 4 >= 0) model_persist(n - 4);

      // o_automask in phase 3 of bx n - 1 is the bit used for aligned bx n - 2
      if (seen_automask[n-2] !== automask_used[n-2])
        fail($sformatf(
             "o_automask used for aligned BX %0d differs first at line %0d",
             n - 2,
             first_line(
                 seen_automask[n-2] ^ automask_used[n-2]
             )
             ));
      seen_automask.delete(n - 2);
      automask_used.delete(n - 2);
    end

    // triads that ended in bx n - 1 started in aligned bx n - 4
    if (p == 0 && n >= 1) begin
      for (int f = 0; f < NUM_CFEBS; f++) begin
        int expected = (n >= 4) ? triads_of[n-4][f] : 0;
        if (seen_triads[n-1][f] != expected)
          fail($sformatf(
               "o_triads of CFEB %0d for starts in aligned BX %0d: expected %0d, seen %0d",
               f,
               n - 4,
               expected,
               seen_triads[n-1][f]
               ));
      end
      if (n >= 4) triads_of.delete(n - 4);
      seen_triads.delete(n - 1);
    end
  endtask

  // a run from reset: reset cycles with random pins, then traffic and a quiet tail
  task automatic run_segment(int reset_cycles);
    rst_n = 1'b0;
    model_reset();
    persist_hold  = '0;
    current.clear = '0;
    // reset takes effect in the cycle of the call, so one cycle fewer follows
    for (int i = 1; i < reset_cycles; i++) begin
      @(negedge clk);
      rst_n = 1'b0;
      phase = PHASE_W'($urandom_range(7));
      comparator = {NUM_LINES{1'b1}} ^ NUM_LINES'($urandom);
      for (int f = 0; f < NUM_CFEBS; f++) cfeb_cfg[f] = current.cfeb[f];
      hot_mask = current.hot_mask;
      automask_clear = '0;
    end
    for (int f = 0; f < NUM_CFEBS; f++) skew[f] = $urandom_range(7);
    front_bits = '0;
    first_cfeb_front_bx = 0;
    for (int c = 0; c < NUM_LINES; c++) begin
      line_mode[c] = pick_mode();
      if (knobs.stuck_first_cfeb) line_mode[c] = (c < CFEB_LINES) ? LINE_STUCK : LINE_QUIET;
      line_left[c] = 0;
    end
    for (int t = 0; t < 8 * (knobs.num_bx + TAIL_BX); t++) run_cycle(t, t >= 8 * knobs.num_bx);

    // counts after the quiet tail
    for (int f = 0; f < NUM_CFEBS; f++)
      for (int q = 0; q < PHASES; q++)
        if (seen_transitions[f][q] != model_transitions[f][q])
          fail($sformatf(
               "transitions of CFEB %0d at sample phase %0d: expected %0d, seen %0d",
               f,
               q,
               model_transitions[f][q],
               seen_transitions[f][q]
               ));
    if (seen_newly_masked != model_newly_masked)
      fail($sformatf(
           "newly masked lines: expected %0d, seen %0d", model_newly_masked, seen_newly_masked));
  endtask

  function automatic void default_knobs();
    knobs = '{
        num_bx: 4000,
        cfeb_change_permille: 8,
        hot_change_permille: 40,
        clear_permille: 20,
        persistence_change_permille: 20,
        automask_change_permille: 10,
        max_window: 64,
        max_threshold: 12,
        triad_percent: 40,
        hot_percent: 3,
        stuck_percent: 2,
        noise_percent: 3,
        glitch_permille: 100,
        mode_change_permille: 2,
        stuck_first_cfeb: 1'b0
    };
  endfunction

  function automatic void default_settings();
    for (int f = 0; f < NUM_CFEBS; f++) current.cfeb[f] = CFEB_CFG_DEFAULT;
    current.hot_mask = '0;
    current.clear = '0;
    current.persistence = CLCT_CFG_DEFAULT.persistence;
    current.automask_enable = 1'b1;
    current.automask_window = 16'd40;
    current.hot_threshold = 6'd8;
  endfunction

  initial begin
    automatic int seed = 1;
    automatic string selected = "random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", selected));
    void'($urandom(seed));
    test_name = selected;
    watchdog = 0;
    cfg = CLCT_CFG_DEFAULT;
    rst_n = 1'b0;
    phase = '0;
    comparator = '0;
    default_knobs();
    default_settings();
    for (int f = 0; f < NUM_CFEBS; f++)
    for (int q = 0; q < PHASES; q++) begin
      model_transitions[f][q] = 0;
      seen_transitions[f][q]  = 0;
    end
    model_newly_masked = 0;
    seen_newly_masked  = 0;

    case (selected)
      "random": begin
        run_segment(3);
      end
      "settings": begin
        // frequent phase, delay and enable changes
        knobs.cfeb_change_permille = 80;
        knobs.glitch_permille = 20;
        run_segment(2);
      end
      "automask": begin
        knobs.hot_percent = 10;
        knobs.stuck_percent = 8;
        knobs.max_window = 12;
        knobs.max_threshold = 5;
        knobs.automask_change_permille = 60;
        knobs.clear_permille = 150;
        run_segment(2);
      end
      "stuck": begin
        // first cfeb high from its fifth bx on, nothing else changes
        knobs.num_bx = 600;
        knobs.stuck_first_cfeb = 1'b1;
        knobs.cfeb_change_permille = 0;
        knobs.hot_change_permille = 0;
        knobs.clear_permille = 0;
        knobs.persistence_change_permille = 0;
        knobs.automask_change_permille = 0;
        knobs.glitch_permille = 0;
        knobs.mode_change_permille = 0;
        run_segment(2);
        // a line stuck high decodes one triad on its last half-strip every three bx
        if (first_cfeb_triads < CFEB_LINES * ((knobs.num_bx - 8) / 3 - 1)
            || first_cfeb_triads > CFEB_LINES * (knobs.num_bx / 3 + 1))
          fail($sformatf("stuck CFEB decoded %0d triads in %0d BX", first_cfeb_triads, knobs.num_bx
               ));
        if (wrong_half_strips != 0)
          fail($sformatf(
               "%0d persisted hits of the stuck CFEB off the last half-strip", wrong_half_strips));
      end
      "resets", "short_resets": begin
        knobs.num_bx = 300;
        for (int i = 0; i < 4; i++) begin
          for (int f = 0; f < NUM_CFEBS; f++) begin
            current.cfeb[f].sample_phase = PHASE_W'($urandom_range(7));
            current.cfeb[f].bx_delay = 3'($urandom_range(7));
          end
          run_segment((selected == "short_resets") ? 1 : 2 + $urandom_range(5));
        end
      end
      default: fail("unknown test");
    endcase

    if (decoded_triads == 0 || persisted_bits == 0 || checked_bx == 0) fail("nothing was checked");
    $display("checked %0d BX, %0d triads (%0d masked), %0d persisted bits, %0d holds", checked_bx,
             decoded_triads, masked_triads, persisted_bits, holds);
    $display("automask sets %0d (%0d hot, %0d stuck)", automask_sets, hot_sets, stuck_sets);
    $display("TEST %s PASSED", selected);
    $finish;
  end

endmodule
