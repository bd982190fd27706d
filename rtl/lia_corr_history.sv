module lia_corr_history
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic    [   PHASE_W-1:0]                i_phase,
    // only the bx number of the record is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_rec_t                                 i_bx_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [BXN_DIFF_W-1:0]                i_alct_diff,
    input  logic    [BXN_DIFF_W-1:0]                i_clct_diff,
    output logic    [NUM_INPUTS-1:0][SEG_BXN_W-1:0] o_expected_bxn,
    output logic    [NUM_INPUTS-1:0]                o_covered
);

  localparam logic [PHASE_W-1:0] RECORD_PHASE = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] READ_PHASE = PHASE_W'(5);
  localparam int DEPTH_W = $clog2(BXN_HISTORY + 1);
  localparam logic [DEPTH_W-1:0] FULL_DEPTH = DEPTH_W'(BXN_HISTORY);

  logic record_seen_r;
  logic [DEPTH_W-1:0] depth_r;
  logic [BXN_HISTORY-1:0][SEG_BXN_W-1:0] history_r;
  logic [NUM_INPUTS-1:0][BXN_DIFF_W-1:0] diff;
  logic [NUM_INPUTS-1:0][SEG_BXN_W-1:0] expected_r;
  logic [NUM_INPUTS-1:0] covered_r;
  logic record;

  assign diff[INPUT_ALCT] = i_alct_diff;
  assign diff[INPUT_CLCT] = i_clct_diff;

  // the record phase of bx 0 carries no record
  assign record = (i_phase == RECORD_PHASE) && record_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_seen_r <= 1'b0;
      depth_r <= '0;
    end else begin
      if (i_phase == RECORD_PHASE) begin
        record_seen_r <= 1'b1;
      end
      if (record && (depth_r != FULL_DEPTH)) begin
        depth_r <= depth_r + DEPTH_W'(1);
      end
    end
  end

  // entry k holds bx m-k after the record of bx m; entries past the depth are never read
  always_ff @(posedge i_clk) begin
    if (record) begin
      history_r <= {history_r[BXN_HISTORY-2:0], i_bx_rec.bxn[SEG_BXN_W-1:0]};
    end
  end

  // in bx m+1 the depth is m+1, so bx m-diff is covered when the depth exceeds diff
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= '0;
      covered_r  <= '0;
    end else if (i_phase == READ_PHASE) begin
      for (int n = 0; n < NUM_INPUTS; n++) begin
        covered_r[n]  <= (depth_r > DEPTH_W'(diff[n]));
        expected_r[n] <= (depth_r > DEPTH_W'(diff[n])) ? history_r[diff[n]] : '0;
      end
    end
  end

  assign o_expected_bxn = expected_r;
  assign o_covered = covered_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_depth_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) depth_r <= FULL_DEPTH);

  a_uncovered_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (covered_r[INPUT_ALCT] || expected_r[INPUT_ALCT] == '0) &&
      (covered_r[INPUT_CLCT] || expected_r[INPUT_CLCT] == '0));

  a_outputs_change_in_phase_6 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) ((o_expected_bxn != $past(
      o_expected_bxn
  )) || (o_covered != $past(
      o_covered
  ))) |-> (i_phase == PHASE_W'(READ_PHASE + 1)));

  a_depth_steps_in_phase_5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (depth_r != $past(
      depth_r
  )) |-> (i_phase == READ_PHASE));
`endif

endmodule
