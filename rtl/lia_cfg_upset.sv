module lia_cfg_upset #(
    parameter int NUM_REGS = 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [NUM_REGS-1:0] i_load,
    input  logic [NUM_REGS-1:0] i_mismatch,
    input  logic                i_clear,
    output logic                o_upset,
    output logic                o_flag
);

  // a correction reaches upset_r two cycles after it happens
  localparam int UPSET_DELAY = 2;

  logic [NUM_REGS-1:0] correction_r;
  logic upset_r;
  logic [UPSET_DELAY-1:0] clear_r;
  logic upset_flag;
  logic [2:0] flag_vote;
  logic [2:0] flag_d;

  logic [NUM_REGS-1:0] load;
  logic [NUM_REGS-1:0] mismatch;

  assign load = i_load;
  assign mismatch = i_mismatch;

  // upset detection, registered twice to keep the wide or off the counter path
  // a register being written is left out, because the write replaces all three copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      correction_r <= '0;
      upset_r <= 1'b0;
    end else begin
      correction_r <= mismatch & ~load;
      upset_r <= |correction_r;
    end
  end

  // the clear is delayed like the corrections, so that it removes those made before its cycle
  // and a correction in the cycle of the clear keeps the flag set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= '0;
    end else begin
      clear_r <= {clear_r[UPSET_DELAY-2:0], i_clear};
    end
  end

  // Sticky upset flag, triplicated because every event header carries it. The pulses before it
  // stay single, because an upset of one of them lasts one cycle and is itself an upset to report.
  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign flag_d[k] = upset_r || (flag_vote[k] && !clear_r[UPSET_DELAY-1]);
  end

  // corrections of status state are not configuration upsets, so the mismatch flag stays open
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_flag (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(flag_d),
      .o_q(upset_flag),
      .o_vote(flag_vote),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_upset = upset_r;
  assign o_flag  = upset_flag;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_upset_from_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upset |-> $past(|correction_r));

  a_flag_set_by_upset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) o_upset |=> o_flag);

  a_flag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (o_flag && !clear_r[UPSET_DELAY-1]) |=> o_flag);

  a_flag_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (clear_r[UPSET_DELAY-1] && !o_upset) |=> !o_flag);
`endif

endmodule
