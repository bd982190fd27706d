`include "lia_defines.svh"

module lia_pattern
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = `LIA_NUM_SLICES,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic    [     PHASE_W-1:0] i_phase,
    // the pre-trigger BX is taken from the BX record, which carries its own index
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [   BX_FREE_W-1:0] i_bx_free,
    // only the BX index and the low BX counter bits are used
    input  bx_rec_t                    i_bx_rec,
    // shared configuration record, only the trigger fields are used
    input  cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [NUM_CHANNELS-1:0] i_stretched,
    output cand_t   [    NUM_KEYS-1:0] o_cand,
    output logic    [   LCT_BXN_W-1:0] o_cand_bxn,
    output logic    [   BX_FREE_W-1:0] o_cand_bx_free,
    output logic                       o_pretrig
);

  // load phases, each register loads at the end of its phase
  localparam logic [PHASE_W-1:0] ENVELOPE_PHASE = 3'd6;
  localparam logic [PHASE_W-1:0] COUNT_PHASE = 3'd7;
  localparam logic [PHASE_W-1:0] PRETRIG_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] CAND_PHASE = 3'd1;

  localparam int LAYERS_W = $clog2(NUM_LAYERS + 1);

  logic [NUM_KEYS-1:0][LAYERS_W-1:0] collision_layers;
  logic [NUM_KEYS-1:0][LAYERS_W-1:0] accel_layers;
  logic [NUM_KEYS-1:0] pretrig_now;
  logic [NUM_KEYS-1:0] pretrig_delayed;
  logic [LCT_BXN_W-1:0] delayed_bxn;
  logic [BX_FREE_W-1:0] delayed_bx_free;
  logic collision_allowed;
  logic accel_allowed;
  logic [LAYERS_W-1:0] valid_threshold;
  cand_t [NUM_KEYS-1:0] cand_nxt;

  lia_pattern_count #(
      .NUM_SLICES(NUM_SLICES),
      .ENVELOPE_PHASE(ENVELOPE_PHASE),
      .COUNT_PHASE(COUNT_PHASE)
  ) u_count (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_collision_envelope(i_cfg.collision_envelope),
      .i_accel_envelope(i_cfg.accel_envelope),
      .i_stretched(i_stretched),
      .o_collision_layers(collision_layers),
      .o_accel_layers(accel_layers)
  );

  lia_pattern_pretrig #(
      .NUM_SLICES(NUM_SLICES),
      .PRETRIG_PHASE(PRETRIG_PHASE)
  ) u_pretrig (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_trig_mode(i_cfg.trig_mode),
      .i_pretrig_threshold(i_cfg.pretrig_threshold),
      .i_drift_delay(i_cfg.drift_delay),
      .i_bxn(i_bx_rec.bxn[LCT_BXN_W-1:0]),
      .i_bx_free(i_bx_rec.bx_free),
      .i_collision_layers(collision_layers),
      .i_accel_layers(accel_layers),
      .o_pretrig_now(pretrig_now),
      .o_pretrig_delayed(pretrig_delayed),
      .o_delayed_bxn(delayed_bxn),
      .o_delayed_bx_free(delayed_bx_free)
  );

  // envelopes allowed at validation
  assign collision_allowed = i_cfg.trig_mode != TRIG_ACCEL_ONLY && i_cfg.pref_mode != PREF_IGNORE_COLL;
  assign accel_allowed = (i_cfg.trig_mode == TRIG_EITHER || i_cfg.trig_mode == TRIG_ACCEL_ONLY)
      && i_cfg.pref_mode != PREF_IGNORE_ACCEL;
  assign valid_threshold = (i_cfg.valid_threshold == '0) ? LAYERS_W'(1)
                                                         : i_cfg.valid_threshold;

  // validation
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      logic take_accel;
      logic [LAYERS_W-1:0] layers;
      if (collision_allowed && accel_allowed) begin
        take_accel = accel_layers[k] > collision_layers[k]
            || (accel_layers[k] == collision_layers[k] && i_cfg.pref_mode == PREF_ACCEL);
      end else begin
        take_accel = accel_allowed;
      end
      if (take_accel) begin
        layers = accel_allowed ? accel_layers[k] : '0;
      end else begin
        layers = collision_allowed ? collision_layers[k] : '0;
      end
      cand_nxt[k] = '0;
      if (pretrig_delayed[k] && layers >= valid_threshold) begin
        cand_nxt[k].valid  = 1'b1;
        cand_nxt[k].layers = layers;
        cand_nxt[k].accel  = take_accel;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cand <= '0;
      o_cand_bxn <= '0;
      o_cand_bx_free <= '0;
      o_pretrig <= 1'b0;
    end else begin
      o_pretrig <= 1'b0;
      if (i_phase == CAND_PHASE) begin
        o_cand <= cand_nxt;
        o_cand_bxn <= delayed_bxn;
        o_cand_bx_free <= delayed_bx_free;
        o_pretrig <= |pretrig_now;
      end
    end
  end

`ifndef SYNTHESIS
  logic  [  PHASE_W-1:0] phase_q;
  cand_t [ NUM_KEYS-1:0] cand_q;
  logic  [LCT_BXN_W-1:0] cand_bxn_q;
  logic  [BX_FREE_W-1:0] cand_bx_free_q;

  always_ff @(posedge i_clk) begin
    phase_q <= i_phase;
    cand_q <= o_cand;
    cand_bxn_q <= o_cand_bxn;
    cand_bx_free_q <= o_cand_bx_free;
  end

  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && phase_q != CAND_PHASE
      |-> o_cand == cand_q && o_cand_bxn == cand_bxn_q && o_cand_bx_free == cand_bx_free_q);

  a_pretrig_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pretrig |-> phase_q == CAND_PHASE);

  for (genvar k = 0; k < NUM_KEYS; k++) begin : g_check
    a_cand_layers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cand[k].valid |-> o_cand[k].layers != '0 && o_cand[k].layers <= LAYERS_W'(NUM_LAYERS));

    a_cand_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cand[k].valid |-> o_cand[k] == '0);
  end
`endif

endmodule
