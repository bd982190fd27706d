module lia_input_front
  import lia_pkg::*;
#(
    parameter int WIDTH = GROUP_CHANNELS
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  WIDTH-1:0] i_wire,
    input  logic [PHASE_W-1:0] i_phase,
    input  logic [        2:0] i_delay,
    input  logic [        7:0] i_width_ok,
    input  logic [        1:0] i_lockout,
    output logic [  WIDTH-1:0] o_filtered,
    output logic [  WIDTH-1:0] o_edges,
    output logic [  WIDTH-1:0] o_qualified
);

  localparam int TAPS = 7;
  localparam int RUN_W = 3;
  localparam int LOW_W = 5;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam logic [LOW_W-1:0] LOW_MAX = LOW_W'(24);

  // an edge seen in phase 4 is the first delayed sample of a bx
  localparam logic [PHASE_W-1:0] FIRST_PHASE = PHASE_W'(4);

  logic [WIDTH-1:0] sample;
  logic [TAPS:1][WIDTH-1:0] history_r;
  logic [WIDTH-1:0] tap_r;
  logic [WIDTH-1:0][RUN_W-1:0] run_r;
  logic [WIDTH-1:0] filtered_r;
  logic [WIDTH-1:0][LOW_W-1:0] low_r;
  logic [WIDTH-1:0] edges_r;
  logic [WIDTH-1:0] qualified_r;
  logic [WIDTH-1:0] tap_nxt;
  logic [WIDTH-1:0] edge_now;
  logic [WIDTH-1:0] qualified_now;
  logic [LOW_W-1:0] lockout_samples;
  logic bx_start;

  lia_sync #(
      .WIDTH(WIDTH)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_wire),
      .o_sync (sample)
  );

  // phase alignment
  always_comb begin
    tap_nxt = sample;
    for (int k = 1; k <= TAPS; k++) begin
      if (i_delay == 3'(k)) begin
        tap_nxt = history_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      tap_r <= '0;
    end else begin
      history_r <= {history_r[TAPS-1:1], sample};
      tap_r <= tap_nxt;
    end
  end

  // glitch filter on the run of high delayed samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
      filtered_r <= '0;
    end else begin
      for (int c = 0; c < WIDTH; c++) begin
        if (!tap_r[c]) begin
          run_r[c] <= '0;
        end else if (run_r[c] != RUN_MAX) begin
          run_r[c] <= run_r[c] + RUN_W'(1);
        end
        filtered_r[c] <= tap_r[c] && i_width_ok[run_r[c]];
      end
    end
  end

  // leading edges and the low time before them
  assign lockout_samples = {i_lockout, 3'b000};
  assign bx_start = (i_phase == FIRST_PHASE);

  always_comb begin
    for (int c = 0; c < WIDTH; c++) begin
      edge_now[c] = filtered_r[c] && (low_r[c] != '0);
      qualified_now[c] = filtered_r[c] && (low_r[c] >= lockout_samples);
    end
  end

  // the filter counts as low before reset ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= {WIDTH{LOW_MAX}};
      edges_r <= '0;
      qualified_r <= '0;
    end else begin
      for (int c = 0; c < WIDTH; c++) begin
        if (filtered_r[c]) begin
          low_r[c] <= '0;
        end else if (low_r[c] != LOW_MAX) begin
          low_r[c] <= low_r[c] + LOW_W'(1);
        end
      end
      edges_r <= (bx_start ? '0 : edges_r) | edge_now;
      qualified_r <= (bx_start ? '0 : qualified_r) | qualified_now;
    end
  end

  assign o_filtered = filtered_r;
  assign o_edges = edges_r;
  assign o_qualified = qualified_r;

`ifndef SYNTHESIS
  a_qualified_is_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((qualified_r & ~edges_r) == '0));

  a_low_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (low_r[0] <= LOW_MAX));
`endif

endmodule
