module lia_clct_pattern_best
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter int NUM_CFEBS = MAX_CFEBS,
    parameter logic [PHASE_W-1:0] BEST_PHASE = 3'd7,
    // BX in which aligned BX 0 reaches this stage after reset
    parameter int START_BX = 3,
    localparam int NUM_KEYS = NUM_CFEBS * CFEB_HALF_STRIPS
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic [  PHASE_W-1:0]                                 i_phase,
    input  logic [ LAYERS_W-1:0]                                 i_pretrig_threshold,
    input  logic [PATTERN_W-1:0]                                 i_pretrig_min_pattern,
    input  logic [ NUM_KEYS-1:0][NUM_PATTERNS-1:0][LAYERS_W-1:0] i_layers,
    output logic [ NUM_KEYS-1:0][    LAYERS_W-1:0]               o_best_layers,
    output logic [ NUM_KEYS-1:0][   PATTERN_W-1:0]               o_best_pattern,
    output logic [ NUM_KEYS-1:0]                                 o_pretrig
);

  localparam int START_W = $clog2(START_BX + 1);

  typedef struct packed {
    logic [LAYERS_W-1:0]  layers;
    logic [PATTERN_W-1:0] pattern;
  } choice_t;

  // the first argument carries the higher pattern number and wins a tie
  function automatic choice_t pick(choice_t high, choice_t low);
    return (high.layers >= low.layers) ? high : low;
  endfunction

  logic [START_W-1:0] start_count_r;
  logic started;
  logic [LAYERS_W-1:0] threshold;
  choice_t [NUM_KEYS-1:0] best;
  logic [NUM_KEYS-1:0] qualify_nxt;
  logic [NUM_KEYS-1:0] qualify_r;
  logic [NUM_KEYS-1:0][LAYERS_W-1:0] best_layers_r;
  logic [NUM_KEYS-1:0][PATTERN_W-1:0] best_pattern_r;
  logic [NUM_KEYS-1:0] pretrig_r;

  // nothing qualifies before aligned BX 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_count_r <= '0;
    end else if (i_phase == BEST_PHASE && !started) begin
      start_count_r <= start_count_r + 1'b1;
    end
  end

  assign started   = start_count_r == START_W'(START_BX);
  assign threshold = (i_pretrig_threshold == '0) ? LAYERS_W'(1) : i_pretrig_threshold;

  // best pattern, compare tree
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      choice_t option[NUM_PATTERNS];
      choice_t high_pair;
      choice_t low_pair;
      for (int n = 0; n < NUM_PATTERNS; n++) begin
        option[n].layers  = i_layers[k][n];
        option[n].pattern = PATTERN_W'(n);
      end
      high_pair = pick(option[4], option[3]);
      low_pair = pick(option[2], option[1]);
      best[k] = pick(pick(high_pair, low_pair), option[0]);
      qualify_nxt[k] = started && best[k].layers >= threshold
          && best[k].pattern >= i_pretrig_min_pattern;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_layers_r <= '0;
      best_pattern_r <= '0;
      qualify_r <= '0;
      pretrig_r <= '0;
    end else if (i_phase == BEST_PHASE) begin
      for (int k = 0; k < NUM_KEYS; k++) begin
        best_layers_r[k]  <= best[k].layers;
        best_pattern_r[k] <= best[k].pattern;
      end
      qualify_r <= qualify_nxt;
      pretrig_r <= qualify_nxt & ~qualify_r;
    end
  end

  assign o_best_layers = best_layers_r;
  assign o_best_pattern = best_pattern_r;
  assign o_pretrig = pretrig_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;
  logic [PHASE_W-1:0] phase_previous_r;
  logic [NUM_KEYS-1:0] pretrig_previous_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
    phase_previous_r <= i_phase;
    pretrig_previous_r <= pretrig_r;
  end

  a_pretrig_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_previous_r != BEST_PHASE |-> pretrig_r == pretrig_previous_r);

  a_pretrig_qualified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (pretrig_r & ~qualify_r) == '0);

  for (genvar k = 0; k < NUM_KEYS; k++) begin : g_check
    a_best_pattern :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
        best_pattern_r[k] < PATTERN_W'(NUM_PATTERNS));
  end
`endif

endmodule
