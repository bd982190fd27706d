module lia_cfg_write #(
    parameter int NUM_REGS = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [         2:0]      i_apply,
    input  logic [NUM_REGS-1:0]      i_select,
    input  logic [NUM_REGS-1:0]      i_mismatch,
    input  logic                     i_clear_upset,
    output logic [NUM_REGS-1:0][2:0] o_load,
    output logic                     o_upset,
    output logic                     o_upset_flag
);

  logic [NUM_REGS-1:0][2:0] load;
  logic [NUM_REGS-1:0] written;

  // each copy loads on its own copy of the apply strobe
  always_comb begin
    for (int r = 0; r < NUM_REGS; r++) begin
      load[r] = i_select[r] ? i_apply : 3'b000;
      written[r] = |load[r];
    end
  end

  lia_cfg_upset #(
      .NUM_REGS(NUM_REGS)
  ) u_upset (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(written),
      .i_mismatch(i_mismatch),
      .i_clear(i_clear_upset),
      .o_upset(o_upset),
      .o_flag(o_upset_flag)
  );

  assign o_load = load;

`ifndef SYNTHESIS
  a_load_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |load |-> |i_apply);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_select));

  a_copies_equal_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_select && i_apply == '1) |=> ((i_mismatch & $past(
      i_select
  )) == '0));
`endif

endmodule
