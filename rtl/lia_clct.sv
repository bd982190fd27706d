`include "lia_defines.svh"

module lia_clct
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter  int NUM_CFEBS       = `LIA_NUM_CFEBS,
    localparam int NUM_LINES       = NUM_CFEBS * CFEB_LINES,
    localparam int NUM_HALF_STRIPS = NUM_CFEBS * CFEB_HALF_STRIPS,
    localparam int NUM_KEYS        = NUM_HALF_STRIPS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // comparators
    input  logic [         NUM_LINES-1:0] i_comparator,
    // fast control
    input  logic                          i_bx0,
    input  logic                          i_bc_reset,
    input  logic                          i_resync,
    // jtag
    input  logic                          i_tck,
    input  logic                          i_tms,
    input  logic                          i_tdi,
    input  logic                          i_trst_n,
    output logic                          o_tdo,
    output logic                          o_tdo_en,
    // trigger
    output logic [$bits(clct_word_t)-1:0] o_clct,
    output logic                          o_bx_strobe
);

  // timing
  logic [PHASE_W-1:0] phase;
  bx_rec_t bx_rec;

  // the cathode block dates nothing by the free-running bx index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BX_FREE_W-1:0] bx_free;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration
  clct_cfg_t cfg;
  cfeb_cfg_t [NUM_CFEBS-1:0] cfeb_cfg;
  logic [NUM_LINES-1:0] hot_mask;
  logic [NUM_LINES-1:0] automask_clear;

  // comparator input
  logic [NUM_LAYERS-1:0][NUM_HALF_STRIPS-1:0] persist;
  logic [NUM_LINES-1:0] automask;
  logic [NUM_CFEBS-1:0][TRIAD_COUNT_W-1:0] triads;
  logic [NUM_CFEBS-1:0][PHASES-1:0] transitions;
  logic [NEWLY_MASKED_W-1:0] newly_masked;

  // trigger
  clct_cand_t [NUM_KEYS-1:0] cand;
  logic [CLCT_BXN_W-1:0] cand_bxn;
  clct_word_t clct_word;

  // counter events
  fast_events_t fast_events;
  clct_trig_events_t trig_events;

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

  lia_clct_input #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_comparator(i_comparator),
      .i_cfg(cfg),
      .i_cfeb_cfg(cfeb_cfg),
      .i_hot_mask(hot_mask),
      .i_automask_clear(automask_clear),
      .o_persist(persist),
      .o_automask(automask),
      .o_triads(triads),
      .o_transitions(transitions),
      .o_newly_masked(newly_masked)
  );

  lia_clct_pattern #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_pattern (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_bx_rec(bx_rec),
      .i_cfg(cfg),
      .i_persist(persist),
      .o_cand(cand),
      .o_cand_bxn(cand_bxn),
      .o_pretrig(trig_events.pretrig),
      .o_skipped(trig_events.skipped)
  );

  lia_clct_ghost_sort #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_ghost_sort (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_ghost_distance(cfg.ghost_distance),
      .i_cand(cand),
      .i_cand_bxn(cand_bxn),
      .o_clct(clct_word),
      .o_clct_count(trig_events.clcts)
  );

  lia_clct_cfg #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_cfg (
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
      .o_cfeb_cfg(cfeb_cfg),
      .o_hot_mask(hot_mask),
      .o_automask_clear(automask_clear),
      .i_automask(automask),
      .i_fast_events(fast_events),
      .i_triads(triads),
      .i_transitions(transitions),
      .i_newly_masked(newly_masked),
      .i_trig_events(trig_events)
  );

  assign o_clct = clct_word;

`ifndef SYNTHESIS
  a_clct1_needs_clct0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clct_word.clct1.valid |-> clct_word.clct0.valid);

  a_clct_steady_within_bx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase != '0) |-> $stable(o_clct));
`endif

endmodule
