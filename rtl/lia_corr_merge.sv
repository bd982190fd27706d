module lia_corr_merge
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
#(
    parameter int HALF_WIDTH_LIMIT = MAX_HALF_WIDTH
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic          [        PHASE_W-1:0] i_phase,
    input  logic          [   HALF_WIDTH_W-1:0] i_half_width,
    input  logic                                i_flush,
    input  logic                                i_sync_error,
    input  lct_t          [SEGMENTS_PER_BX-1:0] i_clct_lcts,
    input  lct_t          [SEGMENTS_PER_BX-1:0] i_alct_lcts,
    output lct_word_t                           o_lct,
    output merge_events_t                       o_events
);

  // i_clct_lcts and i_alct_lcts hold from phase 5 to phase 4 of the next BX
  localparam logic [PHASE_W-1:0] CANDIDATE_PHASE = 3'd5;
  localparam logic [PHASE_W-1:0] SORT_PHASE = 3'd6;
  localparam logic [PHASE_W-1:0] OUTPUT_PHASE = 3'd7;
  localparam logic [PHASE_W-1:0] LCT_FIRST_PHASE = OUTPUT_PHASE + 1'b1;

  localparam int CANDIDATES = 2 * SEGMENTS_PER_BX;
  localparam int LINE_SLOTS = HALF_WIDTH_LIMIT;

  typedef lct_t [SEGMENTS_PER_BX-1:0] lct_pair_t;

  function automatic logic [LOST_COUNT_W-1:0] count_line(lct_pair_t [LINE_SLOTS-1:0] line);
    logic [LOST_COUNT_W-1:0] count;
    count = '0;
    for (int j = 0; j < LINE_SLOTS; j++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        count = count + LOST_COUNT_W'(line[j][s].valid);
      end
    end
    return count;
  endfunction

  lct_pair_t [LINE_SLOTS-1:0] line_r;
  lct_t [CANDIDATES-1:0] candidate_r;
  lct_t best_r;
  lct_t second_r;
  lct_word_t lct_r;
  merge_events_t events_r;

  lct_pair_t delayed;
  lct_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0][$clog2(CANDIDATES)-1:0] place;
  lct_t best;
  lct_t second;
  logic [SEG_COUNT_W-1:0] sent_matched;
  logic [SEG_COUNT_W-1:0] sent_alct_only;
  logic [SEG_COUNT_W-1:0] sent_clct_only;

  // clct-side lcts formed half_width BX ago, zero delay takes them as they come
  always_comb begin
    delayed = i_clct_lcts;
    for (int w = 1; w <= HALF_WIDTH_LIMIT; w++) begin
      if (i_half_width == HALF_WIDTH_W'(w)) begin
        delayed = line_r[w-1];
      end
    end
  end

  // candidates in tie order
  assign candidate = {i_alct_lcts, delayed};

  // place of each candidate, an earlier one wins a tie in quality
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      place[i] = '0;
      for (int j = 0; j < CANDIDATES; j++) begin
        if (j < i && candidate_r[j].quality >= candidate_r[i].quality) begin
          place[i] = place[i] + 1'b1;
        end else if (j > i && candidate_r[j].quality > candidate_r[i].quality) begin
          place[i] = place[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    best   = '0;
    second = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (candidate_r[i].valid && place[i] == 0) begin
        best = candidate_r[i];
      end
      if (candidate_r[i].valid && place[i] == 1) begin
        second = candidate_r[i];
      end
    end
  end

  // sent lcts by kind
  always_comb begin
    sent_matched   = '0;
    sent_alct_only = '0;
    sent_clct_only = '0;
    for (int i = 0; i < SEGMENTS_PER_BX; i++) begin
      logic valid;
      logic [LCT_QUALITY_W-1:0] quality;
      valid   = (i == 0) ? best_r.valid : second_r.valid;
      quality = (i == 0) ? best_r.quality : second_r.quality;
      if (valid && quality == QUALITY_ALCT_ONLY) begin
        sent_alct_only = sent_alct_only + 1'b1;
      end else if (valid && quality == QUALITY_CLCT_ONLY) begin
        sent_clct_only = sent_clct_only + 1'b1;
      end else if (valid) begin
        sent_matched = sent_matched + 1'b1;
      end
    end
  end

  // delay line, the entry taken this BX is cleared so that a flush counts only waiting lcts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_r <= '0;
    end else if (i_phase == CANDIDATE_PHASE) begin
      for (int j = 0; j < LINE_SLOTS; j++) begin
        if (j == int'(i_half_width)) begin
          line_r[j] <= '0;
        end else if (j == 0) begin
          line_r[j] <= i_clct_lcts;
        end else begin
          line_r[j] <= line_r[j-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      candidate_r <= '0;
      best_r <= '0;
      second_r <= '0;
    end else if (i_phase == CANDIDATE_PHASE) begin
      candidate_r <= candidate;
    end else if (i_phase == SORT_PHASE) begin
      best_r   <= best;
      second_r <= second;
    end
  end

  // o_lct is not flushed, it carries the LCTs of the old settings until the next phase 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lct_r <= '0;
    end else if (i_phase == OUTPUT_PHASE) begin
      lct_r.lct0 <= best_r;
      lct_r.lct1 <= second_r;
      lct_r.lct0.sync_error <= best_r.valid && i_sync_error;
      lct_r.lct1.sync_error <= second_r.valid && i_sync_error;
    end
  end

  // event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= '0;
      if (i_flush) begin
        events_r.lost <= count_line(line_r);
      end
      if (i_phase == OUTPUT_PHASE) begin
        events_r.matched   <= sent_matched;
        events_r.alct_only <= sent_alct_only;
        events_r.clct_only <= sent_clct_only;
      end
    end
  end

  assign o_lct = lct_r;
  assign o_events = events_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;
  lct_word_t lct_previous_r;
  logic [HALF_WIDTH_W-1:0] half_width_previous_r;

  logic line_beyond_empty;
  logic [CANDIDATES-1:0] candidate_valid;
  logic too_many_candidates;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      candidate_valid[i] = candidate_r[i].valid;
    end
    too_many_candidates = $countones(candidate_valid) > SEGMENTS_PER_BX;
    line_beyond_empty   = 1'b1;
    for (int j = 0; j < LINE_SLOTS; j++) begin
      if (j >= int'(i_half_width)) begin
        line_beyond_empty = line_beyond_empty && line_r[j] == '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
    lct_previous_r <= lct_r;
    half_width_previous_r <= i_half_width;
  end

  // a clct searches its own BX first, so one aligned BX never has more than two lcts and the merge
  // drops none
  a_two_candidates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !too_many_candidates);

  a_lct1_needs_lct0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lct_r.lct1.valid |-> lct_r.lct0.valid);

  a_lct_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lct_r.lct1.valid |-> lct_r.lct0.quality >= lct_r.lct1.quality);

  a_lct_absent_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lct_r.lct0.valid || lct_r.lct0 == '0) && (lct_r.lct1.valid || lct_r.lct1 == '0));

  a_lct_quality :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!lct_r.lct0.valid || lct_r.lct0.quality != QUALITY_NONE)
          && (!lct_r.lct1.valid || lct_r.lct1.quality != QUALITY_NONE));

  // fixed latency, o_lct changes only at the start of phase 0
  a_lct_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_phase != LCT_FIRST_PHASE |-> lct_r == lct_previous_r);

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_flush |=> line_r == '0 && candidate_r == '0 && best_r == '0 && second_r == '0);

  // only lcts still to be merged stay in the line
  a_line_beyond_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      !i_flush && i_half_width == half_width_previous_r
      |-> line_beyond_empty);

  a_alct_lcts_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alct_lcts[0].quality == (i_alct_lcts[0].valid ? QUALITY_ALCT_ONLY : QUALITY_NONE)
          && i_alct_lcts[1].quality == (i_alct_lcts[1].valid ? QUALITY_ALCT_ONLY : QUALITY_NONE));

  a_clct_lcts_quality :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_clct_lcts[0].valid || i_clct_lcts[0].quality >= QUALITY_CLCT_ONLY)
          && (!i_clct_lcts[1].valid || i_clct_lcts[1].quality >= QUALITY_CLCT_ONLY));
`endif

endmodule
