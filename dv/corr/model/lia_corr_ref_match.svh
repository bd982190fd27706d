  static function bit [LCT_QUALITY_W-1:0] matched_quality(alct_t alct, clct_t clct);
    int a;
    int c;
    if (alct.accel) return QUALITY_ACCEL;
    a = (alct.quality < 1 ? 1 : int'(alct.quality)) - 1;
    c = int'(clct.layers);
    if (c < MIN_QUALITY_LAYERS) c = MIN_QUALITY_LAYERS;
    if (c > MAX_CLCT_LAYERS) c = MAX_CLCT_LAYERS;
    c -= MIN_QUALITY_LAYERS;
    return LCT_QUALITY_W'(int'(QUALITY_COLLISION) + 4 * a + c);
  endfunction

  static function lct_t matched_lct(alct_t alct, clct_t clct);
    lct_t lct = '0;
    lct.valid = 1;
    lct.quality = matched_quality(alct, clct);
    lct.wg_key = alct.key;
    lct.hs_key = clct.key;
    lct.pattern = clct.pattern;
    lct.accel = alct.accel;
    lct.bxn = clct.bxn;
    return lct;
  endfunction

  static function lct_t clct_only_lct(clct_t clct);
    lct_t lct = '0;
    lct.valid = 1;
    lct.quality = QUALITY_CLCT_ONLY;
    lct.hs_key = clct.key;
    lct.pattern = clct.pattern;
    lct.bxn = clct.bxn;
    return lct;
  endfunction

  static function lct_t alct_only_lct(alct_t alct);
    lct_t lct = '0;
    lct.valid = 1;
    lct.quality = QUALITY_ALCT_ONLY;
    lct.wg_key = alct.key;
    lct.accel = alct.accel;
    lct.bxn = alct.bxn;
    return lct;
  endfunction

  // first free ALCT for a CLCT of aligned BX t: s = t, t-1, t+1, ... t-h, t+h, slot 0 before slot 1
  protected function bit take_alct(longint t, int h, output alct_t alct,
                                   inout search_note_t search);
    for (int d = 0; d <= h; d++) begin
      for (int side = 0; side < 2; side++) begin
        longint s = (side == 0) ? t - d : t + d;
        if (d == 0 && side == 1) continue;
        if (!alcts_of.exists(s)) continue;
        for (int i = 0; i < alcts_of[s].count; i++) begin
          if (!alcts_of[s].free[i]) begin
            search.passed_taker = alcts_of[s].taken_by[i];
            continue;
          end
          alcts_of[s].free[i] = 0;
          alcts_of[s].taken_by[i] = t;
          alct = alcts_of[s].seg[i];
          search.taken = 1;
          search.s = s;
          search.slot = i;
          search.alct = alct;
          search.moved = alcts_of[s].moved && i == 0;
          return 1;
        end
      end
    end
    alct = '0;
    return 0;
  endfunction

  // the steps dated to BX k: CLCTs of k - h - 2 matched, ALCTs of k - 2h - 2 leave and are merged
  protected function void match_bx(longint k);
    match_cfg_t c = settings.cfg.match;
    int h = int'(c.half_width);
    longint t = k - h - 2;
    longint s = k - 2 * h - 2;

    foreach (alcts_of[a])
    if (a < s) $fatal(1, "correlator model kept the ALCTs of aligned BX %0d past BX %0d", a, k);
    foreach (clcts_of[a])
    if (a < t) $fatal(1, "correlator model kept the CLCTs of aligned BX %0d past BX %0d", a, k);

    note.half_width = h;
    note.leaving_bx = s;
    if (clcts_of.exists(t)) begin
      clct_lcts_t formed;
      alct_t first_alct = '0;
      bit first_taken = 0;
      formed.count = 0;
      note.clcts = clcts_of[t].count;
      note.alcts_at_clct_bx = alcts_of.exists(t) ? alcts_of[t].count : 0;
      for (int i = 0; i < clcts_of[t].count; i++) begin
        clct_t clct = clcts_of[t].seg[i];
        alct_t alct;
        search_note_t search = '{default: 0};
        search.t = t;
        search.clct = clct;
        search.passed_taker = -1;
        if (take_alct(t, h, alct, search)) begin
          formed.lct[formed.count++] = matched_lct(alct, clct);
          formed_matched++;
          if (i == 0) begin
            first_alct  = alct;
            first_taken = 1;
          end
        end else if (i == 1 && first_taken) begin
          formed.lct[formed.count++] = matched_lct(first_alct, clct);
          formed_matched++;
          formed_shared++;
          search.shared = 1;
          search.alct = first_alct;
        end else if (c.clct_only) begin
          formed.lct[formed.count++] = clct_only_lct(clct);
          formed_clct_only++;
        end else count_unmatched[INPUT_CLCT]++;
        searches.push_back(search);
      end
      clcts_of.delete(t);
      if (formed.count > 0) clct_lcts_of[t] = formed;
    end

    merge(k, s, c.alct_only);
  endfunction

  // LCTs of aligned BX s: those of its CLCTs, then ALCT-only LCTs; the best two are sent in BX k + 1
  protected function void merge(longint k, longint s, bit alct_only);
    lct_t candidates[$];
    lct_word_t word = '0;
    bit sync_error = flag_after(k - 1);

    if (clct_lcts_of.exists(s)) begin
      for (int i = 0; i < clct_lcts_of[s].count; i++) candidates.push_back(clct_lcts_of[s].lct[i]);
      clct_lcts_of.delete(s);
    end
    if (alcts_of.exists(s)) begin
      note.leaving_alcts = alcts_of[s].count;
      for (int i = 0; i < alcts_of[s].count; i++) begin
        if (!alcts_of[s].free[i]) continue;
        if (alct_only) begin
          candidates.push_back(alct_only_lct(alcts_of[s].seg[i]));
          formed_alct_only++;
        end else count_unmatched[INPUT_ALCT]++;
      end
      alcts_of.delete(s);
    end

    note.candidates = candidates.size();

    // best first, the earlier candidate on a tie
    for (int rank = 0; rank < 2 && candidates.size() > 0; rank++) begin
      int best = 0;
      lct_t lct;
      for (int i = 1; i < candidates.size(); i++)
      if (candidates[i].quality > candidates[best].quality) best = i;
      lct = candidates[best];
      lct.sync_error = sync_error;
      candidates.delete(best);
      if (rank == 0) word.lct0 = lct;
      else word.lct1 = lct;
    end
    count_lost += longint'(candidates.size());
    merge_losses += longint'(candidates.size());
    if (word != '0) output_of[k+1] = word;
  endfunction
