module lia_corr_merge_check
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
  import lia_corr_formal_pkg::*;
#(
    parameter int HALF_WIDTH_LIMIT = 2
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] CANDIDATE_PHASE = PHASE_W'(5);
  localparam int LINE_SLOTS = HALF_WIDTH_LIMIT;

  typedef lct_t [SEGMENTS_PER_BX-1:0] lct_pair_t;


  // the shapes the stimulus gives, kept by the reference's state
  function automatic logic clct_side_shape(lct_t lct);
    lct_t shape;
    shape = '0;
    shape.valid = lct.valid;
    shape.quality = lct.quality;
    shape.wg_key[0] = lct.wg_key[0];
    shape.hs_key[0] = lct.hs_key[0];
    return lct.valid ? lct == shape && lct.quality >= QUALITY_CLCT_ONLY : lct == '0;
  endfunction

  function automatic logic alct_side_shape(lct_t lct);
    lct_t shape;
    shape = '0;
    shape.valid = lct.valid;
    shape.quality = QUALITY_ALCT_ONLY;
    shape.wg_key[1:0] = lct.wg_key[1:0];
    shape.accel = lct.accel;
    return lct.valid ? lct == shape : lct == '0;
  endfunction

  // time base
  logic [PHASE_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + PHASE_W'(1);
    end
  end

  // half_width changes at a BX boundary and flushes in phase 1, as any other flushing change does
  logic [HALF_WIDTH_W-1:0] half_width_r;
  logic [HALF_WIDTH_W-1:0] half_width_last_r;
  logic [HALF_WIDTH_W-1:0] half_width_before_r;
  logic flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_width_r <= i_stim[2:0];
      half_width_last_r <= i_stim[2:0];
      half_width_before_r <= i_stim[2:0];
      flush_r <= 1'b0;
    end else begin
      if (phase_r == LAST_PHASE) begin
        half_width_before_r <= half_width_r;
        if (i_stim[3]) begin
          half_width_r <= i_stim[2:0];
        end
      end
      half_width_last_r <= half_width_r;
      flush_r <= phase_r == '0 && (half_width_r != half_width_last_r || i_stim[4]);
    end
  end

  // Lcts as the match unit forms them, zero when absent, with ALCT-only quality on the ALCT side.
  // Each gets two free key bits besides its quality, because the merge moves the other fields
  // without looking at them.
  lct_pair_t clct_lcts;
  lct_pair_t alct_lcts;

  always_comb begin
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      clct_lcts[s] = '0;
      if (i_stim[8+8*s]) begin
        clct_lcts[s].valid   = 1'b1;
        clct_lcts[s].quality = i_stim[9+8*s+:4];
        clct_lcts[s].wg_key  = WG_KEY_W'(i_stim[13+8*s]);
        clct_lcts[s].hs_key  = HS_KEY_W'(i_stim[14+8*s]);
      end
      alct_lcts[s] = '0;
      if (i_stim[24+4*s]) begin
        alct_lcts[s].valid   = 1'b1;
        alct_lcts[s].quality = QUALITY_ALCT_ONLY;
        alct_lcts[s].wg_key  = WG_KEY_W'(i_stim[25+4*s+:2]);
        alct_lcts[s].accel   = i_stim[27+4*s];
      end
    end
  end

  lct_word_t lct;
  merge_events_t events;

  lia_corr_merge #(
      .HALF_WIDTH_LIMIT(HALF_WIDTH_LIMIT)
  ) u_merge (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_half_width(half_width_r),
      .i_flush(flush_r),
      .i_sync_error(i_stim[5]),
      .i_clct_lcts(clct_lcts),
      .i_alct_lcts(alct_lcts),
      .o_lct(lct),
      .o_events(events)
  );

  // reference: the clct side waits h BX, both sides are merged in phase 5 and sent in the next BX
  lct_pair_t [LINE_SLOTS-1:0] line_r;
  lct_pair_t delayed;
  lct_candidates_t candidates_r;
  lct_word_t merged_r;
  lct_word_t sent_r;
  logic [LOST_COUNT_W-1:0] waiting;
  logic [LOST_COUNT_W-1:0] lost_r;
  logic [2:0] candidates;

  always_comb begin
    delayed = clct_lcts;
    for (int j = 0; j < LINE_SLOTS; j++) begin
      if (int'(half_width_r) == j + 1) begin
        delayed = line_r[j];
      end
    end
    candidates = '0;
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      candidates = candidates + 3'(delayed[s].valid) + 3'(alct_lcts[s].valid);
    end
    waiting = '0;
    for (int j = 0; j < LINE_SLOTS; j++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        if (j < int'(half_width_before_r) && line_r[j][s].valid) begin
          waiting = waiting + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
      candidates_r <= '0;
      merged_r <= '0;
      sent_r <= '0;
      lost_r <= '0;
    end else begin
      lost_r <= flush_r ? waiting : '0;
      if (flush_r) begin
        line_r <= '0;
      end else if (phase_r == CANDIDATE_PHASE) begin
        line_r[0] <= clct_lcts;
        for (int j = 1; j < LINE_SLOTS; j++) begin
          line_r[j] <= line_r[j-1];
        end
        candidates_r <= {alct_lcts, delayed};
        merged_r <= best_two({alct_lcts, delayed});
      end
      if (phase_r == LAST_PHASE) begin
        sent_r <= merged_r;
      end
    end
  end

  logic ok_sent;
  logic ok_lost;
  logic ok_line;
  logic ok_stages;
  logic [HALF_WIDTH_W-1:0] line_half_width;

  // invariants for the induction: the line was last shifted in phase 5 with the half-width of
  // that BX, and the merge's stages hold the reference's pick in phases 6 and 7
  assign line_half_width = (phase_r <= CANDIDATE_PHASE) ? half_width_before_r : half_width_r;

  always_comb begin
    ok_line = 1'b1;
    for (int j = 0; j < LINE_SLOTS; j++) begin
      if (j < int'(line_half_width)) begin
        ok_line = ok_line && u_merge.line_r[j] == line_r[j];
      end else begin
        ok_line = ok_line && u_merge.line_r[j] == '0;
      end
    end
    ok_stages = 1'b1;
    if (phase_r == CANDIDATE_PHASE + 1'b1) begin
      ok_stages = u_merge.candidate_r == candidates_r && best_two(candidates_r) == merged_r;
    end else if (phase_r == LAST_PHASE) begin
      ok_stages = {u_merge.second_r, u_merge.best_r} == merged_r;
    end
  end
  // the sync error bit is the flag's, not the lct's
  always_comb begin
    lct_word_t sent;
    sent = lct;
    sent.lct0.sync_error = 1'b0;
    sent.lct1.sync_error = 1'b0;
    ok_sent = sent == sent_r;
  end

  assign ok_lost = events.lost == lost_r;

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // the harness's own state, for the induction
  logic ok_harness;

  always_comb begin
    ok_harness = (!flush_r || phase_r == PHASE_W'(1))
        && half_width_r <= HALF_WIDTH_W'(HALF_WIDTH_LIMIT)
        && half_width_before_r <= HALF_WIDTH_W'(HALF_WIDTH_LIMIT)
        && half_width_last_r == ((phase_r == '0) ? half_width_before_r : half_width_r);
    if (half_width_r != half_width_before_r && phase_r >= PHASE_W'(2)
        && phase_r <= CANDIDATE_PHASE) begin
      ok_harness = ok_harness && line_r == '0;
    end
    for (int j = 0; j < LINE_SLOTS; j++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        ok_harness = ok_harness && clct_side_shape(line_r[j][s]);
      end
    end
    if (phase_r == CANDIDATE_PHASE + 1'b1 || phase_r == LAST_PHASE) begin
      ok_harness = ok_harness && 3'(candidates_r[0].valid) + 3'(candidates_r[1].valid)
          + 3'(candidates_r[2].valid) + 3'(candidates_r[3].valid) <= 3'd2;
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        ok_harness = ok_harness && clct_side_shape(candidates_r[s]) &&
            alct_side_shape(candidates_r[SEGMENTS_PER_BX+s]);
      end
    end
  end

  // the match unit never forms more than two lcts of one aligned BX, as its own proof shows
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_stim[2:0] <= HALF_WIDTH_W'(HALF_WIDTH_LIMIT));
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      assume (!clct_lcts[s].valid || clct_lcts[s].quality >= QUALITY_CLCT_ONLY);
    end
    if (phase_r == CANDIDATE_PHASE && i_rst_n) begin
      assume (candidates <= 3'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (ok_sent);
      assert (ok_lost);
      assert (ok_line);
      assert (ok_stages);
      assert (ok_harness);
    end
  end
`endif

endmodule
