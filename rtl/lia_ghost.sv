module lia_ghost
  import lia_common_pkg::*;
#(
    parameter  int                 NUM_KEYS      = 112,
    parameter  int                 RANK_W        = 4,
    parameter  int                 DATA_W        = 1,
    parameter  int                 MAX_DISTANCE  = 3,
    parameter  logic [PHASE_W-1:0] COMPARE_PHASE = 3'd2,
    parameter  logic [PHASE_W-1:0] SELECT_PHASE  = 3'd3,
    localparam int                 DISTANCE_W    = $clog2(MAX_DISTANCE + 1)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [   PHASE_W-1:0]             i_phase,
    input  logic [DISTANCE_W-1:0]             i_distance,
    input  logic                              i_skip_previous,
    input  logic [  NUM_KEYS-1:0][RANK_W-1:0] i_rank,
    input  logic [  NUM_KEYS-1:0][DATA_W-1:0] i_data,
    output logic [  NUM_KEYS-1:0][RANK_W-1:0] o_survivor_rank,
    output logic [  NUM_KEYS-1:0][DATA_W-1:0] o_survivor_data
);

  logic [NUM_KEYS-1:0] beaten_nxt;
  logic [NUM_KEYS-1:0] beaten_r;
  logic [NUM_KEYS-1:0][RANK_W-1:0] rank_r;
  logic [NUM_KEYS-1:0][DATA_W-1:0] data_r;
  logic [NUM_KEYS-1:0][RANK_W-1:0] survivor_rank_r;
  logic [NUM_KEYS-1:0][DATA_W-1:0] survivor_data_r;

  // neighbour comparison against this BX and, unless skipped, the survivors of the previous BX
  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      beaten_nxt[k] = 1'b0;
      for (int o = -MAX_DISTANCE; o <= MAX_DISTANCE; o++) begin
        if (k + o >= 0 && k + o < NUM_KEYS && (o < 0 ? -o : o) <= int'(i_distance)) begin
          if (o != 0 && (i_rank[k+o] > i_rank[k] || (i_rank[k+o] == i_rank[k] && o > 0))) begin
            beaten_nxt[k] = 1'b1;
          end
          if (!i_skip_previous && survivor_rank_r[k+o] >= i_rank[k]) begin
            beaten_nxt[k] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_r   <= '0;
      data_r   <= '0;
      beaten_r <= '0;
    end else if (i_phase == COMPARE_PHASE) begin
      rank_r   <= i_rank;
      data_r   <= i_data;
      beaten_r <= beaten_nxt;
    end
  end

  // the survivors stay in place for a BX and are the previous BX for the next compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      survivor_rank_r <= '0;
      survivor_data_r <= '0;
    end else if (i_phase == SELECT_PHASE) begin
      for (int k = 0; k < NUM_KEYS; k++) begin
        if (rank_r[k] != '0 && !beaten_r[k]) begin
          survivor_rank_r[k] <= rank_r[k];
          survivor_data_r[k] <= data_r[k];
        end else begin
          survivor_rank_r[k] <= '0;
          survivor_data_r[k] <= '0;
        end
      end
    end
  end

  assign o_survivor_rank = survivor_rank_r;
  assign o_survivor_data = survivor_data_r;

`ifndef SYNTHESIS
  logic [ PHASE_W-1:0] phase_previous_r;
  logic [NUM_KEYS-1:0] present;
  logic [NUM_KEYS-1:0] crowded;
  logic [NUM_KEYS-1:0] foreign;

  always_ff @(posedge i_clk) begin
    phase_previous_r <= i_phase;
  end

  always_comb begin
    for (int k = 0; k < NUM_KEYS; k++) begin
      present[k] = (survivor_rank_r[k] != '0);
      foreign[k] = present[k] ? (survivor_rank_r[k] != rank_r[k] || survivor_data_r[k] != data_r[k])
                              : (survivor_data_r[k] != '0);
    end
    for (int k = 0; k < NUM_KEYS; k++) begin
      crowded[k] = 1'b0;
      for (int o = 1; o <= MAX_DISTANCE; o++) begin
        if (k + o < NUM_KEYS && o <= int'(i_distance) && present[k] && present[k+o]) begin
          crowded[k] = 1'b1;
        end
      end
    end
  end

  // the distance changes only at phase 0, never between selection and this check
  a_survivor_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_previous_r == SELECT_PHASE |-> crowded == '0);

  a_survivor_from_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_previous_r == SELECT_PHASE |-> foreign == '0);
`endif

endmodule
