module lia_input_capture
  import lia_pkg::*;
#(
    parameter  int NUM_SLICES   = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [     PHASE_W-1:0] i_phase,
    input  logic [NUM_CHANNELS-1:0] i_edges,
    input  logic [NUM_CHANNELS-1:0] i_qualified,
    input  logic                    i_fire,
    input  logic [NUM_CHANNELS-1:0] i_pattern,
    input  logic [NUM_CHANNELS-1:0] i_mask,
    input  logic [             3:0] i_stretch,
    output logic [NUM_CHANNELS-1:0] o_hits,
    output logic [NUM_CHANNELS-1:0] o_raw_edges,
    output logic [NUM_CHANNELS-1:0] o_stretched
);

  localparam logic [PHASE_W-1:0] CAPTURE_PHASE = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] STRETCH_PHASE = PHASE_W'(5);

  logic capture;
  logic [NUM_CHANNELS-1:0] hits;
  logic [NUM_CHANNELS-1:0] restart;
  logic [NUM_CHANNELS-1:0] raw_edges_r;
  logic [NUM_CHANNELS-1:0] hits_r;
  logic [NUM_CHANNELS-1:0][3:0] remaining_r;
  logic [NUM_CHANNELS-1:0] stretched_r;
  logic [3:0] stretch;

  assign capture = (i_phase == CAPTURE_PHASE);
  assign stretch = (i_stretch == '0) ? 4'd1 : i_stretch;

  // mask and injector
  assign hits = (i_fire ? i_pattern : i_edges) & ~i_mask;
  assign restart = hits & (i_fire ? '1 : i_qualified);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_edges_r <= '0;
      hits_r <= '0;
      remaining_r <= '0;
      stretched_r <= '0;
    end else begin
      if (capture) begin
        raw_edges_r <= i_edges;
        hits_r <= hits;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (i_mask[c]) begin
            remaining_r[c] <= '0;
          end else if (restart[c]) begin
            remaining_r[c] <= stretch;
          end else if (remaining_r[c] != '0) begin
            remaining_r[c] <= remaining_r[c] - 4'd1;
          end
        end
      end

      // one cycle after the one-shots, to keep the pattern finder's phase
      if (i_phase == STRETCH_PHASE) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          stretched_r[c] <= (remaining_r[c] != '0);
        end
      end
    end
  end

  assign o_hits = hits_r;
  assign o_raw_edges = raw_edges_r;
  assign o_stretched = stretched_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  logic [NUM_CHANNELS-1:0] active;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      active[c] = (remaining_r[c] != '0);
    end
  end

  a_masked_hits_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |=> ((hits_r & $past(
      i_mask
  )) == '0));

  a_masked_one_shot_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      capture |=> (active & $past(i_mask)) == '0);

  a_hits_change_in_phase5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (hits_r != $past(hits_r) || raw_edges_r != $past(raw_edges_r)) |-> i_phase == PHASE_W'(5));

  a_stretched_change_in_phase6 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      stretched_r != $past(stretched_r) |-> i_phase == PHASE_W'(6));
`endif

endmodule
