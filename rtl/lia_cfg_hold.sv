module lia_cfg_hold
  import lia_common_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [PHASE_W-1:0] i_phase,
    input  logic               i_wr_req,
    input  logic [       15:0] i_wr_addr,
    input  logic [       31:0] i_wr_data,
    output logic               o_apply,
    output logic [       15:0] o_addr,
    output logic [       31:0] o_data
);

  // applied in the last cycle of the bx, so the new value is seen from phase 0
  localparam logic [PHASE_W-1:0] APPLY_PHASE = PHASE_W'(PHASES - 1);

  logic valid;
  logic [15:0] addr_r;
  logic [31:0] data_r;
  logic apply;

  assign apply = valid && (i_phase == APPLY_PHASE);

  // pending flag, triplicated because one upset of it would replay the last write
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_valid (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_wr_req || apply),
      .i_d(i_wr_req),
      .o_q(valid),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      data_r <= '0;
    end else if (i_wr_req) begin
      addr_r <= i_wr_addr;
      data_r <= i_wr_data;
    end
  end

  assign o_apply = apply;
  assign o_addr  = addr_r;
  assign o_data  = data_r;

`ifndef SYNTHESIS
  a_apply_at_bx_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply |-> (i_phase == APPLY_PHASE));

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_req |-> (!valid || apply));

  a_one_apply_per_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply |=> !valid || $past(i_wr_req));
`endif

endmodule
