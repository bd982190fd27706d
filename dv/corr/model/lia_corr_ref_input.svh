  // a change of any of these settings flushes the segments taken before it
  static function bit flush_needed(lia_corr_ref_settings_t earlier, lia_corr_ref_settings_t later);
    for (int n = 0; n < NUM_INPUTS; n++) begin
      if (earlier.cfg.inputs[n].sample_phase != later.cfg.inputs[n].sample_phase) return 1;
      if (earlier.cfg.inputs[n].bx_delay != later.cfg.inputs[n].bx_delay) return 1;
      if (earlier.cfg.inputs[n].enable != later.cfg.inputs[n].enable) return 1;
    end
    return earlier.cfg.match != later.cfg.match;
  endfunction

  function bit alct_malformed(alct_t alct);
    return int'(alct.key) >= num_wire_groups;
  endfunction

  function bit clct_malformed(clct_t clct);
    return int'(clct.key) >= num_half_strips || clct.pattern > MAX_CLCT_PATTERN ||
        clct.layers == 0 || clct.layers > MAX_CLCT_LAYERS;
  endfunction

  // capture BX m of input n, in BX m + 1 with the settings in effect then
  protected function void capture(int n, longint m, inout bit set, inout bit format_set);
    input_cfg_t c = settings.cfg.inputs[n];
    longint sample = 8 * m + longint'(c.sample_phase);
    bit [PIN_W-1:0] word = pin(n, sample);
    longint aligned = m + longint'(c.bx_delay);
    int delivered = 0;
    bit [SEG_BXN_W-1:0] expected_bxn = '0;
    bit check_bxn;

    if (!c.enable) return;
    if (word != pin(n, sample - 1)) begin
      count_capture_error[n]++;
      note.capture_errors[n]++;
      set  = 1;
      word = '0;
    end

    check_bxn = c.bxn_check && m >= longint'(c.bxn_diff);
    if (check_bxn) expected_bxn = SEG_BXN_W'(bxn_of(m - longint'(c.bxn_diff)));
    note.bxn_diff[n] = int'(c.bxn_diff);

    if (n == INPUT_ALCT) begin
      alct_word_t segments = word[ALCT_WORD_W-1:0];
      alct_t slots[SEGMENTS_PER_BX] = '{segments.alct0, segments.alct1};
      alct_pair_t pair;
      pair.count = 0;
      foreach (slots[i]) begin
        if (!slots[i].valid) continue;
        if (alct_malformed(slots[i])) begin
          count_format_error[n]++;
          format_set = 1;
          continue;
        end
        if (check_bxn && slots[i].bxn != expected_bxn) begin
          count_bxn_error[n]++;
          set = 1;
        end
        if (i == 1 && pair.count == 0 && slots[0].valid) pair.moved = 1;
        pair.seg[pair.count] = slots[i];
        pair.free[pair.count] = 1;
        pair.taken_by[pair.count] = -1;
        pair.count++;
      end
      delivered = pair.count;
      if (pair.moved) note.compacted[n] = 1;
      if (pair.count > 0) alcts_of[aligned] = pair;
    end else begin
      clct_word_t segments = word;
      clct_t slots[SEGMENTS_PER_BX] = '{segments.clct0, segments.clct1};
      clct_pair_t pair;
      pair.count = 0;
      foreach (slots[i]) begin
        if (!slots[i].valid) continue;
        if (clct_malformed(slots[i])) begin
          count_format_error[n]++;
          format_set = 1;
          continue;
        end
        if (check_bxn && slots[i].bxn != expected_bxn) begin
          count_bxn_error[n]++;
          set = 1;
        end
        if (i == 1 && pair.count == 0 && slots[0].valid) note.compacted[n] = 1;
        pair.seg[pair.count] = slots[i];
        pair.count++;
      end
      delivered = pair.count;
      if (pair.count > 0) clcts_of[aligned] = pair;
    end
    count_segments_in[n] += longint'(delivered);
    if (check_bxn) note.bxn_checked[n] += delivered;
  endfunction

  // everything delivered before the change leaves: waiting segments are flushed, formed LCTs lost
  protected function void flush();
    flushes++;
    note.flushed = 1;
    foreach (clcts_of[t]) note.flushed_clcts += longint'(clcts_of[t].count);
    note.flushed_segments = note.flushed_clcts;
    foreach (alcts_of[s])
    for (int i = 0; i < alcts_of[s].count; i++) if (alcts_of[s].free[i]) note.flushed_segments++;
    foreach (clct_lcts_of[t]) note.lost += longint'(clct_lcts_of[t].count);
    count_flushed += note.flushed_segments;
    count_lost += note.lost;
    clcts_of.delete();
    alcts_of.delete();
    clct_lcts_of.delete();
  endfunction
