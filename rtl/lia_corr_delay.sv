module lia_corr_delay
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
#(
    parameter int WIDTH = ALCT_WORD_W
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [        PHASE_W-1:0] i_phase,
    input  logic [          WIDTH-1:0] i_word,
    input  logic [     BX_DELAY_W-1:0] i_bx_delay,
    input  logic                       i_flush,
    output logic [          WIDTH-1:0] o_pair,
    output logic [FLUSHED_COUNT_W-1:0] o_flushed
);

  localparam int SEG_W = WIDTH / SEGMENTS_PER_BX;
  localparam int STAGES = DELAY_SLOTS - 1;
  localparam logic [PHASE_W-1:0] SHIFT_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] FLUSH_PHASE = PHASE_W'(1);

  logic [STAGES-1:0][WIDTH-1:0] stage_word_r;
  logic [STAGES-1:0][SEGMENTS_PER_BX-1:0] stage_valid_r;
  logic [SEGMENTS_PER_BX-1:0][SEG_W-1:0] incoming;
  logic [SEGMENTS_PER_BX-1:0] incoming_valid;
  logic [STAGES-1:0] keep;
  logic [DELAY_SLOTS-1:0][WIDTH-1:0] tap_words;
  logic [DELAY_SLOTS-1:0][SEGMENTS_PER_BX-1:0] tap_valids;
  logic [SEGMENTS_PER_BX-1:0][SEG_W-1:0] tap_word;
  logic [SEGMENTS_PER_BX-1:0] tap_valid;
  logic [SEGMENTS_PER_BX-1:0][SEG_W-1:0] pair_nxt;
  logic [SEGMENTS_PER_BX-1:0][SEG_W-1:0] pair_r;
  logic [FLUSHED_COUNT_W-1:0] live_count;
  logic [FLUSHED_COUNT_W-1:0] flushed_r;

  assign incoming = i_word;

  for (genvar i = 0; i < SEGMENTS_PER_BX; i++) begin : g_incoming
    assign incoming_valid[i] = incoming[i][0];
  end

  // stage j holds capture bx k-2-j in bx k, and is still to be sent only while j < D
  for (genvar j = 0; j < STAGES; j++) begin : g_keep
    assign keep[j] = (i_bx_delay > BX_DELAY_W'(j));
  end

  // payloads are never read without their valid bits
  always_ff @(posedge i_clk) begin
    if (i_phase == SHIFT_PHASE) begin
      stage_word_r <= {stage_word_r[STAGES-2:0], i_word};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else if (i_flush) begin
      stage_valid_r <= '0;
    end else if (i_phase == SHIFT_PHASE) begin
      for (int j = 0; j < STAGES; j++) begin
        if (!keep[j]) begin
          stage_valid_r[j] <= '0;
        end else if (j == 0) begin
          stage_valid_r[j] <= incoming_valid;
        end else begin
          stage_valid_r[j] <= stage_valid_r[j-1];
        end
      end
    end
  end

  // output tap, tap d is stage d-1 and tap 0 the incoming word
  assign tap_words  = {stage_word_r, incoming};
  assign tap_valids = {stage_valid_r, incoming_valid};
  assign tap_word   = tap_words[i_bx_delay];
  assign tap_valid  = tap_valids[i_bx_delay];

  for (genvar i = 0; i < SEGMENTS_PER_BX; i++) begin : g_pair
    assign pair_nxt[i] = tap_valid[i] ? tap_word[i] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r <= '0;
    end else if (i_phase == SHIFT_PHASE) begin
      pair_r <= pair_nxt;
    end
  end

  assign o_pair = pair_r;

  // segments dropped by a flush
  assign live_count = FLUSHED_COUNT_W'($countones(stage_valid_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushed_r <= '0;
    end else begin
      flushed_r <= i_flush ? live_count : '0;
    end
  end

  assign o_flushed = flushed_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_flush_in_phase_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> (i_phase == FLUSH_PHASE));

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_flush |=> (stage_valid_r == '0));

  a_pair_changes_in_phase_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (o_pair != $past(
      o_pair
  )) |-> (i_phase == '0));

  a_pair_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_r[1][0] |-> pair_r[0][0]);

  a_pair_absent_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pair_r[0][0] || pair_r[0] == '0) && (pair_r[1][0] || pair_r[1] == '0));

  a_stages_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stage_valid_r & {STAGES{2'b01}}) ==
      ((stage_valid_r | (stage_valid_r >> 1)) & {STAGES{2'b01}}));

  a_flushed_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (o_flushed != '0) |-> $past(
      i_flush
  ));
`endif

endmodule
