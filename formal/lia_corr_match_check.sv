module lia_corr_match_check
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
#(
    parameter int HALF_WIDTH_LIMIT = 2,
    parameter int TRACKERS = 1,
    parameter logic [3:0] CHECKS = '1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);

  // time base
  logic [PHASE_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + PHASE_W'(1);
    end
  end

  // matching settings change at a BX boundary, and a change flushes in phase 1 as any other
  // flushing change does
  match_cfg_t cfg_stim;
  match_cfg_t cfg_r;
  match_cfg_t cfg_last_r;
  logic flush_r;
  logic sync_error;

  assign cfg_stim   = i_stim[4:0];
  assign sync_error = i_stim[7];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= cfg_stim;
      cfg_last_r <= cfg_stim;
      flush_r <= 1'b0;
    end else begin
      if (phase_r == LAST_PHASE && i_stim[5]) begin
        cfg_r <= cfg_stim;
      end
      cfg_last_r <= cfg_r;
      flush_r <= phase_r == '0 && (cfg_r != cfg_last_r || i_stim[6]);
    end
  end

  // segments as the check unit delivers them, compacted and zero when absent
  logic [TRACKERS-1:0] pick;
  logic [TRACKERS-1:0] busy;
  alct_word_t alct_pair;
  clct_word_t clct_pair;
  alct_t [SEGMENTS_PER_BX-1:0] alct_slot;
  clct_t [SEGMENTS_PER_BX-1:0] clct_slot;

  // Tracker i follows keys 2i + 1 and 2i + 2, and every other ALCT has key 0. The CLCT key, pattern
  // and BXN and the ALCT BXN get one free bit each, which keeps the proof small, because the match
  // and the merge only move these fields and one bit shows any mix-up.
  for (genvar s = 0; s < SEGMENTS_PER_BX; s++) begin : g_slot
    always_comb begin
      alct_slot[s] = '0;
      if (i_stim[16+8*s]) begin
        alct_slot[s].valid = 1'b1;
        alct_slot[s].quality = i_stim[18+8*s:17+8*s];
        alct_slot[s].accel = i_stim[19+8*s];
        alct_slot[s].bxn = SEG_BXN_W'(i_stim[20+8*s]);
        for (int i = 0; i < TRACKERS; i++) begin
          if (pick[i]) begin
            alct_slot[s].key = WG_KEY_W'(2 * i + s + 1);
          end
        end
      end
      clct_slot[s] = '0;
      if (i_stim[40+8*s]) begin
        clct_slot[s].valid = 1'b1;
        clct_slot[s].layers = i_stim[43+8*s:41+8*s];
        clct_slot[s].pattern = CLCT_PATTERN_W'(i_stim[44+8*s]);
        clct_slot[s].key = HS_KEY_W'(i_stim[45+8*s]);
        clct_slot[s].bxn = SEG_BXN_W'(i_stim[46+8*s]);
      end
    end
  end

  assign alct_pair = alct_slot;
  assign clct_pair = clct_slot;

  // one tracker starts at a time, so that their keys never meet
  always_comb begin
    pick = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (i_stim[8+i] && !busy[i] && phase_r == '0 && pick == '0) begin
        pick[i] = 1'b1;
      end
    end
  end

  lct_t [SEGMENTS_PER_BX-1:0] clct_lcts;
  lct_t [SEGMENTS_PER_BX-1:0] alct_lcts;
  match_events_t match_events;
  lct_word_t lct;
  merge_events_t merge_events;
  logic [TRACKERS-1:0] alias_seen;

  lia_corr_match #(
      .HALF_WIDTH_LIMIT(HALF_WIDTH_LIMIT)
  ) u_match (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_cfg(cfg_r),
      .i_flush(flush_r),
      .i_alct_pair(alct_pair),
      .i_clct_pair(clct_pair),
      .o_clct_lcts(clct_lcts),
      .o_alct_lcts(alct_lcts),
      .o_events(match_events)
  );

  lia_corr_merge #(
      .HALF_WIDTH_LIMIT(HALF_WIDTH_LIMIT)
  ) u_merge (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_half_width(cfg_r.half_width),
      .i_flush(flush_r),
      .i_sync_error(sync_error),
      .i_clct_lcts(clct_lcts),
      .i_alct_lcts(alct_lcts),
      .o_lct(lct),
      .o_events(merge_events)
  );

  lia_corr_match_props #(
      .HALF_WIDTH_LIMIT(HALF_WIDTH_LIMIT),
      .TRACKERS(TRACKERS),
      .EVERY_BX(1'b0),
      .CHECKS(CHECKS)
  ) u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_cfg(cfg_r),
      .i_flush(flush_r),
      .i_alct_pair(alct_pair),
      .i_clct_pair(clct_pair),
      .i_clct_lcts(clct_lcts),
      .i_alct_lcts(alct_lcts),
      .i_match_events(match_events),
      .i_lct(lct),
      .i_merge_events(merge_events),
      .i_pick(pick),
      .o_busy(busy),
      .o_alias(alias_seen)
  );

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // the format check passes only these shapes, and the compaction fills slot 0 first
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (cfg_stim.half_width <= HALF_WIDTH_W'(HALF_WIDTH_LIMIT));
    assume (!clct_pair.clct1.valid || clct_pair.clct0.valid);
    assume (!alct_pair.alct1.valid || alct_pair.alct0.valid);
    for (int s = 0; s < SEGMENTS_PER_BX; s++) begin
      assume (!clct_slot[s].valid || (clct_slot[s].layers != '0
          && clct_slot[s].layers <= CLCT_LAYERS_W'(MAX_CLCT_LAYERS)));
    end
  end

  // the key rule above keeps every tracked ALCT recognizable
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (alias_seen == '0);
    end
  end
`endif

endmodule
