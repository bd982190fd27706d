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

  localparam int LAYERS_W = $clog2(NUM_LAYERS + 1);

  typedef struct packed {
    logic valid;
    logic [LAYERS_W-1:0] layers;
    logic preferred;
  } rank_t;

  rank_t [NUM_KEYS-1:0] rank;
  logic [NUM_KEYS-1:0] accel;
  // the preference bit only orders the sort
  /* verilator lint_off UNUSEDSIGNAL */
  rank_t best_rank;
  rank_t second_rank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic best_accel;
  logic second_accel;

  // anode rank
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      rank[k] = '0;
      if (i_survivor[k].valid) begin
        rank[k].valid = 1'b1;
        rank[k].layers = i_survivor[k].layers;
        rank[k].preferred = i_survivor[k].accel ? i_pref_mode == PREF_ACCEL
                                                : i_pref_mode == PREF_COLLISION;
      end
      accel[k] = i_survivor[k].accel;
    end
  end

  lia_best_two #(
      .NUM_ITEMS(NUM_KEYS),
      .RANK_W($bits(rank_t)),
      .DATA_W(1),
      .STAGES(4),
      .FIRST_PHASE(FIRST_PHASE),
      .INDEX_W(KEY_W)
  ) u_best_two (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_rank(rank),
      .i_data(accel),
      .o_best_rank(best_rank),
      .o_best_data(best_accel),
      .o_best_index(o_best_key),
      .o_second_rank(second_rank),
      .o_second_data(second_accel),
      .o_second_index(o_second_key)
  );

  assign o_best   = '{valid: best_rank.valid, layers: best_rank.layers, accel: best_accel};
  assign o_second = '{valid: second_rank.valid, layers: second_rank.layers, accel: second_accel};

endmodule
