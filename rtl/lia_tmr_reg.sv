module lia_tmr_reg #(
    parameter int               WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [      2:0]            i_load,
    input  logic [      2:0][WIDTH-1:0] i_d,
    output logic [WIDTH-1:0]            o_q,
    output logic [      2:0][WIDTH-1:0] o_vote,
    output logic                        o_mismatch
);

  logic [WIDTH-1:0] copy_a;
  logic [WIDTH-1:0] copy_b;
  logic [WIDTH-1:0] copy_c;
  logic [WIDTH-1:0] voted;

  // element k of i_load, i_d and o_vote belongs to copy a, b, c for k = 0, 1, 2
  lia_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_a (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_load[0]),
      .i_d(i_d[0]),
      .i_peers({copy_c, copy_b}),
      .o_q(copy_a),
      .o_vote(o_vote[0])
  );

  lia_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_b (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_load[1]),
      .i_d(i_d[1]),
      .i_peers({copy_c, copy_a}),
      .o_q(copy_b),
      .o_vote(o_vote[1])
  );

  lia_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_c (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_load[2]),
      .i_d(i_d[2]),
      .i_peers({copy_b, copy_a}),
      .o_q(copy_c),
      .o_vote(o_vote[2])
  );

  // output vote, kept apart from the copies' own voters so that a transient on one of them
  // never reaches the logic that reads the register
  assign voted = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);

  assign o_q = voted;
  assign o_mismatch = |((copy_a ^ voted) | (copy_b ^ voted) | (copy_c ^ voted));

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_scrubbed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (i_load == '0) |=> (o_q == $past(voted)));
`endif

endmodule
