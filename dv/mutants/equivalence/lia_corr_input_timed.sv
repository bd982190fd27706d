module lia_corr_input_timed
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_bx0,
    input  logic                                        i_bc_reset,
    input  logic                                        i_resync,
    input  fast_cfg_t                                   i_fast_cfg,
    input  logic       [ALCT_WORD_W-1:0]                i_alct,
    input  logic       [CLCT_WORD_W-1:0]                i_clct,
    input  input_cfg_t [ NUM_INPUTS-1:0]                i_cfg,
    input  logic                                        i_flush,
    input  logic       [ NUM_INPUTS-1:0][SEG_BXN_W-1:0] i_expected_bxn,
    input  logic       [ NUM_INPUTS-1:0]                i_bxn_covered,
    output logic       [ NUM_INPUTS-1:0]                o_capture_error
);

  logic [PHASE_W-1:0] phase;
  input_events_t [NUM_INPUTS-1:0] events;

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

  lia_corr_input #(
      .KIND (INPUT_ALCT),
      .WIDTH(ALCT_WORD_W)
  ) u_alct_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_async(i_alct),
      .i_cfg(i_cfg[INPUT_ALCT]),
      .i_flush(i_flush),
      .i_expected_bxn(i_expected_bxn[INPUT_ALCT]),
      .i_bxn_covered(i_bxn_covered[INPUT_ALCT]),
      .o_pair(),
      .o_events(events[INPUT_ALCT]),
      .o_transitions()
  );

  lia_corr_input #(
      .KIND (INPUT_CLCT),
      .WIDTH(CLCT_WORD_W)
  ) u_clct_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_async(i_clct),
      .i_cfg(i_cfg[INPUT_CLCT]),
      .i_flush(i_flush),
      .i_expected_bxn(i_expected_bxn[INPUT_CLCT]),
      .i_bxn_covered(i_bxn_covered[INPUT_CLCT]),
      .o_pair(),
      .o_events(events[INPUT_CLCT]),
      .o_transitions()
  );

  // the capture error is all that the stability flag reaches
  assign o_capture_error[INPUT_ALCT] = events[INPUT_ALCT].capture_error;
  assign o_capture_error[INPUT_CLCT] = events[INPUT_CLCT].capture_error;

endmodule
