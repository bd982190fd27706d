module lia_fast_strobe (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_sample,
    input  logic [3:0] i_min_width,
    input  logic [3:0] i_max_width,
    output logic       o_accept,
    output logic       o_glitch,
    output logic       o_too_wide
);

  typedef enum logic {
    LOW  = 1'b0,
    HIGH = 1'b1
  } state_e;

  localparam logic [3:0] RUN_MAX = 4'hF;

  state_e state_r;
  state_e state_nxt;
  logic [3:0] high_run_r;
  logic [3:0] high_run_nxt;
  logic [3:0] low_run_r;
  logic [3:0] low_run_nxt;
  logic wide_r;
  logic wide_nxt;
  logic accept_nxt;
  logic glitch_nxt;
  logic too_wide_nxt;
  logic accept_r;
  logic glitch_r;
  logic too_wide_r;

  // run lengths including the current sample
  assign high_run_nxt = !i_sample ? '0 : (high_run_r == RUN_MAX) ? RUN_MAX : high_run_r + 4'd1;
  assign low_run_nxt  = i_sample ? '0 : (low_run_r == RUN_MAX) ? RUN_MAX : low_run_r + 4'd1;

  always_comb begin
    state_nxt = state_r;
    wide_nxt = wide_r;
    accept_nxt = 1'b0;
    glitch_nxt = 1'b0;
    too_wide_nxt = 1'b0;

    if (state_r == LOW) begin
      if (i_sample && high_run_nxt >= i_min_width) begin
        accept_nxt = 1'b1;
        state_nxt  = HIGH;
        wide_nxt   = 1'b0;
      end else if (!i_sample && high_run_r != '0) begin
        glitch_nxt = 1'b1;
      end
    end else begin
      // the width limit is counted on the consecutive high samples only
      if (i_sample && high_run_r == i_max_width && !wide_r) begin
        too_wide_nxt = 1'b1;
        wide_nxt = 1'b1;
      end
      if (!i_sample && low_run_nxt >= i_min_width) begin
        state_nxt = LOW;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LOW;
      high_run_r <= '0;
      low_run_r <= '0;
      wide_r <= 1'b0;
      accept_r <= 1'b0;
      glitch_r <= 1'b0;
      too_wide_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      high_run_r <= high_run_nxt;
      low_run_r <= low_run_nxt;
      wide_r <= wide_nxt;
      accept_r <= accept_nxt;
      glitch_r <= glitch_nxt;
      too_wide_r <= too_wide_nxt;
    end
  end

  assign o_accept   = accept_r;
  assign o_glitch   = glitch_r;
  assign o_too_wide = too_wide_r;

`ifndef SYNTHESIS
  a_accept_from_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_nxt |-> (state_r == LOW));

  a_accept_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> (state_r == HIGH));

  a_accept_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |=> !o_accept);

  a_events_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_accept && o_glitch));
`endif

endmodule
