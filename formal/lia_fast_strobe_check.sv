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

  logic accept;
  logic glitch;
  logic too_wide;

  lia_fast_strobe u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sample(sample),
      .i_min_width(min_width_r),
      .i_max_width(max_width_r),
      .o_accept(accept),
      .o_glitch(glitch),
      .o_too_wide(too_wide)
  );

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
  logic started_r = 1'b0;
  logic pulse_from_quiet_r;

  always_ff @(posedge i_clk) begin
    pulse_from_quiet_r <= i_rst_n && pulse_from_quiet;
  end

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
  end
`else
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
