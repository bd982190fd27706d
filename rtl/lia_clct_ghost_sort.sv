module lia_clct_ghost_sort
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter  int NUM_CFEBS = 7,
    localparam int NUM_KEYS  = NUM_CFEBS * CFEB_HALF_STRIPS
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic       [         PHASE_W-1:0] i_phase,
    input  logic       [GHOST_DISTANCE_W-1:0] i_ghost_distance,
    input  clct_cand_t [        NUM_KEYS-1:0] i_cand,
    input  logic       [      CLCT_BXN_W-1:0] i_cand_bxn,
    output clct_word_t                        o_clct,
    output logic       [    CLCT_COUNT_W-1:0] o_clct_count
);

  // i_cand of validation BX v holds from phase 1 of BX v+4 to phase 0 of BX v+5
  localparam logic [PHASE_W-1:0] CAND_FIRST_PHASE = 3'd1;

  // load phases, each register loads at the end of its phase
  localparam logic [PHASE_W-1:0] COMPARE_PHASE = 3'd1;
  localparam logic [PHASE_W-1:0] SELECT_PHASE = 3'd2;
  localparam logic [PHASE_W-1:0] SORT_PHASE = 3'd3;
  localparam logic [PHASE_W-1:0] WORD_PHASE = 3'd7;
  localparam logic [PHASE_W-1:0] CLCT_FIRST_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] OUTPUT_PHASE = CLCT_FIRST_PHASE - 1'b1;

  clct_cand_t [NUM_KEYS-1:0] cand_rank;
  clct_cand_t [NUM_KEYS-1:0] survivor_rank;
  clct_cand_t best_rank;
  clct_cand_t second_rank;
  logic [CLCT_KEY_W-1:0] best_key;
  logic [CLCT_KEY_W-1:0] second_key;
  logic [CLCT_BXN_W-1:0] bxn_r;
  clct_word_t word_r;
  logic [CLCT_COUNT_W-1:0] word_count_r;
  clct_word_t clct_r;
  logic [CLCT_COUNT_W-1:0] clct_count_r;

  // the rank carries the whole candidate, so the data lanes of both units are tied off
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_KEYS-1:0] survivor_data;
  logic best_data;
  logic second_data;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic clct_t make_clct(clct_cand_t rank, logic [CLCT_KEY_W-1:0] key,
                                      logic [CLCT_BXN_W-1:0] bxn);
    clct_t clct;
    clct = '0;
    if (rank.valid) begin
      clct.valid = 1'b1;
      clct.bxn = bxn;
      clct.key = key;
      clct.pattern = rank.pattern;
      clct.layers = rank.layers;
    end
    return clct;
  endfunction

  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      cand_rank[k] = i_cand[k].valid ? i_cand[k] : '0;
    end
  end

  lia_ghost #(
      .NUM_KEYS(NUM_KEYS),
      .RANK_W($bits(clct_cand_t)),
      .DATA_W(1),
      .MAX_DISTANCE(2 ** GHOST_DISTANCE_W - 1),
      .COMPARE_PHASE(COMPARE_PHASE),
      .SELECT_PHASE(SELECT_PHASE)
  ) u_ghost (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_distance(i_ghost_distance),
      .i_skip_previous(1'b0),
      .i_rank(cand_rank),
      .i_data('0),
      .o_survivor_rank(survivor_rank),
      .o_survivor_data(survivor_data)
  );

  lia_best_two #(
      .NUM_ITEMS(NUM_KEYS),
      .RANK_W($bits(clct_cand_t)),
      .DATA_W(1),
      .STAGES(4),
      .FIRST_PHASE(SORT_PHASE),
      .INDEX_W(CLCT_KEY_W)
  ) u_sort (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_rank(survivor_rank),
      .i_data('0),
      .o_best_rank(best_rank),
      .o_best_data(best_data),
      .o_best_index(best_key),
      .o_second_rank(second_rank),
      .o_second_data(second_data),
      .o_second_index(second_key)
  );

  // pre-trigger BX of the candidates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bxn_r <= '0;
    end else if (i_phase == COMPARE_PHASE) begin
      bxn_r <= i_cand_bxn;
    end
  end

  // clct word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
      word_count_r <= '0;
    end else if (i_phase == WORD_PHASE) begin
      word_r.clct0 <= make_clct(best_rank, best_key, bxn_r);
      word_r.clct1 <= make_clct(second_rank, second_key, bxn_r);
      word_count_r <= {1'b0, best_rank.valid} + {1'b0, second_rank.valid};
    end
  end

  // output, one BX after the word, changes at the start of phase 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clct_r <= '0;
      clct_count_r <= '0;
    end else begin
      clct_count_r <= '0;
      if (i_phase == OUTPUT_PHASE) begin
        clct_r <= word_r;
        clct_count_r <= word_count_r;
      end
    end
  end

  assign o_clct = clct_r;
  assign o_clct_count = clct_count_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;
  logic [PHASE_W-1:0] phase_previous_r;
  clct_cand_t [NUM_KEYS-1:0] cand_previous_r;
  logic [CLCT_BXN_W-1:0] cand_bxn_previous_r;
  clct_word_t clct_previous_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
    phase_previous_r <= i_phase;
    cand_previous_r <= i_cand;
    cand_bxn_previous_r <= i_cand_bxn;
    clct_previous_r <= clct_r;
  end

  a_cand_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_phase != CAND_FIRST_PHASE
      |-> i_cand == cand_previous_r && i_cand_bxn == cand_bxn_previous_r);

  a_clct_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_phase != CLCT_FIRST_PHASE |-> clct_r == clct_previous_r);

  a_clct_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clct_r.clct1.valid |-> clct_r.clct0.valid && clct_r.clct0.bxn == clct_r.clct1.bxn
          && {clct_r.clct0.layers, clct_r.clct0.pattern, clct_r.clct0.key}
             > {clct_r.clct1.layers, clct_r.clct1.pattern, clct_r.clct1.key});

  a_clct0_unused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clct_r.clct0.valid |-> clct_r.clct0 == '0);

  a_clct1_unused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clct_r.clct1.valid |-> clct_r.clct1 == '0);

  a_clct_key_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clct_r.clct0.valid |-> int'(clct_r.clct0.key) < NUM_KEYS);

  a_clct_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_previous_r == OUTPUT_PHASE
      |-> clct_count_r == {1'b0, clct_r.clct0.valid} + {1'b0, clct_r.clct1.valid});

  a_clct_count_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_previous_r != OUTPUT_PHASE |-> clct_count_r == '0);
`endif

endmodule
