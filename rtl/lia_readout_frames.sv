`include "lia_defines.svh"

module lia_readout_frames
  import lia_pkg::*;
#(
    parameter  int NUM_SLICES   = `LIA_NUM_SLICES,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int BIN_INDEX_W  = $clog2(MAX_WINDOW)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // bins of the event
    input  logic                                    i_load,
    input  logic [  MAX_WINDOW-1:0][NUM_SLICES-1:0] i_slice_hits,
    input  logic [  NUM_SLICES-1:0]                 i_select,
    input  logic [  BIN_ADDR_W-1:0]                 i_first_bin,
    output logic                                    o_done,
    // hit read port
    output logic                                    o_hit_rd_req,
    output logic [  BIN_ADDR_W-1:0]                 o_hit_rd_bin,
    input  logic                                    i_hit_rd_valid,
    input  logic [NUM_CHANNELS-1:0]                 i_hit_rd_data,
    // frame words
    output logic                                    o_word_valid,
    output logic [            31:0]                 o_word,
    input  logic                                    i_word_take
);

  localparam int WORD_INDEX_W = $clog2(WORDS_PER_SLICE);

  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(WORDS_PER_SLICE - 1);

  typedef logic [NUM_SLICES-1:0][WORDS_PER_SLICE-1:0][31:0] bin_hits_t;

  function automatic logic [BIN_INDEX_W-1:0] first_set(input logic [MAX_WINDOW-1:0] bits);
    first_set = '0;
    for (int i = MAX_WINDOW - 1; i >= 0; i--) begin
      if (bits[i]) begin
        first_set = BIN_INDEX_W'(unsigned'(i));
      end
    end
  endfunction

  // bins still to read
  logic [MAX_WINDOW-1:0] todo_r;
  logic [MAX_WINDOW-1:0] todo_nxt;
  logic [MAX_WINDOW-1:0] frame_bins;
  logic [BIN_INDEX_W-1:0] next_index;
  logic issue;

  // read in flight
  logic read_req_r;
  logic [BIN_ADDR_W-1:0] read_bin_r;
  logic read_pending_r;
  logic [BIN_INDEX_W-1:0] read_index_r;
  logic [NUM_SLICES-1:0] read_mask_r;

  // landed bin
  logic landing_valid_r;
  bin_hits_t landing_data_r;
  logic [BIN_INDEX_W-1:0] landing_index_r;
  logic [NUM_SLICES-1:0] landing_mask_r;
  logic landing_move;

  // bin being sent
  logic emit_valid_r;
  bin_hits_t emit_data_r;
  logic [BIN_INDEX_W-1:0] emit_index_r;
  logic [NUM_SLICES-1:0] emit_mask_r;
  logic [NUM_SLICES-1:0] emit_left_r;
  logic emit_header_r;
  logic [WORD_INDEX_W-1:0] emit_word_r;
  logic [NUM_SLICES-1:0] emit_slice;
  logic [31:0] emit_data;
  logic [NUM_SLICES-1:0] emit_left_after;
  logic emit_slice_end;
  logic emit_finish;
  logic [MAX_SLICES-1:0] frame_mask;

  // bins with a selected slice hit
  always_comb begin
    for (int i = 0; i < MAX_WINDOW; i++) begin
      frame_bins[i] = |(i_slice_hits[i] & i_select);
    end
  end

  assign next_index = first_set(todo_r);
  assign issue = (todo_r != '0) && !read_pending_r && (!landing_valid_r || landing_move);

  always_comb begin
    todo_nxt = todo_r;
    if (i_load) begin
      todo_nxt = frame_bins;
    end else if (issue) begin
      todo_nxt[next_index] = 1'b0;
    end
  end

  // hit reads, one in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      todo_r         <= '0;
      read_req_r     <= 1'b0;
      read_bin_r     <= '0;
      read_pending_r <= 1'b0;
      read_index_r   <= '0;
      read_mask_r    <= '0;
    end else begin
      todo_r     <= todo_nxt;
      read_req_r <= issue;
      if (issue) begin
        read_bin_r     <= i_first_bin + BIN_ADDR_W'(next_index);
        read_pending_r <= 1'b1;
        read_index_r   <= next_index;
        read_mask_r    <= i_slice_hits[next_index] & i_select;
      end else if (i_hit_rd_valid) begin
        read_pending_r <= 1'b0;
      end
    end
  end

  assign o_hit_rd_req = read_req_r;
  assign o_hit_rd_bin = read_bin_r;

  // landing buffer
  assign landing_move = landing_valid_r && (!emit_valid_r || emit_finish);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landing_valid_r <= 1'b0;
    end else if (i_hit_rd_valid && read_pending_r) begin
      landing_valid_r <= 1'b1;
    end else if (landing_move) begin
      landing_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hit_rd_valid && read_pending_r) begin
      landing_data_r  <= bin_hits_t'(i_hit_rd_data);
      landing_index_r <= read_index_r;
      landing_mask_r  <= read_mask_r;
    end
  end

  // lowest slice left, one-hot, and its word
  assign emit_slice = emit_left_r & (~emit_left_r + 1'b1);
  assign emit_left_after = emit_left_r & ~emit_slice;

  always_comb begin
    emit_data = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int k = 0; k < WORDS_PER_SLICE; k++) begin
        if (emit_slice[s] && emit_word_r == WORD_INDEX_W'(unsigned'(k))) begin
          emit_data = emit_data | emit_data_r[s][k];
        end
      end
    end
  end

  assign emit_slice_end = (emit_word_r == LAST_WORD);
  assign emit_finish = emit_valid_r && i_word_take && !emit_header_r && emit_slice_end &&
      (emit_left_after == '0);

  // frame sender
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_valid_r  <= 1'b0;
      emit_index_r  <= '0;
      emit_mask_r   <= '0;
      emit_left_r   <= '0;
      emit_header_r <= 1'b0;
      emit_word_r   <= '0;
    end else if (landing_move) begin
      emit_valid_r  <= 1'b1;
      emit_index_r  <= landing_index_r;
      emit_mask_r   <= landing_mask_r;
      emit_left_r   <= landing_mask_r;
      emit_header_r <= 1'b1;
      emit_word_r   <= '0;
    end else if (emit_valid_r && i_word_take) begin
      if (emit_header_r) begin
        emit_header_r <= 1'b0;
      end else if (emit_slice_end) begin
        emit_word_r <= '0;
        emit_left_r <= emit_left_after;
        if (emit_left_after == '0) begin
          emit_valid_r <= 1'b0;
        end
      end else begin
        emit_word_r <= emit_word_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (landing_move) begin
      emit_data_r <= landing_data_r;
    end
  end

  always_comb begin
    frame_mask = '0;
    frame_mask[NUM_SLICES-1:0] = emit_mask_r;
  end

  always_comb begin
    if (emit_header_r) begin
      o_word = {MARKER_FRAME, 7'h0, emit_index_r, 9'h0, frame_mask};
    end else begin
      o_word = emit_data;
    end
  end

  assign o_word_valid = emit_valid_r;
  assign o_done = (todo_r == '0) && !read_pending_r && !landing_valid_r && !emit_valid_r;

`ifndef SYNTHESIS
  a_one_hit_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_rd_req |-> !$past(read_pending_r));

  a_hit_valid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hit_rd_valid |-> read_pending_r);

  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_done);

  a_frame_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_valid_r |-> emit_left_r != '0);

  a_take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_take |-> o_word_valid);
`endif

endmodule
