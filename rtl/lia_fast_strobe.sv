module lia_fast_strobe (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [2:0] i_sample,
    input  logic [3:0] i_min_width,
    input  logic [3:0] i_max_width,
    output logic       o_accept,
    output logic [2:0] o_accept_votes,
    output logic       o_glitch,
    output logic       o_too_wide
);

  typedef enum logic {
    LOW  = 1'b0,
    HIGH = 1'b1
  } level_e;

  typedef struct packed {
    level_e     level;
    logic [3:0] high_run;
    logic [3:0] low_run;
    logic       wide;
  } filter_t;

  localparam int FILTER_W = $bits(filter_t);
  localparam logic [3:0] RUN_MAX = 4'hF;
  localparam filter_t FILTER_RESET = '{level: LOW, high_run: '0, low_run: '0, wide: 1'b0};
  localparam int EVENT_GLITCH = 0;
  localparam int EVENT_TOO_WIDE = 1;

  // the checks read the voted level only
  /* verilator lint_off UNUSEDSIGNAL */
  filter_t state;
  /* verilator lint_on UNUSEDSIGNAL */
  filter_t [2:0] state_vote;
  filter_t [2:0] state_d;
  logic [2:0] accept_d;
  logic [2:0][1:0] events_d;
  logic [1:0] events;

  // Each copy steps from its own vote and its own synchronizer's sample, so the three copies
  // together follow the majority of the samples and a copy that differs is rewritten in the next
  // cycle.
  for (genvar k = 0; k < 3; k++) begin : g_copy
    filter_t current;
    filter_t next;
    logic sample;
    logic [3:0] high_run_nxt;
    logic [3:0] low_run_nxt;
    logic accept_nxt;
    logic glitch_nxt;
    logic too_wide_nxt;

    assign current = state_vote[k];
    assign sample = i_sample[k];

    // run lengths including the current sample
    assign high_run_nxt = !sample ? '0 : (current.high_run == RUN_MAX) ? RUN_MAX
        : current.high_run + 4'd1;
    assign low_run_nxt = sample ? '0 : (current.low_run == RUN_MAX) ? RUN_MAX
        : current.low_run + 4'd1;

    always_comb begin
      next = current;
      next.high_run = high_run_nxt;
      next.low_run = low_run_nxt;
      accept_nxt = 1'b0;
      glitch_nxt = 1'b0;
      too_wide_nxt = 1'b0;

      if (current.level == LOW) begin
        if (sample && high_run_nxt >= i_min_width) begin
          accept_nxt = 1'b1;
          next.level = HIGH;
          next.wide  = 1'b0;
        end else if (!sample && current.high_run != '0) begin
          glitch_nxt = 1'b1;
        end
      end else begin
        // the width limit is counted on the consecutive high samples only
        if (sample && current.high_run == i_max_width && !current.wide) begin
          too_wide_nxt = 1'b1;
          next.wide = 1'b1;
        end
        if (!sample && low_run_nxt >= i_min_width) begin
          next.level = LOW;
        end
      end
    end

    assign state_d[k] = next;
    assign accept_d[k] = accept_nxt;
    assign events_d[k][EVENT_GLITCH] = glitch_nxt;
    assign events_d[k][EVENT_TOO_WIDE] = too_wide_nxt;
  end

  // corrections of the filters are not configuration upsets, so the mismatch flags stay open
  /* verilator lint_off PINCONNECTEMPTY */

  lia_tmr_reg #(
      .WIDTH(FILTER_W),
      .RESET_VALUE(FILTER_RESET)
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(state_d),
      .o_q(state),
      .o_vote(state_vote),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_accept (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(accept_d),
      .o_q(o_accept),
      .o_vote(o_accept_votes),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(2),
      .RESET_VALUE('0)
  ) u_events (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(events_d),
      .o_q(events),
      .o_vote(),
      .o_mismatch()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign o_glitch   = events[EVENT_GLITCH];
  assign o_too_wide = events[EVENT_TOO_WIDE];

`ifndef SYNTHESIS
  for (genvar k = 0; k < 3; k++) begin : g_check
    a_accept_from_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept_d[k] |-> (state_vote[k].level == LOW));
  end

  a_accept_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> (state.level == HIGH));

  a_accept_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |=> !o_accept);

  a_events_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_accept && o_glitch));
`endif

endmodule
