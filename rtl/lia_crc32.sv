module lia_crc32 (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_update,
    input  logic        i_first,
    input  logic [31:0] i_data,
    output logic [31:0] o_crc
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB88320;
  localparam logic [31:0] SEED = 32'hFFFFFFFF;

  typedef logic [31:0][31:0] matrix_t;

  // row i of the matrix selects the state bits that fold into bit i after 32 shifts
  function automatic matrix_t word_matrix();
    matrix_t rows;
    logic [31:0] column;
    rows = '0;
    for (int j = 0; j < 32; j++) begin
      column = 32'd1 << j;
      for (int step = 0; step < 32; step++) begin
        column = column[0] ? ((column >> 1) ^ POLY_REFLECTED) : (column >> 1);
      end
      for (int i = 0; i < 32; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  localparam matrix_t ROWS = word_matrix();

  logic [31:0] crc_r;
  logic [31:0] crc_nxt;
  logic [31:0] folded;

  // one word per cycle, bit 0 first, as for little-endian bytes
  assign folded = (i_first ? SEED : crc_r) ^ i_data;

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      crc_nxt[i] = ^(folded & ROWS[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= SEED;
    end else if (i_update) begin
      crc_r <= crc_nxt;
    end
  end

  assign o_crc = ~crc_r;

`ifndef SYNTHESIS
  a_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update |-> !$isunknown(i_data));
`endif

endmodule
