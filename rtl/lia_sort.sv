module lia_sort
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    parameter logic [PHASE_W-1:0] FIRST_PHASE = 3'd4,
    localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic       [ PHASE_W-1:0] i_phase,
    input  pref_mode_e                i_pref_mode,
    input  cand_t      [NUM_KEYS-1:0] i_survivor,
    output cand_t                     o_best,
    output logic       [   KEY_W-1:0] o_best_key,
    output cand_t                     o_second,
    output logic       [   KEY_W-1:0] o_second_key
);

  localparam int STAGES = 4;
  localparam int LEVELS = $clog2(NUM_KEYS);
  localparam int LEAVES = 1 << LEVELS;
  localparam int NODES = 2 * LEAVES;
  localparam int LAYERS_W = $clog2(NUM_LAYERS + 1);

  typedef struct packed {
    logic valid;
    logic [LAYERS_W-1:0] layers;
    logic preferred;
  } rank_t;

  typedef struct packed {
    rank_t rank;
    logic accel;
    logic [KEY_W-1:0] key;
  } entry_t;

  typedef struct packed {
    entry_t second;
    entry_t best;
  } pair_t;

  // last merge level of a stage, spread so that every stage has at least one level
  function automatic int stage_end(int stage);
    return (LEVELS * (stage + 1) + STAGES - 1) / STAGES;
  endfunction

  function automatic int stage_of_level(int level);
    int stage;
    stage = -1;
    for (int s = 0; s < STAGES; s++) begin
      if (stage_end(s) == level) begin
        stage = s;
      end
    end
    return stage;
  endfunction

  // the right-hand pair holds the higher keys, so it wins every tie in rank
  function automatic pair_t merge(pair_t low, pair_t high);
    pair_t result;
    if (high.best.rank >= low.best.rank) begin
      result.best   = high.best;
      result.second = (high.second.rank >= low.best.rank) ? high.second : low.best;
    end else begin
      result.best   = low.best;
      result.second = (high.best.rank >= low.second.rank) ? high.best : low.second;
    end
    return result;
  endfunction

  pair_t node[1:NODES-1];

  // leaves
  for (genvar k = 0; k < LEAVES; k++) begin : g_leaf
    if (k < NUM_KEYS) begin : g_key
      entry_t entry;
      always_comb begin
        entry = '0;
        if (i_survivor[k].valid) begin
          entry.rank.valid = 1'b1;
          entry.rank.layers = i_survivor[k].layers;
          entry.rank.preferred = i_survivor[k].accel ? i_pref_mode == PREF_ACCEL
                                                     : i_pref_mode == PREF_COLLISION;
          entry.accel = i_survivor[k].accel;
          entry.key = KEY_W'(k);
        end
      end
      assign node[LEAVES+k] = '{second: '0, best: entry};
    end else begin : g_pad
      assign node[LEAVES+k] = '0;
    end
  end

  // merge tree, heap order, registered at the last level of each stage
  for (genvar i = 1; i < LEAVES; i++) begin : g_node
    localparam int LEVEL = LEVELS - $clog2(i + 1) + 1;
    localparam int STAGE = stage_of_level(LEVEL);
    pair_t merged;
    assign merged = merge(node[2*i], node[2*i+1]);
    if (STAGE >= 0) begin : g_reg
      localparam logic [PHASE_W-1:0] LOAD_PHASE = PHASE_W'(FIRST_PHASE + STAGE);
      pair_t merged_r;
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          merged_r <= '0;
        end else if (i_phase == LOAD_PHASE) begin
          merged_r <= merged;
        end
      end
      assign node[i] = merged_r;
    end else begin : g_comb
      assign node[i] = merged;
    end
  end

  assign o_best = '{
          valid: node[1].best.rank.valid,
          layers: node[1].best.rank.layers,
          accel: node[1].best.accel
      };
  assign o_best_key = node[1].best.key;
  assign o_second = '{
          valid: node[1].second.rank.valid,
          layers: node[1].second.rank.layers,
          accel: node[1].second.accel
      };
  assign o_second_key = node[1].second.key;

`ifndef SYNTHESIS
  a_root_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node[1].second.rank.valid
      |-> node[1].best.rank.valid
          && {node[1].best.rank, node[1].best.key} > {node[1].second.rank, node[1].second.key});

  a_root_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node[1].second.rank.valid |-> node[1].best.key != node[1].second.key);
`endif

endmodule
