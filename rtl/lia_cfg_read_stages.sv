module lia_cfg_read_stages
  import lia_common_pkg::*;
#(
    parameter  int NUM_WORDS = 2,
    // a source that answers after the second stage, such as the anode's spy
    parameter  bit LATE      = 1'b0,
    localparam int INDEX_W   = (NUM_WORDS > 1) ? $clog2(NUM_WORDS) : 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_rd_req,
    // the address lies in an area, and the candidate word of that area
    input  logic                                            i_hit,
    input  logic [        INDEX_W-1:0]                      i_index,
    input  logic [      NUM_WORDS-1:0][TAP_DATA_LENGTH-1:0] i_words,
    // without a late source these inputs are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                            i_late,
    input  logic                                            i_late_valid,
    input  logic [TAP_DATA_LENGTH-1:0]                      i_late_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                            o_late_req,
    output logic                                            o_rd_valid,
    output logic [TAP_DATA_LENGTH-1:0]                      o_rd_data
);

  logic valid_r;
  logic hit_r;
  logic [INDEX_W-1:0] index_r;
  logic [NUM_WORDS-1:0][TAP_DATA_LENGTH-1:0] words_r;
  logic answer;
  logic late_valid;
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

  // requests to the late source, which stage 2 leaves unanswered
  if (LATE) begin : g_late
    logic late_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        late_r <= 1'b0;
      end else if (i_rd_req) begin
        late_r <= i_late;
      end
    end

    assign answer = valid_r && !late_r;
    assign o_late_req = valid_r && late_r;
    assign late_valid = i_late_valid;
  end else begin : g_early
    assign answer = valid_r;
    assign o_late_req = 1'b0;
    assign late_valid = 1'b0;
  end

  // stage 2, the word of the addressed area or the late answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_data_r  <= '0;
    end else begin
      out_valid_r <= answer || late_valid;
      if (late_valid) begin
        out_data_r <= i_late_data;
      end else if (answer) begin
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_req && !(LATE && i_late)) |-> ##2 o_rd_valid);
`endif

endmodule
