module lia_readout_link (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_word_valid,
    input  logic [31:0] i_word,
    input  logic        i_word_first,
    input  logic        i_word_crc,
    output logic        o_word_ready,
    output logic [31:0] o_daq_data,
    output logic        o_daq_valid,
    output logic        o_daq_last,
    input  logic        i_daq_ready
);

  logic        stage_valid_r;
  logic [31:0] stage_data_r;
  logic        stage_first_r;
  logic        stage_crc_r;

  logic        skid_valid_r;
  logic [31:0] skid_data_r;
  logic        skid_last_r;

  logic        out_valid_r;
  logic [31:0] out_data_r;
  logic        out_last_r;

  logic        stage_push;
  logic [31:0] push_data;
  logic [31:0] crc;
  logic        out_load;

  // the ready seen by the sequencer depends on flops only
  assign o_word_ready = !stage_valid_r || !skid_valid_r;
  assign stage_push   = stage_valid_r && !skid_valid_r;

  // stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      stage_data_r  <= '0;
      stage_first_r <= 1'b0;
      stage_crc_r   <= 1'b0;
    end else if (i_word_valid) begin
      stage_valid_r <= 1'b1;
      stage_data_r  <= i_word;
      stage_first_r <= i_word_first;
      stage_crc_r   <= i_word_crc;
    end else if (stage_push) begin
      stage_valid_r <= 1'b0;
    end
  end

  // running crc of the words pushed so far
  lia_crc32 u_crc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_update(stage_push && !stage_crc_r),
      .i_first(stage_first_r),
      .i_data(stage_data_r),
      .o_crc(crc)
  );

  // the crc word leaves the stage one cycle after the word count, when the update has landed
  assign push_data = stage_crc_r ? crc : stage_data_r;

  // output register and skid
  assign out_load  = !out_valid_r || i_daq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_data_r   <= '0;
      out_last_r   <= 1'b0;
      skid_valid_r <= 1'b0;
      skid_data_r  <= '0;
      skid_last_r  <= 1'b0;
    end else if (out_load) begin
      if (skid_valid_r) begin
        out_valid_r  <= 1'b1;
        out_data_r   <= skid_data_r;
        out_last_r   <= skid_last_r;
        skid_valid_r <= 1'b0;
      end else begin
        out_valid_r <= stage_push;
        out_data_r  <= push_data;
        out_last_r  <= stage_crc_r;
      end
    end else if (stage_push) begin
      skid_valid_r <= 1'b1;
      skid_data_r  <= push_data;
      skid_last_r  <= stage_crc_r;
    end
  end

  // the first cycle of a synchronous reset still holds the old valid flop, so it is gated
  assign o_daq_data  = out_data_r;
  assign o_daq_valid = out_valid_r && i_rst_n;
  assign o_daq_last  = out_last_r;

`ifndef SYNTHESIS
  a_word_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_valid |-> o_word_ready);

  a_daq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_valid && !i_daq_ready |=> o_daq_valid && $stable(
      o_daq_data
  ) && $stable(
      o_daq_last
  ));

  a_skid_full_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  a_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_daq_valid);
`endif

endmodule
