class lia_ref_trigger;

  localparam int MAX_CHANNELS = 672;
  localparam int MAX_KEYS = 112;
  localparam int SAMPLE_HISTORY = 32;
  localparam int KEEP_BX = 1024;
  localparam int ENV_COLLISION = 0;
  localparam int ENV_ACCEL = 1;
  localparam int SETTINGS_BITS = 3 * 42 + 14 + 60 + 12;

  lia_ref_cfg cfg;

  // input conditioning state
  protected bit [MAX_CHANNELS-1:0] pin_history[SAMPLE_HISTORY];
  protected bit [MAX_CHANNELS-1:0] delayed_history[SAMPLE_HISTORY];
  protected bit [MAX_CHANNELS-1:0] filtered_history[SAMPLE_HISTORY];
  protected bit [MAX_CHANNELS-1:0] edge_accumulator;
  protected bit [MAX_CHANNELS-1:0] qualified_accumulator;
  protected bit [MAX_CHANNELS-1:0] late_edges[4];
  protected bit [MAX_CHANNELS-1:0] seen_low;
  protected bit [MAX_CHANNELS-1:0] automask_bits;
  protected int hot_count[MAX_CHANNELS];
  protected int remaining[MAX_CHANNELS];
  protected int half_window_end;
  protected int inject_pending_bx;
  protected int last_cycle;

  // per-BX results, trimmed to the last KEEP_BX BX
  bit [MAX_CHANNELS-1:0] raw_edges[int];
  bit [MAX_CHANNELS-1:0] qualified_edges[int];
  bit [MAX_CHANNELS-1:0] hit_vectors[int];
  bit [MAX_CHANNELS-1:0] stretched_vectors[int];
  bit [MAX_CHANNELS-1:0] automask_for_bx[int];
  bit injected_bx[int];
  int automasked_in_bx[int];
  int bxn_of[int];

  // pattern finder state
  protected int previous_count[MAX_KEYS];
  protected int previous_survivor[MAX_KEYS];
  bit [MAX_KEYS-1:0] pretrig_keys[int];
  protected bit [31:0] word_at_output[int];
  protected int pretrig_at_output[int];
  protected int last_pattern_bx;
  protected bit [SETTINGS_BITS-1:0] settings_before;
  bit settings_changed[int];

  // totals as found
  int pretrig_bx_count;
  int lct_count;
  int automasked_count;
  int look_back_skipped;

  // The counters take a pre-trigger of BX n in BX n + 2 and an LCT in its BX on o_lct. These counts
  // follow them at the start of each BX, so that a clear in BX B keeps what is counted from BX B on.
  int pretrig_counted;
  int lct_counted;

  function new(lia_ref_cfg configuration);
    cfg = configuration;
    reset();
  endfunction

  function void reset();
    foreach (pin_history[i]) begin
      pin_history[i] = '0;
      delayed_history[i] = '0;
      filtered_history[i] = '0;
    end
    edge_accumulator = '0;
    qualified_accumulator = '0;
    foreach (late_edges[i]) late_edges[i] = '0;
    seen_low = '0;
    automask_bits = '0;
    foreach (hot_count[c]) begin
      hot_count[c] = 0;
      remaining[c] = 0;
    end
    foreach (previous_count[k]) begin
      previous_count[k] = 0;
      previous_survivor[k] = 0;
    end
    half_window_end = half_window_length();
    inject_pending_bx = -1;
    last_cycle = -1;
    last_pattern_bx = -1;
    settings_before = settings();
    settings_changed.delete();
    raw_edges.delete();
    qualified_edges.delete();
    hit_vectors.delete();
    stretched_vectors.delete();
    automask_for_bx.delete();
    injected_bx.delete();
    automasked_in_bx.delete();
    bxn_of.delete();
    pretrig_keys.delete();
    word_at_output.delete();
    pretrig_at_output.delete();
    pretrig_bx_count = 0;
    lct_count = 0;
    pretrig_counted = 0;
    lct_counted = 0;
    automasked_count = 0;
    look_back_skipped = 0;
  endfunction

  // geometry
  function int num_channels();
    return 96 * cfg.num_slices;
  endfunction

  function int num_keys();
    return 16 * cfg.num_slices;
  endfunction

  static function int channel_of(int wire_group, int layer);
    return ((wire_group / 16) * 6 + layer) * 16 + (wire_group % 16);
  endfunction

  function bit [MAX_CHANNELS-1:0] chamber_channels();
    bit [MAX_CHANNELS-1:0] result = '0;
    for (int c = 0; c < num_channels(); c++) result[c] = 1'b1;
    return result;
  endfunction

  // the undated trigger settings, whose change frees the LCTs pre-triggered just before it
  function bit [SETTINGS_BITS-1:0] settings();
    bit [SETTINGS_BITS-1:0] result = '0;
    int at = 0;
    foreach (cfg.phase_delay[g]) begin
      result[at+:3] = cfg.phase_delay[g];
      at += 3;
    end
    result[at+:14] = {
      cfg.cfg.filter_width, cfg.cfg.stretch, cfg.cfg.lockout, cfg.cfg.drift_delay
    };
    at += 14;
    result[at+:60] = {cfg.cfg.collision_envelope, cfg.cfg.accel_envelope};
    at += 60;
    result[at+:12] = {
      cfg.cfg.pretrig_threshold,
      cfg.cfg.valid_threshold,
      2'(cfg.cfg.trig_mode),
      2'(cfg.cfg.pref_mode),
      cfg.cfg.ghost_distance
    };
    return result;
  endfunction

  // clamped settings
  static function int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function int filter_width();
    return clamp(int'(cfg.cfg.filter_width), 1, 8);
  endfunction

  function int stretch_length();
    return clamp(int'(cfg.cfg.stretch), 1, 15);
  endfunction

  function int lockout_length();
    return clamp(int'(cfg.cfg.lockout), 1, 3);
  endfunction

  function int half_window_length();
    int half = int'(cfg.cfg.automask_window) >> 1;
    return (half < 1) ? 1 : half;
  endfunction

  // cycle step with the pin values of cycle t, called for t = 0, 1, 2, ... in order;
  // configuration that takes effect in cycle t must be applied before the call
  function void step(int t, bit [MAX_CHANNELS-1:0] wire_pins);
    int bx = t / 8;
    if (t != last_cycle + 1) $fatal(1, "trigger model stepped out of order at cycle %0d", t);
    last_cycle = t;
    if (t % 8 == 0 && bx >= 1) finish_bx(bx - 1);
    if (t % 8 == 0) count_bx(bx);
    condition_sample(t, wire_pins);
    if (t % 8 == 7) close_edges(bx);
  endfunction

  protected function void count_bx(int bx);
    if (pretrig_keys.exists(bx - 2) && pretrig_keys[bx-2] != '0) pretrig_counted++;
    if (word_at_output.exists(bx))
      lct_counted += int'(word_at_output[bx][0]) + int'(word_at_output[bx][16]);
  endfunction

  protected function void condition_sample(int t, bit [MAX_CHANNELS-1:0] wire_pins);
    bit [MAX_CHANNELS-1:0] delayed;
    bit [MAX_CHANNELS-1:0] filtered;
    bit [MAX_CHANNELS-1:0] previous;
    bit [MAX_CHANNELS-1:0] edges;
    int width = filter_width();

    // Each delayed sample keeps the phase delay of its own cycle, and the filter runs over the kept
    // samples with the width of cycle t, so a change acts from the first sample of its BX.
    pin_history[t%SAMPLE_HISTORY] = wire_pins & chamber_channels();
    delayed = '0;
    for (int g = 0; g < 6 * cfg.num_slices; g++) begin
      int delay = int'(cfg.phase_delay[g]);
      if (t - delay >= 0) delayed[16*g+:16] = pin_history[(t-delay)%SAMPLE_HISTORY][16*g+:16];
    end
    delayed_history[t%SAMPLE_HISTORY] = delayed;
    filtered = delayed;
    for (int i = 1; i < width; i++) begin
      if (t - i >= 0) filtered &= delayed_history[(t-i)%SAMPLE_HISTORY];
      else filtered = '0;
    end

    // edges and lockout on the delayed samples
    previous = (t >= 1) ? filtered_history[(t-1)%SAMPLE_HISTORY] : '0;
    edges = filtered & ~previous;
    filtered_history[t%SAMPLE_HISTORY] = filtered;
    edge_accumulator |= edges;
    if (t % 8 < 4) qualified_accumulator |= edges & quiet_before(t);
    else late_edges[t%4] = edges;
    seen_low |= ~filtered;
  endfunction

  // channels whose filtered level was low at all 8 K delayed samples before a
  protected function bit [MAX_CHANNELS-1:0] quiet_before(int a);
    bit [MAX_CHANNELS-1:0] recent_high = '0;
    for (int i = 1; i <= 8 * lockout_length(); i++)
    if (a - i >= 0) recent_high |= filtered_history[(a-i)%SAMPLE_HISTORY];
    return ~recent_high;
  endfunction

  // end of the delayed samples of BX bx: raw edges and automatic detection
  protected function void close_edges(int bx);
    bit [MAX_CHANNELS-1:0] previous_bits = automask_bits;
    int newly = 0;
    raw_edges[bx] = edge_accumulator;
    qualified_edges[bx] = qualified_accumulator;
    automask_for_bx[bx] = automask_bits;
    edge_accumulator = '0;
    qualified_accumulator = '0;

    // counting goes on while detection is off, and an edge masks when it brings the count to the
    // threshold
    if (raw_edges[bx] != '0) begin
      for (int c = 0; c < num_channels(); c++) begin
        if (raw_edges[bx][c] && hot_count[c] < 63) begin
          hot_count[c]++;
          if (cfg.cfg.automask_enable && cfg.cfg.hot_threshold != 0
              && hot_count[c] == int'(cfg.cfg.hot_threshold))
            automask_bits[c] = 1'b1;
        end
      end
    end

    if (bx == half_window_end - 1) begin
      if (cfg.cfg.automask_enable) automask_bits |= ~seen_low & chamber_channels();
      seen_low = '0;
      foreach (hot_count[c]) hot_count[c] = 0;
      half_window_end = bx + 1 + half_window_length();
    end

    for (int c = 0; c < num_channels(); c++) if (automask_bits[c] && !previous_bits[c]) newly++;
    automasked_in_bx[bx] = newly;
    automasked_count += newly;
  endfunction

  // clear by the AUTOMASK registers, acting on BX not yet closed
  function void clear_automask(bit [MAX_CHANNELS-1:0] bits);
    automask_bits &= ~bits;
  endfunction

  function bit [MAX_CHANNELS-1:0] automask_state();
    return automask_bits;
  endfunction

  function void fire_inject(int k);
    inject_pending_bx = k + 1 + int'(cfg.cfg.inject_delay);
  endfunction

  // record of BX m from the fast control model, needed before step(8m+16)
  function void set_bx(int m, int bxn, bit test_pulse);
    bxn_of[m] = bxn;
    if (test_pulse && cfg.cfg.inject_on_test_pulse && cfg.cfg.inject_mode != lia_pkg::INJECT_OFF)
      inject_pending_bx = m + 1 + int'(cfg.cfg.inject_delay);
  endfunction

  function bit [MAX_CHANNELS-1:0] inject_vector();
    bit [MAX_CHANNELS-1:0] result = '0;
    if (cfg.cfg.inject_mode == lia_pkg::INJECT_PATTERN)
      return cfg.inject_pattern & chamber_channels();
    for (int s = 0; s < cfg.num_slices; s++) begin
      if (cfg.cfg.inject_slices[s]) begin
        int key = 16 * s + int'(cfg.cfg.inject_key);
        for (int layer = 0; layer < 6; layer++) begin
          int offset = 0;
          int wire_group;
          if (cfg.cfg.inject_mode == lia_pkg::INJECT_COLLISION) begin
            case (layer)
              0: offset = -2;
              1: offset = -1;
              4: offset = 1;
              5: offset = 2;
              default: offset = 0;
            endcase
          end
          wire_group = key + offset;
          if (wire_group >= 0 && wire_group < num_keys())
            result[channel_of(wire_group, layer)] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // masks, injector and one-shots of BX bx, with the configuration of BX bx+1
  protected function void finish_bx(int bx);
    bit [MAX_CHANNELS-1:0] mask;
    bit [MAX_CHANNELS-1:0] hits;
    bit [MAX_CHANNELS-1:0] qualified;
    bit [MAX_CHANNELS-1:0] stretched = '0;
    bit fire;
    int length = stretch_length();

    // a change of the settings in effect from BX bx + 1
    if (settings() != settings_before) settings_changed[bx+1] = 1;
    settings_before = settings();

    // edges of phases 4 to 7 take the lockout of BX bx + 1, and their look-back is still kept
    for (int a = 8 * bx + 4; a < 8 * bx + 8; a++)
    qualified_edges[bx] |= late_edges[a%4] & quiet_before(a);

    mask = cfg.hot_mask | automask_for_bx[bx];
    if (cfg.cfg.mask_all) mask = '1;
    fire = (inject_pending_bx == bx) && (cfg.cfg.inject_mode != lia_pkg::INJECT_OFF);
    if (inject_pending_bx == bx) inject_pending_bx = -1;
    if (fire) begin
      hits = inject_vector() & ~mask;
      qualified = hits;
    end else begin
      hits = raw_edges[bx] & ~mask & chamber_channels();
      qualified = hits & qualified_edges[bx];
    end
    for (int c = 0; c < num_channels(); c++) begin
      if (mask[c]) remaining[c] = 0;
      else if (qualified[c]) remaining[c] = length;
      else if (remaining[c] > 0) remaining[c]--;
      stretched[c] = (remaining[c] > 0);
    end
    hit_vectors[bx] = hits;
    stretched_vectors[bx] = stretched;
    injected_bx[bx] = fire;
    pattern_bx(bx, stretched);
    trim(bx);
  endfunction

  protected function void trim(int bx);
    int old = bx - KEEP_BX;
    if (old < 0) return;
    raw_edges.delete(old);
    qualified_edges.delete(old);
    hit_vectors.delete(old);
    stretched_vectors.delete(old);
    automask_for_bx.delete(old);
    injected_bx.delete(old);
    automasked_in_bx.delete(old);
    pretrig_keys.delete(old);
    word_at_output.delete(old);
    pretrig_at_output.delete(old);
    settings_changed.delete(old);
    bxn_of.delete(old);
  endfunction

  // envelope layer bits of every key, bit k of result[layer]
  function void layer_bits(bit [MAX_CHANNELS-1:0] stretched, int envelope,
                           output bit [MAX_KEYS-1:0] bits[6]);
    for (int layer = 0; layer < 6; layer++) begin
      bit [MAX_KEYS+1:0] row = '0;
      bit [4:0] mask;
      for (int s = 0; s < cfg.num_slices; s++) row[16*s+:16] = stretched[(6*s+layer)*16+:16];
      mask = (envelope == ENV_COLLISION) ? cfg.cfg.collision_envelope[layer] :
          cfg.cfg.accel_envelope[layer];
      bits[layer] = '0;
      for (int o = -2; o <= 2; o++) begin
        if (mask[o+2]) begin
          bit [MAX_KEYS-1:0] shifted = MAX_KEYS'((o >= 0) ? (row >> o) : (row << (-o)));
          bits[layer] |= shifted;
        end
      end
    end
  endfunction

  // pattern finder, validation, ghost cancellation and sort for the stretched hits of BX bx
  function void pattern_bx(int bx, bit [MAX_CHANNELS-1:0] stretched);
    bit [MAX_KEYS-1:0] collision_bits[6];
    bit [MAX_KEYS-1:0] accel_bits[6];
    int count_collision[MAX_KEYS];
    int count_accel[MAX_KEYS];
    bit [MAX_KEYS-1:0] pretrig = '0;
    bit candidate[MAX_KEYS];
    int layers[MAX_KEYS];
    bit accel[MAX_KEYS];
    int survivor[MAX_KEYS];
    bit survivor_accel[MAX_KEYS];
    int keys = num_keys();
    int pretrig_threshold = clamp(int'(cfg.cfg.pretrig_threshold), 1, 7);
    int valid_threshold = clamp(int'(cfg.cfg.valid_threshold), 1, 7);
    int drift = int'(cfg.cfg.drift_delay);
    int ghost = int'(cfg.cfg.ghost_distance);
    bit use_collision;
    bit use_accel;
    bit allow_collision;
    bit allow_accel;
    int pretrig_bx = bx - drift;
    int best[2];
    int best_rank[2];
    bit [31:0] word = '0;
    bit look_back;

    if (bx != last_pattern_bx + 1) $fatal(1, "pattern model stepped out of order at BX %0d", bx);
    last_pattern_bx = bx;

    // layer counts
    layer_bits(stretched, ENV_COLLISION, collision_bits);
    layer_bits(stretched, ENV_ACCEL, accel_bits);
    for (int k = 0; k < MAX_KEYS; k++) begin
      count_collision[k] = 0;
      count_accel[k] = 0;
      if (k < keys) begin
        for (int layer = 0; layer < 6; layer++) begin
          count_collision[k] += collision_bits[layer][k];
          count_accel[k] += accel_bits[layer][k];
        end
      end
    end

    // pre-trigger
    use_collision = cfg.cfg.trig_mode != lia_pkg::TRIG_ACCEL_ONLY;
    use_accel = cfg.cfg.trig_mode == lia_pkg::TRIG_EITHER ||
        cfg.cfg.trig_mode == lia_pkg::TRIG_ACCEL_ONLY;
    for (int k = 0; k < keys; k++) begin
      int count = 0;
      if (use_collision && count_collision[k] > count) count = count_collision[k];
      if (use_accel && count_accel[k] > count) count = count_accel[k];
      pretrig[k] = count >= pretrig_threshold && previous_count[k] < pretrig_threshold &&
          !(cfg.cfg.trig_mode == lia_pkg::TRIG_ACCEL_VETO && count_accel[k] >= pretrig_threshold);
      previous_count[k] = count;
    end
    pretrig_keys[bx] = pretrig;
    if (pretrig != '0) pretrig_bx_count++;

    // validation after the drift delay
    allow_collision = use_collision && cfg.cfg.pref_mode != lia_pkg::PREF_IGNORE_COLL;
    allow_accel = use_accel && cfg.cfg.pref_mode != lia_pkg::PREF_IGNORE_ACCEL;
    for (int k = 0; k < MAX_KEYS; k++) begin
      candidate[k] = 0;
      layers[k] = 0;
      accel[k] = 0;
      if (pretrig_bx >= 0 && pretrig_keys.exists(pretrig_bx) && pretrig_keys[pretrig_bx][k]) begin
        if (allow_collision && allow_accel) begin
          if (count_accel[k] > count_collision[k] ||
              (count_accel[k] == count_collision[k] && cfg.cfg.pref_mode == lia_pkg::PREF_ACCEL)) begin
            layers[k] = count_accel[k];
            accel[k]  = 1;
          end else begin
            layers[k] = count_collision[k];
          end
        end else if (allow_collision) begin
          layers[k] = count_collision[k];
        end else if (allow_accel) begin
          layers[k] = count_accel[k];
          accel[k]  = 1;
        end
        candidate[k] = (allow_collision || allow_accel) && layers[k] >= valid_threshold;
      end
    end

    // ghost cancellation against the same and the previous BX, which is skipped for the
    // pre-triggers of the first BX of new settings
    look_back = !settings_changed.exists(pretrig_bx);
    for (int k = 0; k < MAX_KEYS; k++) begin
      survivor[k] = 0;
      survivor_accel[k] = 0;
      if (candidate[k]) begin
        bit suppressed = 0;
        bit by_previous = 0;
        for (int j = k - ghost; j <= k + ghost; j++) begin
          if (j < 0 || j >= MAX_KEYS) continue;
          if (j != k && candidate[j] && (layers[j] > layers[k] || (layers[j] == layers[k] && j > k)))
            suppressed = 1;
          if (previous_survivor[j] != 0 && previous_survivor[j] >= layers[k]) by_previous = 1;
        end
        if (by_previous && !look_back && !suppressed) look_back_skipped++;
        if (by_previous && look_back) suppressed = 1;
        if (!suppressed) begin
          survivor[k] = layers[k];
          survivor_accel[k] = accel[k];
        end
      end
    end
    foreach (previous_survivor[k]) previous_survivor[k] = survivor[k];

    // best two by layers, preference and key
    best = '{-1, -1};
    best_rank = '{-1, -1};
    for (int k = 0; k < MAX_KEYS; k++) begin
      if (survivor[k] != 0) begin
        bit preferred = (cfg.cfg.pref_mode == lia_pkg::PREF_COLLISION && !survivor_accel[k]) ||
            (cfg.cfg.pref_mode == lia_pkg::PREF_ACCEL && survivor_accel[k]);
        int rank = survivor[k] * 256 + int'(preferred) * 128 + k;
        if (rank > best_rank[0]) begin
          best[1] = best[0];
          best_rank[1] = best_rank[0];
          best[0] = k;
          best_rank[0] = rank;
        end else if (rank > best_rank[1]) begin
          best[1] = k;
          best_rank[1] = rank;
        end
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (best[i] >= 0) begin
        lia_pkg::lct_t lct;
        int k = best[i];
        lct.bxn = '0;
        lct.key = 7'(k % 128);
        lct.accel = survivor_accel[k];
        lct.quality = (survivor[k] >= 4) ? 2'(survivor[k] - 3) : 2'd0;
        lct.valid = 1'b1;
        word[16*i+:16] = lct;
        lct_count++;
      end
    end
    word_at_output[bx+4] = word;
    pretrig_at_output[bx+4] = pretrig_bx;
  endfunction

  function int bxn_at(int m);
    if (bxn_of.exists(m)) return bxn_of[m];
    return (cfg.cfg.orbit_length > 1) ? m % int'(cfg.cfg.orbit_length) : 0;
  endfunction

  // expected o_lct during BX m, and the pre-trigger BX of its LCTs
  function bit get_lct(int m, output bit [31:0] word, output int pretrig_bx);
    word = '0;
    pretrig_bx = m - 4 - int'(cfg.cfg.drift_delay);
    if (m < 4) return 1;
    if (!word_at_output.exists(m)) return 0;
    word = word_at_output[m];
    pretrig_bx = pretrig_at_output[m];
    for (int i = 0; i < 2; i++) if (word[16*i]) word[16*i+11+:5] = 5'(bxn_at(pretrig_bx));
    return 1;
  endfunction

  // H(m) and E(m) once BX m+1 has started
  function bit get_hits(int m, output bit [MAX_CHANNELS-1:0] hits,
                        output bit [MAX_CHANNELS-1:0] raw);
    hits = '0;
    raw  = '0;
    if (!hit_vectors.exists(m)) return 0;
    hits = hit_vectors[m];
    raw  = raw_edges[m];
    return 1;
  endfunction

  function bit get_stretched(int m, output bit [MAX_CHANNELS-1:0] stretched);
    stretched = '0;
    if (!stretched_vectors.exists(m)) return 0;
    stretched = stretched_vectors[m];
    return 1;
  endfunction

endclass
