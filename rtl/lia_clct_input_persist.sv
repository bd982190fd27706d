module lia_clct_input_persist
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter  int NUM_CFEBS       = 7,
    localparam int NUM_LINES       = CFEB_LINES * NUM_CFEBS,
    localparam int NUM_HALF_STRIPS = CFEB_HALF_STRIPS * NUM_CFEBS
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic [      PHASE_W-1:0]                      i_phase,
    input  logic [    NUM_LINES-1:0]                      i_mask,
    input  logic [    NUM_LINES-1:0]                      i_done,
    input  logic [    NUM_LINES-1:0]                      i_strip,
    input  logic [    NUM_LINES-1:0]                      i_half_strip,
    input  logic [PERSISTENCE_W-1:0]                      i_persistence,
    output logic [   NUM_LAYERS-1:0][NUM_HALF_STRIPS-1:0] o_persist
);

  localparam logic [PHASE_W-1:0] MASK_PHASE = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] LOAD_PHASE = PHASE_W'(4);
  localparam int MASK_STAGES = 3;
  localparam int REMAINING_W = 4;

  logic [MASK_STAGES-1:0][NUM_LINES-1:0] mask_r;
  logic [NUM_LINES-1:0][DISTRIP_HALF_STRIPS-1:0][REMAINING_W-1:0] remaining_r;
  logic [NUM_LINES-1:0][DISTRIP_HALF_STRIPS-1:0] hits;
  logic [NUM_LINES-1:0][DISTRIP_HALF_STRIPS-1:0] active;
  logic [REMAINING_W-1:0] length;

  assign length = (i_persistence == '0) ? REMAINING_W'(1) : i_persistence;

  // mask of the bit decoded in this bx, carried to the bx in which its triad ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_phase == MASK_PHASE) begin
      mask_r <= {mask_r[MASK_STAGES-2:0], i_mask};
    end
  end

  // hits of the triads that ended in the last decode
  always_comb begin
    for (int c = 0; c < NUM_LINES; c++) begin
      for (int s = 0; s < DISTRIP_HALF_STRIPS; s++) begin
        hits[c][s] = i_done[c] && ({i_strip[c], i_half_strip[c]} == 2'(s));
      end
    end
  end

  // one-shots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r <= '0;
    end else if (i_phase == LOAD_PHASE) begin
      for (int c = 0; c < NUM_LINES; c++) begin
        for (int s = 0; s < DISTRIP_HALF_STRIPS; s++) begin
          if (mask_r[MASK_STAGES-1][c]) begin
            remaining_r[c][s] <= '0;
          end else if (hits[c][s]) begin
            remaining_r[c][s] <= length;
          end else if (remaining_r[c][s] != '0) begin
            remaining_r[c][s] <= remaining_r[c][s] - REMAINING_W'(1);
          end
        end
      end
    end
  end

  // line c = (6 f + L) * 8 + q holds half-strips 4 (8 f + q) to 4 (8 f + q) + 3 of layer L
  always_comb begin
    for (int c = 0; c < NUM_LINES; c++) begin
      for (int s = 0; s < DISTRIP_HALF_STRIPS; s++) begin
        active[c][s] = (remaining_r[c][s] != '0);
      end
    end
    for (int f = 0; f < NUM_CFEBS; f++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        for (int q = 0; q < CFEB_DISTRIPS; q++) begin
          o_persist[l][DISTRIP_HALF_STRIPS*(CFEB_DISTRIPS*f+q)+:DISTRIP_HALF_STRIPS] =
              active[(NUM_LAYERS*f+l)*CFEB_DISTRIPS+q];
        end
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

  a_persist_changes_in_phase5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (o_persist != $past(
      o_persist
  )) |-> (i_phase == PHASE_W'(5)));

  logic [NUM_LINES-1:0] line_active;

  always_comb begin
    for (int c = 0; c < NUM_LINES; c++) begin
      line_active[c] = |active[c];
    end
  end

  a_masked_line_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_phase == PHASE_W'(5)) |-> ((
      line_active & mask_r[MASK_STAGES-1]) == '0));
`endif

endmodule
