  // one-shots, patterns and pre-trigger of aligned BX j, once BX j + 3 has ended
  protected function void find_bx(longint j);
    lia_clct_ref_settings_t s = settings_at(j + 3);
    plane_t persisted_hits = persist_bx(j, s);
    bit [MAX_HALF_STRIPS-1:0] layer_bits[NUM_PATTERNS][NUM_LAYERS];
    key_counts_t counts = '0;
    key_patterns_t patterns = '0;
    bit [MAX_HALF_STRIPS-1:0] qualified = '0;
    int threshold = clamp(int'(s.cfg.pretrig_threshold), 1, NUM_LAYERS + 1);
    int minimum = int'(s.cfg.pretrig_min_pattern);

    // layer bits: OR over the offsets of each layer mask
    for (int n = 0; n < NUM_PATTERNS; n++) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        bit [MAX_HALF_STRIPS-1:0] row = persisted_hits[layer];
        layer_bits[n][layer] = '0;
        for (int o = -PATTERN_REACH; o <= PATTERN_REACH; o++) begin
          if (s.cfg.patterns[n][layer][o+PATTERN_REACH])
            layer_bits[n][layer] |= (o >= 0) ? (row >> o) : (row << (-o));
        end
      end
    end

    // best pattern per key, the higher number among equal counts
    for (int k = 0; k < num_half_strips(); k++) begin
      int best = 0;
      int best_pattern = 0;
      for (int n = 0; n < NUM_PATTERNS; n++) begin
        int count = 0;
        for (int layer = 0; layer < NUM_LAYERS; layer++) count += int'(layer_bits[n][layer][k]);
        if (count >= best) begin
          best = count;
          best_pattern = n;
        end
      end
      counts[k] = LAYERS_W'(best);
      patterns[k] = PATTERN_W'(best_pattern);
      qualified[k] = best >= threshold && best_pattern >= minimum;
    end
    best_count_of[j] = counts;
    best_pattern_of[j] = patterns;

    // pre-trigger on the first BX that qualifies
    pretrig_of[j] = qualified & ~qualified_previous;
    qualified_previous = qualified;
  endfunction

  // ring, validation, ghost cancellation and sort of validation BX v, once BX v + 4 has ended
  protected function void validate_bx(longint v);
    lia_clct_ref_settings_t s = settings_at(v + 4);
    lia_ref_bx_t record;
    int drift = int'(s.cfg.drift_delay);
    int ghost = int'(s.cfg.ghost_distance);
    int threshold = clamp(int'(s.cfg.valid_threshold), 1, NUM_LAYERS + 1);
    int minimum = int'(s.cfg.valid_min_pattern);
    int write_entry = int'(v % longint'(RING_ENTRIES));
    int read_entry = int'((v - longint'(drift)) & longint'(RING_ENTRIES - 1));
    bit [MAX_HALF_STRIPS-1:0] keys;
    bit [CLCT_BXN_W-1:0] bxn;
    int rank[MAX_HALF_STRIPS];
    int survivor[MAX_HALF_STRIPS];
    int best[2] = '{-1, -1};
    clct_t clct[2];
    int valid_count = 0;

    if (!fast.get_bx(int'(v), record)) $fatal(1, "cathode model has no BX counter of BX %0d", v);

    // write this BX's entry before the read, so a drift delay of 0 reads it at once
    if (ring_keys[write_entry] != '0) count_skipped++;
    ring_keys[write_entry] = pretrig_of[v];
    ring_bxn[write_entry] = CLCT_BXN_W'(record.bxn);
    keys = ring_keys[read_entry];
    bxn = ring_bxn[read_entry];
    ring_keys[read_entry] = '0;

    // candidates on the counts of v
    for (int k = 0; k < MAX_HALF_STRIPS; k++) begin
      int layers = int'(best_count_of[v][k]);
      int pattern = int'(best_pattern_of[v][k]);
      rank[k] = -1;
      if (k < num_half_strips() && keys[k] && layers >= threshold && pattern >= minimum)
        rank[k] = layers * 8 + pattern;
    end

    // ghost cancellation against this BX and the survivors of the previous one
    for (int k = 0; k < MAX_HALF_STRIPS; k++) begin
      bit suppressed = 0;
      bit by_previous = 0;
      survivor[k] = -1;
      if (rank[k] < 0) continue;
      for (int other = k - ghost; other <= k + ghost; other++) begin
        if (other < 0 || other >= MAX_HALF_STRIPS) continue;
        if (other != k && rank[other] >= 0 &&
            (rank[other] > rank[k] || (rank[other] == rank[k] && other > k)))
          suppressed = 1;
        if (survivor_rank[other] >= 0 && survivor_rank[other] >= rank[k]) by_previous = 1;
      end
      if (by_previous && !suppressed && s.cfg != settings_at(v + 3).cfg) look_back_after_change++;
      if (by_previous) suppressed = 1;
      if (!suppressed) survivor[k] = rank[k];
    end
    survivor_rank = survivor;

    // best two by rank, then key
    for (int k = 0; k < MAX_HALF_STRIPS; k++) begin
      if (survivor[k] < 0) continue;
      if (best[0] < 0 || survivor[k] >= survivor[best[0]]) begin
        best[1] = best[0];
        best[0] = k;
      end else if (best[1] < 0 || survivor[k] >= survivor[best[1]]) begin
        best[1] = k;
      end
    end
    for (int i = 0; i < 2; i++) begin
      clct[i] = '0;
      if (best[i] >= 0) begin
        clct[i].valid = 1'b1;
        clct[i].layers = LAYERS_W'(survivor[best[i]] / 8);
        clct[i].pattern = PATTERN_W'(survivor[best[i]] % 8);
        clct[i].key = CLCT_KEY_W'(best[i]);
        clct[i].bxn = bxn;
        valid_count++;
      end
    end

    // on o_clct throughout BX v + 6
    last_validated = v;
    if (valid_count > 0) begin
      output_of[v+longint'(CLCT_OUTPUT_DELAY)] = {clct[1], clct[0]};
      clcts_of[v+longint'(CLCT_OUTPUT_DELAY)] = valid_count;
    end
  endfunction

  // o_clct throughout BX bx
  function bit [39:0] expected_clct(longint bx);
    if (bx - longint'(CLCT_OUTPUT_DELAY) > last_validated) begin
      $error("expected CLCT of BX %0d asked before its validation BX was modelled", bx);
      return '0;
    end
    if (output_of.exists(bx)) return output_of[bx];
    if (bx < last_validated + longint'(CLCT_OUTPUT_DELAY) - KEEP_LONG + 1)
      $error("cathode model no longer holds the CLCT word of BX %0d", bx);
    return '0;
  endfunction

  // pre-triggers of aligned BX j
  function bit [MAX_HALF_STRIPS-1:0] pretriggers(longint aligned_bx);
    if (!pretrig_of.exists(aligned_bx)) return '0;
    return pretrig_of[aligned_bx];
  endfunction

  // BX counter of BX m
  function int bxn(longint m);
    lia_ref_bx_t record;
    if (!fast.get_bx(int'(m), record)) $error("cathode model has no BX counter of BX %0d", m);
    return record.bxn;
  endfunction
