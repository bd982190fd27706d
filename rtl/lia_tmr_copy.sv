// Kept as its own module so that synthesis cannot merge the three copies or their voters. Each copy
// votes all three copies itself, so one transient on a voter or a load enable reaches one copy only.
(* keep_hierarchy = "yes" *)
module lia_tmr_copy #(
    parameter int               WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_load,
    input  logic [WIDTH-1:0]            i_d,
    input  logic [      1:0][WIDTH-1:0] i_peers,
    output logic [WIDTH-1:0]            o_q,
    output logic [WIDTH-1:0]            o_vote
);

  logic [WIDTH-1:0] copy_r;
  logic [WIDTH-1:0] vote;

  // vote
  assign vote = (copy_r & i_peers[0]) | (i_peers[0] & i_peers[1]) | (copy_r & i_peers[1]);

  // rewritten every cycle, so a single upset lasts one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= RESET_VALUE;
    end else begin
      copy_r <= i_load ? i_d : vote;
    end
  end

  assign o_q = copy_r;
  assign o_vote = vote;

endmodule
