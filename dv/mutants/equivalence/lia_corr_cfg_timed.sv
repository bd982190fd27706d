module lia_corr_cfg_timed
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_bx0,
    input  logic                                       i_bc_reset,
    input  logic                                       i_resync,
    input  fast_cfg_t                                  i_fast_cfg,
    input  logic                                       i_tck,
    input  logic                                       i_tms,
    input  logic                                       i_tdi,
    input  logic                                       i_trst_n,
    input  bx_rec_t                                    i_bx_rec,
    input  fast_events_t                               i_fast_events,
    input  input_events_t [NUM_INPUTS-1:0]             i_input_events,
    input  logic          [NUM_INPUTS-1:0][PHASES-1:0] i_transitions,
    input  match_events_t                              i_match_events,
    input  merge_events_t                              i_merge_events,
    output logic                                       o_sync_error
);

  logic [PHASE_W-1:0] phase;

  lia_fast u_fast (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_l1a(1'b0),
      .i_resync(i_resync),
      .i_test_pulse(1'b0),
      .i_cfg(i_fast_cfg),
      .o_phase(phase),
      .o_bx_free(),
      .o_bx_rec(),
      .o_bx_strobe(),
      .o_events()
  );

  lia_corr_cfg u_cfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(),
      .o_tdo_en(),
      .i_phase(phase),
      .i_bx_rec(i_bx_rec),
      .o_cfg(),
      .o_flush(),
      .o_sync_error(o_sync_error),
      .i_fast_events(i_fast_events),
      .i_input_events(i_input_events),
      .i_transitions(i_transitions),
      .i_match_events(i_match_events),
      .i_merge_events(i_merge_events)
  );

endmodule
