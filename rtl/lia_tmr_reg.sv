module lia_tmr_reg #(
    parameter int               WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q,
    output logic             o_mismatch
);

  logic [WIDTH-1:0] copy_a;
  logic [WIDTH-1:0] copy_b;
  logic [WIDTH-1:0] copy_c;
  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] copy_nxt;

  // vote
  assign voted = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);

  // every copy is rewritten each cycle, so a single upset lasts one cycle
  assign copy_nxt = i_load ? i_d : voted;

  lia_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_a (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_d(copy_nxt),
      .o_q(copy_a)
  );

  lia_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_b (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_d(copy_nxt),
      .o_q(copy_b)
  );

  lia_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_c (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_d(copy_nxt),
      .o_q(copy_c)
  );

  assign o_q = voted;
  assign o_mismatch = |((copy_a ^ voted) | (copy_b ^ voted) | (copy_c ^ voted));

`ifndef SYNTHESIS
  a_scrubbed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_load |=> (o_q == $past(voted)));
`endif

endmodule
