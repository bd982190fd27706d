module lia_pattern_count
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    parameter logic [PHASE_W-1:0] ENVELOPE_PHASE = 3'd6,
    parameter logic [PHASE_W-1:0] COUNT_PHASE = 3'd7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS,
    localparam int LAYERS_W = $clog2(NUM_LAYERS + 1)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic [     PHASE_W-1:0]                  i_phase,
    input  logic [  NUM_LAYERS-1:0][ENV_OFFSETS-1:0] i_collision_envelope,
    input  logic [  NUM_LAYERS-1:0][ENV_OFFSETS-1:0] i_accel_envelope,
    input  logic [NUM_CHANNELS-1:0]                  i_stretched,
    output logic [    NUM_KEYS-1:0][   LAYERS_W-1:0] o_collision_layers,
    output logic [    NUM_KEYS-1:0][   LAYERS_W-1:0] o_accel_layers
);

  localparam int CENTER = ENV_OFFSETS / 2;

  function automatic int channel_of(int wire_group, int layer);
    return ((wire_group / SLICE_WIRE_GROUPS) * NUM_LAYERS + layer) * GROUP_CHANNELS
        + wire_group % SLICE_WIRE_GROUPS;
  endfunction

  function automatic logic [LAYERS_W-1:0] popcount(logic [NUM_LAYERS-1:0] bits);
    logic [LAYERS_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      sum = sum + LAYERS_W'(bits[l]);
    end
    return sum;
  endfunction

  logic [NUM_KEYS-1:0][NUM_LAYERS-1:0][ENV_OFFSETS-1:0] window;
  logic [NUM_KEYS-1:0][NUM_LAYERS-1:0] collision_nxt;
  logic [NUM_KEYS-1:0][NUM_LAYERS-1:0] accel_nxt;
  logic [NUM_KEYS-1:0][NUM_LAYERS-1:0] collision_r;
  logic [NUM_KEYS-1:0][NUM_LAYERS-1:0] accel_r;

  // hits around each key, wire groups outside the chamber read 0
  for (genvar k = 0; k < NUM_KEYS; k++) begin : g_key
    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
      for (genvar i = 0; i < ENV_OFFSETS; i++) begin : g_offset
        localparam int WIRE_GROUP = k + i - CENTER;
        if (WIRE_GROUP < 0 || WIRE_GROUP >= NUM_KEYS) begin : g_outside
          assign window[k][l][i] = 1'b0;
        end else begin : g_inside
          assign window[k][l][i] = i_stretched[channel_of(WIRE_GROUP, l)];
        end
      end
    end
  end

  // envelope layer bits
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        collision_nxt[k][l] = |(window[k][l] & i_collision_envelope[l]);
        accel_nxt[k][l] = |(window[k][l] & i_accel_envelope[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      collision_r <= '0;
      accel_r <= '0;
    end else if (i_phase == ENVELOPE_PHASE) begin
      collision_r <= collision_nxt;
      accel_r <= accel_nxt;
    end
  end

  // layer counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_collision_layers <= '0;
      o_accel_layers <= '0;
    end else if (i_phase == COUNT_PHASE) begin
      for (int k = 0; k < NUM_KEYS; k++) begin
        o_collision_layers[k] <= popcount(collision_r[k]);
        o_accel_layers[k] <= popcount(accel_r[k]);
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
  logic [NUM_KEYS-1:0][LAYERS_W-1:0] collision_q;
  logic [NUM_KEYS-1:0][LAYERS_W-1:0] accel_q;

  always_ff @(posedge i_clk) begin
    phase_q <= i_phase;
    collision_q <= o_collision_layers;
    accel_q <= o_accel_layers;
  end

  for (genvar k = 0; k < NUM_KEYS; k++) begin : g_check
    a_layers_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_collision_layers[k] <= LAYERS_W'(NUM_LAYERS)
        && o_accel_layers[k] <= LAYERS_W'(NUM_LAYERS));
  end

  a_count_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_q != COUNT_PHASE |-> o_collision_layers == collision_q && o_accel_layers == accel_q);
`endif

endmodule
