module lia_corr_match_props
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
  import lia_corr_formal_pkg::*;
#(
    parameter int HALF_WIDTH_LIMIT = MAX_HALF_WIDTH,
    parameter int TRACKERS = 2 * HALF_WIDTH_LIMIT + 2,
    parameter bit EVERY_BX = 1'b1,
    // groups of the proof's assertions: clct, alct, output, counts
    parameter logic [3:0] CHECKS = '1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic          [        PHASE_W-1:0] i_phase,
    input  match_cfg_t                          i_cfg,
    input  logic                                i_flush,
    input  alct_word_t                          i_alct_pair,
    input  clct_word_t                          i_clct_pair,
    input  lct_t          [SEGMENTS_PER_BX-1:0] i_clct_lcts,
    input  lct_t          [SEGMENTS_PER_BX-1:0] i_alct_lcts,
    input  match_events_t                       i_match_events,
    input  lct_word_t                           i_lct,
    input  merge_events_t                       i_merge_events,
    input  logic          [       TRACKERS-1:0] i_pick,
    output logic          [       TRACKERS-1:0] o_busy,
    output logic          [       TRACKERS-1:0] o_alias
);

  localparam logic [PHASE_W-1:0] TAKE_PHASE = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] CHECK_PHASE = PHASE_W'(5);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int AGE_W = $clog2(2 * HALF_WIDTH_LIMIT + 3);
  localparam int COUNT_W = FLUSHED_COUNT_W;
  localparam int LEFT_W = $clog2(2 * HALF_WIDTH_LIMIT + 2);

  typedef alct_t [SEGMENTS_PER_BX-1:0] alct_pair_t;
  typedef clct_t [SEGMENTS_PER_BX-1:0] clct_pair_t;


  function automatic lct_word_t without_flag(lct_word_t word);
    lct_word_t clean;
    clean = word;
    clean.lct0.sync_error = 1'b0;
    clean.lct1.sync_error = 1'b0;
    return clean;
  endfunction

  function automatic logic is_matched(lct_t lct);
    return lct.valid && lct.quality >= QUALITY_ACCEL;
  endfunction

  // per tracker results, combined below
  logic [TRACKERS-1:0][SEGMENTS_PER_BX-1:0] free;
  logic [TRACKERS-1:0][SEGMENTS_PER_BX-1:0] shared;
  logic [TRACKERS-1:0] clash;
  alct_pair_t [TRACKERS-1:0] tracked_alct;
  logic [TRACKERS-1:0][COUNT_W-1:0] pending_segments;
  logic [TRACKERS-1:0][COUNT_W-1:0] pending_lcts;
  logic [TRACKERS-1:0] ok_clct;
  logic [TRACKERS-1:0] ok_alct;
  logic [TRACKERS-1:0] ok_output;

  for (genvar i = 0; i < TRACKERS; i++) begin : g_tracker
    logic busy_r;
    logic [AGE_W-1:0] age_r;
    logic [HALF_WIDTH_W-1:0] half_width_r;
    alct_pair_t alct_r;
    clct_pair_t clct_r;
    logic [SEGMENTS_PER_BX-1:0][2:0] taken_r;
    logic alias_r;
    lct_t [SEGMENTS_PER_BX-1:0] clct_lcts_r;
    lct_t [SEGMENTS_PER_BX-1:0] alct_lcts_r;

    logic [AGE_W-1:0] bx_age;
    logic [AGE_W-1:0] span;
    logic start;
    logic check;
    logic killed;
    logic [SEGMENTS_PER_BX-1:0][1:0] hits;
    logic [SEGMENTS_PER_BX-1:0][2:0] total;

    // BX of this cycle counted from the tracked take, which is BX 0
    assign bx_age = (i_phase == TAKE_PHASE) ? age_r + 1'b1 : age_r;
    assign span   = AGE_W'(2 * half_width_r);
    assign start  = i_rst_n && !busy_r && i_pick[i] && i_phase == TAKE_PHASE;
    assign check  = busy_r && i_phase == CHECK_PHASE;
    assign killed = busy_r && i_flush && bx_age <= span;

    // matched lcts of this BX carrying a tracked ALCT, found by its key
    always_comb begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        hits[s] = '0;
        for (int j = 0; j < SEGMENTS_PER_BX; j++) begin
          if (alct_r[s].valid && is_matched(
                  i_clct_lcts[j]
              ) && i_clct_lcts[j].wg_key == alct_r[s].key) begin
            hits[s] = hits[s] + 1'b1;
          end
        end
        total[s] = taken_r[s] + 3'(hits[s]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r <= 1'b0;
        age_r <= '0;
        half_width_r <= '0;
        alct_r <= '0;
        clct_r <= '0;
        taken_r <= '0;
        alias_r <= 1'b0;
        clct_lcts_r <= '0;
        alct_lcts_r <= '0;
      end else if (start) begin
        busy_r <= 1'b1;
        age_r <= '0;
        half_width_r <= i_cfg.half_width;
        alct_r <= i_alct_pair;
        clct_r <= i_clct_pair;
        taken_r <= '0;
        alias_r <= i_alct_pair.alct0.valid && i_alct_pair.alct1.valid
            && i_alct_pair.alct0.key == i_alct_pair.alct1.key;
        clct_lcts_r <= '0;
        alct_lcts_r <= '0;
      end else if (busy_r) begin
        if (killed || (i_phase == LAST_PHASE && bx_age == span + 1'b1)) begin
          busy_r <= 1'b0;
        end
        if (i_phase == TAKE_PHASE) begin
          age_r <= age_r + 1'b1;
        end
        if (check) begin
          taken_r <= total;
        end
        if (check && bx_age == AGE_W'(half_width_r)) begin
          clct_lcts_r <= i_clct_lcts;
        end
        if (check && bx_age == span) begin
          alct_lcts_r <= i_alct_lcts;
        end
        alias_r <= alias_r || clash[i];
      end
    end

    // ALCTs that a clct1 of this BX could still have taken
    always_comb begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        free[i][s]   = check && !alias_r && alct_r[s].valid && taken_r[s] == '0 && bx_age <= span;
        shared[i][s] = check && !alias_r && hits[s] == 2'd2;
      end
    end

    // each delivered CLCT is in the lct of its own slot or counted, in the BX h after its take
    always_comb begin
      logic [COUNT_W-1:0] unmatched;
      ok_clct[i] = 1'b1;
      unmatched  = '0;
      if (check && bx_age == AGE_W'(half_width_r)) begin
        for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
          if (clct_r[s].valid) begin
            if (i_clct_lcts[s].valid) begin
              ok_clct[i] = ok_clct[i] && i_clct_lcts[s].hs_key == clct_r[s].key
                  && i_clct_lcts[s].pattern == clct_r[s].pattern
                  && i_clct_lcts[s].bxn == clct_r[s].bxn
                  && i_clct_lcts[s].quality >= QUALITY_CLCT_ONLY
                  && (i_clct_lcts[s].quality != QUALITY_CLCT_ONLY || i_cfg.clct_only);
            end else begin
              ok_clct[i] = ok_clct[i] && !i_cfg.clct_only;
              unmatched  = unmatched + 1'b1;
            end
          end else begin
            ok_clct[i] = ok_clct[i] && !i_clct_lcts[s].valid;
          end
        end
        ok_clct[i] = ok_clct[i] && unmatched == COUNT_W'(i_match_events.clct_unmatched);

        // a clct1 behind a matched clct0 is never left alone
        ok_clct[i] = ok_clct[i] &&
            !(clct_r[1].valid && is_matched(i_clct_lcts[0]) && !is_matched(i_clct_lcts[1]));
      end
    end

    // each delivered ALCT is taken at most once, by a CLCT within h BX, and otherwise leaves in
    // the ALCT-only lct of its own slot or is counted, in the BX 2h after its take
    always_comb begin
      logic [COUNT_W-1:0] unmatched;
      ok_alct[i] = 1'b1;
      unmatched  = '0;
      if (check) begin
        for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
          if (!alias_r) begin
            for (int j = 0; j < SEGMENTS_PER_BX; j++) begin
              if (alct_r[s].valid && is_matched(
                      i_clct_lcts[j]
                  ) && i_clct_lcts[j].wg_key == alct_r[s].key) begin
                ok_alct[i] = ok_alct[i] && i_clct_lcts[j].accel == alct_r[s].accel;
              end
            end
            if (bx_age > span) begin
              ok_alct[i] = ok_alct[i] && hits[s] == '0;
            end
            ok_alct[i] = ok_alct[i] && (total[s] <= 3'd1 || (hits[s] == 2'd2 && taken_r[s] == '0)
                || (taken_r[s] == 3'd2 && hits[s] == '0));
          end
          if (bx_age == span) begin
            if (!alct_r[s].valid) begin
              ok_alct[i] = ok_alct[i] && !i_alct_lcts[s].valid;
            end else if (!alias_r && total[s] != '0) begin
              ok_alct[i] = ok_alct[i] && !i_alct_lcts[s].valid;
            end else if (!alias_r && i_cfg.alct_only) begin
              ok_alct[i] = ok_alct[i] && i_alct_lcts[s].valid
                  && i_alct_lcts[s].quality == QUALITY_ALCT_ONLY
                  && i_alct_lcts[s].wg_key == alct_r[s].key
                  && i_alct_lcts[s].accel == alct_r[s].accel
                  && i_alct_lcts[s].bxn == alct_r[s].bxn;
            end else if (!alias_r) begin
              ok_alct[i] = ok_alct[i] && !i_alct_lcts[s].valid;
              unmatched  = unmatched + 1'b1;
            end
          end
        end
        if (bx_age == span && !alias_r) begin
          ok_alct[i] = ok_alct[i] && unmatched == COUNT_W'(i_match_events.alct_unmatched);
        end

        // the merge sends every lct of one aligned BX, because there are never more than two
        if (bx_age == span) begin
          ok_alct[i] = ok_alct[i] && 2'(clct_lcts_r[0].valid) + 2'(clct_lcts_r[1].valid)
              + 2'(i_alct_lcts[0].valid) + 2'(i_alct_lcts[1].valid) <= 3'd2;
        end
      end
    end

    // the lcts of the tracked BX, and no other, are on o_lct throughout the BX 2h + 1 after the take
    assign ok_output[i] = !(busy_r && bx_age == span + 1'b1) || without_flag(
        i_lct
    ) == best_two(
        {alct_lcts_r, clct_lcts_r}
    );

    // segments and lcts of the tracked BX that a flush of this cycle must count
    always_comb begin
      pending_segments[i] = '0;
      pending_lcts[i] = '0;
      if (killed) begin
        for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
          if (bx_age <= AGE_W'(half_width_r) && clct_r[s].valid) begin
            pending_segments[i] = pending_segments[i] + 1'b1;
          end
          if (alct_r[s].valid && taken_r[s] == '0) begin
            pending_segments[i] = pending_segments[i] + 1'b1;
          end
          if (bx_age > AGE_W'(half_width_r) && clct_lcts_r[s].valid) begin
            pending_lcts[i] = pending_lcts[i] + 1'b1;
          end
        end
      end
    end

    assign o_busy[i] = busy_r;
    assign o_alias[i] = alias_r;
    assign tracked_alct[i] = alct_r;
  end

  // two trackers that overlap in time hold ALCTs within 2h + 1 BX of each other, and a shared key
  // there makes both lose track of which ALCT an lct carries
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      clash[i] = 1'b0;
      for (int j = 0; j < TRACKERS; j++) begin
        if (j != i && o_busy[i] && o_busy[j]) begin
          for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
            for (int r = 0; r < SEGMENTS_PER_BX; r++) begin
              if (tracked_alct[i][s].valid && tracked_alct[j][r].valid
                  && tracked_alct[i][s].key == tracked_alct[j][r].key) begin
                clash[i] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // a clct1 shares the ALCT of clct0 only when no other ALCT of its window is free
  logic ok_shared;

  always_comb begin
    ok_shared = 1'b1;
    for (int i = 0; i < TRACKERS; i++) begin
      for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
        if (shared[i][s]) begin
          for (int j = 0; j < TRACKERS; j++) begin
            for (int r = 0; r < SEGMENTS_PER_BX; r++) begin
              if (free[j][r] && !(j == i && r == s)) begin
                ok_shared = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // the match sends nothing from a BX taken before the last flush or reset, the clct side for h BX
  // after it and the ALCT side for 2h
  localparam int SINCE_W = $clog2(2 * HALF_WIDTH_LIMIT + 2);

  logic [SINCE_W-1:0] since_r;
  logic ok_clct_quiet;
  logic ok_alct_quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= SINCE_W'(1);
    end else if (i_flush) begin
      since_r <= '0;
    end else if (i_phase == LAST_PHASE && since_r != '1) begin
      since_r <= since_r + 1'b1;
    end
  end

  assign ok_clct_quiet = !(i_phase == CHECK_PHASE && since_r <= SINCE_W'(i_cfg.half_width))
      || (!i_clct_lcts[0].valid && !i_clct_lcts[1].valid && i_match_events.clct_unmatched == '0);
  assign ok_alct_quiet = !(i_phase == CHECK_PHASE && since_r <= SINCE_W'(2 * i_cfg.half_width))
      || (!i_alct_lcts[0].valid && !i_alct_lcts[1].valid && i_match_events.alct_unmatched == '0);

  // flush counts, exact when every BX is tracked
  logic flush_previous_r;
  logic any_alias_r;
  logic [COUNT_W-1:0] expected_segments_r;
  logic [COUNT_W-1:0] expected_lcts_r;
  logic [COUNT_W-1:0] expected_segments;
  logic [COUNT_W-1:0] expected_lcts;
  logic ok_counts;

  always_comb begin
    expected_segments = '0;
    expected_lcts = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      expected_segments = expected_segments + pending_segments[i];
      expected_lcts = expected_lcts + pending_lcts[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_previous_r <= 1'b0;
      any_alias_r <= 1'b0;
      expected_segments_r <= '0;
      expected_lcts_r <= '0;
    end else begin
      flush_previous_r <= i_flush;
      any_alias_r <= o_alias != '0;
      expected_segments_r <= expected_segments;
      expected_lcts_r <= expected_lcts;
    end
  end

  always_comb begin
    ok_counts = 1'b1;
    if (!flush_previous_r) begin
      ok_counts = i_match_events.flushed == '0 && i_merge_events.lost == '0;
    end else if (EVERY_BX) begin
      ok_counts = COUNT_W'(i_merge_events.lost) == expected_lcts_r
          && (any_alias_r || COUNT_W'(i_match_events.flushed) == expected_segments_r);
    end else begin
      ok_counts = COUNT_W'(i_merge_events.lost) >= expected_lcts_r
          && (any_alias_r || COUNT_W'(i_match_events.flushed) >= expected_segments_r);
    end
  end

  // o_lct is zero in the 2h + 1 BX after a flush and after reset, whose lcts were never taken
  logic [LEFT_W-1:0] quiet_left_r;
  logic quiet_r;
  logic started_r;
  logic ok_quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b1;
      quiet_left_r <= '0;
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
      if (i_flush) begin
        quiet_left_r <= LEFT_W'(2 * i_cfg.half_width + 1);
      end else if (!started_r) begin
        quiet_left_r <= LEFT_W'(2 * i_cfg.half_width);
      end else if (i_phase == LAST_PHASE) begin
        quiet_r <= quiet_left_r != '0;
        if (quiet_left_r != '0) begin
          quiet_left_r <= quiet_left_r - 1'b1;
        end
      end
    end
  end

  assign ok_quiet = !quiet_r || i_lct == '0;

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (CHECKS[0]) begin
        assert (ok_clct == '1);
        assert (ok_clct_quiet);
      end
      if (CHECKS[1]) begin
        assert (ok_alct == '1);
        assert (ok_shared);
        assert (ok_alct_quiet);
      end
      if (CHECKS[2]) begin
        assert (ok_output == '1);
        assert (ok_quiet);
      end
      if (CHECKS[3]) begin
        assert (ok_counts);
      end
    end
  end
`else
  a_clct_leaves_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_clct == '1);

  a_alct_leaves_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_alct == '1);

  a_clct_side_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_clct_quiet);

  a_alct_side_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_alct_quiet);

  a_shared_last_resort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_shared);

  a_lct_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_output == '1);

  a_flush_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_counts);

  a_quiet_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_quiet);
`endif

endmodule
