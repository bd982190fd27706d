module lia_corr_match
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
#(
    parameter int HALF_WIDTH_LIMIT = MAX_HALF_WIDTH
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic          [        PHASE_W-1:0] i_phase,
    input  match_cfg_t                          i_cfg,
    input  logic                                i_flush,
    input  alct_word_t                          i_alct_pair,
    input  clct_word_t                          i_clct_pair,
    output lct_t          [SEGMENTS_PER_BX-1:0] o_clct_lcts,
    output lct_t          [SEGMENTS_PER_BX-1:0] o_alct_lcts,
    output match_events_t                       o_events
);

  // each register loads at the end of its phase
  localparam logic [PHASE_W-1:0] TAKE_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] CLCT0_PHASE = 3'd1;
  localparam logic [PHASE_W-1:0] CLCT1_PHASE = 3'd2;
  localparam logic [PHASE_W-1:0] USED_PHASE = 3'd3;
  localparam logic [PHASE_W-1:0] LCT_PHASE = 3'd4;
  localparam logic [PHASE_W-1:0] FLUSH_PHASE = 3'd1;

  localparam int WINDOW_ENTRIES = 2 * HALF_WIDTH_LIMIT + 1;

  // the last entry is used only in the BX of a change of half_width, where it keeps the pair that
  // the shorter line would push out before the flush counts it
  localparam int CLCT_LINE_SLOTS = HALF_WIDTH_LIMIT + 1;
  localparam int CANDIDATES = WINDOW_ENTRIES * SEGMENTS_PER_BX;
  localparam int PENDING_SEGMENTS = CANDIDATES + (CLCT_LINE_SLOTS + 1) * SEGMENTS_PER_BX;

  typedef alct_t [SEGMENTS_PER_BX-1:0] alct_pair_t;
  typedef clct_t [SEGMENTS_PER_BX-1:0] clct_pair_t;
  typedef logic [WINDOW_ENTRIES-1:0][SEGMENTS_PER_BX-1:0] window_mask_t;

  // window age of search position p: s = t, t-1, t+1, ..., age 0 is the newest ALCT pair
  function automatic int search_age(int position, int width);
    int offset;
    offset = (position + 1) / 2;
    if (position == 0) begin
      return width;
    end else if (position % 2 == 1) begin
      return width + offset;
    end
    return width - offset;
  endfunction

  function automatic logic [CANDIDATES-1:0] first_one(logic [CANDIDATES-1:0] request);
    logic [CANDIDATES-1:0] grant;
    logic seen;
    grant = '0;
    seen  = 1'b0;
    for (int i = 0; i < CANDIDATES; i++) begin
      grant[i] = request[i] && !seen;
      seen = seen || request[i];
    end
    return grant;
  endfunction

  // search order back to window position
  function automatic window_mask_t to_window(logic [CANDIDATES-1:0] ordered,
                                             logic [HALF_WIDTH_W-1:0] width);
    window_mask_t mask;
    mask = '0;
    for (int w = 0; w <= HALF_WIDTH_LIMIT; w++) begin
      if (width == HALF_WIDTH_W'(w)) begin
        for (int p = 0; p <= 2 * w; p++) begin
          for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
            mask[search_age(p, w)][s] = ordered[SEGMENTS_PER_BX*p+s];
          end
        end
      end
    end
    return mask;
  endfunction

  function automatic alct_t select_alct(alct_pair_t [WINDOW_ENTRIES-1:0] window,
                                        window_mask_t mask);
    alct_t alct;
    alct = '0;
    for (int a = 0; a < WINDOW_ENTRIES; a++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        alct = alct | (mask[a][s] ? window[a][s] : '0);
      end
    end
    return alct;
  endfunction

  // the lct functions take whole segments and keep only the fields an lct carries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lct_t matched_lct(clct_t clct, alct_t alct);
    lct_t lct;
    logic [ALCT_QUALITY_W-1:0] wire_rank;
    logic [CLCT_LAYERS_W-1:0] layers;
    logic [1:0] layer_rank;
    wire_rank = (alct.quality == '0) ? ALCT_QUALITY_W'(1) : alct.quality;
    layers = clct.layers;
    if (layers < CLCT_LAYERS_W'(MIN_QUALITY_LAYERS)) begin
      layers = CLCT_LAYERS_W'(MIN_QUALITY_LAYERS);
    end
    layer_rank = 2'(layers - CLCT_LAYERS_W'(MIN_QUALITY_LAYERS));
    lct = '0;
    lct.valid = 1'b1;
    lct.quality = alct.accel ? QUALITY_ACCEL : {wire_rank, layer_rank};
    lct.wg_key = alct.key;
    lct.hs_key = clct.key;
    lct.pattern = clct.pattern;
    lct.accel = alct.accel;
    lct.bxn = clct.bxn;
    return lct;
  endfunction

  function automatic lct_t clct_only_lct(clct_t clct);
    lct_t lct;
    lct = '0;
    lct.valid = 1'b1;
    lct.quality = QUALITY_CLCT_ONLY;
    lct.hs_key = clct.key;
    lct.pattern = clct.pattern;
    lct.bxn = clct.bxn;
    return lct;
  endfunction

  function automatic lct_t alct_only_lct(alct_t alct);
    lct_t lct;
    lct = '0;
    lct.valid = 1'b1;
    lct.quality = QUALITY_ALCT_ONLY;
    lct.wg_key = alct.key;
    lct.accel = alct.accel;
    lct.bxn = alct.bxn;
    return lct;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [FLUSHED_COUNT_W-1:0] count_ones(logic [PENDING_SEGMENTS-1:0] bits);
    logic [FLUSHED_COUNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < PENDING_SEGMENTS; i++) begin
      count = count + FLUSHED_COUNT_W'(bits[i]);
    end
    return count;
  endfunction

  logic [HALF_WIDTH_W-1:0] half_width;
  alct_pair_t [WINDOW_ENTRIES-1:0] window_r;
  window_mask_t used_r;
  clct_pair_t [CLCT_LINE_SLOTS-1:0] clct_line_r;
  clct_pair_t clct_r;
  logic [CANDIDATES-1:0] free_r;
  logic [CANDIDATES-1:0] pick0_r;
  logic [CANDIDATES-1:0] pick1_r;
  window_mask_t taken0_r;
  alct_t alct0_r;
  alct_t alct1_r;
  logic found0_r;
  logic found1_r;
  lct_t [SEGMENTS_PER_BX-1:0] clct_lcts_r;
  lct_t [SEGMENTS_PER_BX-1:0] alct_lcts_r;
  match_events_t events_r;

  alct_pair_t [WINDOW_ENTRIES-1:0] window_next;
  window_mask_t used_next;
  clct_pair_t clct_due;
  logic [CANDIDATES-1:0] free;
  logic [CANDIDATES-1:0] pick0;
  logic [CANDIDATES-1:0] pick1;
  window_mask_t taken0;
  window_mask_t taken1;
  alct_pair_t leaving;
  logic [SEGMENTS_PER_BX-1:0] leaving_used;
  logic [SEGMENTS_PER_BX-1:0] leaving_free;
  lct_t [SEGMENTS_PER_BX-1:0] clct_lcts;
  lct_t [SEGMENTS_PER_BX-1:0] alct_lcts;
  logic [SEG_COUNT_W-1:0] clct_unmatched;
  logic [SEG_COUNT_W-1:0] alct_unmatched;
  logic [PENDING_SEGMENTS-1:0] pending;

  assign half_width  = i_cfg.half_width;

  // window after the take
  assign window_next = {window_r[WINDOW_ENTRIES-2:0], alct_pair_t'(i_alct_pair)};
  assign used_next   = {used_r[WINDOW_ENTRIES-2:0], SEGMENTS_PER_BX'(0)};

  // free ALCTs in search order, 2 p + slot
  always_comb begin
    free = '0;
    for (int w = 0; w <= HALF_WIDTH_LIMIT; w++) begin
      if (half_width == HALF_WIDTH_W'(w)) begin
        for (int p = 0; p <= 2 * w; p++) begin
          for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
            free[SEGMENTS_PER_BX*p+s] = window_next[search_age(p, w)][s].valid &&
                !used_next[search_age(p, w)][s];
          end
        end
      end
    end
  end

  // clcts matched this BX, a zero half-width takes them as they come
  always_comb begin
    clct_due = clct_pair_t'(i_clct_pair);
    for (int w = 1; w <= HALF_WIDTH_LIMIT; w++) begin
      if (half_width == HALF_WIDTH_W'(w)) begin
        clct_due = clct_line_r[w-1];
      end
    end
  end

  // searches, clct0 first
  assign pick0  = first_one(clct_r[0].valid ? free_r : '0);
  assign pick1  = first_one(clct_r[1].valid ? (free_r & ~pick0_r) : '0);
  assign taken0 = to_window(pick0_r, half_width);
  assign taken1 = to_window(pick1_r, half_width);

  // pair leaving the window after this BX's match
  always_comb begin
    leaving = '0;
    leaving_used = '0;
    for (int w = 0; w <= HALF_WIDTH_LIMIT; w++) begin
      if (half_width == HALF_WIDTH_W'(w)) begin
        leaving = window_r[2*w];
        leaving_used = used_r[2*w];
      end
    end
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      leaving_free[s] = leaving[s].valid && !leaving_used[s];
    end
  end

  // lcts of the clcts, clct1 shares the ALCT of clct0 when it finds none
  always_comb begin
    clct_lcts = '0;
    clct_unmatched = '0;
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      if (clct_r[s].valid) begin
        if (s == 0 ? found0_r : found1_r) begin
          clct_lcts[s] = matched_lct(clct_r[s], s == 0 ? alct0_r : alct1_r);
        end else if (s == 1 && found0_r) begin
          clct_lcts[s] = matched_lct(clct_r[s], alct0_r);
        end else if (i_cfg.clct_only) begin
          clct_lcts[s] = clct_only_lct(clct_r[s]);
        end else begin
          clct_unmatched = clct_unmatched + 1'b1;
        end
      end
    end
  end

  // lcts of the ALCTs that leave free
  always_comb begin
    alct_lcts = '0;
    alct_unmatched = '0;
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      if (leaving_free[s]) begin
        if (i_cfg.alct_only) begin
          alct_lcts[s] = alct_only_lct(leaving[s]);
        end else begin
          alct_unmatched = alct_unmatched + 1'b1;
        end
      end
    end
  end

  // segments still waiting, for the flush count
  always_comb begin
    for (int a = 0; a < WINDOW_ENTRIES; a++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        pending[SEGMENTS_PER_BX*a+s] = window_r[a][s].valid && !used_r[a][s];
      end
    end
    for (int j = 0; j < CLCT_LINE_SLOTS; j++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        pending[CANDIDATES+SEGMENTS_PER_BX*j+s] = clct_line_r[j][s].valid;
      end
    end
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      pending[CANDIDATES+SEGMENTS_PER_BX*CLCT_LINE_SLOTS+s] = clct_r[s].valid;
    end
  end

  // ALCT window with used flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      window_r <= '0;
      used_r   <= '0;
    end else if (i_phase == TAKE_PHASE) begin
      window_r <= window_next;
      used_r   <= used_next;
    end else if (i_phase == USED_PHASE) begin
      used_r <= used_r | taken0_r | taken1;
    end else if (i_phase == LCT_PHASE) begin
      for (int a = 0; a < WINDOW_ENTRIES; a++) begin
        if (a == 2 * int'(half_width)) begin
          window_r[a] <= '0;
          used_r[a]   <= '0;
        end
      end
    end
  end

  // clct delay line, the pair taken for matching is cleared as it moves on, so that only clcts
  // still to be matched stay in the line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      clct_line_r <= '0;
      clct_r <= '0;
    end else if (i_phase == TAKE_PHASE) begin
      clct_r <= clct_due;
      for (int j = 0; j < CLCT_LINE_SLOTS; j++) begin
        if (j == int'(half_width)) begin
          clct_line_r[j] <= '0;
        end else if (j == 0) begin
          clct_line_r[j] <= clct_pair_t'(i_clct_pair);
        end else begin
          clct_line_r[j] <= clct_line_r[j-1];
        end
      end
    end
  end

  // search pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      free_r   <= '0;
      pick0_r  <= '0;
      pick1_r  <= '0;
      taken0_r <= '0;
      alct0_r  <= '0;
      alct1_r  <= '0;
      found0_r <= 1'b0;
      found1_r <= 1'b0;
    end else begin
      if (i_phase == TAKE_PHASE) begin
        free_r <= free;
      end
      if (i_phase == CLCT0_PHASE) begin
        pick0_r <= pick0;
      end
      if (i_phase == CLCT1_PHASE) begin
        pick1_r  <= pick1;
        taken0_r <= taken0;
        alct0_r  <= select_alct(window_r, taken0);
        found0_r <= |pick0_r;
      end
      if (i_phase == USED_PHASE) begin
        alct1_r  <= select_alct(window_r, taken1);
        found1_r <= |pick1_r;
      end
    end
  end

  // lcts to the merge, held for one BX
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      clct_lcts_r <= '0;
      alct_lcts_r <= '0;
    end else if (i_phase == LCT_PHASE) begin
      clct_lcts_r <= clct_lcts;
      alct_lcts_r <= alct_lcts;
    end
  end

  // event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= '0;
      if (i_flush) begin
        events_r.flushed <= count_ones(pending);
      end else if (i_phase == LCT_PHASE) begin
        events_r.clct_unmatched <= clct_unmatched;
        events_r.alct_unmatched <= alct_unmatched;
      end
    end
  end

  assign o_clct_lcts = clct_lcts_r;
  assign o_alct_lcts = alct_lcts_r;
  assign o_events = events_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;
  logic [PHASE_W-1:0] phase_previous_r;
  logic flush_previous_r;
  logic [HALF_WIDTH_W-1:0] half_width_previous_r;
  alct_pair_t [WINDOW_ENTRIES-1:0] window_previous_r;
  clct_pair_t [CLCT_LINE_SLOTS-1:0] clct_line_previous_r;
  lct_t [SEGMENTS_PER_BX-1:0] clct_lcts_previous_r;
  lct_t [SEGMENTS_PER_BX-1:0] alct_lcts_previous_r;
  window_mask_t window_valid;
  window_mask_t taken;
  logic window_kept;
  logic clct_line_kept;
  logic beyond_edge_empty;
  logic line_beyond_empty;

  assign taken = taken0_r | taken1;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
    phase_previous_r <= i_phase;
    flush_previous_r <= i_flush;
    half_width_previous_r <= half_width;
    window_previous_r <= window_r;
    clct_line_previous_r <= clct_line_r;
    clct_lcts_previous_r <= clct_lcts_r;
    alct_lcts_previous_r <= alct_lcts_r;
  end

  // an entry keeps its segments or is cleared, and every pair from age 2 half_width on has left
  always_comb begin
    window_kept = 1'b1;
    beyond_edge_empty = 1'b1;
    for (int a = 0; a < WINDOW_ENTRIES; a++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        window_valid[a][s] = window_r[a][s].valid;
      end
      window_kept = window_kept && (window_r[a] == window_previous_r[a] || window_r[a] == '0);
      if (a >= 2 * int'(half_width)) begin
        beyond_edge_empty = beyond_edge_empty && window_r[a] == '0;
      end
    end
    clct_line_kept = 1'b1;
    line_beyond_empty = 1'b1;
    for (int j = 0; j < CLCT_LINE_SLOTS; j++) begin
      if (j >= int'(half_width)) begin
        line_beyond_empty = line_beyond_empty && clct_line_r[j] == '0;
      end
      clct_line_kept = clct_line_kept
          && (clct_line_r[j] == clct_line_previous_r[j] || clct_line_r[j] == '0);
    end
  end

  a_flush_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> i_phase == FLUSH_PHASE);

  a_alct_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alct_pair.alct1.valid |-> i_alct_pair.alct0.valid);

  // the format check passes no more layers than a chamber has, so the quality needs no upper clamp
  a_clct_layers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clct_pair.clct0.layers <= CLCT_LAYERS_W'(MAX_CLCT_LAYERS)
          && i_clct_pair.clct1.layers <= CLCT_LAYERS_W'(MAX_CLCT_LAYERS));

  a_clct_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clct_pair.clct1.valid |-> i_clct_pair.clct0.valid);

  // every ALCT is taken at most once, so its used flag is never set twice
  a_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase == USED_PHASE && !i_flush |-> (taken & used_r) == '0 && (taken0_r & taken1) == '0);

  a_taken_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase == USED_PHASE && !i_flush |-> (taken & ~window_valid) == '0);

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick0_r) && $onehot0(pick1_r));

  a_used_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (used_r & ~window_valid) == '0);

  // window entries and clcts move once per BX, at the take
  a_window_moves_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_previous_r != TAKE_PHASE |-> window_kept);

  a_clct_line_moves_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_previous_r != TAKE_PHASE |-> clct_line_kept);

  a_window_beyond_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_phase == TAKE_PHASE && half_width == half_width_previous_r |-> beyond_edge_empty);

  a_clct_line_beyond_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      !i_flush && half_width == half_width_previous_r |-> line_beyond_empty);

  a_lcts_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_previous_r != LCT_PHASE && !flush_previous_r
      |-> clct_lcts_r == clct_lcts_previous_r && alct_lcts_r == alct_lcts_previous_r);

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_flush |=> window_r == '0 && used_r == '0 && clct_line_r == '0 && clct_r == '0
          && free_r == '0 && pick0_r == '0 && pick1_r == '0 && clct_lcts_r == '0
          && alct_lcts_r == '0);
`endif

endmodule
