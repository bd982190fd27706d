class lia_corr_ref;

  localparam longint KEEP_BX = 128;
  localparam int PIN_W = CLCT_WORD_W;

  // LCT kinds, for the counters
  localparam int KIND_MATCHED = 0;
  localparam int KIND_ALCT_ONLY = 1;
  localparam int KIND_CLCT_ONLY = 2;

  typedef struct {
    int unsigned addr;
    bit [31:0] data;
    longint bx;
  } write_t;

  // delivered segments of one aligned BX, slots after compaction
  typedef struct {
    int count;
    alct_t seg[SEGMENTS_PER_BX];
    bit free[SEGMENTS_PER_BX];
    longint taken_by[SEGMENTS_PER_BX];
    bit moved;
  } alct_pair_t;

  typedef struct {
    int count;
    clct_t seg[SEGMENTS_PER_BX];
  } clct_pair_t;

  // the search of one CLCT, kept for the testbench's cover points
  typedef struct {
    longint t;
    clct_t clct;
    bit taken;
    bit shared;
    longint s;
    int slot;
    alct_t alct;
    bit moved;
    longint passed_taker;
  } search_note_t;

  // what the steps of the last BX did, cleared at the start of each BX
  typedef struct {
    int half_width;
    int clcts;
    int alcts_at_clct_bx;
    longint leaving_bx;
    int leaving_alcts;
    int candidates;
    bit flushed;
    longint flushed_segments;
    longint flushed_clcts;
    longint lost;
    bit compacted[NUM_INPUTS];
    int capture_errors[NUM_INPUTS];
    int bxn_checked[NUM_INPUTS];
    int bxn_diff[NUM_INPUTS];
  } step_note_t;

  search_note_t searches[$];
  step_note_t   note;

  // LCTs of one aligned BX formed by its CLCTs, in the order clct0, clct1
  typedef struct {
    int   count;
    lct_t lct[SEGMENTS_PER_BX];
  } clct_lcts_t;

  int num_wire_groups;
  int num_half_strips;
  lia_corr_ref_regs regs;
  lia_ref_fast_control fast;

  // settings in effect now and per BX
  lia_corr_ref_settings_t settings;
  protected lia_corr_ref_settings_t settings_of[longint];
  protected write_t pending[$];

  // pin samples by cycle; missing samples, those before cycle 0 included, read as zero
  protected longint last_cycle;
  protected bit [PIN_W-1:0] pins_of[NUM_INPUTS][longint];

  // segments waiting for the matching, by aligned BX
  protected alct_pair_t alcts_of[longint];
  protected clct_pair_t clcts_of[longint];
  protected clct_lcts_t clct_lcts_of[longint];

  // o_lct by BX
  protected bit [63:0] output_of[longint];

  // flags after each BX
  protected bit sync_flag_of[longint];
  bit sync_flag;
  bit format_flag;
  bit upset_flag;
  protected longint upset_flag_cleared_at;
  protected longint upset_count_cleared_at;
  protected bit sync_clear;
  protected bit format_clear;
  protected int bx0_errors_seen;

  // counters
  longint count_segments_in[NUM_INPUTS];
  longint count_sent[3];
  longint count_unmatched[NUM_INPUTS];
  longint count_lost;
  longint count_flushed;
  longint count_upset;
  longint count_capture_error[NUM_INPUTS];
  longint count_format_error[NUM_INPUTS];
  longint count_bxn_error[NUM_INPUTS];
  longint count_transitions[NUM_INPUTS][PHASES];
  protected longint base_bx0_error;
  protected longint base_glitch[NUM_STROBES];
  protected longint base_too_wide[NUM_STROBES];

  // tallies for the tests, not cleared by counter writes
  longint flushes;
  longint formed_matched;
  longint formed_shared;
  longint formed_alct_only;
  longint formed_clct_only;
  longint merge_losses;

  function new(int wire_groups = DEFAULT_WIRE_GROUPS, int half_strips = DEFAULT_HALF_STRIPS);
    num_wire_groups = wire_groups;
    num_half_strips = half_strips;
    regs = new();
    fast = new();
    reset();
  endfunction

  // i_rst_n low: reset values everywhere, the next cycle is cycle 0
  function void reset();
    settings = regs.reset_values();
    settings_of.delete();
    pending.delete();
    fast.settings = settings.cfg.fast;
    fast.reset();
    last_cycle = -1;
    foreach (pins_of[n]) pins_of[n].delete();
    alcts_of.delete();
    clcts_of.delete();
    clct_lcts_of.delete();
    output_of.delete();
    sync_flag_of.delete();
    sync_flag = 0;
    format_flag = 0;
    upset_flag = 0;
    upset_flag_cleared_at = -1;
    upset_count_cleared_at = -1;
    sync_clear = 0;
    format_clear = 0;
    bx0_errors_seen = 0;
    for (int n = 0; n < NUM_INPUTS; n++) begin
      count_segments_in[n] = 0;
      count_unmatched[n] = 0;
      count_capture_error[n] = 0;
      count_format_error[n] = 0;
      count_bxn_error[n] = 0;
      for (int q = 0; q < PHASES; q++) count_transitions[n][q] = 0;
    end
    foreach (count_sent[i]) count_sent[i] = 0;
    count_lost = 0;
    count_flushed = 0;
    count_upset = 0;
    base_bx0_error = 0;
    foreach (base_glitch[i]) begin
      base_glitch[i]   = 0;
      base_too_wide[i] = 0;
    end
    flushes = 0;
    formed_matched = 0;
    formed_shared = 0;
    formed_alct_only = 0;
    formed_clct_only = 0;
    merge_losses = 0;
    clear_note();
  endfunction

  function void clear_note();
    searches.delete();
    note = '{default: 0};
    note.leaving_bx = -1;
  endfunction

  // segments delivered and LCTs formed that are still waiting for the matching or the merge
  function int waiting();
    int count = 0;
    foreach (alcts_of[s]) count += alcts_of[s].count;
    foreach (clcts_of[t]) count += clcts_of[t].count;
    foreach (clct_lcts_of[t]) count += clct_lcts_of[t].count;
    return count;
  endfunction

  function longint current_cycle();
    return last_cycle;
  endfunction

  // settings in effect during BX m, for any BX of the recent past
  function lia_corr_ref_settings_t settings_at(longint m);
    if (m < 0) m = 0;
    if (!settings_of.exists(m)) $fatal(1, "correlator model has no settings of BX %0d", m);
    return settings_of[m];
  endfunction

  // bxn(m), known once the first cycle of BX m + 1 has been stepped
  function int bxn_of(longint m);
    lia_ref_bx_t rec;
    if (!fast.get_bx(int'(m), rec)) $fatal(1, "correlator model has no BX counter of BX %0d", m);
    return rec.bxn;
  endfunction

  // register write in effect from BX bx
  function void write(int unsigned addr, bit [31:0] data, longint bx);
    write_t w;
    if (8 * bx <= last_cycle)
      $fatal(
          1,
          "write of %s dated to BX %0d arrived after cycle %0d",
          regs.name(
              int'(addr)
          ),
          bx,
          last_cycle
      );
    w.addr = addr;
    w.data = data;
    w.bx   = bx;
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
    case (regs.kind(
        addr
    ))
      regs.KIND_RW: regs.apply(addr, w.data, settings);
      regs.KIND_COMMAND: begin
        if (w.data[regs.COMMAND_CLEAR_UPSET]) begin
          upset_flag = 0;
          upset_flag_cleared_at = 8 * w.bx;
        end
        if (w.data[regs.COMMAND_CLEAR_SYNC_ERROR]) sync_clear = 1;
        if (w.data[regs.COMMAND_CLEAR_FORMAT_ERROR]) format_clear = 1;
      end
      regs.KIND_COUNTER: clear_counter(addr);
      default: ;
    endcase
  endfunction

  protected function void clear_counter(int addr);
    case (addr)
      regs.ADDR_CNT_ALCT_IN: count_segments_in[INPUT_ALCT] = 0;
      regs.ADDR_CNT_CLCT_IN: count_segments_in[INPUT_CLCT] = 0;
      regs.ADDR_CNT_LCT_MATCHED: count_sent[KIND_MATCHED] = 0;
      regs.ADDR_CNT_LCT_ALCT_ONLY: count_sent[KIND_ALCT_ONLY] = 0;
      regs.ADDR_CNT_LCT_CLCT_ONLY: count_sent[KIND_CLCT_ONLY] = 0;
      regs.ADDR_CNT_ALCT_UNMATCHED: count_unmatched[INPUT_ALCT] = 0;
      regs.ADDR_CNT_CLCT_UNMATCHED: count_unmatched[INPUT_CLCT] = 0;
      regs.ADDR_CNT_LCT_LOST: count_lost = 0;
      regs.ADDR_CNT_FLUSHED: count_flushed = 0;
      regs.ADDR_CNT_BX0_ERROR: base_bx0_error = longint'(fast.bx0_errors);
      regs.ADDR_CNT_UPSET: begin
        count_upset = 0;
        upset_count_cleared_at = last_cycle;
      end
      default: begin
        if (addr >= regs.ADDR_CNT_TRANSITIONS) begin
          int index = addr - regs.ADDR_CNT_TRANSITIONS;
          count_transitions[index/PHASES][index%PHASES] = 0;
        end else if (addr >= regs.ADDR_CNT_BXN_ERROR)
          count_bxn_error[addr-regs.ADDR_CNT_BXN_ERROR] = 0;
        else if (addr >= regs.ADDR_CNT_FORMAT_ERROR)
          count_format_error[addr-regs.ADDR_CNT_FORMAT_ERROR] = 0;
        else if (addr >= regs.ADDR_CNT_CAPTURE_ERROR)
          count_capture_error[addr-regs.ADDR_CNT_CAPTURE_ERROR] = 0;
        else if (addr >= regs.ADDR_CNT_TOO_WIDE)
          base_too_wide[addr-regs.ADDR_CNT_TOO_WIDE] = longint'(fast.too_wide[addr-regs.ADDR_CNT_TOO_WIDE]);
        else
          base_glitch[addr-regs.ADDR_CNT_GLITCH] = longint'(fast.glitch[addr-regs.ADDR_CNT_GLITCH]);
      end
    endcase
  endfunction

  // configuration corrections seen in the design, counted and flagged as they happen
  function void add_upsets(int corrections);
    if (corrections <= 0) return;
    count_upset += longint'(corrections);
    upset_flag = 1;
  endfunction

  // Corrections in cycle at, reported later. A clear in effect from cycle 8c removes the corrections
  // of cycles before 8c and keeps those from 8c on, also when the model has passed 8c already.
  function void add_upsets_at(int corrections, longint at);
    if (corrections <= 0) return;
    if (at >= upset_count_cleared_at) count_upset += longint'(corrections);
    if (at >= upset_flag_cleared_at) upset_flag = 1;
  endfunction

  static function bit [31:0] saturated(longint count);
    if (count > longint'(32'hFFFF_FFFF)) return 32'hFFFF_FFFF;
    return 32'(count);
  endfunction

  function bit [31:0] status();
    bit [31:0] value = '0;
    value[regs.STATUS_BX0_ERROR] = fast.flag();
    value[regs.STATUS_UPSET] = upset_flag;
    value[regs.STATUS_SYNC_ERROR] = sync_flag;
    value[regs.STATUS_FORMAT_ERROR] = format_flag;
    return value;
  endfunction

  // register value after the last cycle() call
  function bit [31:0] read(int unsigned addr);
    int a = int'(addr);
    case (regs.kind(
        a
    ))
      regs.KIND_RW, regs.KIND_RO: begin
        if (a == regs.ADDR_STATUS) return status();
        return regs.settings_value(a, settings);
      end
      regs.KIND_COUNTER: return saturated(counter_value(a));
      default: return '0;
    endcase
  endfunction

  function longint counter_value(int addr);
    int strobe;
    case (addr)
      regs.ADDR_CNT_ALCT_IN: return count_segments_in[INPUT_ALCT];
      regs.ADDR_CNT_CLCT_IN: return count_segments_in[INPUT_CLCT];
      regs.ADDR_CNT_LCT_MATCHED: return count_sent[KIND_MATCHED];
      regs.ADDR_CNT_LCT_ALCT_ONLY: return count_sent[KIND_ALCT_ONLY];
      regs.ADDR_CNT_LCT_CLCT_ONLY: return count_sent[KIND_CLCT_ONLY];
      regs.ADDR_CNT_ALCT_UNMATCHED: return count_unmatched[INPUT_ALCT];
      regs.ADDR_CNT_CLCT_UNMATCHED: return count_unmatched[INPUT_CLCT];
      regs.ADDR_CNT_LCT_LOST: return count_lost;
      regs.ADDR_CNT_FLUSHED: return count_flushed;
      regs.ADDR_CNT_BX0_ERROR: return longint'(fast.bx0_errors) - base_bx0_error;
      regs.ADDR_CNT_UPSET: return count_upset;
      default: ;
    endcase
    if (addr >= regs.ADDR_CNT_TRANSITIONS) begin
      int index = addr - regs.ADDR_CNT_TRANSITIONS;
      return count_transitions[index/PHASES][index%PHASES];
    end
    if (addr >= regs.ADDR_CNT_BXN_ERROR) return count_bxn_error[addr-regs.ADDR_CNT_BXN_ERROR];
    if (addr >= regs.ADDR_CNT_FORMAT_ERROR)
      return count_format_error[addr-regs.ADDR_CNT_FORMAT_ERROR];
    if (addr >= regs.ADDR_CNT_CAPTURE_ERROR)
      return count_capture_error[addr-regs.ADDR_CNT_CAPTURE_ERROR];
    if (addr >= regs.ADDR_CNT_TOO_WIDE) begin
      strobe = addr - regs.ADDR_CNT_TOO_WIDE;
      if (strobe == STROBE_L1A || strobe == STROBE_TEST_PULSE) return 0;
      return longint'(fast.too_wide[strobe]) - base_too_wide[strobe];
    end
    strobe = addr - regs.ADDR_CNT_GLITCH;
    if (strobe == STROBE_L1A || strobe == STROBE_TEST_PULSE) return 0;
    return longint'(fast.glitch[strobe]) - base_glitch[strobe];
  endfunction

  // o_lct during BX bx
  function bit [63:0] expected_lct(longint bx);
    return output_of.exists(bx) ? output_of[bx] : '0;
  endfunction

  function bit flag_after(longint k);
    if (k < 0) return 0;
    return sync_flag_of.exists(k) ? sync_flag_of[k] : sync_flag;
  endfunction

  protected function bit [PIN_W-1:0] pin(int n, longint t);
    return pins_of[n].exists(t) ? pins_of[n][t] : '0;
  endfunction

  // one clock cycle with the pin values of cycle t
  function void cycle(bit [ALCT_WORD_W-1:0] alct, bit [CLCT_WORD_W-1:0] clct, bit bx0, bit bc_reset,
                      bit resync);
    longint t = last_cycle + 1;
    longint k = t / longint'(PHASES);
    int phase = int'(t % longint'(PHASES));
    last_cycle = t;

    // a write in effect from BX k removes the counts dated before it and keeps those of BX k on
    if (phase == 0) begin
      apply_writes(k);
      settings_of[k] = settings;
    end

    pins_of[INPUT_ALCT][t] = PIN_W'(alct);
    pins_of[INPUT_CLCT][t] = clct;
    for (int n = 0; n < NUM_INPUTS; n++)
    if (pin(n, t) != pin(n, t - 1)) count_transitions[n][phase]++;

    if (phase != 0) begin
      fast.step(int'(t), bx0, bc_reset, 1'b0, resync, 1'b0);
      return;
    end

    // BX k starts: LCTs sent, the BX counter of k - 1, then the steps dated to k
    clear_note();
    count_output(k);
    fast.settings  = settings.cfg.fast;
    fast.step(int'(t), bx0, bc_reset, 1'b0, resync, 1'b0);
    if (k >= 1) begin
      bit set = 0;
      bit format_set = 0;
      lia_ref_bx_t rec;
      if (flush_needed(settings_of[k-1], settings_of[k])) flush();
      match_bx(k);
      for (int n = 0; n < NUM_INPUTS; n++) capture(n, k - 1, set, format_set);
      void'(fast.get_bx(int'(k - 1), rec));
      if (fast.bx0_errors != bx0_errors_seen) set = 1;
      bx0_errors_seen = fast.bx0_errors;
      if (rec.resync) sync_clear = 1;
      sync_flag   = (sync_flag && !sync_clear) || set;
      format_flag = (format_flag && !format_clear) || format_set;
    end else begin
      sync_flag   = sync_flag && !sync_clear;
      format_flag = format_flag && !format_clear;
    end
    sync_clear = 0;
    format_clear = 0;
    sync_flag_of[k] = sync_flag;
    forget(k);
  endfunction

  protected function void count_output(longint k);
    lct_word_t word = expected_lct(k);
    if (word.lct0.valid) count_sent[kind_of(word.lct0)]++;
    if (word.lct1.valid) count_sent[kind_of(word.lct1)]++;
  endfunction

  static function int kind_of(lct_t lct);
    if (lct.quality == QUALITY_ALCT_ONLY) return KIND_ALCT_ONLY;
    if (lct.quality == QUALITY_CLCT_ONLY) return KIND_CLCT_ONLY;
    return KIND_MATCHED;
  endfunction

  protected function void forget(longint k);
    longint old = k - KEEP_BX;
    longint old_cycle = 8 * (k - 4);
    if (settings_of.exists(old)) settings_of.delete(old);
    if (output_of.exists(old)) output_of.delete(old);
    if (sync_flag_of.exists(old)) sync_flag_of.delete(old);
    if (fast.records.exists(int'(old))) fast.records.delete(int'(old));
    for (int n = 0; n < NUM_INPUTS; n++)
    for (longint c = old_cycle - 8; c < old_cycle; c++)
    if (pins_of[n].exists(c)) pins_of[n].delete(c);
  endfunction

  `include "lia_corr_ref_input.svh"
  `include "lia_corr_ref_match.svh"

endclass
