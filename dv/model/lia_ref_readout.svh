// one expected event; lint sees its members as unused because only other classes and modules read them
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class lia_ref_event;
  int index;
  int l1a_bx;
  int notice_cycle;
  int ready_bx;
  int first_bx;
  bit [23:0] l1a_number;
  bit [11:0] bxn;
  bit [11:0] chamber_id;
  bit overflow;
  bit lost;
  bit bx0_error;
  bit upset;
  int window;
  int pre_bins;
  bit [1:0] dump_mode;
  int first_bin;
  bit [671:0] hits[$];
  bit [31:0] lct[$];
  bit [6:0] slice_hits[$];
  bit lct_present[$];
  bit lct_free[$];
  bit [31:0] lct_final[$];
  bit [31:0] words[$];

  function bit complete();
    return overflow || (hits.size() == window);
  endfunction
endclass
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */

class lia_ref_readout;
  // the whole configuration is kept for callers, the model reads the readout fields
  /* verilator lint_off UNUSEDSIGNAL */
  lia_pkg::cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  int num_slices;

  // expected events in order, words H0 to T1
  bit [31:0] events[$][$];
  lia_ref_event info[$];

  // counters
  int count_l1a;
  int count_data;
  int count_overflow;
  int count_lost;
  int count_sent;

  // bins read before their LCT word was stored, those with a word, and those sent without it
  int lct_free_bins;
  int lct_free_words;
  int lct_free_missing;

  typedef struct {
    int bx;
    bit [31:0] word;
  } lct_write_t;

  // ring and history, by BX index
  protected bit [671:0] hits_history[int];
  protected bit [31:0] lct_history[int];
  protected lct_write_t lct_writes[int][$];

  // copy engine in use
  protected int engine_latency;
  protected int engine_window;
  protected int engine_pre_bins;
  protected bit [1:0] engine_dump_mode;
  protected int open_until;
  protected int next_slot;
  protected lia_ref_event active[$];

  // queue accounting
  protected int release_cycles[$];
  protected int released;
  protected bit lost_waiting;
  protected int last_bx;

  function new(int slices = 7);
    num_slices = slices;
    reset();
  endfunction

  function void reset();
    cfg = lia_pkg::CFG_DEFAULT;
    events.delete();
    info.delete();
    hits_history.delete();
    lct_history.delete();
    lct_writes.delete();
    active.delete();
    release_cycles.delete();
    count_l1a = 0;
    count_data = 0;
    count_overflow = 0;
    count_lost = 0;
    count_sent = 0;
    lct_free_bins = 0;
    lct_free_words = 0;
    lct_free_missing = 0;
    open_until = -1_000_000;
    next_slot = 0;
    released = 0;
    lost_waiting = 0;
    last_bx = -1;
    load_engine();
  endfunction

  function int effective_window(bit [lia_pkg::WINDOW_W-1:0] window);
    if (window == 0) return 1;
    if (window > 32) return 32;
    return int'(window);
  endfunction

  function int effective_pre_bins(bit [lia_pkg::WINDOW_W-1:0] window,
                                  bit [lia_pkg::PRE_BINS_W-1:0] pre_bins);
    int n = effective_window(window);
    if (int'(pre_bins) > n - 1) return n - 1;
    return int'(pre_bins);
  endfunction

  protected function void load_engine();
    engine_latency = int'(cfg.l1a_latency);
    engine_window = effective_window(cfg.window);
    engine_pre_bins = effective_pre_bins(cfg.window, cfg.pre_bins);
    engine_dump_mode = cfg.dump_mode;
  endfunction

  // the formatter accepted the last word of the head event in cycle t
  function void event_done(int t);
    release_cycles.push_back(t);
    count_sent++;
  endfunction

  // descriptors created and not yet released at the end of cycle t
  function int pending_at(int t);
    return count_until(t, 1'b1) - count_until(t, 1'b0);
  endfunction

  // notices (or releases) in cycles up to t; both lists are in time order
  protected function int count_until(int t, bit notices);
    int low = 0;
    int high = notices ? info.size() : release_cycles.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      int stamp = notices ? info[middle].notice_cycle : release_cycles[middle];
      if (stamp <= t) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function int pending_data();
    int n = 0;
    for (int i = released; i < info.size(); i++) if (!info[i].overflow) n++;
    return n;
  endfunction

  function bit [671:0] bin_hits(int b);
    if (b < 0 || !hits_history.exists(b)) return '0;
    return hits_history[b];
  endfunction

  function bit [31:0] bin_lct(int b);
    if (b < 0 || !lct_history.exists(b)) return '0;
    return lct_history[b];
  endfunction

  // the word sent on o_lct in BX at, which the ring stores as the LCT word of bin b
  function void lct_stored(int b, int at, bit [31:0] word);
    lct_write_t entry;
    entry.bx = at;
    entry.word = word;
    lct_writes[b].push_back(entry);
  endfunction

  // A bin read before its last LCT word is stored gets the word stored by then, zero when there is
  // none. Without writes given for it the word of step_bx is taken.
  protected function bit lct_free_at(int b, int read_bx, output bit [31:0] held);
    held = '0;
    if (b < 0 || !lct_writes.exists(b) || lct_writes[b][$].bx <= read_bx) return 0;
    foreach (lct_writes[b][i]) if (lct_writes[b][i].bx <= read_bx) held = lct_writes[b][i].word;
    return 1;
  endfunction

  // The specification lets such a bin lack its word or carry the final one. Each free bin takes the
  // choice that the seen event made, when it is one of these, and the event is formatted again.
  // Frames, word count and CRC are then compared as usual.
  function void match_free_lcts(int index, bit [31:0] seen[$]);
    lia_ref_event ev = info[index];
    int position = 4;
    bit [31:0] map;
    bit changed = 1'b0;
    if (ev.overflow || seen.size() < 4) return;
    map = seen[3];
    foreach (ev.lct[i]) begin
      bit [31:0] word = '0;
      if (map[i] && position < seen.size()) word = seen[position];
      if (map[i]) position++;
      if (!ev.lct_free[i]) continue;
      lct_free_bins++;
      if (present(ev.lct_final[i])) lct_free_words++;
      if (!map[i] && present(ev.lct_final[i])) lct_free_missing++;
      if (!map[i] && ev.lct_present[i]) begin
        ev.lct[i] = '0;
        ev.lct_present[i] = 1'b0;
        changed = 1'b1;
      end else if (map[i] && word != ev.lct[i] && word == ev.lct_final[i]) begin
        ev.lct[i] = word;
        ev.lct_present[i] = 1'b1;
        changed = 1'b1;
      end
    end
    if (changed) format_event(ev);
  endfunction

  static function bit present(bit [31:0] word);
    return word[0] | word[16];
  endfunction

  function bit [6:0] slice_mask_of(bit [671:0] hits);
    bit [6:0] mask = '0;
    for (int s = 0; s < num_slices; s++) mask[s] = |hits[96*s+:96];
    return mask;
  endfunction

  // slices holding a wire group within two of a valid key
  function bit [6:0] local_slices(lia_ref_event ev);
    bit [6:0] mask = '0;
    int wire_groups = 16 * num_slices;
    foreach (ev.lct[i]) begin
      for (int half = 0; half < 2; half++) begin
        int key = int'(ev.lct[i][16*half+4+:7]);
        if (!ev.lct[i][16*half]) continue;
        for (int wg = key - 2; wg <= key + 2; wg++)
        if (wg >= 0 && wg < wire_groups) mask[wg/16] = 1'b1;
      end
    end
    return mask;
  endfunction

  function void format_event(lia_ref_event ev);
    bit [31:0] w[$];
    bit [31:0] map = '0;
    bit [6:0] selected;
    w.push_back({4'hA, 4'h0, ev.l1a_number});
    w.push_back({4'hB, 4'h0, ev.chamber_id, ev.bxn});
    w.push_back({
                4'hC,
                ev.dump_mode,
                5'(ev.pre_bins),
                6'(ev.window),
                11'h0,
                ev.upset,
                ev.bx0_error,
                ev.lost,
                ev.overflow
                });
    if (!ev.overflow) begin
      foreach (ev.lct_present[i]) map[i] = ev.lct_present[i];
      w.push_back(map);
      foreach (ev.lct[i]) if (ev.lct_present[i]) w.push_back(ev.lct[i]);
      case (ev.dump_mode)
        lia_pkg::DUMP_NONE:  selected = '0;
        lia_pkg::DUMP_LOCAL: selected = local_slices(ev);
        default:             selected = '1;
      endcase
      foreach (ev.hits[i]) begin
        bit [6:0] mask = selected & ev.slice_hits[i];
        if (mask == 0) continue;
        w.push_back({4'hD, 7'h0, 5'(i), 9'h0, mask});
        for (int s = 0; s < 7; s++) begin
          if (!mask[s]) continue;
          for (int k = 0; k < 3; k++) w.push_back(ev.hits[i][96*s+32*k+:32]);
        end
      end
    end
    w.push_back({4'hE, 12'h0, 16'(w.size() + 2)});
    w.push_back(lia_ref_crc::crc32(w));
    ev.words = w;
    events[ev.index] = w;
  endfunction

  // H1 carries the chamber ID that the caller takes from the span in which H1 is formed
  function void set_chamber_id(int index, bit [11:0] chamber_id);
    if (info[index].chamber_id == chamber_id && info[index].words.size() > 0) return;
    info[index].chamber_id = chamber_id;
    format_event(info[index]);
  endfunction

  // Steps the copy engine through BX m+1. The hits and LCT word of BX m enter the history, the
  // notice of an L1A dated BX m arrives in cycle 8m+12 and bin m-L-P is read. The caller sets cfg
  // to the configuration in effect during BX m+1. A caller that gives the BX in which the LCT word
  // of BX m is stored, here or through lct_stored, gets it only in bins read from that BX on.
  function void step_bx(int m, bit [671:0] hits_m, bit [31:0] lct_word_pretrig_m,
                        lia_ref_bx_t rec_m, bit upset_flag, int lct_stored_bx = -1);
    int k = m + 1;
    int notice = 8 * m + 12;
    int bin;
    bit wanted;
    lia_ref_event still[$];
    bit [31:0] no_words[$];

    if (m != last_bx + 1) $error("lia_ref_readout: BX %0d stepped after %0d", m, last_bx);
    last_bx = m;
    hits_history[m] = hits_m;
    lct_history[m] = lct_word_pretrig_m;
    if (lct_stored_bx >= 0) lct_stored(m, lct_stored_bx, lct_word_pretrig_m);
    if (hits_history.exists(m - 1100)) hits_history.delete(m - 1100);
    if (lct_history.exists(m - 1100)) lct_history.delete(m - 1100);
    if (lct_writes.exists(m - 1100)) lct_writes.delete(m - 1100);

    if (open_until < k) load_engine();

    // notice
    if (rec_m.l1a) begin
      lia_ref_event ev;
      int pending;
      count_l1a++;
      while (release_cycles.size() > released && release_cycles[released] < notice) released++;
      pending = info.size() - released;
      if (pending >= 32) begin
        count_lost++;
        lost_waiting = 1'b1;
      end else begin
        ev = new();
        ev.index = info.size();
        ev.l1a_bx = m;
        ev.notice_cycle = notice;
        ev.l1a_number = 24'(rec_m.l1a_number);
        ev.bxn = 12'(rec_m.bxn);
        ev.bx0_error = rec_m.bx0_error_flag;
        ev.upset = upset_flag;
        ev.lost = lost_waiting;
        lost_waiting = 1'b0;
        ev.window = engine_window;
        ev.pre_bins = engine_pre_bins;
        ev.dump_mode = engine_dump_mode;
        ev.first_bx = m - engine_latency - engine_pre_bins;
        ev.first_bin = -1;
        ev.overflow = (pending_data() >= 8);
        info.push_back(ev);
        events.push_back(no_words);
        if (ev.overflow) begin
          count_overflow++;
          ev.ready_bx = k;
          format_event(ev);
        end else begin
          count_data++;
          active.push_back(ev);
          if (m + engine_window > open_until) open_until = m + engine_window;
        end
      end
    end

    // bin read
    bin = m - engine_latency - engine_pre_bins;
    wanted = 1'b0;
    foreach (active[i])
    if (bin >= active[i].first_bx && bin < active[i].first_bx + active[i].window) wanted = 1'b1;
    if (wanted) begin
      foreach (active[i]) begin
        lia_ref_event ev = active[i];
        bit [31:0] held;
        bit free;
        if (bin < ev.first_bx || bin >= ev.first_bx + ev.window) continue;
        if (bin == ev.first_bx) ev.first_bin = next_slot;
        free = lct_free_at(bin, k, held);
        ev.hits.push_back(bin_hits(bin));
        ev.lct.push_back(free ? held : bin_lct(bin));
        ev.slice_hits.push_back(slice_mask_of(bin_hits(bin)));
        ev.lct_present.push_back(present(ev.lct[$]));
        ev.lct_free.push_back(free);
        ev.lct_final.push_back(bin_lct(bin));
        if (ev.complete()) begin
          ev.ready_bx = k;
          format_event(ev);
        end
      end
      next_slot = (next_slot + 1) % 256;
    end
    foreach (active[i]) if (!active[i].complete()) still.push_back(active[i]);
    active = still;
  endfunction

endclass
