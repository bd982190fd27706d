`include "lia_defines.svh"

module lia_readout
  import lia_pkg::*;
#(
    parameter  int NUM_SLICES   = `LIA_NUM_SLICES,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // only the chamber ID is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // event queue
    input  logic                            i_desc_valid,
    input  desc_t                           i_desc,
    output logic                            o_event_done,
    // bin summaries
    output logic         [  BIN_ADDR_W-1:0] o_sum_bin,
    // slice flags above NUM_SLICES are never set
    /* verilator lint_off UNUSEDSIGNAL */
    input  bin_summary_t                    i_sum,
    /* verilator lint_on UNUSEDSIGNAL */
    // lct read port
    output logic                            o_lct_rd_req,
    output logic         [  BIN_ADDR_W-1:0] o_lct_rd_bin,
    input  logic                            i_lct_rd_valid,
    input  lct_word_t                       i_lct_rd_data,
    // hit read port
    output logic                            o_hit_rd_req,
    output logic         [  BIN_ADDR_W-1:0] o_hit_rd_bin,
    input  logic                            i_hit_rd_valid,
    input  logic         [NUM_CHANNELS-1:0] i_hit_rd_data,
    // link
    output logic         [            31:0] o_daq_data,
    output logic                            o_daq_valid,
    output logic                            o_daq_last,
    input  logic                            i_daq_ready,
    output logic                            o_event_sent
);

  localparam int BIN_INDEX_W = $clog2(MAX_WINDOW);
  localparam int SLICE_FIELD_W = 3;
  localparam logic [WINDOW_W-1:0] WINDOW_MAX = WINDOW_W'(MAX_WINDOW);
  localparam logic [WORD_COUNT_W-1:0] TRAILER_WORDS = WORD_COUNT_W'(2);

  typedef enum logic [3:0] {
    S_IDLE     = 4'd0,
    S_HEADER0  = 4'd1,
    S_HEADER1  = 4'd2,
    S_HEADER2  = 4'd3,
    S_MAP      = 4'd4,
    S_LCT      = 4'd5,
    S_FRAME    = 4'd6,
    S_TRAILER0 = 4'd7,
    S_TRAILER1 = 4'd8,
    S_DONE     = 4'd9
  } state_e;

  function automatic logic [BIN_INDEX_W-1:0] first_set(input logic [MAX_WINDOW-1:0] bits);
    first_set = '0;
    for (int i = MAX_WINDOW - 1; i >= 0; i--) begin
      if (bits[i]) begin
        first_set = BIN_INDEX_W'(unsigned'(i));
      end
    end
  endfunction

  // slices holding a wire group within two of a valid key
  function automatic logic [NUM_SLICES-1:0] local_slices(input logic valid,
                                                         input logic [KEY_W-1:0] key);
    logic [2**SLICE_FIELD_W-1:0] slices;
    logic [SLICE_FIELD_W-1:0] slice;
    logic [KEY_W-SLICE_FIELD_W-1:0] offset;
    {slice, offset} = key;
    slices = '0;
    if (valid) begin
      slices[slice] = 1'b1;
      if (offset <= 4'd1) begin
        slices = slices | (slices >> 1);
      end
      if (offset >= 4'd14) begin
        slices = slices | (slices << 1);
      end
    end
    return slices[NUM_SLICES-1:0];
  endfunction

  state_e state_r;
  state_e state_nxt;

  // event
  desc_t desc_r;
  logic [WINDOW_W-1:0] window;
  logic [BIN_INDEX_W-1:0] last_index_r;
  logic start;
  logic data_event;
  logic local_dump;
  logic frames_dump;
  logic [WORD_COUNT_W-1:0] word_count_r;

  // summary scan
  logic scan_active_r;
  logic [BIN_ADDR_W-1:0] scan_bin_r;
  logic [BIN_INDEX_W-1:0] scan_index_r;
  logic store_valid_r;
  logic store_last_r;
  logic [BIN_INDEX_W-1:0] store_index_r;
  logic scan_done_r;
  logic [MAX_WINDOW-1:0] lct_present_r;
  logic [MAX_WINDOW-1:0][NUM_SLICES-1:0] slice_hits_r;

  // lct reads
  logic [MAX_WINDOW-1:0] lct_todo_r;
  logic [BIN_INDEX_W-1:0] lct_next;
  logic lct_issue;
  logic lct_req_r;
  logic [BIN_ADDR_W-1:0] lct_bin_r;
  logic lct_pending_r;
  logic lct_buffer_valid_r;
  lct_word_t lct_buffer_r;
  logic lct_take;
  logic lct_idle;
  logic [NUM_SLICES-1:0] local_select_r;

  // frames
  logic frames_load;
  logic [NUM_SLICES-1:0] frames_select;
  logic frames_done;
  logic frames_valid;
  logic [31:0] frames_word;
  logic frames_take;

  // words to the link
  logic word_ready;
  logic word_valid;
  logic [31:0] word;

  assign data_event  = !desc_r.overflow;
  assign local_dump  = (desc_r.dump_mode == DUMP_LOCAL);
  assign frames_dump = (desc_r.dump_mode != DUMP_NONE);

  // window as used (0 acts as 1, above 32 as 32)
  always_comb begin
    if (i_desc.window == '0) begin
      window = WINDOW_W'(1);
    end else if (i_desc.window > WINDOW_MAX) begin
      window = WINDOW_MAX;
    end else begin
      window = i_desc.window;
    end
  end

  assign start = (state_r == S_IDLE) && i_desc_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r       <= '0;
      last_index_r <= '0;
    end else if (start) begin
      desc_r       <= i_desc;
      last_index_r <= BIN_INDEX_W'(window - 1'b1);
    end
  end

  // summary scan, one bin per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_active_r <= 1'b0;
      scan_bin_r    <= '0;
      scan_index_r  <= '0;
      store_valid_r <= 1'b0;
      store_last_r  <= 1'b0;
      store_index_r <= '0;
      scan_done_r   <= 1'b0;
      lct_present_r <= '0;
      slice_hits_r  <= '0;
    end else begin
      store_valid_r <= scan_active_r;
      store_last_r  <= scan_active_r && (scan_index_r == last_index_r);
      store_index_r <= scan_index_r;

      if (start) begin
        scan_active_r <= !i_desc.overflow;
        scan_bin_r    <= i_desc.first_bin;
        scan_index_r  <= '0;
        scan_done_r   <= 1'b0;
        lct_present_r <= '0;
        slice_hits_r  <= '0;
      end else if (scan_active_r) begin
        scan_bin_r   <= scan_bin_r + 1'b1;
        scan_index_r <= scan_index_r + 1'b1;
        if (scan_index_r == last_index_r) begin
          scan_active_r <= 1'b0;
        end
      end

      if (store_valid_r) begin
        lct_present_r[store_index_r] <= i_sum.lct_present;
        slice_hits_r[store_index_r]  <= i_sum.slice_hits[NUM_SLICES-1:0];
        if (store_last_r) begin
          scan_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_sum_bin = scan_bin_r;

  // lct reads, one in flight
  assign lct_next  = first_set(lct_todo_r);
  assign lct_take  = (state_r == S_LCT) && lct_buffer_valid_r && word_ready;
  assign lct_issue = (lct_todo_r != '0) && !lct_pending_r && (!lct_buffer_valid_r || lct_take);
  assign lct_idle  = (lct_todo_r == '0) && !lct_pending_r && !lct_buffer_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lct_todo_r         <= '0;
      lct_req_r          <= 1'b0;
      lct_bin_r          <= '0;
      lct_pending_r      <= 1'b0;
      lct_buffer_valid_r <= 1'b0;
      lct_buffer_r       <= '0;
      local_select_r     <= '0;
    end else begin
      lct_req_r <= lct_issue;

      if (state_r == S_MAP && state_nxt == S_LCT) begin
        lct_todo_r <= lct_present_r;
      end else if (lct_issue) begin
        lct_todo_r[lct_next] <= 1'b0;
      end

      if (lct_issue) begin
        lct_bin_r     <= desc_r.first_bin + BIN_ADDR_W'(lct_next);
        lct_pending_r <= 1'b1;
      end else if (i_lct_rd_valid) begin
        lct_pending_r <= 1'b0;
      end

      if (i_lct_rd_valid && lct_pending_r) begin
        lct_buffer_valid_r <= 1'b1;
        lct_buffer_r       <= i_lct_rd_data;
      end else if (lct_take) begin
        lct_buffer_valid_r <= 1'b0;
      end

      if (start) begin
        local_select_r <= '0;
      end else if (lct_take) begin
        local_select_r <= local_select_r |
            local_slices(lct_buffer_r.lct0.valid, lct_buffer_r.lct0.key) |
            local_slices(lct_buffer_r.lct1.valid, lct_buffer_r.lct1.key);
      end
    end
  end

  assign o_lct_rd_req = lct_req_r;
  assign o_lct_rd_bin = lct_bin_r;

  // full dumps read hits while the lct words go out, local dumps after the last lct word
  assign frames_load = frames_dump && (local_dump ?
      (state_r == S_LCT && lct_idle) : (state_r == S_MAP && state_nxt == S_LCT));
  assign frames_select = local_dump ? local_select_r : '1;
  assign frames_take = (state_r == S_FRAME) && frames_valid && word_ready;

  lia_readout_frames #(
      .NUM_SLICES(NUM_SLICES)
  ) u_frames (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(frames_load),
      .i_slice_hits(slice_hits_r),
      .i_select(frames_select),
      .i_first_bin(desc_r.first_bin),
      .o_done(frames_done),
      .o_hit_rd_req(o_hit_rd_req),
      .o_hit_rd_bin(o_hit_rd_bin),
      .i_hit_rd_valid(i_hit_rd_valid),
      .i_hit_rd_data(i_hit_rd_data),
      .o_word_valid(frames_valid),
      .o_word(frames_word),
      .i_word_take(frames_take)
  );

  // event sequencer
  always_comb begin
    state_nxt = state_r;
    word_valid = 1'b0;
    word = '0;
    case (state_r)
      S_IDLE: begin
        if (i_desc_valid) begin
          state_nxt = S_HEADER0;
        end
      end
      S_HEADER0: begin
        word = {MARKER_HEADER0, 4'h0, desc_r.l1a_number};
        word_valid = word_ready;
        if (word_ready) begin
          state_nxt = S_HEADER1;
        end
      end
      S_HEADER1: begin
        word = {MARKER_HEADER1, 4'h0, i_cfg.chamber_id, desc_r.bxn};
        word_valid = word_ready;
        if (word_ready) begin
          state_nxt = S_HEADER2;
        end
      end
      S_HEADER2: begin
        word = {
          MARKER_HEADER2,
          desc_r.dump_mode,
          desc_r.pre_bins,
          desc_r.window,
          11'h0,
          desc_r.upset,
          desc_r.bx0_error,
          desc_r.lost,
          desc_r.overflow
        };
        word_valid = word_ready;
        if (word_ready) begin
          state_nxt = data_event ? S_MAP : S_TRAILER0;
        end
      end
      S_MAP: begin
        word = lct_present_r;
        word_valid = word_ready && scan_done_r;
        if (word_valid) begin
          state_nxt = S_LCT;
        end
      end
      S_LCT: begin
        word = lct_buffer_r;
        word_valid = lct_take;
        if (lct_idle) begin
          state_nxt = frames_dump ? S_FRAME : S_TRAILER0;
        end
      end
      S_FRAME: begin
        word = frames_word;
        word_valid = frames_take;
        if (frames_done) begin
          state_nxt = S_TRAILER0;
        end
      end
      S_TRAILER0: begin
        word = {MARKER_TRAILER, 12'h0, word_count_r + TRAILER_WORDS};
        word_valid = word_ready;
        if (word_ready) begin
          state_nxt = S_TRAILER1;
        end
      end
      S_TRAILER1: begin
        word_valid = word_ready;
        if (word_ready) begin
          state_nxt = S_DONE;
        end
      end
      S_DONE: begin
        if (o_event_done) begin
          state_nxt = S_IDLE;
        end
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      word_count_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (start) begin
        word_count_r <= '0;
      end else if (word_valid) begin
        word_count_r <= word_count_r + 1'b1;
      end
    end
  end

  lia_readout_link u_link (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_word_valid(word_valid),
      .i_word(word),
      .i_word_first(state_r == S_HEADER0),
      .i_word_crc(state_r == S_TRAILER1),
      .o_word_ready(word_ready),
      .o_daq_data(o_daq_data),
      .o_daq_valid(o_daq_valid),
      .o_daq_last(o_daq_last),
      .i_daq_ready(i_daq_ready)
  );

  assign o_event_done = o_daq_valid && o_daq_last && i_daq_ready;
  assign o_event_sent = o_event_done;

`ifndef SYNTHESIS
  // link position of the trailer, as placed by the sequencer
  logic [WORD_COUNT_W-1:0] link_words_r;
  logic [WORD_COUNT_W-1:0] trailer_position_r;
  logic trailer_known_r;
  logic [WORD_COUNT_W-1:0] trailer_count_r;
  logic [3:0] lct_wait_r;
  logic [4:0] hit_wait_r;
  logic lct_outstanding_r;
  logic hit_outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_words_r <= '0;
      trailer_position_r <= '0;
      trailer_known_r <= 1'b0;
      trailer_count_r <= '0;
    end else begin
      if (state_r == S_TRAILER0 && word_valid) begin
        trailer_position_r <= word_count_r;
        trailer_known_r <= 1'b1;
      end
      if (o_daq_valid && i_daq_ready) begin
        if (trailer_known_r && link_words_r == trailer_position_r) begin
          trailer_count_r <= o_daq_data[WORD_COUNT_W-1:0];
        end
        if (o_daq_last) begin
          link_words_r <= '0;
          trailer_known_r <= 1'b0;
        end else begin
          link_words_r <= link_words_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lct_outstanding_r <= 1'b0;
      hit_outstanding_r <= 1'b0;
      lct_wait_r <= '0;
      hit_wait_r <= '0;
    end else begin
      if (o_lct_rd_req && !i_lct_rd_valid) begin
        lct_outstanding_r <= 1'b1;
      end else if (i_lct_rd_valid) begin
        lct_outstanding_r <= 1'b0;
      end
      if (o_hit_rd_req && !i_hit_rd_valid) begin
        hit_outstanding_r <= 1'b1;
      end else if (i_hit_rd_valid) begin
        hit_outstanding_r <= 1'b0;
      end
      lct_wait_r <= (lct_outstanding_r && !i_lct_rd_valid) ? lct_wait_r + 1'b1 : '0;
      hit_wait_r <= (hit_outstanding_r && !i_hit_rd_valid) ? hit_wait_r + 1'b1 : '0;
    end
  end

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= S_DONE);

  a_daq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_valid && !i_daq_ready |=> o_daq_valid && $stable(
      o_daq_data
  ) && $stable(
      o_daq_last
  ));

  a_last_on_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_valid && o_daq_last |-> trailer_known_r && link_words_r == trailer_position_r + 1'b1);

  a_crc_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_valid && trailer_known_r && link_words_r == trailer_position_r + 1'b1 |-> o_daq_last);

  a_word_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_valid && o_daq_last |-> trailer_count_r == link_words_r + 1'b1);

  a_one_lct_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lct_rd_req |-> !lct_outstanding_r);

  a_lct_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lct_rd_valid |-> lct_outstanding_r || o_lct_rd_req);

  a_lct_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lct_wait_r < 4'd8);

  a_one_hit_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_rd_req |-> !hit_outstanding_r);

  a_hit_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hit_rd_valid |-> hit_outstanding_r || o_hit_rd_req);

  a_hit_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_wait_r < 5'd16);

  a_done_only_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_done |-> state_r == S_DONE);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> frames_done && lct_idle);
`endif

endmodule
