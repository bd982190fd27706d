module lia_fast_strobe_check (
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [3:0] RUN_MAX = 4'hF;
  localparam int HISTORY = 16;
  localparam int FILTER_W = 10;
  localparam int COPY_W = FILTER_W + 3;

  // widths after the clamp of the fast control unit, held from reset
  logic [3:0] min_width_r;
  logic [3:0] max_width_r;
  logic [3:0] min_width_raw;
  logic [3:0] max_width_raw;

  assign min_width_raw = {1'b0, i_stim[2:0]} + 4'd1;
  assign max_width_raw = (i_stim[6:3] < min_width_raw) ? min_width_raw : i_stim[6:3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_width_r <= min_width_raw;
      max_width_r <= max_width_raw;
    end
  end

  // input level, toggled at random
  logic sample;
  logic sample_r;

  assign sample = (&i_stim[9:8]) ? !sample_r : sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r <= 1'b0;
    end else begin
      sample_r <= sample;
    end
  end

  // One synchronizer copy at a time may differ from the pin, as an upset or a metastable sample of
  // that copy makes it.
  logic [2:0] odd;
  logic [2:0] samples;

  always_comb begin
    odd = '0;
    if (i_stim[12:10] == 3'd0 && i_stim[14:13] != 2'd3) begin
      odd[i_stim[14:13]] = 1'b1;
    end
  end

  assign samples = {3{sample}} ^ odd;

  logic accept;
  logic glitch;
  logic too_wide;

  /* verilator lint_off PINCONNECTEMPTY */
  lia_fast_strobe u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sample(samples),
      .i_min_width(min_width_r),
      .i_max_width(max_width_r),
      .o_accept(accept),
      .o_accept_votes(),
      .o_glitch(glitch),
      .o_too_wide(too_wide)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a filter whose copies agree and one with a copy upset, on the same samples
  logic       pair_rst_n;
  logic       clean_accept;
  logic [2:0] clean_votes;
  logic       clean_glitch;
  logic       clean_too_wide;
  logic       upset_accept;
  logic [2:0] upset_votes;
  logic       upset_glitch;
  logic       upset_too_wide;

`ifdef FORMAL
  // The pair starts from any state and is not reset in the first cycle, so an upset of any copy
  // in any state is covered.
  logic started_r = 1'b0;

  assign pair_rst_n = i_rst_n || !started_r;
`else
  assign pair_rst_n = i_rst_n;
`endif

  lia_fast_strobe u_clean (
      .i_clk(i_clk),
      .i_rst_n(pair_rst_n),
      .i_sample({3{sample}}),
      .i_min_width(min_width_r),
      .i_max_width(max_width_r),
      .o_accept(clean_accept),
      .o_accept_votes(clean_votes),
      .o_glitch(clean_glitch),
      .o_too_wide(clean_too_wide)
  );

  lia_fast_strobe u_upset (
      .i_clk(i_clk),
      .i_rst_n(pair_rst_n),
      .i_sample({3{sample}}),
      .i_min_width(min_width_r),
      .i_max_width(max_width_r),
      .o_accept(upset_accept),
      .o_accept_votes(upset_votes),
      .o_glitch(upset_glitch),
      .o_too_wide(upset_too_wide)
  );

  // copies as {too-wide, glitch, accept, filter state}
  logic [2:0][COPY_W-1:0] dut_copies;
  logic [2:0][COPY_W-1:0] clean_copies;
  logic [2:0][COPY_W-1:0] upset_copies;
  logic                   dut_agree;
  logic                   clean_agree;
  logic                   pair_equal;
  logic                   pair_outputs_equal;

  assign dut_copies[0] = {
    u_dut.u_events.u_copy_a.copy_r, u_dut.u_accept.u_copy_a.copy_r, u_dut.u_state.u_copy_a.copy_r
  };
  assign dut_copies[1] = {
    u_dut.u_events.u_copy_b.copy_r, u_dut.u_accept.u_copy_b.copy_r, u_dut.u_state.u_copy_b.copy_r
  };
  assign dut_copies[2] = {
    u_dut.u_events.u_copy_c.copy_r, u_dut.u_accept.u_copy_c.copy_r, u_dut.u_state.u_copy_c.copy_r
  };
  assign clean_copies[0] = {
    u_clean.u_events.u_copy_a.copy_r,
    u_clean.u_accept.u_copy_a.copy_r,
    u_clean.u_state.u_copy_a.copy_r
  };
  assign clean_copies[1] = {
    u_clean.u_events.u_copy_b.copy_r,
    u_clean.u_accept.u_copy_b.copy_r,
    u_clean.u_state.u_copy_b.copy_r
  };
  assign clean_copies[2] = {
    u_clean.u_events.u_copy_c.copy_r,
    u_clean.u_accept.u_copy_c.copy_r,
    u_clean.u_state.u_copy_c.copy_r
  };
  assign upset_copies[0] = {
    u_upset.u_events.u_copy_a.copy_r,
    u_upset.u_accept.u_copy_a.copy_r,
    u_upset.u_state.u_copy_a.copy_r
  };
  assign upset_copies[1] = {
    u_upset.u_events.u_copy_b.copy_r,
    u_upset.u_accept.u_copy_b.copy_r,
    u_upset.u_state.u_copy_b.copy_r
  };
  assign upset_copies[2] = {
    u_upset.u_events.u_copy_c.copy_r,
    u_upset.u_accept.u_copy_c.copy_r,
    u_upset.u_state.u_copy_c.copy_r
  };

  assign dut_agree = (dut_copies[0] == dut_copies[1]) && (dut_copies[1] == dut_copies[2]);
  assign clean_agree = (clean_copies[0] == clean_copies[1]) && (clean_copies[1] == clean_copies[2]);
  assign pair_equal = (upset_copies == clean_copies);
  assign pair_outputs_equal = upset_accept == clean_accept && upset_votes == clean_votes
      && upset_glitch == clean_glitch && upset_too_wide == clean_too_wide;

  // reference filter
  logic       ref_active_r;
  logic [3:0] ref_high_r;
  logic [3:0] ref_low_r;
  logic       ref_wide_r;
  logic [3:0] ref_high;
  logic [3:0] ref_low;
  logic       ref_accept;
  logic       ref_glitch;
  logic       ref_too_wide;
  logic       ref_accept_r;
  logic       ref_glitch_r;
  logic       ref_too_wide_r;

  assign ref_high = sample ? ((ref_high_r == RUN_MAX) ? RUN_MAX : ref_high_r + 4'd1) : 4'd0;
  assign ref_low = sample ? 4'd0 : ((ref_low_r == RUN_MAX) ? RUN_MAX : ref_low_r + 4'd1);
  assign ref_accept = !ref_active_r && ref_high == min_width_r;
  assign ref_glitch = !ref_active_r && !sample && ref_high_r != 4'd0;
  assign ref_too_wide = ref_active_r && !ref_wide_r && sample && ref_high_r == max_width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_active_r <= 1'b0;
      ref_high_r <= '0;
      ref_low_r <= '0;
      ref_wide_r <= 1'b0;
      ref_accept_r <= 1'b0;
      ref_glitch_r <= 1'b0;
      ref_too_wide_r <= 1'b0;
    end else begin
      ref_high_r <= ref_high;
      ref_low_r <= ref_low;
      ref_accept_r <= ref_accept;
      ref_glitch_r <= ref_glitch;
      ref_too_wide_r <= ref_too_wide;
      if (ref_accept) begin
        ref_active_r <= 1'b1;
        ref_wide_r   <= 1'b0;
      end else if (ref_active_r && ref_low == min_width_r) begin
        ref_active_r <= 1'b0;
      end
      if (ref_too_wide) begin
        ref_wide_r <= 1'b1;
      end
    end
  end

  // sample history, newest in bit 0, zero before reset
  logic [HISTORY-1:0] history;
  logic [HISTORY-1:0] history_r;
  logic [HISTORY-1:0] width_mask;
  logic               pulse_from_quiet;

  assign history = {history_r[HISTORY-2:0], sample};
  assign width_mask = (HISTORY'(1) << min_width_r) - HISTORY'(1);
  assign pulse_from_quiet = ((history & width_mask) == width_mask)
      && ((history & (width_mask << min_width_r)) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else begin
      history_r <= history;
    end
  end

`ifdef FORMAL
  logic upset_single;
  logic pulse_from_quiet_r;
  logic [2:0] odd_r;

  always_ff @(posedge i_clk) begin
    pulse_from_quiet_r <= i_rst_n && pulse_from_quiet;
    odd_r <= odd;
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // the other two copies hold the state of the clean filter
  assign upset_single = (upset_copies[0] == clean_copies[0] && upset_copies[1] == clean_copies[0])
      || (upset_copies[1] == clean_copies[0] && upset_copies[2] == clean_copies[0])
      || (upset_copies[0] == clean_copies[0] && upset_copies[2] == clean_copies[0]);

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (clean_agree && upset_single);
    end
  end

  // the upset copy never shows at the outputs
  always_comb begin
    assert (pair_outputs_equal);
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (accept == ref_accept_r);
      assert (glitch == ref_glitch_r);
      assert (too_wide == ref_too_wide_r);
      if (accept) begin
        assert ((history_r & width_mask) == width_mask);
      end
      if (pulse_from_quiet_r) begin
        assert (accept);
      end
    end
    if (started_r && odd_r == '0) begin
      assert (dut_agree);
    end
    if (started_r) begin
      assert (pair_equal && clean_agree);
    end
  end
`else
  // One copy of the upset filter is overwritten at random between clock edges, never in two cycles
  // in a row, so that each upset is checked for its correction.
  logic upset_r = 1'b0;

  initial begin
    forever begin
      @(negedge i_clk);
      if (upset_r) begin
        upset_r = 1'b0;
      end else if (i_rst_n && i_stim[31:28] == 4'h0) begin
        upset_r = 1'b1;
        case (i_stim[27:26])
          2'd0: begin
            force u_upset.u_state.u_copy_a.copy_r = i_stim[41:32];
            force u_upset.u_accept.u_copy_a.copy_r = i_stim[42];
            force u_upset.u_events.u_copy_a.copy_r = i_stim[44:43];
          end
          2'd1: begin
            force u_upset.u_state.u_copy_b.copy_r = i_stim[41:32];
            force u_upset.u_accept.u_copy_b.copy_r = i_stim[42];
            force u_upset.u_events.u_copy_b.copy_r = i_stim[44:43];
          end
          default: begin
            force u_upset.u_state.u_copy_c.copy_r = i_stim[41:32];
            force u_upset.u_accept.u_copy_c.copy_r = i_stim[42];
            force u_upset.u_events.u_copy_c.copy_r = i_stim[44:43];
          end
        endcase
        #1;
        release u_upset.u_state.u_copy_a.copy_r;
        release u_upset.u_accept.u_copy_a.copy_r;
        release u_upset.u_events.u_copy_a.copy_r;
        release u_upset.u_state.u_copy_b.copy_r;
        release u_upset.u_accept.u_copy_b.copy_r;
        release u_upset.u_events.u_copy_b.copy_r;
        release u_upset.u_state.u_copy_c.copy_r;
        release u_upset.u_accept.u_copy_c.copy_r;
        release u_upset.u_events.u_copy_c.copy_r;
      end
    end
  end

  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) odd == '0 |=> dut_agree);

  a_upset_hidden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_outputs_equal);

  a_upset_corrected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upset_r |=> pair_equal && clean_agree);

  a_accept_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept == ref_accept_r);

  a_glitch_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) glitch == ref_glitch_r);

  a_too_wide_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) too_wide == ref_too_wide_r);

  a_short_never_acts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (history_r & width_mask) == width_mask);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pulse_from_quiet |=> accept);
`endif

endmodule
