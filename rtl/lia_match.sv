module lia_match
  import lia_pkg::*;
#(
    parameter  int NUM_SLICES   = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic          [     PHASE_W-1:0] i_phase,
    input  logic          [   BX_FREE_W-1:0] i_bx_free,
    input  bx_rec_t                          i_bx_rec,
    // only the readout fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_upset_flag,
    input  logic          [NUM_CHANNELS-1:0] i_hits,
    input  lct_word_t                        i_lct,
    input  logic          [   BX_FREE_W-1:0] i_lct_bx_free,
    // descriptors
    output logic                             o_desc_valid,
    output desc_t                            o_desc,
    input  logic                             i_event_done,
    // bin buffer reads
    input  logic          [  BIN_ADDR_W-1:0] i_sum_bin,
    output bin_summary_t                     o_sum,
    input  logic                             i_lct_rd_req,
    input  logic          [  BIN_ADDR_W-1:0] i_lct_rd_bin,
    output logic                             o_lct_rd_valid,
    output lct_word_t                        o_lct_rd_data,
    input  logic                             i_hit_rd_req,
    input  logic          [  BIN_ADDR_W-1:0] i_hit_rd_bin,
    output logic                             o_hit_rd_valid,
    output logic          [NUM_CHANNELS-1:0] o_hit_rd_data,
    // status
    output logic          [   PENDING_W-1:0] o_pending,
    output logic                             o_busy,
    output match_events_t                    o_events
);

  localparam int ROW_BITS = NUM_SLICES * ROW_SLICE_BITS;

  // copy engine
  logic notice_data;
  logic [WINDOW_W-1:0] window;
  logic [PRE_BINS_W-1:0] pre_bins;
  dump_mode_e dump_mode;
  logic [BIN_ADDR_W:0] write_ptr;
  logic [BIN_ADDR_W:0] fill_ptr;
  logic copy;
  logic [BIN_ADDR_W-1:0] copy_slot;
  logic [BX_FREE_W-1:0] bin;
  logic bin_valid;
  logic bin_bypass;

  // ring output
  logic [ROW_BITS-1:0] row;
  lct_word_t bin_lct;

  lia_match_copy u_copy (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_bx_free(i_bx_free),
      .i_latency(i_cfg.l1a_latency),
      .i_window(i_cfg.window),
      .i_pre_bins(i_cfg.pre_bins),
      .i_dump_mode(i_cfg.dump_mode),
      .i_notice_data(notice_data),
      .o_window(window),
      .o_pre_bins(pre_bins),
      .o_dump_mode(dump_mode),
      .o_write_ptr(write_ptr),
      .o_copy(copy),
      .o_copy_slot(copy_slot),
      .o_bin(bin),
      .o_bin_valid(bin_valid),
      .o_bin_bypass(bin_bypass)
  );

  lia_ring #(
      .NUM_SLICES(NUM_SLICES)
  ) u_ring (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_bx_free(i_bx_free),
      .i_hits(i_hits),
      .i_lct(i_lct),
      .i_lct_bx_free(i_lct_bx_free),
      .i_copy(copy),
      .i_bin_valid(bin_valid),
      .i_bin_bypass(bin_bypass),
      .i_bin(bin),
      .o_row(row),
      .o_lct(bin_lct)
  );

  lia_derand_bins #(
      .NUM_SLICES(NUM_SLICES)
  ) u_bins (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_copy(copy),
      .i_copy_slot(copy_slot),
      .i_row(row),
      .i_lct(bin_lct),
      .o_fill_ptr(fill_ptr),
      .i_sum_bin(i_sum_bin),
      .o_sum(o_sum),
      .i_lct_rd_req(i_lct_rd_req),
      .i_lct_rd_bin(i_lct_rd_bin),
      .o_lct_rd_valid(o_lct_rd_valid),
      .o_lct_rd_data(o_lct_rd_data),
      .i_hit_rd_req(i_hit_rd_req),
      .i_hit_rd_bin(i_hit_rd_bin),
      .o_hit_rd_valid(o_hit_rd_valid),
      .o_hit_rd_data(o_hit_rd_data)
  );

  lia_derand_queue u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_bx_rec(i_bx_rec),
      .i_upset_flag(i_upset_flag),
      .i_window(window),
      .i_pre_bins(pre_bins),
      .i_dump_mode(dump_mode),
      .i_write_ptr(write_ptr),
      .i_fill_ptr(fill_ptr),
      .o_notice_data(notice_data),
      .o_desc_valid(o_desc_valid),
      .o_desc(o_desc),
      .i_event_done(i_event_done),
      .o_pending(o_pending),
      .o_busy(o_busy),
      .o_events(o_events)
  );

`ifndef SYNTHESIS
  a_busy_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_busy && !o_desc_valid);

  a_copy_only_with_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy |-> o_pending != '0);
`endif

endmodule
