module lia_corr_tb_props
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic          [        PHASE_W-1:0] i_phase,
    input match_cfg_t                          i_cfg,
    input logic                                i_flush,
    input alct_word_t                          i_alct_pair,
    input clct_word_t                          i_clct_pair,
    input lct_t          [SEGMENTS_PER_BX-1:0] i_clct_lcts,
    input lct_t          [SEGMENTS_PER_BX-1:0] i_alct_lcts,
    input match_events_t                       i_match_events,
    input lct_word_t                           i_lct,
    input merge_events_t                       i_merge_events
);

  // one tracker per BX of the longest span, taking turns, so that every BX is followed
  localparam int TRACKERS = 2 * MAX_HALF_WIDTH + 2;

  logic [$clog2(TRACKERS)-1:0] turn_r;
  logic [TRACKERS-1:0] pick;
  logic [TRACKERS-1:0] busy;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRACKERS-1:0] alias_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
    end else if (i_phase == '0) begin
      turn_r <= (int'(turn_r) == TRACKERS - 1) ? '0 : turn_r + 1'b1;
    end
  end

  assign pick = (i_phase == '0) ? TRACKERS'(1) << turn_r : '0;

  lia_corr_match_props #(
      .HALF_WIDTH_LIMIT(MAX_HALF_WIDTH),
      .TRACKERS(TRACKERS),
      .EVERY_BX(1'b1)
  ) u_match_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_cfg(i_cfg),
      .i_flush(i_flush),
      .i_alct_pair(i_alct_pair),
      .i_clct_pair(i_clct_pair),
      .i_clct_lcts(i_clct_lcts),
      .i_alct_lcts(i_alct_lcts),
      .i_match_events(i_match_events),
      .i_lct(i_lct),
      .i_merge_events(i_merge_events),
      .i_pick(pick),
      .o_busy(busy),
      .o_alias(alias_seen)
  );

  a_every_bx_followed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick & busy) == '0);

endmodule

bind lia_corr lia_corr_tb_props u_tb_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_phase(phase),
    .i_cfg(cfg.match),
    .i_flush(flush),
    .i_alct_pair(alct_pair),
    .i_clct_pair(clct_pair),
    .i_clct_lcts(clct_lcts),
    .i_alct_lcts(alct_lcts),
    .i_match_events(match_events),
    .i_lct(lct_word),
    .i_merge_events(merge_events)
);
