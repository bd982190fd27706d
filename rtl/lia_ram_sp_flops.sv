module lia_ram_sp_flops #(
    parameter int WORDS = 256,
    parameter int BITS  = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [  BITS-1:0] i_wdata,
    output logic [  BITS-1:0] o_rdata
);

  logic [BITS-1:0] mem_r[WORDS];
  logic [BITS-1:0] rdata_r;

  // contents are not reset; readers never read an entry before writing it
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
