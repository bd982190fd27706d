module lia_formal_tb;

  localparam int CYCLES = 200000;

  logic         clk;
  logic         rst_n;
  logic [127:0] stim;

  // traffic seen, so that a quiet harness fails
  int           upsets;
  int           strobes;
  int           strobe_upsets;
  int           odd_samples;
  int           words;
  int           lost;
  int           writes;
  int           tap_upsets;
  int           tap_odd_samples;
  int           tap_odd_edges;
  logic [  2:0] tap_copy_edges;
  int           small_full;
  int           small_lost;
  int           small_drained;
  int           triad_hits;
  int           triad_holds;
  int           validations;
  int           skips;
  int           input_releases[5];
  int           input_hits;
  int           input_disabled;
  logic         quiet;

  // an upset lasts less than a cycle, so it is counted at the clock edge
  always @(posedge clk) begin
    upsets <= upsets + int'(rst_n && !u_tmr_reg.all_equal);
    tap_upsets <= tap_upsets + int'(rst_n && |u_tap.upset_seen);
    tap_odd_samples <= tap_odd_samples + int'(rst_n && |u_tap.pin_odd);
    tap_odd_edges <= tap_odd_edges + int'(rst_n && tap_copy_edges != '0);
  end

  // tap copies that see a tck edge the vote does not see, or miss one it sees
  assign tap_copy_edges = {
    u_tap.u_dut.g_copy[2].own_rise != u_tap.rise || u_tap.u_dut.g_copy[2].own_fall != u_tap.fall,
    u_tap.u_dut.g_copy[1].own_rise != u_tap.rise || u_tap.u_dut.g_copy[1].own_fall != u_tap.fall,
    u_tap.u_dut.g_copy[0].own_rise != u_tap.rise || u_tap.u_dut.g_copy[0].own_fall != u_tap.fall
  };

  // decoder outputs hold between steps, so each hit is counted at the step after it
  always @(posedge clk) begin
    if (rst_n && u_clct_triad.step) begin
      triad_hits  <= triad_hits + $countones(u_clct_triad.done);
      triad_holds <= triad_holds + int'(u_clct_triad.hold);
    end
    if (u_clct_drift.step) begin
      validations <= validations + $countones(u_clct_drift.read);
    end
    skips <= skips + int'(rst_n && u_clct_drift.skipped);
  end

  // decoder releases by the cause of the hold they end, and hits kept or dropped by the enable
  always @(posedge clk) begin
    if (u_clct_input.step) begin
      input_releases[u_clct_input.cause_r] <= input_releases[u_clct_input.cause_r]
          + $countones(u_clct_input.release_hold);
    end
    if (u_clct_input.load) begin
      input_hits <= input_hits + $countones(u_clct_input.ref_emit_r
          & ~u_clct_input.mask_history_r[2]);
      if (!u_clct_input.enable_history_r[2]) begin
        input_disabled <= input_disabled + $countones(u_clct_input.ref_emit_r);
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // random stimulus, with a reset now and then
  initial begin
    strobes = 0;
    strobe_upsets = 0;
    odd_samples = 0;
    words = 0;
    lost = 0;
    writes = 0;
    tap_upsets = 0;
    tap_odd_samples = 0;
    tap_odd_edges = 0;
    small_full = 0;
    small_lost = 0;
    small_drained = 0;
    input_releases = '{default: 0};
    input_hits = 0;
    input_disabled = 0;
    rst_n = 1'b0;
    stim = {$urandom, $urandom, $urandom, $urandom};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      strobes += int'(u_fast_strobe.accept);
      strobe_upsets += int'(u_fast_strobe.upset_r);
      odd_samples += int'(rst_n && u_fast_strobe.odd != '0);
      words += int'(u_readout_link.handshake);
      lost += int'(u_derand_queue.events.lost);
      writes += int'(u_tap.update_dr && u_tap.dr_count_r >= 6'd16);
      small_full += int'(u_derand_queue_small.model_pending_r == 6'd4);
      small_lost += int'(u_derand_queue_small.expect_lost);
      small_drained += int'(u_derand_queue_small.lost_seen_r && u_derand_queue_small.event_done
                            && !u_derand_queue_small.expect_create
                            && u_derand_queue_small.model_pending_r == 6'd1);
      stim  = {$urandom, $urandom, $urandom, $urandom};
      rst_n = ($urandom_range(19999) != 0);
    end
    $display("formal harnesses: %0d random cycles, %0d upsets, %0d strobes, %0d words", CYCLES,
             upsets, strobes, words);
    $display("formal harnesses: %0d lost l1a, %0d tap data register updates, %0d tap upsets", lost,
             writes, tap_upsets);
    $display("tap: %0d samples of one differing synchronizer, %0d edges seen by one copy only",
             tap_odd_samples, tap_odd_edges);
    $display("strobe filter: %0d upsets of one copy, %0d samples of one differing synchronizer",
             strobe_upsets, odd_samples);
    $display("small queue: %0d cycles full, %0d lost l1a, drained %0d times after a loss",
             small_full, small_lost, small_drained);
    $display("cathode: %0d triad hits, %0d holds, %0d validations, %0d skipped entries",
             triad_hits, triad_holds, validations, skips);
    $display("cathode input releases: %0d after reset, %0d delay, %0d enable, %0d phase",
             input_releases[0], input_releases[1], input_releases[2], input_releases[3]);
    $display("cathode input: %0d hits, %0d triads of a disabled cfeb", input_hits, input_disabled);
    quiet = upsets == 0 || strobes == 0 || strobe_upsets == 0 || odd_samples == 0 || words == 0
        || lost == 0 || writes == 0 || tap_upsets == 0 || tap_odd_samples == 0
        || tap_odd_edges == 0
        || small_full == 0 || small_lost == 0 || small_drained == 0 || triad_hits == 0
        || triad_holds == 0 || validations == 0 || skips == 0 || input_releases[0] == 0
        || input_releases[1] == 0 || input_releases[2] == 0 || input_releases[3] == 0
        || input_hits == 0 || input_disabled == 0;
    if (quiet) begin
      $error("a harness saw no traffic of some kind");
    end
    $finish;
  end

  lia_tmr_reg_check u_tmr_reg (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  lia_fast_strobe_check u_fast_strobe (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  lia_readout_link_check u_readout_link (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  lia_derand_queue_check u_derand_queue (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  // the sizes of the unbounded queue proof
  lia_derand_queue_check #(
      .QUEUE_DEPTH(4),
      .DATA_DEPTH(2),
      .BUSY_THRESHOLD(3),
      .WINDOW_MAX(2),
      .BIN_W(2)
  ) u_derand_queue_small (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  lia_tap_check u_tap (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  lia_clct_triad_check u_clct_triad (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  lia_clct_drift_check u_clct_drift (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  // every line of the cfeb, where the proof checks two
  lia_clct_input_check #(
      .CHECKED(lia_clct_pkg::CFEB_LINES)
  ) u_clct_input (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

endmodule
