module lia_cfg_clear #(
    parameter  int          OFFSET_W    = 5,
    parameter  logic [15:0] BASE        = '0,
    parameter  int          UPSET       = 0,
    localparam int          NUM_OFFSETS = 1 << OFFSET_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_apply,
    input  logic [           15:0] i_addr,
    output logic [NUM_OFFSETS-1:0] o_clear
);

  // a correction reaches its counter three cycles after it happens, so the clear of CNT_UPSET is
  // delayed alike and removes the corrections up to and including the cycle of the write
  localparam int UPSET_DELAY = 3;

  logic [NUM_OFFSETS-1:0] clear;
  logic [UPSET_DELAY-1:0] upset_clear_r;

  // clear by any write to the counter's address
  always_comb begin
    clear = '0;
    if (i_apply && (i_addr[15:OFFSET_W] == BASE[15:OFFSET_W])) begin
      clear[i_addr[OFFSET_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upset_clear_r <= '0;
    end else begin
      upset_clear_r <= {upset_clear_r[UPSET_DELAY-2:0], clear[UPSET]};
    end
  end

  always_comb begin
    o_clear = clear;
    o_clear[UPSET] = upset_clear_r[UPSET_DELAY-1];
  end

`ifndef SYNTHESIS
  a_clear_only_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |clear |-> i_apply);
`endif

endmodule
