module lia_readout_link_check (
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int COUNT_W = 8;
  localparam logic [2:0] CAPACITY = 3'd3;

  logic        word_valid;
  logic [31:0] word;
  logic        word_first;
  logic        word_crc;
  logic        word_ready;
  logic [31:0] daq_data;
  logic        daq_valid;
  logic        daq_last;
  logic        daq_ready;

  // the sequencer offers a word only while ready, the sink stalls at random
  assign word_valid = i_stim[0] && word_ready;
  assign word = i_stim[95:64];
  assign word_first = i_stim[1] && i_stim[2];
  assign word_crc = i_stim[3] && i_stim[4];
  assign daq_ready = i_stim[5];

  lia_readout_link u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_word_valid(word_valid),
      .i_word(word),
      .i_word_first(word_first),
      .i_word_crc(word_crc),
      .o_word_ready(word_ready),
      .o_daq_data(daq_data),
      .o_daq_valid(daq_valid),
      .o_daq_last(daq_last),
      .i_daq_ready(daq_ready)
  );

  // words in flight and one tracked word, picked during reset
  logic               handshake;
  logic [        2:0] in_flight_r;
  logic [COUNT_W-1:0] in_count_r;
  logic [COUNT_W-1:0] out_count_r;
  logic [COUNT_W-1:0] track_index_r;
  logic               track_seen_r;
  logic [       31:0] track_word_r;
  logic               track_crc_r;
  logic               track_out;

  assign handshake = daq_valid && daq_ready;
  assign track_out = handshake && track_seen_r && out_count_r == track_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
      in_count_r <= '0;
      out_count_r <= '0;
      track_index_r <= i_stim[15:8];
      track_seen_r <= 1'b0;
      track_word_r <= '0;
      track_crc_r <= 1'b0;
    end else begin
      in_flight_r <= in_flight_r + 3'(word_valid) - 3'(handshake);
      in_count_r  <= in_count_r + COUNT_W'(word_valid);
      out_count_r <= out_count_r + COUNT_W'(handshake);
      if (word_valid && in_count_r == track_index_r) begin
        track_seen_r <= 1'b1;
        track_word_r <= word;
        track_crc_r  <= word_crc;
      end
      if (track_out) begin
        track_seen_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  // previous cycle
  logic        rst_n_r;
  logic        stalled_r;
  logic [31:0] daq_data_r;
  logic        daq_last_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    stalled_r <= daq_valid && !daq_ready;
    daq_data_r <= daq_data;
    daq_last_r <= daq_last;
  end

  // where the tracked word sits: output register, then skid, then stage
  logic               stage_valid;
  logic               skid_valid;
  logic               out_valid;
  logic [COUNT_W-1:0] track_depth;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] skid_depth;
  logic [COUNT_W-1:0] stage_depth;
  logic               track_in_out;
  logic               track_in_skid;
  logic               track_in_stage;

  assign stage_valid = u_dut.stage_valid_r;
  assign skid_valid = u_dut.skid_valid_r;
  assign out_valid = u_dut.out_valid_r;
  assign track_depth = track_index_r - out_count_r;
  assign in_flight = COUNT_W'(in_flight_r);
  assign skid_depth = COUNT_W'(out_valid);
  assign stage_depth = COUNT_W'(out_valid) + COUNT_W'(skid_valid);
  assign track_in_out = track_seen_r && out_valid && track_depth == '0;
  assign track_in_skid = track_seen_r && skid_valid && track_depth == skid_depth;
  assign track_in_stage = track_seen_r && stage_valid && track_depth == stage_depth;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      assert (!daq_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (in_flight_r <= CAPACITY);
      if (daq_valid) begin
        assert (in_flight_r != '0);
      end
      if (rst_n_r && stalled_r) begin
        assert (daq_valid && daq_data == daq_data_r && daq_last == daq_last_r);
      end
      if (track_out) begin
        assert (daq_last == track_crc_r);
      end
      if (track_out && !track_crc_r) begin
        assert (daq_data == track_word_r);
      end

      // induction strengthening
      assert (in_flight_r == 3'(stage_valid) + 3'(skid_valid) + 3'(out_valid));
      assert (in_count_r - out_count_r == in_flight);
      assert (!skid_valid || out_valid);
      assert (track_seen_r == (track_depth < in_flight));
      if (track_in_out) begin
        assert (u_dut.out_last_r == track_crc_r && (track_crc_r || u_dut.out_data_r == track_word_r));
      end
      if (track_in_skid) begin
        assert (u_dut.skid_last_r == track_crc_r
                && (track_crc_r || u_dut.skid_data_r == track_word_r));
      end
      if (track_in_stage) begin
        assert (u_dut.stage_crc_r == track_crc_r && u_dut.stage_data_r == track_word_r);
      end
    end
  end
`else
  a_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !daq_valid);

  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= CAPACITY);

  a_nothing_from_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) daq_valid |-> in_flight_r != '0);

  a_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      daq_valid && !daq_ready |=> daq_valid && $stable(
      daq_data
  ) && $stable(
      daq_last
  ));

  a_tracked_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_out |-> daq_last == track_crc_r);

  a_tracked_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_out && !track_crc_r |-> daq_data == track_word_r);
`endif

endmodule
