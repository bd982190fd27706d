module lia_corr_input
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
#(
    parameter int KIND            = INPUT_ALCT,
    parameter int WIDTH           = ALCT_WORD_W,
    parameter int NUM_WIRE_GROUPS = DEFAULT_WIRE_GROUPS,
    parameter int NUM_HALF_STRIPS = DEFAULT_HALF_STRIPS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic          [  PHASE_W-1:0] i_phase,
    input  logic          [    WIDTH-1:0] i_async,
    // the expected difference is applied by the history
    /* verilator lint_off UNUSEDSIGNAL */
    input  input_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_flush,
    input  logic          [SEG_BXN_W-1:0] i_expected_bxn,
    input  logic                          i_bxn_covered,
    output logic          [    WIDTH-1:0] o_pair,
    output input_events_t                 o_events,
    output logic          [   PHASES-1:0] o_transitions
);

  logic [WIDTH-1:0] captured;
  logic capture_error;
  logic [WIDTH-1:0] checked;
  input_events_t check_events;
  logic [FLUSHED_COUNT_W-1:0] flushed;

  lia_corr_capture #(
      .WIDTH(WIDTH)
  ) u_capture (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_async(i_async),
      .i_sample_phase(i_cfg.sample_phase),
      .o_word(captured),
      .o_capture_error(capture_error),
      .o_transitions(o_transitions)
  );

  lia_corr_check #(
      .KIND(KIND),
      .WIDTH(WIDTH),
      .NUM_WIRE_GROUPS(NUM_WIRE_GROUPS),
      .NUM_HALF_STRIPS(NUM_HALF_STRIPS)
  ) u_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_word(captured),
      .i_capture_error(capture_error),
      .i_enable(i_cfg.enable),
      .i_bxn_check(i_cfg.bxn_check),
      .i_expected_bxn(i_expected_bxn),
      .i_bxn_covered(i_bxn_covered),
      .o_word(checked),
      .o_events(check_events)
  );

  lia_corr_delay #(
      .WIDTH(WIDTH)
  ) u_delay (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_word(checked),
      .i_bx_delay(i_cfg.bx_delay),
      .i_flush(i_flush),
      .o_pair(o_pair),
      .o_flushed(flushed)
  );

  // the check reports no flushed segments, so the fields merge without overlap
  always_comb begin
    o_events = check_events;
    o_events.flushed = flushed;
  end

`ifndef SYNTHESIS
  a_bx_events_in_phase_7 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_events.capture_error || (o_events.format_errors != '0) || (o_events.bxn_errors != '0) ||
      (o_events.segments != '0)) |-> (i_phase == PHASE_W'(PHASES - 1)));

  a_segment_counts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({1'b0, o_events.segments} + {1'b0, o_events.format_errors}) <= (SEG_COUNT_W + 1)'(SEGMENTS_PER_BX));

  a_pair_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pair[WIDTH/2] |-> o_pair[0]);
`endif

endmodule
