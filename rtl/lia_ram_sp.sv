module lia_ram_sp #(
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

`ifdef LIA_ASAP7_MACROS

  // macro choice per array shape, smallest tile count first
  localparam int MACRO_DEPTH =
      (WORDS * BITS <= 4096) ? 0 :
      (WORDS == 2048) ? 2048 :
      (WORDS == 64) ? 64 :
      (BITS > 64) ? 256 : 256;
  localparam int MACRO_WIDTH =
      (WORDS == 2048) ? 39 :
      (WORDS == 64) ? 256 :
      (BITS > 64) ? 256 :
      (BITS > 32) ? 34 : 32;

  if (MACRO_DEPTH == 0) begin : g_flops
    lia_ram_sp_flops #(
        .WORDS(WORDS),
        .BITS (BITS)
    ) u_flops (
        .i_clk(i_clk),
        .i_en(i_en),
        .i_we(i_we),
        .i_addr(i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else begin : g_macros
    localparam int BANKS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int LANES = (BITS + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);

    logic [LANES*MACRO_WIDTH-1:0] wdata_wide;
    logic [BANKS-1:0][LANES*MACRO_WIDTH-1:0] rdata_bank;
    logic [BANK_W-1:0] bank_sel;
    logic [BANK_W-1:0] bank_sel_r;

    assign wdata_wide = {{(LANES * MACRO_WIDTH - BITS) {1'b0}}, i_wdata};

    if (BANKS > 1) begin : g_bank_sel
      assign bank_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_bank
      assign bank_sel = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        bank_sel_r <= bank_sel;
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_en;
      assign bank_en = i_en && (bank_sel == BANK_W'(bank));
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        lia_ram_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .i_clk(i_clk),
            .i_en(bank_en),
            .i_we(i_we),
            .i_addr(i_addr[MACRO_ADDR_W-1:0]),
            .i_wdata(wdata_wide[lane*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(rdata_bank[bank][lane*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rdata = rdata_bank[(BANKS == 1) ? 0 : bank_sel_r][BITS-1:0];
  end

`else

  lia_ram_sp_flops #(
      .WORDS(WORDS),
      .BITS (BITS)
  ) u_flops (
      .i_clk(i_clk),
      .i_en(i_en),
      .i_we(i_we),
      .i_addr(i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );

`endif

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < WORDS));
`endif

endmodule
