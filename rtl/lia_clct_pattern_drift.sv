module lia_clct_pattern_drift
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter int NUM_CFEBS = MAX_CFEBS,
    parameter logic [PHASE_W-1:0] VALID_PHASE = 3'd0,
    localparam int NUM_KEYS = NUM_CFEBS * CFEB_HALF_STRIPS,
    localparam int SLOT_W = $clog2(DRIFT_SLOTS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [   PHASE_W-1:0] i_phase,
    input  logic [    SLOT_W-1:0] i_drift_delay,
    // low bits of the BX counter of the BX two before the current one
    input  logic [CLCT_BXN_W-1:0] i_bxn,
    input  logic [  NUM_KEYS-1:0] i_pretrig,
    output logic [  NUM_KEYS-1:0] o_read,
    output logic [CLCT_BXN_W-1:0] o_read_bxn,
    output logic                  o_pretrig,
    output logic                  o_skipped
);

  localparam int BXN_HISTORY = 2;

  logic [DRIFT_SLOTS-1:0][NUM_KEYS-1:0] ring_r;
  logic [DRIFT_SLOTS-1:0][CLCT_BXN_W-1:0] ring_bxn_r;
  logic [DRIFT_SLOTS-1:0] occupied_r;
  logic [BXN_HISTORY-1:0][CLCT_BXN_W-1:0] bxn_history_r;
  logic [SLOT_W-1:0] write_slot_r;
  logic [SLOT_W-1:0] read_slot;
  logic [CLCT_BXN_W-1:0] pretrig_bxn;
  logic bypass;
  logic pretrig_any;
  logic pretrig_r;
  logic skipped_r;

  // slots
  assign read_slot = write_slot_r - i_drift_delay;
  assign bypass = i_drift_delay == '0;
  assign pretrig_bxn = bxn_history_r[BXN_HISTORY-1];
  assign pretrig_any = |i_pretrig;

  // a zero delay reads the entry being written
  assign o_read = bypass ? i_pretrig : ring_r[read_slot];
  assign o_read_bxn = bypass ? pretrig_bxn : ring_bxn_r[read_slot];

  // the BX record shows each BX two BX late, so the value is kept rather than derived
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bxn_history_r <= '0;
    end else if (i_phase == VALID_PHASE) begin
      bxn_history_r <= {bxn_history_r[BXN_HISTORY-2:0], i_bxn};
    end
  end

  // ring write, read and clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
      ring_bxn_r <= '0;
      occupied_r <= '0;
      write_slot_r <= '0;
    end else if (i_phase == VALID_PHASE) begin
      for (int s = 0; s < DRIFT_SLOTS; s++) begin
        if (SLOT_W'(s) == write_slot_r) begin
          ring_bxn_r[s] <= pretrig_bxn;
        end
        if (SLOT_W'(s) == read_slot) begin
          ring_r[s] <= '0;
          occupied_r[s] <= 1'b0;
        end else if (SLOT_W'(s) == write_slot_r) begin
          ring_r[s] <= i_pretrig;
          occupied_r[s] <= pretrig_any;
        end
      end
      write_slot_r <= write_slot_r + 1'b1;
    end
  end

  // event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pretrig_r <= 1'b0;
      skipped_r <= 1'b0;
    end else begin
      pretrig_r <= i_phase == VALID_PHASE && pretrig_any;
      skipped_r <= i_phase == VALID_PHASE && occupied_r[write_slot_r];
    end
  end

  assign o_pretrig = pretrig_r;
  assign o_skipped = skipped_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;
  logic [PHASE_W-1:0] phase_previous_r;
  logic [SLOT_W-1:0] read_slot_previous_r;
  logic [DRIFT_SLOTS-1:0] read_done_r;

  // entries read since their last write
  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
    phase_previous_r <= i_phase;
    read_slot_previous_r <= read_slot;
    if (!i_rst_n) begin
      read_done_r <= '0;
    end else if (i_phase == VALID_PHASE) begin
      for (int s = 0; s < DRIFT_SLOTS; s++) begin
        if (SLOT_W'(s) == read_slot) begin
          read_done_r[s] <= 1'b1;
        end else if (SLOT_W'(s) == write_slot_r) begin
          read_done_r[s] <= 1'b0;
        end
      end
    end
  end

  // each pre-trigger is validated at most once
  a_validated_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_phase == VALID_PHASE && !bypass && read_done_r[read_slot] |-> o_read == '0);

  a_cleared_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase_previous_r == VALID_PHASE |-> ring_r[read_slot_previous_r] == '0);

  for (genvar s = 0; s < DRIFT_SLOTS; s++) begin : g_check
    a_occupied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
        occupied_r[s] == (ring_r[s] != '0));
  end

  a_pulse_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (pretrig_r || skipped_r) |-> phase_previous_r == VALID_PHASE);
`endif

endmodule
