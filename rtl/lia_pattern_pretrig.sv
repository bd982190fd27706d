module lia_pattern_pretrig
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    parameter logic [PHASE_W-1:0] PRETRIG_PHASE = 3'd0,
    localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS,
    localparam int LAYERS_W = $clog2(NUM_LAYERS + 1),
    localparam int DELAY_W = 4
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic       [  PHASE_W-1:0]               i_phase,
    input  trig_mode_e                               i_trig_mode,
    input  logic       [          2:0]               i_pretrig_threshold,
    input  logic       [  DELAY_W-1:0]               i_drift_delay,
    input  logic       [LCT_BXN_W-1:0]               i_bxn,
    input  logic       [BX_FREE_W-1:0]               i_bx_free,
    input  logic       [ NUM_KEYS-1:0][LAYERS_W-1:0] i_collision_layers,
    input  logic       [ NUM_KEYS-1:0][LAYERS_W-1:0] i_accel_layers,
    output logic       [ NUM_KEYS-1:0]               o_pretrig_now,
    output logic       [ NUM_KEYS-1:0]               o_pretrig_delayed,
    output logic       [LCT_BXN_W-1:0]               o_delayed_bxn,
    output logic       [BX_FREE_W-1:0]               o_delayed_bx_free
);

  localparam int DELAY_DEPTH = 1 << DELAY_W;

  logic [LAYERS_W-1:0] threshold;
  logic [NUM_KEYS-1:0][LAYERS_W-1:0] count;
  logic [NUM_KEYS-1:0][LAYERS_W-1:0] count_prev_r;
  logic [NUM_KEYS-1:0] pretrig;
  logic [DELAY_DEPTH-1:0][NUM_KEYS-1:0] line_r;
  logic [DELAY_DEPTH-1:0][LCT_BXN_W-1:0] bxn_line_r;
  logic [DELAY_DEPTH-1:0][BX_FREE_W-1:0] bx_free_line_r;

  assign threshold = (i_pretrig_threshold == '0) ? LAYERS_W'(1) : i_pretrig_threshold;

  // count of the trigger-enabled envelopes
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      case (i_trig_mode)
        TRIG_EITHER:
        count[k] = (i_accel_layers[k] > i_collision_layers[k]) ? i_accel_layers[k]
                                                                 : i_collision_layers[k];
        TRIG_ACCEL_ONLY: count[k] = i_accel_layers[k];
        default: count[k] = i_collision_layers[k];
      endcase
      pretrig[k] = count[k] >= threshold && count_prev_r[k] < threshold
          && !(i_trig_mode == TRIG_ACCEL_VETO && i_accel_layers[k] >= threshold);
    end
  end

  // previous count and drift delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_prev_r <= '0;
      line_r <= '0;
      bxn_line_r <= '0;
      bx_free_line_r <= '0;
    end else if (i_phase == PRETRIG_PHASE) begin
      count_prev_r <= count;
      line_r <= {line_r[DELAY_DEPTH-2:0], pretrig};
      bxn_line_r <= {bxn_line_r[DELAY_DEPTH-2:0], i_bxn};
      bx_free_line_r <= {bx_free_line_r[DELAY_DEPTH-2:0], i_bx_free};
    end
  end

  assign o_pretrig_now = line_r[0];
  assign o_pretrig_delayed = line_r[i_drift_delay];
  assign o_delayed_bxn = bxn_line_r[i_drift_delay];
  assign o_delayed_bx_free = bx_free_line_r[i_drift_delay];

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  logic [PHASE_W-1:0] phase_q;
  logic [DELAY_DEPTH-1:0][NUM_KEYS-1:0] line_q;

  always_ff @(posedge i_clk) begin
    phase_q <= i_phase;
    line_q  <= line_r;
  end

  a_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_q != PRETRIG_PHASE |-> line_r == line_q);

  a_bx_free_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_q == PRETRIG_PHASE && bx_free_line_r[1] != '0
      |-> bx_free_line_r[0] == bx_free_line_r[1] + 1'b1);
`endif

endmodule
