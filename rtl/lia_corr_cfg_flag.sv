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

  logic set_r;
  logic clear_r;
  logic flag_r;

  // the requests of one bx are gathered and act together at its end, where a set wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r   <= 1'b0;
      clear_r <= 1'b0;
      flag_r  <= 1'b0;
    end else if (i_phase == LAST_PHASE) begin
      set_r   <= 1'b0;
      clear_r <= 1'b0;
      flag_r  <= (flag_r && !(clear_r || i_clear)) || set_r || i_set;
    end else begin
      set_r   <= set_r || i_set;
      clear_r <= clear_r || i_clear;
    end
  end

  assign o_flag = flag_r;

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
