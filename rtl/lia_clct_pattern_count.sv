module lia_clct_pattern_count
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter int NUM_CFEBS = MAX_CFEBS,
    parameter logic [PHASE_W-1:0] LAYER_PHASE = 3'd5,
    parameter logic [PHASE_W-1:0] COUNT_PHASE = 3'd6,
    localparam int NUM_KEYS = NUM_CFEBS * CFEB_HALF_STRIPS
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic     [     PHASE_W-1:0]                                 i_phase,
    input  pattern_t [NUM_PATTERNS-1:0]                                 i_patterns,
    input  logic     [  NUM_LAYERS-1:0][    NUM_KEYS-1:0]               i_persist,
    output logic     [    NUM_KEYS-1:0][NUM_PATTERNS-1:0][LAYERS_W-1:0] o_layers
);

  function automatic logic [LAYERS_W-1:0] popcount(logic [NUM_LAYERS-1:0] bits);
    logic [LAYERS_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      sum = sum + LAYERS_W'(bits[l]);
    end
    return sum;
  endfunction

  logic [NUM_KEYS-1:0][NUM_LAYERS-1:0][PATTERN_OFFSETS-1:0] window;
  logic [NUM_KEYS-1:0][NUM_PATTERNS-1:0][NUM_LAYERS-1:0] layer_bits_nxt;
  logic [NUM_KEYS-1:0][NUM_PATTERNS-1:0][NUM_LAYERS-1:0] layer_bits_r;
  logic [NUM_KEYS-1:0][NUM_PATTERNS-1:0][LAYERS_W-1:0] layers_r;

  // half-strips around each key, those outside the layer read 0
  for (genvar k = 0; k < NUM_KEYS; k++) begin : g_key
    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
      for (genvar i = 0; i < PATTERN_OFFSETS; i++) begin : g_offset
        localparam int HALF_STRIP = k + i - PATTERN_REACH;
        if (HALF_STRIP < 0 || HALF_STRIP >= NUM_KEYS) begin : g_outside
          assign window[k][l][i] = 1'b0;
        end else begin : g_inside
          assign window[k][l][i] = i_persist[l][HALF_STRIP];
        end
      end
    end
  end

  // masked or per layer
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      for (int n = 0; n < NUM_PATTERNS; n++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          layer_bits_nxt[k][n][l] = |(window[k][l] & i_patterns[n][l]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_bits_r <= '0;
    end else if (i_phase == LAYER_PHASE) begin
      layer_bits_r <= layer_bits_nxt;
    end
  end

  // layer counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layers_r <= '0;
    end else if (i_phase == COUNT_PHASE) begin
      for (int k = 0; k < NUM_KEYS; k++) begin
        for (int n = 0; n < NUM_PATTERNS; n++) begin
          layers_r[k][n] <= popcount(layer_bits_r[k][n]);
        end
      end
    end
  end

  assign o_layers = layers_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;
  logic [PHASE_W-1:0] phase_previous_r;
  logic [NUM_KEYS-1:0][NUM_PATTERNS-1:0][LAYERS_W-1:0] layers_previous_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
    phase_previous_r <= i_phase;
    layers_previous_r <= layers_r;
  end

  a_count_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_previous_r != COUNT_PHASE |-> layers_r == layers_previous_r);

  for (genvar k = 0; k < NUM_KEYS; k++) begin : g_check
    for (genvar n = 0; n < NUM_PATTERNS; n++) begin : g_pattern
      a_layers_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
          layers_r[k][n] <= LAYERS_W'(NUM_LAYERS));
    end
  end
`endif

endmodule
