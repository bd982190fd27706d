module lia_corr_cfg_counters
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
  import lia_corr_reg_pkg::*;
#(
    localparam int OFFSET_W    = 7,
    localparam int NUM_OFFSETS = 1 << OFFSET_W
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_apply,
    input  logic          [TAP_ADDRESS_LENGTH-1:0]                      i_addr,
    // accepted strobes have no counters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fast_events_t                                                i_fast_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  input_events_t [        NUM_INPUTS-1:0]                      i_input_events,
    input  logic          [        NUM_INPUTS-1:0][         PHASES-1:0] i_transitions,
    input  match_events_t                                               i_match_events,
    input  merge_events_t                                               i_merge_events,
    input  logic                                                        i_upset,
    // indexed by address offset from CNT_ALCT_IN, unused offsets read 0
    output logic          [       NUM_OFFSETS-1:0][TAP_DATA_LENGTH-1:0] o_counts
);

  localparam int ALCT_IN = int'(LIA_CORR_REG_CNT_ALCT_IN[OFFSET_W-1:0]);
  localparam int CLCT_IN = int'(LIA_CORR_REG_CNT_CLCT_IN[OFFSET_W-1:0]);
  localparam int LCT_MATCHED = int'(LIA_CORR_REG_CNT_LCT_MATCHED[OFFSET_W-1:0]);
  localparam int LCT_ALCT_ONLY = int'(LIA_CORR_REG_CNT_LCT_ALCT_ONLY[OFFSET_W-1:0]);
  localparam int LCT_CLCT_ONLY = int'(LIA_CORR_REG_CNT_LCT_CLCT_ONLY[OFFSET_W-1:0]);
  localparam int ALCT_UNMATCHED = int'(LIA_CORR_REG_CNT_ALCT_UNMATCHED[OFFSET_W-1:0]);
  localparam int CLCT_UNMATCHED = int'(LIA_CORR_REG_CNT_CLCT_UNMATCHED[OFFSET_W-1:0]);
  localparam int LCT_LOST = int'(LIA_CORR_REG_CNT_LCT_LOST[OFFSET_W-1:0]);
  localparam int FLUSHED = int'(LIA_CORR_REG_CNT_FLUSHED[OFFSET_W-1:0]);
  localparam int BX0_ERROR = int'(LIA_CORR_REG_CNT_BX0_ERROR[OFFSET_W-1:0]);
  localparam int UPSET = int'(LIA_CORR_REG_CNT_UPSET[OFFSET_W-1:0]);
  localparam int GLITCH = int'(LIA_CORR_REG_CNT_GLITCH[OFFSET_W-1:0]);
  localparam int TOO_WIDE = int'(LIA_CORR_REG_CNT_TOO_WIDE[OFFSET_W-1:0]);
  localparam int CAPTURE_ERROR = int'(LIA_CORR_REG_CNT_CAPTURE_ERROR[OFFSET_W-1:0]);
  localparam int FORMAT_ERROR = int'(LIA_CORR_REG_CNT_FORMAT_ERROR[OFFSET_W-1:0]);
  localparam int BXN_ERROR = int'(LIA_CORR_REG_CNT_BXN_ERROR[OFFSET_W-1:0]);
  localparam int TRANSITIONS = int'(LIA_CORR_REG_CNT_TRANSITIONS[OFFSET_W-1:0]);
  localparam int NUM_EVENTS = UPSET + 1;
  localparam int NUM_SOURCES = NUM_INPUTS + 1;
  localparam int EVENT_INC_W = FLUSHED_COUNT_W + $clog2(NUM_SOURCES);
  localparam int INPUT_FIRST = CAPTURE_ERROR;
  localparam int INPUT_LAST = BXN_ERROR + NUM_INPUTS;
  localparam int TRANSITIONS_LAST = TRANSITIONS + LIA_CORR_TRANSITIONS_STRIDE * NUM_INPUTS;

  // A write in effect from bx c must remove every count dated before bx c and keep the later ones.
  // The event pulses of bx c - 1 reach their counters up to the first cycle of bx c (the input
  // events of phase 7), and a pin sample t reaches its counter at the end of cycle t + 4, so the
  // clears of these two groups act 1 and 4 cycles after the apply cycle, 8 c - 1.
  localparam int EVENT_CLEAR_DELAY = 1;
  localparam int SAMPLE_CLEAR_DELAY = 4;
  localparam logic [NUM_OFFSETS-1:0] SAMPLE_COUNTERS =
      (NUM_OFFSETS'((1 << NUM_STROBES) - 1) << GLITCH) |
      (NUM_OFFSETS'((1 << NUM_STROBES) - 1) << TOO_WIDE) |
      (NUM_OFFSETS'((1 << (TRANSITIONS_LAST - TRANSITIONS)) - 1) << TRANSITIONS);

  // offsets without a counter leave their clears unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_OFFSETS-1:0] clear;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_EVENTS-1:0][EVENT_INC_W-1:0] event_inc;

  input_events_t [NUM_INPUTS-1:0] input_events_r;
  match_events_t match_events_r;
  merge_events_t merge_events_r;
  logic bx0_error_r;
  logic upset_r;
  logic [NUM_STROBES-1:0] glitch_r;
  logic [NUM_STROBES-1:0] too_wide_r;
  logic [NUM_INPUTS-1:0][PHASES-1:0] transitions_r;

  // event inputs registered at the unit boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_events_r <= '0;
      match_events_r <= '0;
      merge_events_r <= '0;
      bx0_error_r <= 1'b0;
      upset_r <= 1'b0;
      glitch_r <= '0;
      too_wide_r <= '0;
      transitions_r <= '0;
    end else begin
      input_events_r <= i_input_events;
      match_events_r <= i_match_events;
      merge_events_r <= i_merge_events;
      bx0_error_r <= i_fast_events.bx0_error;
      upset_r <= i_upset;
      glitch_r <= i_fast_events.glitch;
      too_wide_r <= i_fast_events.too_wide;
      transitions_r <= i_transitions;
    end
  end

  // counter clears
  // The late clears decode the address of the write, which the write hold keeps until the next
  // write, hundreds of cycles later. CNT_UPSET keeps the delay of the common unit.
  lia_cfg_clear #(
      .OFFSET_W(OFFSET_W),
      .BASE(LIA_CORR_REG_CNT_ALCT_IN),
      .UPSET(UPSET),
      .DELAY(EVENT_CLEAR_DELAY),
      .LATE_DELAY(SAMPLE_CLEAR_DELAY),
      .LATE(SAMPLE_COUNTERS)
  ) u_clear (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(i_apply),
      .i_addr (i_addr),
      .o_clear(clear)
  );

  // block event counters
  always_comb begin
    event_inc = '0;
    event_inc[ALCT_IN] = EVENT_INC_W'(input_events_r[INPUT_ALCT].segments);
    event_inc[CLCT_IN] = EVENT_INC_W'(input_events_r[INPUT_CLCT].segments);
    event_inc[LCT_MATCHED] = EVENT_INC_W'(merge_events_r.matched);
    event_inc[LCT_ALCT_ONLY] = EVENT_INC_W'(merge_events_r.alct_only);
    event_inc[LCT_CLCT_ONLY] = EVENT_INC_W'(merge_events_r.clct_only);
    event_inc[ALCT_UNMATCHED] = EVENT_INC_W'(match_events_r.alct_unmatched);
    event_inc[CLCT_UNMATCHED] = EVENT_INC_W'(match_events_r.clct_unmatched);
    event_inc[LCT_LOST] = EVENT_INC_W'(merge_events_r.lost);
    event_inc[FLUSHED] = EVENT_INC_W'(input_events_r[INPUT_ALCT].flushed) +
        EVENT_INC_W'(input_events_r[INPUT_CLCT].flushed) + EVENT_INC_W'(match_events_r.flushed);
    event_inc[BX0_ERROR] = EVENT_INC_W'(bx0_error_r);
    event_inc[UPSET] = EVENT_INC_W'(upset_r);
  end

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
    lia_cfg_counter #(
        .INC_W(EVENT_INC_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear[e]),
        .i_inc  (event_inc[e]),
        .o_count(o_counts[e])
    );
  end

  for (genvar offset = NUM_EVENTS; offset < GLITCH; offset++) begin : g_gap
    assign o_counts[offset] = '0;
  end

  // strobe counters
  lia_cfg_strobe_counters u_strobes (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_glitch_clear(clear[GLITCH+:NUM_STROBES]),
      .i_too_wide_clear(clear[TOO_WIDE+:NUM_STROBES]),
      .i_glitch(glitch_r),
      .i_too_wide(too_wide_r),
      .o_glitch_counts(o_counts[GLITCH+:NUM_STROBES]),
      .o_too_wide_counts(o_counts[TOO_WIDE+:NUM_STROBES])
  );

  for (genvar offset = GLITCH + NUM_STROBES; offset < TOO_WIDE; offset++) begin : g_gap_strobe
    assign o_counts[offset] = '0;
  end

  for (
      genvar offset = TOO_WIDE + NUM_STROBES; offset < INPUT_FIRST; offset++
  ) begin : g_gap_too_wide
    assign o_counts[offset] = '0;
  end

  // per input error and transition counters
  for (genvar n = 0; n < NUM_INPUTS; n++) begin : g_input
    lia_cfg_counter #(
        .INC_W(1)
    ) u_capture_error (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear[CAPTURE_ERROR+n]),
        .i_inc  (input_events_r[n].capture_error),
        .o_count(o_counts[CAPTURE_ERROR+n])
    );

    lia_cfg_counter #(
        .INC_W(SEG_COUNT_W)
    ) u_format_error (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear[FORMAT_ERROR+n]),
        .i_inc  (input_events_r[n].format_errors),
        .o_count(o_counts[FORMAT_ERROR+n])
    );

    lia_cfg_counter #(
        .INC_W(SEG_COUNT_W)
    ) u_bxn_error (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear[BXN_ERROR+n]),
        .i_inc  (input_events_r[n].bxn_errors),
        .o_count(o_counts[BXN_ERROR+n])
    );

    for (genvar q = 0; q < PHASES; q++) begin : g_phase
      lia_cfg_counter #(
          .INC_W(1)
      ) u_transitions (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(clear[TRANSITIONS+LIA_CORR_TRANSITIONS_STRIDE*n+q]),
          .i_inc  (transitions_r[n][q]),
          .o_count(o_counts[TRANSITIONS+LIA_CORR_TRANSITIONS_STRIDE*n+q])
      );
    end
  end

  for (genvar offset = INPUT_LAST; offset < TRANSITIONS; offset++) begin : g_gap_input
    assign o_counts[offset] = '0;
  end

  for (genvar offset = TRANSITIONS_LAST; offset < NUM_OFFSETS; offset++) begin : g_gap_transitions
    assign o_counts[offset] = '0;
  end

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_address_held_for_late_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) i_apply |=> $stable(
      i_addr
  ) [* SAMPLE_CLEAR_DELAY]);

  for (genvar n = 0; n < NUM_INPUTS; n++) begin : g_assert_input
    a_one_transition_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_transitions[n]));
  end
`endif

endmodule
