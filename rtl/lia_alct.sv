`include "lia_defines.svh"

module lia_alct
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = `LIA_NUM_SLICES,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_GROUPS = NUM_SLICES * NUM_LAYERS,
    localparam int NUM_KEYS = NUM_SLICES * SLICE_WIRE_GROUPS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // wire groups
    input  logic [NUM_CHANNELS-1:0] i_wire,
    // fast control
    input  logic                    i_bx0,
    input  logic                    i_bc_reset,
    input  logic                    i_l1a,
    input  logic                    i_resync,
    input  logic                    i_test_pulse,
    // jtag
    input  logic                    i_tck,
    input  logic                    i_tms,
    input  logic                    i_tdi,
    input  logic                    i_trst_n,
    output logic                    o_tdo,
    output logic                    o_tdo_en,
    // trigger
    output logic [            31:0] o_lct,
    output logic                    o_bx_strobe,
    // readout
    output logic [            31:0] o_daq_data,
    output logic                    o_daq_valid,
    output logic                    o_daq_last,
    input  logic                    i_daq_ready,
    output logic                    o_busy
);

  // timing
  logic [PHASE_W-1:0] phase;
  logic [BX_FREE_W-1:0] bx_free;
  bx_rec_t bx_rec;

  // configuration
  cfg_t cfg;
  fast_cfg_t fast_cfg;
  cmd_t cmd;
  logic [NUM_CHANNELS-1:0] hot_mask;
  logic [NUM_CHANNELS-1:0] inject_pattern;
  logic [NUM_GROUPS-1:0][2:0] phase_delay;
  logic [NUM_CHANNELS-1:0] automask_clear;
  logic upset_flag;

  // input conditioning
  logic [NUM_CHANNELS-1:0] hits;
  logic [NUM_CHANNELS-1:0] raw_edges;
  logic [NUM_CHANNELS-1:0] stretched;
  logic [NUM_CHANNELS-1:0] automask;

  // trigger
  cand_t [NUM_KEYS-1:0] cand;
  logic [LCT_BXN_W-1:0] cand_bxn;
  logic [BX_FREE_W-1:0] cand_bx_free;
  logic cand_changed;
  lct_word_t lct_word;
  logic [BX_FREE_W-1:0] lct_bx_free;

  // readout
  logic desc_valid;
  desc_t desc;
  logic event_done;
  logic [BIN_ADDR_W-1:0] sum_bin;
  bin_summary_t sum;
  logic lct_rd_req;
  logic [BIN_ADDR_W-1:0] lct_rd_bin;
  logic lct_rd_valid;
  lct_word_t lct_rd_data;
  logic hit_rd_req;
  logic [BIN_ADDR_W-1:0] hit_rd_bin;
  logic hit_rd_valid;
  logic [NUM_CHANNELS-1:0] hit_rd_data;
  logic [PENDING_W-1:0] pending;
  logic event_sent;

  // counter events
  fast_events_t fast_events;
  input_events_t input_events;
  trig_events_t trig_events;
  match_events_t match_events;

  always_comb begin
    fast_cfg = '0;
    fast_cfg.strobe_min_width = cfg.strobe_min_width;
    fast_cfg.strobe_max_width = cfg.strobe_max_width;
    fast_cfg.auto_resync = cfg.auto_resync;
    fast_cfg.orbit_length = cfg.orbit_length;
    fast_cfg.bxn_offset = cfg.bxn_offset;
    fast_cfg.l1a_offset = cfg.l1a_offset;
  end

  lia_fast u_fast (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_l1a(i_l1a),
      .i_resync(i_resync),
      .i_test_pulse(i_test_pulse),
      .i_cfg(fast_cfg),
      .o_phase(phase),
      .o_bx_free(bx_free),
      .o_bx_rec(bx_rec),
      .o_bx_strobe(o_bx_strobe),
      .o_events(fast_events)
  );

  lia_input #(
      .NUM_SLICES(NUM_SLICES)
  ) u_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wire(i_wire),
      .i_phase(phase),
      .i_bx_rec(bx_rec),
      .i_cfg(cfg),
      .i_cmd(cmd),
      .i_hot_mask(hot_mask),
      .i_inject_pattern(inject_pattern),
      .i_phase_delay(phase_delay),
      .i_automask_clear(automask_clear),
      .o_hits(hits),
      .o_raw_edges(raw_edges),
      .o_stretched(stretched),
      .o_automask(automask),
      .o_events(input_events)
  );

  lia_pattern #(
      .NUM_SLICES(NUM_SLICES)
  ) u_pattern (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_bx_free(bx_free),
      .i_bx_rec(bx_rec),
      .i_cfg(cfg),
      .i_phase_delay(phase_delay),
      .i_stretched(stretched),
      .o_cand(cand),
      .o_cand_bxn(cand_bxn),
      .o_cand_bx_free(cand_bx_free),
      .o_cand_changed(cand_changed),
      .o_pretrig(trig_events.pretrig)
  );

  lia_ghost_sort #(
      .NUM_SLICES(NUM_SLICES)
  ) u_ghost_sort (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_cfg(cfg),
      .i_cand(cand),
      .i_cand_bxn(cand_bxn),
      .i_cand_bx_free(cand_bx_free),
      .i_cand_changed(cand_changed),
      .o_lct(lct_word),
      .o_lct_bx_free(lct_bx_free),
      .o_lct_count(trig_events.lcts)
  );

  lia_match #(
      .NUM_SLICES(NUM_SLICES)
  ) u_match (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_bx_free(bx_free),
      .i_bx_rec(bx_rec),
      .i_cfg(cfg),
      .i_upset_flag(upset_flag),
      .i_hits(hits),
      .i_lct(lct_word),
      .i_lct_bx_free(lct_bx_free),
      .o_desc_valid(desc_valid),
      .o_desc(desc),
      .i_event_done(event_done),
      .i_sum_bin(sum_bin),
      .o_sum(sum),
      .i_lct_rd_req(lct_rd_req),
      .i_lct_rd_bin(lct_rd_bin),
      .o_lct_rd_valid(lct_rd_valid),
      .o_lct_rd_data(lct_rd_data),
      .i_hit_rd_req(hit_rd_req),
      .i_hit_rd_bin(hit_rd_bin),
      .o_hit_rd_valid(hit_rd_valid),
      .o_hit_rd_data(hit_rd_data),
      .o_pending(pending),
      .o_busy(o_busy),
      .o_events(match_events)
  );

  lia_readout #(
      .NUM_SLICES(NUM_SLICES)
  ) u_readout (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(cfg),
      .i_desc_valid(desc_valid),
      .i_desc(desc),
      .o_event_done(event_done),
      .o_sum_bin(sum_bin),
      .i_sum(sum),
      .o_lct_rd_req(lct_rd_req),
      .o_lct_rd_bin(lct_rd_bin),
      .i_lct_rd_valid(lct_rd_valid),
      .i_lct_rd_data(lct_rd_data),
      .o_hit_rd_req(hit_rd_req),
      .o_hit_rd_bin(hit_rd_bin),
      .i_hit_rd_valid(hit_rd_valid),
      .i_hit_rd_data(hit_rd_data),
      .o_daq_data(o_daq_data),
      .o_daq_valid(o_daq_valid),
      .o_daq_last(o_daq_last),
      .i_daq_ready(i_daq_ready),
      .o_event_sent(event_sent)
  );

  lia_cfg #(
      .NUM_SLICES(NUM_SLICES)
  ) u_cfg (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .i_phase(phase),
      .i_bx_rec(bx_rec),
      .o_cfg(cfg),
      .o_cmd(cmd),
      .o_hot_mask(hot_mask),
      .o_inject_pattern(inject_pattern),
      .o_phase_delay(phase_delay),
      .o_automask_clear(automask_clear),
      .o_upset_flag(upset_flag),
      .i_automask(automask),
      .i_raw_edges(raw_edges),
      .i_lct(lct_word),
      .i_lct_bx_free(lct_bx_free),
      .i_pending(pending),
      .i_busy(o_busy),
      .i_fast_events(fast_events),
      .i_input_events(input_events),
      .i_trig_events(trig_events),
      .i_match_events(match_events),
      .i_event_sent(event_sent)
  );

  assign o_lct = lct_word;

endmodule
