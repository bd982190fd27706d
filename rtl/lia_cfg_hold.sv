module lia_cfg_hold
  import lia_common_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [PHASE_W-1:0] i_phase,
    input  logic [        2:0] i_wr_req,
    input  logic [       15:0] i_wr_addr,
    input  logic [       31:0] i_wr_data,
    output logic               o_apply,
    output logic [        2:0] o_apply_copies,
    output logic [       15:0] o_addr,
    output logic [       31:0] o_data
);

  // applied in the last cycle of the bx, so the new value is seen from phase 0
  localparam logic [PHASE_W-1:0] APPLY_PHASE = PHASE_W'(PHASES - 1);

  logic wr_req;
  logic valid;
  logic [2:0] valid_copies;
  logic [15:0] addr_r;
  logic [31:0] data_r;
  logic apply;
  logic [2:0] apply_copies;

  assign wr_req = (i_wr_req[0] && i_wr_req[1]) || (i_wr_req[1] && i_wr_req[2])
      || (i_wr_req[0] && i_wr_req[2]);
  assign apply = valid && (i_phase == APPLY_PHASE);

  // pending flag, triplicated because one upset of it would replay the last write
  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign apply_copies[k] = valid_copies[k] && (i_phase == APPLY_PHASE);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_valid (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_wr_req | apply_copies),
      .i_d(i_wr_req),
      .o_q(valid),
      .o_vote(valid_copies),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      data_r <= '0;
    end else if (wr_req) begin
      addr_r <= i_wr_addr;
      data_r <= i_wr_data;
    end
  end

  assign o_apply = apply;
  assign o_apply_copies = apply_copies;
  assign o_addr  = addr_r;
  assign o_data  = data_r;

`ifndef SYNTHESIS
  a_apply_at_bx_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply |-> (i_phase == APPLY_PHASE));

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_req |-> (!valid || apply));

  a_one_apply_per_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply |=> !valid || $past(wr_req));
`endif

endmodule
