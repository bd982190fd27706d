module lia_ghost
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    parameter logic [PHASE_W-1:0] COMPARE_PHASE = 3'd2,
    parameter logic [PHASE_W-1:0] SELECT_PHASE = 3'd3,
    localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic  [ PHASE_W-1:0] i_phase,
    input  logic  [         1:0] i_ghost_distance,
    input  cand_t [NUM_KEYS-1:0] i_cand,
    output cand_t [NUM_KEYS-1:0] o_survivor
);

  localparam int MAX_DISTANCE = 3;

  logic  [NUM_KEYS-1:0] beaten_nxt;
  logic  [NUM_KEYS-1:0] beaten_r;
  cand_t [NUM_KEYS-1:0] cand_r;

  // neighbour comparison against this BX and the survivors of the previous BX
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      beaten_nxt[k] = 1'b0;
      for (int o = -MAX_DISTANCE; o <= MAX_DISTANCE; o++) begin
        if (k + o >= 0 && k + o < NUM_KEYS && (o < 0 ? -o : o) <= int'(i_ghost_distance)) begin
          if (o != 0 && i_cand[k+o].valid
              && (i_cand[k+o].layers > i_cand[k].layers
                  || (i_cand[k+o].layers == i_cand[k].layers && o > 0))) begin
            beaten_nxt[k] = 1'b1;
          end
          if (o_survivor[k+o].valid && o_survivor[k+o].layers >= i_cand[k].layers) begin
            beaten_nxt[k] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r   <= '0;
      beaten_r <= '0;
    end else if (i_phase == COMPARE_PHASE) begin
      cand_r   <= i_cand;
      beaten_r <= beaten_nxt;
    end
  end

  // the survivors stay in place for a BX and are the previous BX for the next compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_survivor <= '0;
    end else if (i_phase == SELECT_PHASE) begin
      for (int k = 0; k < NUM_KEYS; k++) begin
        o_survivor[k] <= (cand_r[k].valid && !beaten_r[k]) ? cand_r[k] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [ PHASE_W-1:0] phase_q;
  logic [NUM_KEYS-1:0] crowded;

  always_ff @(posedge i_clk) begin
    phase_q <= i_phase;
  end

  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      crowded[k] = 1'b0;
      for (int o = 1; o <= MAX_DISTANCE; o++) begin
        if (k + o < NUM_KEYS && o <= int'(i_ghost_distance)
            && o_survivor[k].valid && o_survivor[k+o].valid) begin
          crowded[k] = 1'b1;
        end
      end
    end
  end

  // the distance changes only at phase 0, never between selection and this check
  a_survivor_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_q == SELECT_PHASE |-> crowded == '0);

  a_survivor_from_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_q == SELECT_PHASE |-> (o_survivor & ~cand_r) == '0);
`endif

endmodule
