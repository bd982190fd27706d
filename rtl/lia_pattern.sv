`include "lia_defines.svh"

module lia_pattern
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = `LIA_NUM_SLICES,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS,
    localparam int NUM_GROUPS = NUM_SLICES * NUM_LAYERS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic    [     PHASE_W-1:0]      i_phase,
    // the pre-trigger BX is taken from the BX record, which carries its own index
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [   BX_FREE_W-1:0]      i_bx_free,
    // only the BX index and the low BX counter bits are used
    input  bx_rec_t                         i_bx_rec,
    // shared configuration record, only the trigger fields are used
    input  cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [  NUM_GROUPS-1:0][2:0] i_phase_delay,
    input  logic    [NUM_CHANNELS-1:0]      i_stretched,
    output cand_t   [    NUM_KEYS-1:0]      o_cand,
    output logic    [   LCT_BXN_W-1:0]      o_cand_bxn,
    output logic    [   BX_FREE_W-1:0]      o_cand_bx_free,
    output logic                            o_cand_changed,
    output logic                            o_pretrig
);

  // load phases, each register loads at the end of its phase
  localparam logic [PHASE_W-1:0] ENVELOPE_PHASE = 3'd6;
  localparam logic [PHASE_W-1:0] COUNT_PHASE = 3'd7;
  localparam logic [PHASE_W-1:0] PRETRIG_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] CAND_PHASE = 3'd1;

  localparam int LAYERS_W = $clog2(NUM_LAYERS + 1);
  localparam int DRIFT_DEPTH = 16;

  // trigger settings whose change frees the LCTs pre-triggered before it
  typedef struct packed {
    logic [NUM_GROUPS-1:0][2:0] phase_delay;
    logic [3:0] filter_width;
    logic [3:0] stretch;
    logic [1:0] lockout;
    logic [NUM_LAYERS-1:0][ENV_OFFSETS-1:0] collision_envelope;
    logic [NUM_LAYERS-1:0][ENV_OFFSETS-1:0] accel_envelope;
    logic [2:0] pretrig_threshold;
    logic [2:0] valid_threshold;
    logic [3:0] drift_delay;
    trig_mode_e trig_mode;
    pref_mode_e pref_mode;
    logic [1:0] ghost_distance;
  } settings_t;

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
  settings_t settings;
  settings_t settings_r;
  logic [1:0] changed_r;
  logic [DRIFT_DEPTH-1:0] changed_line_r;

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

  // Every BX whose trigger settings differ from those of the BX before is marked and the mark
  // follows its pre-triggers through the drift delay, so that ghost cancellation of the first
  // BX after a change does not look back to the BX before it, whose survivors are not defined.
  assign settings = '{
          phase_delay: i_phase_delay,
          filter_width: i_cfg.filter_width,
          stretch: i_cfg.stretch,
          lockout: i_cfg.lockout,
          collision_envelope: i_cfg.collision_envelope,
          accel_envelope: i_cfg.accel_envelope,
          pretrig_threshold: i_cfg.pretrig_threshold,
          valid_threshold: i_cfg.valid_threshold,
          drift_delay: i_cfg.drift_delay,
          trig_mode: i_cfg.trig_mode,
          pref_mode: i_cfg.pref_mode,
          ghost_distance: i_cfg.ghost_distance
      };

  // the pre-triggers of BX n enter the drift line in phase 0 of BX n + 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settings_r <= '0;
      changed_r <= '0;
      changed_line_r <= '0;
    end else if (i_phase == PRETRIG_PHASE) begin
      settings_r <= settings;
      changed_r <= {changed_r[0], settings != settings_r};
      changed_line_r <= {changed_line_r[DRIFT_DEPTH-2:0], changed_r[1]};
    end
  end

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
      o_cand_changed <= 1'b0;
      o_pretrig <= 1'b0;
    end else begin
      o_pretrig <= 1'b0;
      if (i_phase == CAND_PHASE) begin
        o_cand <= cand_nxt;
        o_cand_bxn <= delayed_bxn;
        o_cand_bx_free <= delayed_bx_free;
        o_cand_changed <= changed_line_r[i_cfg.drift_delay];
        o_pretrig <= |pretrig_now;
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

  logic  [  PHASE_W-1:0] phase_q;
  cand_t [ NUM_KEYS-1:0] cand_q;
  logic  [LCT_BXN_W-1:0] cand_bxn_q;
  logic  [BX_FREE_W-1:0] cand_bx_free_q;
  logic                  cand_changed_q;

  always_ff @(posedge i_clk) begin
    phase_q <= i_phase;
    cand_q <= o_cand;
    cand_bxn_q <= o_cand_bxn;
    cand_bx_free_q <= o_cand_bx_free;
    cand_changed_q <= o_cand_changed;
  end

  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_q != CAND_PHASE
      |-> o_cand == cand_q && o_cand_bxn == cand_bxn_q && o_cand_bx_free == cand_bx_free_q
          && o_cand_changed == cand_changed_q);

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
