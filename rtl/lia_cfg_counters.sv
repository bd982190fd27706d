module lia_cfg_counters
  import lia_pkg::*;
  import lia_reg_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_apply,
    input  logic          [15:0]       i_addr,
    input  fast_events_t               i_fast_events,
    input  input_events_t              i_input_events,
    input  trig_events_t               i_trig_events,
    // l1a_with_data is counted by CNT_L1A through the fast control pulse
    /* verilator lint_off UNUSEDSIGNAL */
    input  match_events_t              i_match_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_event_sent,
    input  logic                       i_upset,
    // indexed by address offset from CNT_PRETRIG, unused offsets read 0
    output logic          [31:0][31:0] o_counts
);

  localparam int OFFSET_W = 5;
  localparam int NUM_OFFSETS = 1 << OFFSET_W;
  localparam int INC_W = $bits(input_events_t);
  localparam int PRETRIG = int'(LIA_REG_CNT_PRETRIG[OFFSET_W-1:0]);
  localparam int LCT = int'(LIA_REG_CNT_LCT[OFFSET_W-1:0]);
  localparam int L1A = int'(LIA_REG_CNT_L1A[OFFSET_W-1:0]);
  localparam int EVENTS_SENT = int'(LIA_REG_CNT_EVENTS_SENT[OFFSET_W-1:0]);
  localparam int OVERFLOW = int'(LIA_REG_CNT_OVERFLOW[OFFSET_W-1:0]);
  localparam int LOST = int'(LIA_REG_CNT_LOST[OFFSET_W-1:0]);
  localparam int BX0_ERROR = int'(LIA_REG_CNT_BX0_ERROR[OFFSET_W-1:0]);
  localparam int UPSET = int'(LIA_REG_CNT_UPSET[OFFSET_W-1:0]);
  localparam int AUTOMASKED = int'(LIA_REG_CNT_AUTOMASKED[OFFSET_W-1:0]);
  localparam int GLITCH = int'(LIA_REG_CNT_GLITCH[OFFSET_W-1:0]);
  localparam int TOO_WIDE = int'(LIA_REG_CNT_TOO_WIDE[OFFSET_W-1:0]);
  localparam int NUM_EVENTS = AUTOMASKED + 1;

  logic pretrig_r;
  logic [1:0] lcts_r;
  logic l1a_r;
  logic event_sent_r;
  logic overflow_r;
  logic lost_r;
  logic bx0_error_r;
  logic upset_r;
  logic [INC_W-1:0] automasked_r;
  logic [NUM_EVENTS-1:0][INC_W-1:0] inc;
  logic [NUM_STROBES-1:0] glitch_r;
  logic [NUM_STROBES-1:0] too_wide_r;

  // offsets without a counter leave their clears unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_OFFSETS-1:0] counter_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // event inputs registered at the unit boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pretrig_r <= 1'b0;
      lcts_r <= '0;
      l1a_r <= 1'b0;
      event_sent_r <= 1'b0;
      overflow_r <= 1'b0;
      lost_r <= 1'b0;
      bx0_error_r <= 1'b0;
      upset_r <= 1'b0;
      automasked_r <= '0;
      glitch_r <= '0;
      too_wide_r <= '0;
    end else begin
      pretrig_r <= i_trig_events.pretrig;
      lcts_r <= i_trig_events.lcts;
      l1a_r <= i_fast_events.accepted[STROBE_L1A];
      event_sent_r <= i_event_sent;
      overflow_r <= i_match_events.overflow;
      lost_r <= i_match_events.lost;
      bx0_error_r <= i_fast_events.bx0_error;
      upset_r <= i_upset;
      automasked_r <= i_input_events.automasked;
      glitch_r <= i_fast_events.glitch;
      too_wide_r <= i_fast_events.too_wide;
    end
  end

  lia_cfg_clear #(
      .OFFSET_W(OFFSET_W),
      .BASE(LIA_REG_CNT_PRETRIG),
      .UPSET(UPSET)
  ) u_clear (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(i_apply),
      .i_addr (i_addr),
      .o_clear(counter_clear)
  );

  // block event counters
  always_comb begin
    inc = '0;
    inc[PRETRIG] = INC_W'(pretrig_r);
    inc[LCT] = INC_W'(lcts_r);
    inc[L1A] = INC_W'(l1a_r);
    inc[EVENTS_SENT] = INC_W'(event_sent_r);
    inc[OVERFLOW] = INC_W'(overflow_r);
    inc[LOST] = INC_W'(lost_r);
    inc[BX0_ERROR] = INC_W'(bx0_error_r);
    inc[UPSET] = INC_W'(upset_r);
    inc[AUTOMASKED] = automasked_r;
  end

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
    lia_cfg_counter #(
        .INC_W(INC_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(counter_clear[e]),
        .i_inc  (inc[e]),
        .o_count(o_counts[e])
    );
  end

  for (genvar offset = NUM_EVENTS; offset < GLITCH; offset++) begin : g_gap
    assign o_counts[offset] = '0;
  end

  // strobe counters, every strobe counted
  lia_cfg_strobe_counters #(
      .COUNTED('1)
  ) u_strobes (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_glitch_clear(counter_clear[GLITCH+:NUM_STROBES]),
      .i_too_wide_clear(counter_clear[TOO_WIDE+:NUM_STROBES]),
      .i_glitch(glitch_r),
      .i_too_wide(too_wide_r),
      .o_glitch_counts(o_counts[GLITCH+:NUM_STROBES]),
      .o_too_wide_counts(o_counts[TOO_WIDE+:NUM_STROBES])
  );

  for (genvar offset = GLITCH + NUM_STROBES; offset < TOO_WIDE; offset++) begin : g_gap_strobe
    assign o_counts[offset] = '0;
  end

  for (
      genvar offset = TOO_WIDE + NUM_STROBES; offset < NUM_OFFSETS; offset++
  ) begin : g_gap_too_wide
    assign o_counts[offset] = '0;
  end

endmodule
