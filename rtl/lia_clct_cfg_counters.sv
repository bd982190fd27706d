module lia_clct_cfg_counters
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
  import lia_clct_reg_pkg::*;
#(
    parameter  int NUM_CFEBS   = 7,
    localparam int OFFSET_W    = 7,
    localparam int NUM_OFFSETS = 1 << OFFSET_W
) (
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic                                                            i_apply,
    input  logic              [TAP_ADDRESS_LENGTH-1:0]                      i_addr,
    // accepted strobes and the l1a and test pulse slots have no counters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fast_events_t                                                    i_fast_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  clct_trig_events_t                                               i_trig_events,
    input  logic              [    NEWLY_MASKED_W-1:0]                      i_newly_masked,
    input  logic              [         NUM_CFEBS-1:0][  TRIAD_COUNT_W-1:0] i_triads,
    input  logic              [         NUM_CFEBS-1:0][         PHASES-1:0] i_transitions,
    input  logic                                                            i_upset,
    // indexed by address offset from CNT_PRETRIG, unused offsets read 0
    output logic              [       NUM_OFFSETS-1:0][TAP_DATA_LENGTH-1:0] o_counts
);

  localparam int PRETRIG = int'(LIA_CLCT_REG_CNT_PRETRIG[OFFSET_W-1:0]);
  localparam int CLCT = int'(LIA_CLCT_REG_CNT_CLCT[OFFSET_W-1:0]);
  localparam int SKIPPED = int'(LIA_CLCT_REG_CNT_SKIPPED[OFFSET_W-1:0]);
  localparam int BX0_ERROR = int'(LIA_CLCT_REG_CNT_BX0_ERROR[OFFSET_W-1:0]);
  localparam int UPSET = int'(LIA_CLCT_REG_CNT_UPSET[OFFSET_W-1:0]);
  localparam int AUTOMASKED = int'(LIA_CLCT_REG_CNT_AUTOMASKED[OFFSET_W-1:0]);
  localparam int GLITCH = int'(LIA_CLCT_REG_CNT_GLITCH[OFFSET_W-1:0]);
  localparam int TOO_WIDE = int'(LIA_CLCT_REG_CNT_TOO_WIDE[OFFSET_W-1:0]);
  localparam int TRIADS = int'(LIA_CLCT_REG_CNT_TRIADS[OFFSET_W-1:0]);
  localparam int TRANSITIONS = int'(LIA_CLCT_REG_CNT_TRANSITIONS[OFFSET_W-1:0]);
  localparam int EVENT_INC_W = NEWLY_MASKED_W;
  localparam int TRIADS_INC_W = TRIAD_COUNT_W;
  localparam int NUM_EVENTS = AUTOMASKED + 1;

  // offsets without a counter leave their clears unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_OFFSETS-1:0] clear;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_EVENTS-1:0] event_clear;
  logic [NUM_EVENTS-1:0][EVENT_INC_W-1:0] event_inc;

  logic pretrig_r;
  logic [CLCT_COUNT_W-1:0] clcts_r;
  logic skipped_r;
  logic bx0_error_r;
  logic upset_r;
  logic [NEWLY_MASKED_W-1:0] newly_masked_r;
  logic [NUM_STROBES-1:0] glitch_r;
  logic [NUM_STROBES-1:0] too_wide_r;
  logic [NUM_CFEBS-1:0][TRIADS_INC_W-1:0] triads_r;
  logic [NUM_CFEBS-1:0][PHASES-1:0] transitions_r;

  // event inputs registered at the unit boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pretrig_r <= 1'b0;
      clcts_r <= '0;
      skipped_r <= 1'b0;
      bx0_error_r <= 1'b0;
      upset_r <= 1'b0;
      newly_masked_r <= '0;
      glitch_r <= '0;
      too_wide_r <= '0;
      triads_r <= '0;
      transitions_r <= '0;
    end else begin
      pretrig_r <= i_trig_events.pretrig;
      clcts_r <= i_trig_events.clcts;
      skipped_r <= i_trig_events.skipped;
      bx0_error_r <= i_fast_events.bx0_error;
      upset_r <= i_upset;
      newly_masked_r <= i_newly_masked;
      glitch_r <= i_fast_events.glitch;
      too_wide_r <= i_fast_events.too_wide;
      triads_r <= i_triads;
      transitions_r <= i_transitions;
    end
  end

  lia_cfg_clear #(
      .OFFSET_W(OFFSET_W),
      .BASE(LIA_CLCT_REG_CNT_PRETRIG),
      .UPSET(UPSET)
  ) u_clear (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(i_apply),
      .i_addr (i_addr),
      .o_clear(clear)
  );

  // block event counters
  always_comb begin
    event_clear = clear[NUM_EVENTS-1:0];

    event_inc = '0;
    event_inc[PRETRIG] = EVENT_INC_W'(pretrig_r);
    event_inc[CLCT] = EVENT_INC_W'(clcts_r);
    event_inc[SKIPPED] = EVENT_INC_W'(skipped_r);
    event_inc[BX0_ERROR] = EVENT_INC_W'(bx0_error_r);
    event_inc[UPSET] = EVENT_INC_W'(upset_r);
    event_inc[AUTOMASKED] = newly_masked_r;
  end

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
    lia_cfg_counter #(
        .INC_W(EVENT_INC_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(event_clear[e]),
        .i_inc  (event_inc[e]),
        .o_count(o_counts[e])
    );
  end

  for (genvar offset = NUM_EVENTS; offset < GLITCH; offset++) begin : g_gap
    assign o_counts[offset] = '0;
  end

  // strobe counters, the l1a and test pulse indices read zero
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

  for (genvar offset = TOO_WIDE + NUM_STROBES; offset < TRIADS; offset++) begin : g_gap_too_wide
    assign o_counts[offset] = '0;
  end

  // per cfeb triad and transition counters
  for (genvar f = 0; f < MAX_CFEBS; f++) begin : g_cfeb
    if (f < NUM_CFEBS) begin : g_present
      lia_cfg_counter #(
          .INC_W(TRIADS_INC_W)
      ) u_triads (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(clear[TRIADS+f]),
          .i_inc  (triads_r[f]),
          .o_count(o_counts[TRIADS+f])
      );

      for (genvar q = 0; q < PHASES; q++) begin : g_phase
        lia_cfg_counter #(
            .INC_W(1)
        ) u_transitions (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_clear(clear[TRANSITIONS+LIA_CLCT_TRANSITIONS_STRIDE*f+q]),
            .i_inc  (transitions_r[f][q]),
            .o_count(o_counts[TRANSITIONS+LIA_CLCT_TRANSITIONS_STRIDE*f+q])
        );
      end
    end else begin : g_absent
      assign o_counts[TRIADS+f] = '0;
      for (genvar q = 0; q < PHASES; q++) begin : g_phase
        assign o_counts[TRANSITIONS+LIA_CLCT_TRANSITIONS_STRIDE*f+q] = '0;
      end
    end
  end

  for (genvar offset = TRIADS + MAX_CFEBS; offset < TRANSITIONS; offset++) begin : g_gap_triads
    assign o_counts[offset] = '0;
  end

  for (
      genvar offset = TRANSITIONS + LIA_CLCT_TRANSITIONS_STRIDE * MAX_CFEBS;
      offset < NUM_OFFSETS;
      offset++
  ) begin : g_gap_transitions
    assign o_counts[offset] = '0;
  end

`ifndef SYNTHESIS
  for (genvar f = 0; f < NUM_CFEBS; f++) begin : g_assert_cfeb
    a_one_transition_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_transitions[f]));
  end
`endif

endmodule
