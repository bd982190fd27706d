`include "lia_defines.svh"

module lia_ghost_sort
  import lia_pkg::*;
#(
    parameter  int NUM_SLICES = `LIA_NUM_SLICES,
    localparam int NUM_KEYS   = NUM_SLICES * SLICE_WIRE_GROUPS
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [  PHASE_W-1:0] i_phase,
    // shared configuration record, only the trigger fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cand_t     [ NUM_KEYS-1:0] i_cand,
    input  logic      [LCT_BXN_W-1:0] i_cand_bxn,
    input  logic      [BX_FREE_W-1:0] i_cand_bx_free,
    input  logic                      i_cand_changed,
    output lct_word_t                 o_lct,
    output logic      [BX_FREE_W-1:0] o_lct_bx_free,
    output logic      [          1:0] o_lct_count
);

  // i_cand of validation BX v holds from phase 2 of BX v+2 to phase 1 of BX v+3
  localparam logic [PHASE_W-1:0] CAND_FIRST_PHASE = 3'd2;

  // load phases, each register loads at the end of its phase
  localparam logic [PHASE_W-1:0] COMPARE_PHASE = 3'd2;
  localparam logic [PHASE_W-1:0] SELECT_PHASE = 3'd3;
  localparam logic [PHASE_W-1:0] SORT_PHASE = 3'd4;
  localparam logic [PHASE_W-1:0] WORD_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] LCT_FIRST_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] OUTPUT_PHASE = LCT_FIRST_PHASE - 1'b1;

  // the anode ranks ghosts by layer count alone and carries the accelerator bit
  typedef struct packed {
    logic valid;
    logic [2:0] layers;
  } ghost_rank_t;

  ghost_rank_t [NUM_KEYS-1:0] cand_rank;
  logic [NUM_KEYS-1:0] cand_accel;
  ghost_rank_t [NUM_KEYS-1:0] survivor_rank;
  logic [NUM_KEYS-1:0] survivor_accel;
  cand_t [NUM_KEYS-1:0] survivor;
  cand_t best;
  cand_t second;
  logic [KEY_W-1:0] best_key;
  logic [KEY_W-1:0] second_key;
  logic [LCT_BXN_W-1:0] bxn_r;
  logic [BX_FREE_W-1:0] bx_free_r;
  lct_word_t word_r;
  logic [BX_FREE_W-1:0] word_bx_free_r;
  logic [1:0] word_count_r;

  function automatic lct_t make_lct(cand_t cand, logic [KEY_W-1:0] key, logic [LCT_BXN_W-1:0] bxn);
    lct_t lct;
    lct = '0;
    if (cand.valid) begin
      lct.valid = 1'b1;
      lct.bxn = bxn;
      lct.key = key;
      lct.accel = cand.accel;
      lct.quality = (cand.layers > 3'd3) ? QUALITY_W'(cand.layers - 3'd3) : '0;
    end
    return lct;
  endfunction

  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      cand_rank[k] = i_cand[k].valid ? '{valid: 1'b1, layers: i_cand[k].layers} : '0;
      cand_accel[k] = i_cand[k].accel;
      survivor[k] = '{
          valid: survivor_rank[k].valid,
          layers: survivor_rank[k].layers,
          accel: survivor_accel[k]
      };
    end
  end

  lia_ghost #(
      .NUM_KEYS(NUM_KEYS),
      .RANK_W($bits(ghost_rank_t)),
      .DATA_W(1),
      .MAX_DISTANCE(3),
      .COMPARE_PHASE(COMPARE_PHASE),
      .SELECT_PHASE(SELECT_PHASE)
  ) u_ghost (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_distance(i_cfg.ghost_distance),
      .i_skip_previous(i_cand_changed),
      .i_rank(cand_rank),
      .i_data(cand_accel),
      .o_survivor_rank(survivor_rank),
      .o_survivor_data(survivor_accel)
  );

  lia_sort #(
      .NUM_SLICES (NUM_SLICES),
      .FIRST_PHASE(SORT_PHASE)
  ) u_sort (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_pref_mode(i_cfg.pref_mode),
      .i_survivor(survivor),
      .o_best(best),
      .o_best_key(best_key),
      .o_second(second),
      .o_second_key(second_key)
  );

  // pre-trigger BX of the candidates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bxn_r <= '0;
      bx_free_r <= '0;
    end else if (i_phase == COMPARE_PHASE) begin
      bxn_r <= i_cand_bxn;
      bx_free_r <= i_cand_bx_free;
    end
  end

  // lct word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
      word_bx_free_r <= '0;
      word_count_r <= '0;
    end else if (i_phase == WORD_PHASE) begin
      word_r.lct0 <= make_lct(best, best_key, bxn_r);
      word_r.lct1 <= make_lct(second, second_key, bxn_r);
      word_bx_free_r <= bx_free_r;
      word_count_r <= {1'b0, best.valid} + {1'b0, second.valid};
    end
  end

  // output, changes at the start of phase 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lct <= '0;
      o_lct_bx_free <= '0;
      o_lct_count <= '0;
    end else begin
      o_lct_count <= '0;
      if (i_phase == OUTPUT_PHASE) begin
        o_lct <= word_r;
        o_lct_bx_free <= word_bx_free_r;
        o_lct_count <= word_count_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  logic [PHASE_W-1:0] phase_q;
  cand_t [NUM_KEYS-1:0] cand_q;
  logic [LCT_BXN_W-1:0] cand_bxn_q;
  logic [BX_FREE_W-1:0] cand_bx_free_q;
  logic cand_changed_q;
  lct_word_t lct_q;
  logic [BX_FREE_W-1:0] lct_bx_free_q;

  always_ff @(posedge i_clk) begin
    phase_q <= i_phase;
    cand_q <= i_cand;
    cand_bxn_q <= i_cand_bxn;
    cand_bx_free_q <= i_cand_bx_free;
    cand_changed_q <= i_cand_changed;
    lct_q <= o_lct;
    lct_bx_free_q <= o_lct_bx_free;
  end

  a_cand_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_phase != CAND_FIRST_PHASE
      |-> i_cand == cand_q && i_cand_bxn == cand_bxn_q && i_cand_bx_free == cand_bx_free_q
          && i_cand_changed == cand_changed_q);

  a_lct_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase != LCT_FIRST_PHASE |-> o_lct == lct_q && o_lct_bx_free == lct_bx_free_q);

  a_lct_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lct.lct1.valid |-> o_lct.lct0.valid && o_lct.lct0.key != o_lct.lct1.key
          && o_lct.lct0.quality >= o_lct.lct1.quality && o_lct.lct0.bxn == o_lct.lct1.bxn);

  a_lct0_unused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_lct.lct0.valid |-> o_lct.lct0 == '0);

  a_lct1_unused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_lct.lct1.valid |-> o_lct.lct1 == '0);

  a_lct_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_q == OUTPUT_PHASE |-> o_lct_count == {1'b0, o_lct.lct0.valid} + {1'b0, o_lct.lct1.valid});

  a_lct_count_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_q != OUTPUT_PHASE |-> o_lct_count == '0);
`endif

endmodule
