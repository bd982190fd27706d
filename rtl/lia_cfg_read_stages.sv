module lia_cfg_read_stages
  import lia_common_pkg::*;
#(
    parameter  int NUM_WORDS = 2,
    localparam int INDEX_W   = (NUM_WORDS > 1) ? $clog2(NUM_WORDS) : 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_rd_req,
    // the address lies in an area, and the candidate word of that area
    input  logic                                            i_hit,
    input  logic [        INDEX_W-1:0]                      i_index,
    input  logic [      NUM_WORDS-1:0][TAP_DATA_LENGTH-1:0] i_words,
    output logic                                            o_rd_valid,
    output logic [TAP_DATA_LENGTH-1:0]                      o_rd_data
);

  logic valid_r;
  logic hit_r;
  logic [INDEX_W-1:0] index_r;
  logic [NUM_WORDS-1:0][TAP_DATA_LENGTH-1:0] words_r;
  logic out_valid_r;
  logic [TAP_DATA_LENGTH-1:0] out_data_r;

  // stage 1, the candidate words of every area
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      hit_r   <= 1'b0;
      index_r <= '0;
      words_r <= '0;
    end else begin
      valid_r <= i_rd_req;
      if (i_rd_req) begin
        hit_r   <= i_hit;
        index_r <= i_index;
        words_r <= i_words;
      end
    end
  end

  // stage 2, the word of the addressed area
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_data_r  <= '0;
    end else begin
      out_valid_r <= valid_r;
      if (valid_r) begin
        out_data_r <= (hit_r && int'(index_r) < NUM_WORDS) ? words_r[index_r] : '0;
      end
    end
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd_data  = out_data_r;

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_req |=> !i_rd_req);

  a_index_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({hit_r, index_r}));

  a_valid_two_cycles_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_req |-> ##2 o_rd_valid);
`endif

endmodule
