module lia_best_two
  import lia_common_pkg::*;
#(
    parameter int                 NUM_ITEMS   = 112,
    parameter int                 RANK_W      = 5,
    parameter int                 DATA_W      = 1,
    parameter int                 STAGES      = 4,
    parameter logic [PHASE_W-1:0] FIRST_PHASE = 3'd4,
    parameter int                 INDEX_W     = $clog2(NUM_ITEMS)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [  PHASE_W-1:0]             i_phase,
    input  logic [NUM_ITEMS-1:0][RANK_W-1:0] i_rank,
    input  logic [NUM_ITEMS-1:0][DATA_W-1:0] i_data,
    output logic [   RANK_W-1:0]             o_best_rank,
    output logic [   DATA_W-1:0]             o_best_data,
    output logic [  INDEX_W-1:0]             o_best_index,
    output logic [   RANK_W-1:0]             o_second_rank,
    output logic [   DATA_W-1:0]             o_second_data,
    output logic [  INDEX_W-1:0]             o_second_index
);

  localparam int LEVELS = $clog2(NUM_ITEMS);
  localparam int LEAVES = 1 << LEVELS;
  localparam int NODES = 2 * LEAVES;

  typedef struct packed {
    logic [RANK_W-1:0]  rank;
    logic [DATA_W-1:0]  data;
    logic [INDEX_W-1:0] index;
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

  // the right-hand pair holds the higher indices, so it wins every tie in rank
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

  // absent items and the empty second place of a leaf keep an index, which the outputs mask, so
  // that index bits that are constant within a subtree leave no register behind
  for (genvar k = 0; k < LEAVES; k++) begin : g_leaf
    localparam logic [INDEX_W-1:0] INDEX = INDEX_W'(k);
    if (k < NUM_ITEMS) begin : g_item
      assign node[LEAVES+k] = '{
              second: '{rank: '0, data: '0, index: INDEX},
              best: '{rank: i_rank[k], data: i_data[k], index: INDEX}
          };
    end else begin : g_pad
      assign node[LEAVES+k] = '{
              second: '{rank: '0, data: '0, index: INDEX},
              best: '{rank: '0, data: '0, index: INDEX}
          };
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

  // an absent result is all zero
  assign o_best_rank = node[1].best.rank;
  assign o_best_data = (node[1].best.rank != '0) ? node[1].best.data : '0;
  assign o_best_index = (node[1].best.rank != '0) ? node[1].best.index : '0;
  assign o_second_rank = node[1].second.rank;
  assign o_second_data = (node[1].second.rank != '0) ? node[1].second.data : '0;
  assign o_second_index = (node[1].second.rank != '0) ? node[1].second.index : '0;

  if (NUM_ITEMS < 2 || INDEX_W < LEVELS || STAGES < 1 || STAGES > PHASES) begin : g_unsupported
    $error("lia_best_two: %0d items, %0d index bits, %0d stages", NUM_ITEMS, INDEX_W, STAGES);
  end

`ifndef SYNTHESIS
  a_root_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node[1].second.rank != '0
      |-> {node[1].best.rank, node[1].best.index} > {node[1].second.rank, node[1].second.index});
`endif

endmodule
