module lia_clct_drift_check
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int NUM_CFEBS = 1;
  localparam int NUM_KEYS = NUM_CFEBS * CFEB_HALF_STRIPS;
  localparam int SLOT_W = $clog2(DRIFT_SLOTS);
  localparam int BXN_DELAY = 2;
  localparam logic [PHASE_W-1:0] VALID_PHASE = PHASE_W'(0);

  // environment
  logic [PHASE_W-1:0] phase;
  logic step;
  logic [NUM_KEYS-1:0] pretrig;
  logic [SLOT_W-1:0] drift_delay;
  logic [SLOT_W-1:0] drift_delay_r;
  logic [CLCT_BXN_W-1:0] bxn;

  // the phase is free in every cycle, which covers the phase counter
  assign phase = i_stim[2:0];
  assign step = i_rst_n && (phase == VALID_PHASE);
  assign pretrig = i_stim[4] ? (i_stim[63:32] & i_stim[95:64]) : '0;
  assign bxn = i_stim[20:16];

  // the delay may change in any bx, and holds for a while in simulation
  assign drift_delay = (i_stim[9:6] == '0) ? i_stim[13:10] : drift_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drift_delay_r <= '0;
    end else begin
      drift_delay_r <= drift_delay;
    end
  end

  logic [NUM_KEYS-1:0] read;
  logic [CLCT_BXN_W-1:0] read_bxn;
  logic pretrig_pulse;
  logic skipped;

  lia_clct_pattern_drift #(
      .NUM_CFEBS  (NUM_CFEBS),
      .VALID_PHASE(VALID_PHASE)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_drift_delay(drift_delay),
      .i_bxn(bxn),
      .i_pretrig(pretrig),
      .o_read(read),
      .o_read_bxn(read_bxn),
      .o_pretrig(pretrig_pulse),
      .o_skipped(skipped)
  );

  // pre-triggers of the last 16 bx by age, with those already validated and their bx numbers
  logic [DRIFT_SLOTS-1:0][  NUM_KEYS-1:0] pretrig_history_r;
  logic [DRIFT_SLOTS-1:0][  NUM_KEYS-1:0] validated_history_r;
  logic [DRIFT_SLOTS-1:0][CLCT_BXN_W-1:0] bxn_history_r;
  logic [  BXN_DELAY-1:0][CLCT_BXN_W-1:0] bxn_delay_r;
  logic [DRIFT_SLOTS-1:0][  NUM_KEYS-1:0] pretrig_now;
  logic [DRIFT_SLOTS-1:0][  NUM_KEYS-1:0] validated_now;
  logic [DRIFT_SLOTS-1:0][CLCT_BXN_W-1:0] bxn_now;

  // age 0 is the bx of the step, whose bx number the record showed two steps ago
  always_comb begin
    pretrig_now = {pretrig_history_r[DRIFT_SLOTS-2:0], pretrig};
    validated_now = {validated_history_r[DRIFT_SLOTS-2:0], NUM_KEYS'(0)};
    bxn_now = {bxn_history_r[DRIFT_SLOTS-2:0], bxn_delay_r[BXN_DELAY-1]};
  end

  // validation of the pre-triggers of bx v - d(v) that were not validated before
  logic [NUM_KEYS-1:0] ref_read;
  logic [CLCT_BXN_W-1:0] ref_read_bxn;
  logic [NUM_KEYS-1:0] already_read;
  logic [NUM_KEYS-1:0] pretrig_at_delay;
  logic ref_lost;

  assign pretrig_at_delay = pretrig_now[drift_delay];
  assign already_read = validated_now[drift_delay];
  assign ref_read = pretrig_at_delay & ~already_read;
  assign ref_read_bxn = bxn_now[drift_delay];

  // the entry of bx v - 16 is rewritten in step v
  assign ref_lost = |(pretrig_history_r[DRIFT_SLOTS-1] & ~validated_history_r[DRIFT_SLOTS-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pretrig_history_r <= '0;
      validated_history_r <= '0;
      bxn_history_r <= '0;
      bxn_delay_r <= '0;
    end else if (step) begin
      pretrig_history_r <= pretrig_now;
      bxn_history_r <= bxn_now;
      bxn_delay_r <= {bxn_delay_r[BXN_DELAY-2:0], bxn};
      for (int age = 0; age < DRIFT_SLOTS; age++) begin
        validated_history_r[age] <= validated_now[age]
            | ((SLOT_W'(age) == drift_delay) ? ref_read : '0);
      end
    end
  end

  logic ref_pretrig_r;
  logic ref_skipped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_pretrig_r <= 1'b0;
      ref_skipped_r <= 1'b0;
    end else begin
      ref_pretrig_r <= step && (pretrig != '0);
      ref_skipped_r <= step && ref_lost;
    end
  end

  // properties of a step
  logic read_model;
  logic read_once;
  logic read_from_pretrig;
  logic read_bxn_model;

  assign read_model = !step || (read == ref_read);
  assign read_once = !step || ((read & already_read) == '0);
  assign read_from_pretrig = !step || ((read & ~pretrig_at_delay) == '0);
  assign read_bxn_model = !step || (ref_read == '0) || (read_bxn == ref_read_bxn);

  // the ring slot of each age holds its pre-triggers not yet validated, which makes the proof
  // inductive
  logic [DRIFT_SLOTS-1:0][SLOT_W-1:0] slot;
  logic [DRIFT_SLOTS-1:0] slot_match;

  always_comb begin
    for (int age = 0; age < DRIFT_SLOTS; age++) begin
      slot[age] = u_dut.write_slot_r - SLOT_W'(age) - SLOT_W'(1);
      slot_match[age] = (u_dut.ring_r[slot[age]]
          == (pretrig_history_r[age] & ~validated_history_r[age]))
          && (u_dut.occupied_r[slot[age]] == (u_dut.ring_r[slot[age]] != '0))
          && (u_dut.ring_bxn_r[slot[age]] == bxn_history_r[age]);
    end
  end

  logic bxn_delay_match;

  assign bxn_delay_match = (u_dut.bxn_history_r == bxn_delay_r);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (read_model);
      assert (read_once);
      assert (read_from_pretrig);
      assert (read_bxn_model);
      assert (skipped == ref_skipped_r);
      assert (pretrig_pulse == ref_pretrig_r);
      assert (slot_match == '1);
      assert (bxn_delay_match);
    end
  end
`else
  a_drift_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_model);

  a_drift_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_once);

  a_drift_from_pretrig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_from_pretrig);

  a_drift_bxn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_bxn_model);

  a_drift_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skipped == ref_skipped_r);

  a_drift_pretrig_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pretrig_pulse == ref_pretrig_r);

  a_drift_slot_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_match == '1);

  a_drift_bxn_delay_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bxn_delay_match);
`endif

endmodule
