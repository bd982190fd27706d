module lia_cfg_counter #(
    parameter int INC_W = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_inc,
    output logic [     31:0] o_count
);

  logic [31:0] count_r;
  logic [32:0] sum;

  assign sum = {1'b0, count_r} + 33'(i_inc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= '0;
    end else if (sum[32]) begin
      count_r <= '1;
    end else begin
      count_r <= sum[31:0];
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  a_never_decreases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_clear
  ) && $past(
      i_rst_n
  ) |-> (count_r >= $past(
      count_r
  )));

  a_clear_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> (count_r == '0));
`endif

endmodule
