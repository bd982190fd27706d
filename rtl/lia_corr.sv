module lia_corr
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
#(
    parameter int NUM_WIRE_GROUPS = DEFAULT_WIRE_GROUPS,
    parameter int NUM_HALF_STRIPS = DEFAULT_HALF_STRIPS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // segments
    input  logic [      ALCT_WORD_W-1:0] i_alct,
    input  logic [      CLCT_WORD_W-1:0] i_clct,
    // fast control
    input  logic                         i_bx0,
    input  logic                         i_bc_reset,
    input  logic                         i_resync,
    // jtag
    input  logic                         i_tck,
    input  logic                         i_tms,
    input  logic                         i_tdi,
    input  logic                         i_trst_n,
    output logic                         o_tdo,
    output logic                         o_tdo_en,
    // correlated lcts
    output logic [$bits(lct_word_t)-1:0] o_lct,
    output logic                         o_bx_strobe
);

  // timing
  logic [PHASE_W-1:0] phase;
  bx_rec_t bx_rec;

  // the correlator dates nothing by the free-running bx index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BX_FREE_W-1:0] bx_free;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration
  corr_cfg_t cfg;
  logic flush;
  logic sync_error;

  // segment inputs
  logic [NUM_INPUTS-1:0][SEG_BXN_W-1:0] expected_bxn;
  logic [NUM_INPUTS-1:0] bxn_covered;
  alct_word_t alct_pair;
  clct_word_t clct_pair;
  input_events_t [NUM_INPUTS-1:0] input_events;
  logic [NUM_INPUTS-1:0][PHASES-1:0] transitions;

  // matching and merge
  lct_t [SEGMENTS_PER_BX-1:0] clct_lcts;
  lct_t [SEGMENTS_PER_BX-1:0] alct_lcts;
  lct_word_t lct_word;
  match_events_t match_events;
  merge_events_t merge_events;

  // counter events
  fast_events_t fast_events;

  lia_fast u_fast (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_l1a(1'b0),
      .i_resync(i_resync),
      .i_test_pulse(1'b0),
      .i_cfg(cfg.fast),
      .o_phase(phase),
      .o_bx_free(bx_free),
      .o_bx_rec(bx_rec),
      .o_bx_strobe(o_bx_strobe),
      .o_events(fast_events)
  );

  lia_corr_history u_history (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_bx_rec(bx_rec),
      .i_alct_diff(cfg.inputs[INPUT_ALCT].bxn_diff),
      .i_clct_diff(cfg.inputs[INPUT_CLCT].bxn_diff),
      .o_expected_bxn(expected_bxn),
      .o_covered(bxn_covered)
  );

  lia_corr_input #(
      .KIND(INPUT_ALCT),
      .WIDTH(ALCT_WORD_W),
      .NUM_WIRE_GROUPS(NUM_WIRE_GROUPS),
      .NUM_HALF_STRIPS(NUM_HALF_STRIPS)
  ) u_alct_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_async(i_alct),
      .i_cfg(cfg.inputs[INPUT_ALCT]),
      .i_flush(flush),
      .i_expected_bxn(expected_bxn[INPUT_ALCT]),
      .i_bxn_covered(bxn_covered[INPUT_ALCT]),
      .o_pair(alct_pair),
      .o_events(input_events[INPUT_ALCT]),
      .o_transitions(transitions[INPUT_ALCT])
  );

  lia_corr_input #(
      .KIND(INPUT_CLCT),
      .WIDTH(CLCT_WORD_W),
      .NUM_WIRE_GROUPS(NUM_WIRE_GROUPS),
      .NUM_HALF_STRIPS(NUM_HALF_STRIPS)
  ) u_clct_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_async(i_clct),
      .i_cfg(cfg.inputs[INPUT_CLCT]),
      .i_flush(flush),
      .i_expected_bxn(expected_bxn[INPUT_CLCT]),
      .i_bxn_covered(bxn_covered[INPUT_CLCT]),
      .o_pair(clct_pair),
      .o_events(input_events[INPUT_CLCT]),
      .o_transitions(transitions[INPUT_CLCT])
  );

  lia_corr_match u_match (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_cfg(cfg.match),
      .i_flush(flush),
      .i_alct_pair(alct_pair),
      .i_clct_pair(clct_pair),
      .o_clct_lcts(clct_lcts),
      .o_alct_lcts(alct_lcts),
      .o_events(match_events)
  );

  lia_corr_merge u_merge (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_half_width(cfg.match.half_width),
      .i_flush(flush),
      .i_sync_error(sync_error),
      .i_clct_lcts(clct_lcts),
      .i_alct_lcts(alct_lcts),
      .o_lct(lct_word),
      .o_events(merge_events)
  );

  lia_corr_cfg u_cfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .i_phase(phase),
      .i_bx_rec(bx_rec),
      .o_cfg(cfg),
      .o_flush(flush),
      .o_sync_error(sync_error),
      .i_fast_events(fast_events),
      .i_input_events(input_events),
      .i_transitions(transitions),
      .i_match_events(match_events),
      .i_merge_events(merge_events)
  );

  assign o_lct = lct_word;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_lct1_needs_lct0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lct_word.lct1.valid |-> lct_word.lct0.valid);

  a_lct_steady_within_bx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (phase != '0) |-> $stable(
      o_lct
  ));

  a_absent_lct_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lct_word.lct0.valid || lct_word.lct0 == '0) && (lct_word.lct1.valid || lct_word.lct1 == '0));

  a_zero_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lct_word.lct0.zero == '0 && lct_word.lct1.zero == '0);
`endif

endmodule
