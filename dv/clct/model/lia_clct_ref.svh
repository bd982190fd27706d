class lia_clct_ref;

  localparam int MAX_LINES = MAX_CFEBS * CFEB_LINES;
  localparam int MAX_HALF_STRIPS = MAX_CFEBS * CFEB_HALF_STRIPS;
  localparam int RING_ENTRIES = DRIFT_SLOTS;
  localparam longint KEEP_SHORT = 64;
  localparam longint KEEP_LONG = 4096;

  // decoder states
  localparam int DECODER_IDLE = 0;
  localparam int DECODER_SECOND = 1;
  localparam int DECODER_THIRD = 2;
  localparam int DECODER_HELD = 3;

  typedef bit [NUM_LAYERS-1:0][MAX_HALF_STRIPS-1:0] plane_t;
  typedef bit [MAX_HALF_STRIPS-1:0][LAYERS_W-1:0] key_counts_t;
  typedef bit [MAX_HALF_STRIPS-1:0][PATTERN_W-1:0] key_patterns_t;

  typedef struct {
    int unsigned addr;
    bit [31:0] data;
    longint bx;
  } write_t;

  int cfeb_count;
  lia_clct_ref_regs regs;
  lia_ref_fast_control fast;

  // settings in effect now and per BX
  lia_clct_ref_settings_t settings;
  protected lia_clct_ref_settings_t settings_of[longint];
  protected write_t pending[$];

  // cycle and sampling
  protected longint last_cycle;
  protected bit [MAX_LINES-1:0] previous_pins;
  protected bit [MAX_LINES-1:0] phase_pins[PHASES];
  protected bit [MAX_LINES-1:0] taken_of[longint];

  // decoders
  protected int decoder_state[MAX_LINES];
  protected int held_zeros[MAX_LINES];
  protected bit triad_strip[MAX_LINES];

  // automatic masking
  protected bit [MAX_LINES-1:0] automask;
  protected bit [MAX_LINES-1:0] automask_next;
  protected bit [MAX_LINES-1:0] automask_clear_of[longint];
  protected bit [MAX_LINES-1:0] seen_zero;
  protected int start_count[MAX_LINES];
  protected longint half_window_end;

  // per aligned BX results
  protected bit [MAX_LINES-1:0] mask_of[longint];
  protected plane_t hits_of[longint];
  protected plane_t persisted_of[longint];
  protected key_counts_t best_count_of[longint];
  protected key_patterns_t best_pattern_of[longint];
  protected bit [MAX_HALF_STRIPS-1:0] pretrig_of[longint];

  // one-shots and pre-trigger
  protected int remaining[NUM_LAYERS][MAX_HALF_STRIPS];
  protected bit [MAX_HALF_STRIPS-1:0] qualified_previous;

  // drift ring and ghost cancellation
  protected bit [MAX_HALF_STRIPS-1:0] ring_keys[RING_ENTRIES];
  protected bit [CLCT_BXN_W-1:0] ring_bxn[RING_ENTRIES];
  protected int survivor_rank[MAX_HALF_STRIPS];

  // output words by output BX
  protected bit [39:0] output_of[longint];
  protected int clcts_of[longint];
  protected longint last_validated;

  // counters
  protected longint count_pretrig;
  protected longint count_clct;
  protected longint count_skipped;
  protected longint count_upset;
  protected longint count_automasked;
  protected longint count_triads[MAX_CFEBS];
  protected longint count_transitions[MAX_CFEBS][PHASES];
  protected longint base_bx0_error;
  protected longint base_glitch[NUM_STROBES];
  protected longint base_too_wide[NUM_STROBES];
  protected bit upset_flag;

  // candidates cancelled by the previous BX's survivors in the first validation BX of new settings
  longint look_back_after_change;

  function new(int num_cfebs = 7);
    if (num_cfebs < 1 || num_cfebs > MAX_CFEBS)
      $fatal(1, "cathode model built for %0d CFEBs", num_cfebs);
    cfeb_count = num_cfebs;
    regs = new(num_cfebs);
    fast = new();
    reset();
  endfunction

  // geometry
  function int num_lines();
    return CFEB_LINES * cfeb_count;
  endfunction

  function int num_half_strips();
    return CFEB_HALF_STRIPS * cfeb_count;
  endfunction

  static function int line_of(int layer, int half_strip);
    int cfeb = half_strip / CFEB_HALF_STRIPS;
    int distrip = (half_strip % CFEB_HALF_STRIPS) / DISTRIP_HALF_STRIPS;
    return (NUM_LAYERS * cfeb + layer) * CFEB_DISTRIPS + distrip;
  endfunction

  static function int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // i_rst_n low: reset values everywhere, the next cycle is cycle 0
  function void reset();
    settings = regs.reset_values();
    settings_of.delete();
    pending.delete();
    fast.settings = settings.cfg.fast;
    fast.reset();

    last_cycle = -1;
    previous_pins = '0;
    foreach (phase_pins[p]) phase_pins[p] = '0;
    taken_of.delete();

    foreach (decoder_state[c]) begin
      decoder_state[c] = DECODER_HELD;
      held_zeros[c] = 0;
      triad_strip[c] = 0;
      start_count[c] = 0;
    end
    automask = '0;
    automask_next = '0;
    automask_clear_of.delete();
    seen_zero = '0;
    half_window_end = longint'(half_window(settings));

    mask_of.delete();
    hits_of.delete();
    persisted_of.delete();
    best_count_of.delete();
    best_pattern_of.delete();
    pretrig_of.delete();
    foreach (remaining[layer, h]) remaining[layer][h] = 0;
    qualified_previous = '0;
    foreach (ring_keys[i]) begin
      ring_keys[i] = '0;
      ring_bxn[i]  = '0;
    end
    foreach (survivor_rank[k]) survivor_rank[k] = -1;
    output_of.delete();
    clcts_of.delete();
    last_validated = -1;

    count_pretrig = 0;
    count_clct = 0;
    count_skipped = 0;
    look_back_after_change = 0;
    count_upset = 0;
    count_automasked = 0;
    foreach (count_triads[f]) count_triads[f] = 0;
    foreach (count_transitions[f, q]) count_transitions[f][q] = 0;
    base_bx0_error = 0;
    foreach (base_glitch[i]) begin
      base_glitch[i]   = 0;
      base_too_wide[i] = 0;
    end
    upset_flag = 0;
  endfunction

  // settings in effect during BX m, for any BX of the recent past
  function lia_clct_ref_settings_t settings_at(longint m);
    if (m < 0) m = 0;
    if (!settings_of.exists(m)) $fatal(1, "cathode model has no settings of BX %0d", m);
    return settings_of[m];
  endfunction

  static function int half_window(lia_clct_ref_settings_t s);
    int half = int'(s.cfg.automask_window) / 2;
    return (half < 1) ? 1 : half;
  endfunction

  // register write in effect from BX bx
  function void write(int unsigned addr, bit [31:0] data, longint bx);
    write_t w;
    if (8 * bx <= last_cycle)
      $fatal(1, "write of %s dated to BX %0d arrived after cycle %0d", regs.name(int'(addr)), bx,
             last_cycle);
    w.addr = addr;
    w.data = data;
    w.bx = bx;
    pending.push_back(w);
  endfunction

  protected function void apply_writes(longint m);
    write_t waiting[$];
    foreach (pending[i]) begin
      if (pending[i].bx == m) apply_write(pending[i]);
      else waiting.push_back(pending[i]);
    end
    pending = waiting;
  endfunction

  protected function void apply_write(write_t w);
    int addr = int'(w.addr);
    case (regs.kind(addr))
      regs.KIND_RW: regs.apply(addr, w.data, settings);
      regs.KIND_COMMAND: if (w.data[regs.COMMAND_CLEAR_UPSET]) upset_flag = 0;
      regs.KIND_AUTOMASK: begin
        bit [MAX_LINES-1:0] clear = '0;
        bit [31:0] bits = w.data & regs.line_word_mask(addr - regs.ADDR_AUTOMASK);
        if (automask_clear_of.exists(w.bx)) clear = automask_clear_of[w.bx];
        clear[32*(addr-regs.ADDR_AUTOMASK)+:32] |= bits;
        automask_clear_of[w.bx] = clear;
      end
      regs.KIND_COUNTER: clear_counter(addr);
      default: ;
    endcase
  endfunction

  protected function void clear_counter(int addr);
    case (addr)
      regs.ADDR_CNT_PRETRIG: count_pretrig = 0;
      regs.ADDR_CNT_CLCT: count_clct = 0;
      regs.ADDR_CNT_SKIPPED: count_skipped = 0;
      regs.ADDR_CNT_BX0_ERROR: base_bx0_error = longint'(fast.bx0_errors);
      regs.ADDR_CNT_UPSET: count_upset = 0;
      regs.ADDR_CNT_AUTOMASKED: count_automasked = 0;
      default: begin
        if (addr >= regs.ADDR_CNT_TRANSITIONS) begin
          int index = addr - regs.ADDR_CNT_TRANSITIONS;
          count_transitions[index/PHASES][index%PHASES] = 0;
        end else if (addr >= regs.ADDR_CNT_TRIADS) count_triads[addr-regs.ADDR_CNT_TRIADS] = 0;
        else if (addr >= regs.ADDR_CNT_TOO_WIDE)
          base_too_wide[addr-regs.ADDR_CNT_TOO_WIDE] = longint'(fast.too_wide[addr-regs.ADDR_CNT_TOO_WIDE]);
        else base_glitch[addr-regs.ADDR_CNT_GLITCH] = longint'(fast.glitch[addr-regs.ADDR_CNT_GLITCH]);
      end
    endcase
  endfunction

  function void add_upsets(int corrections);
    if (corrections <= 0) return;
    count_upset += longint'(corrections);
    upset_flag = 1;
  endfunction

  static function bit [31:0] saturated(longint count);
    if (count > longint'(32'hFFFF_FFFF)) return 32'hFFFF_FFFF;
    return 32'(count);
  endfunction

  // register value after the last cycle() call
  function bit [31:0] read(int unsigned addr);
    int a = int'(addr);
    case (regs.kind(a))
      regs.KIND_RW, regs.KIND_RO: begin
        if (a == regs.ADDR_STATUS) return {30'b0, upset_flag, fast.flag()};
        return regs.settings_value(a, settings);
      end
      regs.KIND_AUTOMASK: begin
        bit [31:0] value = '0;
        for (int i = 0; i < 32; i++)
        if (32 * (a - regs.ADDR_AUTOMASK) + i < num_lines())
          value[i] = automask_bits()[32*(a-regs.ADDR_AUTOMASK)+i];
        return value;
      end
      regs.KIND_COUNTER: return saturated(counter_value(a));
      default: return '0;
    endcase
  endfunction

  protected function longint counter_value(int addr);
    int strobe;
    case (addr)
      regs.ADDR_CNT_PRETRIG: return count_pretrig;
      regs.ADDR_CNT_CLCT: return count_clct;
      regs.ADDR_CNT_SKIPPED: return count_skipped;
      regs.ADDR_CNT_BX0_ERROR: return longint'(fast.bx0_errors) - base_bx0_error;
      regs.ADDR_CNT_UPSET: return count_upset;
      regs.ADDR_CNT_AUTOMASKED: return count_automasked;
      default: ;
    endcase
    if (addr >= regs.ADDR_CNT_TRANSITIONS) begin
      int index = addr - regs.ADDR_CNT_TRANSITIONS;
      return count_transitions[index/PHASES][index%PHASES];
    end
    if (addr >= regs.ADDR_CNT_TRIADS) return count_triads[addr-regs.ADDR_CNT_TRIADS];
    if (addr >= regs.ADDR_CNT_TOO_WIDE) begin
      strobe = addr - regs.ADDR_CNT_TOO_WIDE;
      if (strobe == STROBE_L1A || strobe == STROBE_TEST_PULSE) return 0;
      return longint'(fast.too_wide[strobe]) - base_too_wide[strobe];
    end
    strobe = addr - regs.ADDR_CNT_GLITCH;
    if (strobe == STROBE_L1A || strobe == STROBE_TEST_PULSE) return 0;
    return longint'(fast.glitch[strobe]) - base_glitch[strobe];
  endfunction

  // one clock cycle with the pin values of cycle t
  function void cycle(bit [335:0] comparator, bit bx0, bit bc_reset, bit resync);
    longint t = last_cycle + 1;
    longint m = t / longint'(PHASES);
    int phase = int'(t % longint'(PHASES));
    bit [MAX_LINES-1:0] pins = comparator & line_bits();

    // BX boundary: writes, then the counts of BX m. A counter takes the CLCTs on o_clct in BX m and
    // the pre-triggers of aligned BX m - 4, which enter the drift ring then, so a clear that takes
    // effect in BX m keeps them.
    if (phase == 0) begin
      apply_writes(m);
      if (clcts_of.exists(m)) count_clct += longint'(clcts_of[m]);
      if (pretrig_of.exists(m - 4) && pretrig_of[m-4] != '0) count_pretrig++;
      settings_of[m] = settings;
      if (settings_of.exists(m - KEEP_SHORT)) settings_of.delete(m - KEEP_SHORT);
    end
    last_cycle = t;

    // fast control and transitions
    fast.settings = settings.cfg.fast;
    fast.step(int'(t), bx0, bc_reset, 1'b0, resync, 1'b0);
    for (int f = 0; f < cfeb_count; f++)
    if (pins[CFEB_LINES*f+:CFEB_LINES] != previous_pins[CFEB_LINES*f+:CFEB_LINES])
      count_transitions[f][phase]++;
    previous_pins = pins;
    phase_pins[phase] = pins;

    // the trigger path in aligned BX, each step once its inputs and settings are known
    if (phase == PHASES - 1) begin
      sample_bx(m);
      if (m >= 1) align_bx(m - 1);
      if (m >= 3) find_bx(m - 3);
      if (m >= 4) validate_bx(m - 4);
      forget(m);
    end
  endfunction

  protected function bit [MAX_LINES-1:0] line_bits();
    bit [MAX_LINES-1:0] result = '0;
    for (int c = 0; c < num_lines(); c++) result[c] = 1'b1;
    return result;
  endfunction

  protected function void forget(longint m);
    longint old_short = m - KEEP_SHORT;
    longint old_long = m - KEEP_LONG;
    if (taken_of.exists(old_short)) taken_of.delete(old_short);
    if (automask_clear_of.exists(old_short)) automask_clear_of.delete(old_short);
    if (hits_of.exists(old_short)) hits_of.delete(old_short);
    if (best_count_of.exists(old_short)) best_count_of.delete(old_short);
    if (best_pattern_of.exists(old_short)) best_pattern_of.delete(old_short);
    if (clcts_of.exists(old_short)) clcts_of.delete(old_short);
    if (mask_of.exists(old_long)) mask_of.delete(old_long);
    if (persisted_of.exists(old_long)) persisted_of.delete(old_long);
    if (pretrig_of.exists(old_long)) pretrig_of.delete(old_long);
    if (output_of.exists(old_long)) output_of.delete(old_long);
    if (fast.records.exists(int'(old_long))) fast.records.delete(int'(old_long));
  endfunction

  // bit of every line taken in BX m at its CFEB's sample phase
  protected function void sample_bx(longint m);
    bit [MAX_LINES-1:0] taken = '0;
    for (int f = 0; f < cfeb_count; f++) begin
      taken[CFEB_LINES*f+:CFEB_LINES] =
          phase_pins[settings.cfeb[f].sample_phase][CFEB_LINES*f+:CFEB_LINES];
    end
    taken_of[m] = taken;
  endfunction

  `include "lia_clct_ref_input.svh"
  `include "lia_clct_ref_trigger.svh"

endclass
