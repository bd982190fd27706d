module lia_corr_cfg_flag
  import lia_common_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [PHASE_W-1:0] i_phase,
    input  logic               i_set,
    input  logic               i_clear,
    output logic               o_flag
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int SET = 0;
  localparam int CLEAR = 1;

  logic flag;
  logic [2:0] flag_vote;
  logic [2:0] flag_d;
  logic [2:0][1:0] pending_vote;
  logic [2:0][1:0] pending_d;
  logic last_phase;

  assign last_phase = (i_phase == LAST_PHASE);

  // The requests of one bx are gathered and act together at its end, where a set wins. Each copy
  // takes its next value from its own vote.
  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign pending_d[k][SET] = !last_phase && (pending_vote[k][SET] || i_set);
    assign pending_d[k][CLEAR] = !last_phase && (pending_vote[k][CLEAR] || i_clear);
    assign flag_d[k] = last_phase ? ((flag_vote[k] && !(pending_vote[k][CLEAR] || i_clear))
        || pending_vote[k][SET] || i_set) : flag_vote[k];
  end

  // corrections of status state are not configuration upsets, so the mismatch flags stay open
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(2),
      .RESET_VALUE('0)
  ) u_pending (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(pending_d),
      .o_q(),
      .o_vote(pending_vote),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_flag (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(flag_d),
      .o_q(flag),
      .o_vote(flag_vote),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_flag = flag;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_steady_within_bx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (i_phase != '0) |-> $stable(
      o_flag
  ));
`endif

endmodule
