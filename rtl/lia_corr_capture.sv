module lia_corr_capture
  import lia_common_pkg::*;
#(
    parameter int WIDTH = 32
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [PHASE_W-1:0] i_phase,
    input  logic [  WIDTH-1:0] i_async,
    input  logic [PHASE_W-1:0] i_sample_phase,
    output logic [  WIDTH-1:0] o_word,
    output logic               o_capture_error,
    output logic [ PHASES-1:0] o_transitions
);

  localparam logic [PHASE_W-1:0] SELECT_PHASE = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] COMPARE_PHASE = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] SYNC_LATENCY = PHASE_W'(2);

  logic [WIDTH-1:0] sample;
  logic [PHASES:0][WIDTH-1:0] recent;
  logic [PHASES:1][WIDTH-1:0] line_r;
  logic [WIDTH-1:0] taken_r;
  logic [WIDTH-1:0] before_r;
  logic [WIDTH-1:0] word_r;
  logic capture_error_r;
  logic [PHASES-1:0] transitions_r;
  logic [PHASE_W-1:0] sample_of_cycle;
  logic changed;

  lia_sync #(
      .WIDTH(WIDTH)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_async),
      .o_sync (sample)
  );

  // sample delay line, recent[k] is pin sample c-2-k in cycle c
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else begin
      line_r <= {line_r[PHASES-1:1], sample};
    end
  end

  assign recent = {line_r, sample};

  // in phase 1 of bx m+1 recent[k] is pin sample 8m+7-k, so all nine samples of bx m are at hand
  always_ff @(posedge i_clk) begin
    if (i_phase == SELECT_PHASE) begin
      taken_r  <= recent[PHASE_W'(PHASES-1)-i_sample_phase];
      before_r <= recent[PHASES-int'(i_sample_phase)];
    end
  end

  // stability check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
      capture_error_r <= 1'b0;
    end else if (i_phase == COMPARE_PHASE) begin
      word_r <= (taken_r == before_r) ? taken_r : '0;
      capture_error_r <= (taken_r != before_r);
    end
  end

  assign o_word = word_r;
  assign o_capture_error = capture_error_r;

  // transitions by sample phase
  assign sample_of_cycle = i_phase - SYNC_LATENCY;
  assign changed = (recent[0] != recent[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transitions_r <= '0;
    end else begin
      transitions_r <= changed ? (PHASES'(1) << sample_of_cycle) : '0;
    end
  end

  assign o_transitions = transitions_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_transitions_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(transitions_r));

  a_error_word_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_error_r |-> (word_r == '0));

  a_word_changes_in_phase_3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) ((word_r != $past(
      word_r
  )) || (capture_error_r != $past(
      capture_error_r
  ))) |-> (i_phase == PHASE_W'(COMPARE_PHASE + 1)));
`endif

endmodule
