module lia_corr_check
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
#(
    parameter int KIND            = INPUT_ALCT,
    parameter int WIDTH           = ALCT_WORD_W,
    parameter int NUM_WIRE_GROUPS = DEFAULT_WIRE_GROUPS,
    parameter int NUM_HALF_STRIPS = DEFAULT_HALF_STRIPS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic          [  PHASE_W-1:0] i_phase,
    input  logic          [    WIDTH-1:0] i_word,
    input  logic                          i_capture_error,
    input  logic                          i_enable,
    input  logic                          i_bxn_check,
    input  logic          [SEG_BXN_W-1:0] i_expected_bxn,
    input  logic                          i_bxn_covered,
    output logic          [    WIDTH-1:0] o_word,
    output input_events_t                 o_events
);

  localparam int SEG_W = WIDTH / SEGMENTS_PER_BX;
  localparam logic [PHASE_W-1:0] FORMAT_PHASE = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] COMPACT_PHASE = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] BXN_PHASE = PHASE_W'(6);
  localparam logic [PHASE_W-1:0] EVENT_PHASE = PHASE_W'(7);

  // key limits past the field range accept every key
  localparam int WG_LIMIT = (NUM_WIRE_GROUPS > (1 << WG_KEY_W)) ? (1 << WG_KEY_W) : NUM_WIRE_GROUPS;
  localparam int HS_LIMIT = (NUM_HALF_STRIPS > (1 << HS_KEY_W)) ? (1 << HS_KEY_W) : NUM_HALF_STRIPS;
  localparam logic [WG_KEY_W:0] WG_KEY_LIMIT = (WG_KEY_W + 1)'(WG_LIMIT);
  localparam logic [HS_KEY_W:0] HS_KEY_LIMIT = (HS_KEY_W + 1)'(HS_LIMIT);
  localparam logic [CLCT_PATTERN_W-1:0] PATTERN_LIMIT = CLCT_PATTERN_W'(MAX_CLCT_PATTERN);
  localparam logic [CLCT_LAYERS_W-1:0] LAYERS_LIMIT = CLCT_LAYERS_W'(MAX_CLCT_LAYERS);

  logic [SEGMENTS_PER_BX-1:0][SEG_W-1:0] segment;
  logic [SEGMENTS_PER_BX-1:0] present;
  logic [SEGMENTS_PER_BX-1:0] malformed;
  logic [SEGMENTS_PER_BX-1:0] well_formed_r;
  logic [SEG_COUNT_W-1:0] format_errors_r;
  logic capture_error_r;
  logic [SEGMENTS_PER_BX-1:0][SEG_W-1:0] compact;
  logic [SEGMENTS_PER_BX-1:0][SEG_W-1:0] word_r;
  logic [SEGMENTS_PER_BX-1:0] mismatch;
  input_events_t events_nxt;
  input_events_t events_r;

  assign segment = i_word;

  // format rules of each kind, which read only the key and shape fields
  /* verilator lint_off UNUSEDSIGNAL */
  for (genvar i = 0; i < SEGMENTS_PER_BX; i++) begin : g_slot
    assign present[i] = i_enable && segment[i][0];

    if (KIND == INPUT_ALCT) begin : g_alct
      alct_t alct;

      assign alct = segment[i];
      assign malformed[i] = ({1'b0, alct.key} >= WG_KEY_LIMIT);
    end else begin : g_clct
      clct_t clct;

      assign clct = segment[i];
      assign malformed[i] = ({1'b0, clct.key} >= HS_KEY_LIMIT) || (clct.pattern > PATTERN_LIMIT) ||
          (clct.layers == '0) || (clct.layers > LAYERS_LIMIT);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // format check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      well_formed_r   <= '0;
      format_errors_r <= '0;
      capture_error_r <= 1'b0;
    end else if (i_phase == FORMAT_PHASE) begin
      well_formed_r <= present & ~malformed;
      format_errors_r <= SEG_COUNT_W'(present[0] && malformed[0]) +
          SEG_COUNT_W'(present[1] && malformed[1]);
      capture_error_r <= i_enable && i_capture_error;
    end
  end

  // compaction
  always_comb begin
    compact = '0;
    if (well_formed_r[0]) begin
      compact[0] = segment[0];
      if (well_formed_r[1]) begin
        compact[1] = segment[1];
      end
    end else if (well_formed_r[1]) begin
      compact[0] = segment[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else if (i_phase == COMPACT_PHASE) begin
      word_r <= compact;
    end
  end

  assign o_word = word_r;

  // bxn check and the event pulse of the bx
  for (genvar i = 0; i < SEGMENTS_PER_BX; i++) begin : g_bxn
    assign mismatch[i] = i_bxn_check && i_bxn_covered && word_r[i][0] &&
        (word_r[i][SEG_W-1-:SEG_BXN_W] != i_expected_bxn);
  end

  always_comb begin
    events_nxt = '0;
    events_nxt.capture_error = capture_error_r;
    events_nxt.format_errors = format_errors_r;
    events_nxt.bxn_errors = SEG_COUNT_W'(mismatch[0]) + SEG_COUNT_W'(mismatch[1]);
    events_nxt.segments = SEG_COUNT_W'(word_r[0][0]) + SEG_COUNT_W'(word_r[1][0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= (i_phase == BXN_PHASE) ? events_nxt : '0;
    end
  end

  assign o_events = events_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  initial begin
    assert (WIDTH == SEGMENTS_PER_BX * ((KIND == INPUT_ALCT) ? $bits(alct_t) : $bits(clct_t)));
  end

  a_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_r[1][0] |-> word_r[0][0]);

  a_absent_slot_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (word_r[0][0] || word_r[0] == '0) && (word_r[1][0] || word_r[1] == '0));

  a_events_in_phase_7 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (events_r != '0) |-> (i_phase == EVENT_PHASE));

  a_events_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) events_r.flushed == '0);

  a_bxn_errors_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) events_r.bxn_errors <= events_r.segments);

  a_no_events_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (i_phase == BXN_PHASE) && !i_enable |=> (events_r == '0));

  a_word_changes_in_phase_5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (word_r != $past(
      word_r
  )) |-> (i_phase == PHASE_W'(COMPACT_PHASE + 1)));
`endif

endmodule
