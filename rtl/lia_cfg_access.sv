module lia_cfg_access
  import lia_common_pkg::*;
#(
    parameter logic [31:0] IDCODE = 32'h0000_0001
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [PHASE_W-1:0] i_phase,
    // jtag
    input  logic               i_tck,
    input  logic               i_tms,
    input  logic               i_tdi,
    input  logic               i_trst_n,
    output logic               o_tdo,
    output logic               o_tdo_en,
    // writes, held to the end of the bx
    output logic               o_apply,
    output logic [        2:0] o_apply_copies,
    output logic [       15:0] o_apply_addr,
    output logic [       31:0] o_apply_data,
    // reads
    output logic               o_rd_req,
    output logic [       15:0] o_rd_addr,
    input  logic               i_rd_valid,
    input  logic [       31:0] i_rd_data
);

  logic [ 2:0] wr_req;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;

  lia_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .o_wr_req(wr_req),
      .o_wr_addr(wr_addr),
      .o_wr_data(wr_data),
      .o_rd_req(o_rd_req),
      .o_rd_addr(o_rd_addr),
      .i_rd_valid(i_rd_valid),
      .i_rd_data(i_rd_data)
  );

  lia_cfg_hold u_hold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_wr_req(wr_req),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .o_apply(o_apply),
      .o_apply_copies(o_apply_copies),
      .o_addr(o_apply_addr),
      .o_data(o_apply_data)
  );

`ifndef SYNTHESIS
  a_write_applied_at_bx_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply |=> (i_phase == '0));
`endif

endmodule
