`include "lia_defines.svh"

module lia_clct_pattern
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter int NUM_CFEBS = `LIA_NUM_CFEBS,
    localparam int NUM_HALF_STRIPS = NUM_CFEBS * CFEB_HALF_STRIPS,
    localparam int NUM_KEYS = NUM_HALF_STRIPS
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic       [   PHASE_W-1:0]                      i_phase,
    input  bx_rec_t                                          i_bx_rec,
    input  clct_cfg_t                                        i_cfg,
    input  logic       [NUM_LAYERS-1:0][NUM_HALF_STRIPS-1:0] i_persist,
    output clct_cand_t [  NUM_KEYS-1:0]                      o_cand,
    output logic       [CLCT_BXN_W-1:0]                      o_cand_bxn,
    output logic                                             o_pretrig,
    output logic                                             o_skipped
);

  // load phases, each register loads at the end of its phase
  localparam logic [PHASE_W-1:0] LAYER_PHASE = 3'd5;
  localparam logic [PHASE_W-1:0] COUNT_PHASE = 3'd6;
  localparam logic [PHASE_W-1:0] BEST_PHASE = 3'd7;
  localparam logic [PHASE_W-1:0] VALID_PHASE = 3'd0;

  logic [NUM_KEYS-1:0][NUM_PATTERNS-1:0][LAYERS_W-1:0] layers;
  logic [NUM_KEYS-1:0][LAYERS_W-1:0] best_layers;
  logic [NUM_KEYS-1:0][PATTERN_W-1:0] best_pattern;
  logic [NUM_KEYS-1:0] pretrig;
  logic [NUM_KEYS-1:0] read;
  logic [CLCT_BXN_W-1:0] read_bxn;
  logic [LAYERS_W-1:0] valid_threshold;
  clct_cand_t [NUM_KEYS-1:0] cand_nxt;
  clct_cand_t [NUM_KEYS-1:0] cand_r;
  logic [CLCT_BXN_W-1:0] cand_bxn_r;

  // fields of the shared records that only the other units read
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_fields = ^{
    i_cfg.persistence,
    i_cfg.automask_enable,
    i_cfg.automask_window,
    i_cfg.hot_threshold,
    i_cfg.ghost_distance,
    i_cfg.fast,
    i_bx_rec.bx_free,
    i_bx_rec.bxn[BXN_W-1:CLCT_BXN_W],
    i_bx_rec.l1a,
    i_bx_rec.l1a_number,
    i_bx_rec.bx0,
    i_bx_rec.bc_reset,
    i_bx_rec.resync,
    i_bx_rec.test_pulse,
    i_bx_rec.bx0_error_flag
  };

  lia_clct_pattern_count #(
      .NUM_CFEBS  (NUM_CFEBS),
      .LAYER_PHASE(LAYER_PHASE),
      .COUNT_PHASE(COUNT_PHASE)
  ) u_count (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_phase   (i_phase),
      .i_patterns(i_cfg.patterns),
      .i_persist (i_persist),
      .o_layers  (layers)
  );

  lia_clct_pattern_best #(
      .NUM_CFEBS (NUM_CFEBS),
      .BEST_PHASE(BEST_PHASE)
  ) u_best (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_phase              (i_phase),
      .i_pretrig_threshold  (i_cfg.pretrig_threshold),
      .i_pretrig_min_pattern(i_cfg.pretrig_min_pattern),
      .i_layers             (layers),
      .o_best_layers        (best_layers),
      .o_best_pattern       (best_pattern),
      .o_pretrig            (pretrig)
  );

  lia_clct_pattern_drift #(
      .NUM_CFEBS  (NUM_CFEBS),
      .VALID_PHASE(VALID_PHASE)
  ) u_drift (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_phase      (i_phase),
      .i_drift_delay(i_cfg.drift_delay),
      .i_bxn        (i_bx_rec.bxn[CLCT_BXN_W-1:0]),
      .i_pretrig    (pretrig),
      .o_read       (read),
      .o_read_bxn   (read_bxn),
      .o_pretrig    (o_pretrig),
      .o_skipped    (o_skipped)
  );

  assign valid_threshold = (i_cfg.valid_threshold == '0) ? LAYERS_W'(1) : i_cfg.valid_threshold;

  // validation
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      cand_nxt[k] = '0;
      if (read[k] && best_layers[k] >= valid_threshold
          && best_pattern[k] >= i_cfg.valid_min_pattern) begin
        cand_nxt[k].valid   = 1'b1;
        cand_nxt[k].layers  = best_layers[k];
        cand_nxt[k].pattern = best_pattern[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r <= '0;
      cand_bxn_r <= '0;
    end else if (i_phase == VALID_PHASE) begin
      cand_r <= cand_nxt;
      cand_bxn_r <= read_bxn;
    end
  end

  assign o_cand = cand_r;
  assign o_cand_bxn = cand_bxn_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;
  logic [PHASE_W-1:0] phase_previous_r;
  clct_cand_t [NUM_KEYS-1:0] cand_previous_r;
  logic [CLCT_BXN_W-1:0] cand_bxn_previous_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
    phase_previous_r <= i_phase;
    cand_previous_r <= cand_r;
    cand_bxn_previous_r <= cand_bxn_r;
  end

  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_previous_r != VALID_PHASE
      |-> cand_r == cand_previous_r && cand_bxn_r == cand_bxn_previous_r);

  for (genvar k = 0; k < NUM_KEYS; k++) begin : g_check
    a_cand_layers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
        cand_r[k].valid
        |-> cand_r[k].layers != '0 && cand_r[k].layers <= LAYERS_W'(NUM_LAYERS));

    a_cand_pattern :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
        cand_r[k].valid |-> cand_r[k].pattern < PATTERN_W'(NUM_PATTERNS));

    a_cand_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
        !cand_r[k].valid |-> cand_r[k] == '0);
  end
`endif

endmodule
