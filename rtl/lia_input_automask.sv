module lia_input_automask
  import lia_common_pkg::*;
#(
    parameter int                 NUM_CHANNELS        = 672,
    parameter int                 NEWLY_MASKED_W      = 10,
    parameter logic [PHASE_W-1:0] CAPTURE_PHASE       = 3'd4,
    parameter logic [       14:0] HALF_WINDOW_DEFAULT = 15'd512
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic [       PHASE_W-1:0] i_phase,
    input  logic                      i_enable,
    input  logic [              14:0] i_half_window,
    input  logic [               5:0] i_hot_threshold,
    input  logic [  NUM_CHANNELS-1:0] i_filtered,
    input  logic [  NUM_CHANNELS-1:0] i_edges,
    input  logic [  NUM_CHANNELS-1:0] i_clear,
    output logic [  NUM_CHANNELS-1:0] o_automask,
    output logic [NEWLY_MASKED_W-1:0] o_newly_masked
);

  localparam int HALF_W = 15;
  localparam int COUNT_W = 6;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [HALF_W-1:0] HALF_DEFAULT = HALF_WINDOW_DEFAULT;

  logic capture;
  assign capture = (i_phase == CAPTURE_PHASE);

  // Half-window position of the bx being captured, with its length and last-bx mark, all in one
  // triplicated word. Reset makes the capture in bx 0 close an empty half-window, so that counting
  // starts cleanly at bx 0.
  typedef struct packed {
    logic [HALF_W-1:0] length;
    logic [HALF_W-1:0] position;
    logic last;
  } window_t;

  localparam window_t WINDOW_RESET = '{
      length: HALF_DEFAULT,
      position: HALF_DEFAULT - HALF_W'(1),
      last: 1'b1
  };

  // only the last-bx mark is read outside the copies
  /* verilator lint_off UNUSEDSIGNAL */
  window_t window;
  /* verilator lint_on UNUSEDSIGNAL */
  window_t [2:0] window_vote;
  window_t [2:0] window_d;
  logic last;

  for (genvar k = 0; k < 3; k++) begin : g_window_copy
    always_comb begin
      window_d[k] = window_vote[k];
      window_d[k].last = (window_vote[k].position >= window_vote[k].length - HALF_W'(1));
      if (capture) begin
        if (window_vote[k].last) begin
          window_d[k].position = '0;
          window_d[k].length   = i_half_window;
        end else begin
          window_d[k].position = window_vote[k].position + HALF_W'(1);
        end
      end
    end
  end

  // corrections of timing state are not configuration upsets, so the mismatch flag stays open
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH($bits(window_t)),
      .RESET_VALUE(WINDOW_RESET)
  ) u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(window_d),
      .o_q(window),
      .o_vote(window_vote),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign last = window.last;

  // occupancy counters and seen-low bits, each channel with an even parity bit
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_CHANNELS-1:0] seen_low_r;
  logic [NUM_CHANNELS-1:0] parity_r;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count_kept;
  logic [NUM_CHANNELS-1:0] seen_low_kept;
  logic [NUM_CHANNELS-1:0] seen_low_dropped;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count_nxt;
  logic [NUM_CHANNELS-1:0] seen_low_nxt;
  logic [NUM_CHANNELS-1:0] parity_nxt;
  logic [NUM_CHANNELS-1:0] parity_error;
  logic [NUM_CHANNELS-1:0] hot;
  logic [NUM_CHANNELS-1:0] stuck;
  logic [NUM_CHANNELS-1:0] set;
  logic [NUM_CHANNELS-1:0] newly;
  logic [NUM_CHANNELS-1:0] automask;
  logic [COUNT_W-1:0] threshold_less_one;
  logic hot_enable;
  logic restart;

  assign threshold_less_one = i_hot_threshold - COUNT_W'(1);
  assign hot_enable = i_enable && (i_hot_threshold != '0);
  assign restart = capture && last;

  // A channel whose parity fails drops its half-window so far and sets no mask bit, so a single
  // upset of its state cannot mask it. The sample of the cycle still counts when it opens a new
  // half-window. The parity check selects between the two next values last, to keep it off the
  // path through the increment and the parity of the result.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      parity_error[c] = ^{count_r[c], seen_low_r[c], parity_r[c]};
      hot[c] = hot_enable && i_edges[c] && (count_r[c] == threshold_less_one);
      stuck[c] = i_enable && last && !seen_low_r[c];
      set[c] = capture && !parity_error[c] && (hot[c] || stuck[c]);

      if (restart) begin
        count_kept[c] = '0;
      end else if (capture && i_edges[c] && count_r[c] != COUNT_MAX) begin
        count_kept[c] = count_r[c] + COUNT_W'(1);
      end else begin
        count_kept[c] = count_r[c];
      end
      seen_low_kept[c] = (!restart && seen_low_r[c]) || !i_filtered[c];
      seen_low_dropped[c] = !restart || !i_filtered[c];

      if (parity_error[c]) begin
        count_nxt[c] = '0;
        seen_low_nxt[c] = seen_low_dropped[c];
        parity_nxt[c] = seen_low_dropped[c];
      end else begin
        count_nxt[c] = count_kept[c];
        seen_low_nxt[c] = seen_low_kept[c];
        parity_nxt[c] = ^{count_kept[c], seen_low_kept[c]};
      end
    end
  end

  assign newly = set & ~automask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      seen_low_r <= '1;
      parity_r <= '1;
    end else begin
      count_r <= count_nxt;
      seen_low_r <= seen_low_nxt;
      parity_r <= parity_nxt;
    end
  end

  // sticky mask bits, each copy kept from its own vote
  logic [2:0][NUM_CHANNELS-1:0] automask_vote;
  logic [2:0][NUM_CHANNELS-1:0] automask_d;

  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign automask_d[k] = (automask_vote[k] & ~i_clear) | set;
  end

  lia_tmr_reg #(
      .WIDTH(NUM_CHANNELS),
      .RESET_VALUE('0)
  ) u_automask (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(automask_d),
      .o_q(automask),
      .o_vote(automask_vote),
      // corrections of status bits are not configuration upsets
      /* verilator lint_off PINCONNECTEMPTY */
      .o_mismatch()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_automask = automask;

  // count of newly set bits in groups of 16 and sums of 6 groups, one adder level per cycle
  localparam int GROUP_CHANNELS = 16;
  localparam int NUM_GROUPS = (NUM_CHANNELS + GROUP_CHANNELS - 1) / GROUP_CHANNELS;
  localparam int SUM_GROUPS = 6;
  localparam int NUM_SUMS = (NUM_GROUPS + SUM_GROUPS - 1) / SUM_GROUPS;

  logic [NUM_GROUPS*GROUP_CHANNELS-1:0] newly_padded;
  logic [NUM_GROUPS-1:0][4:0] group_count_r;
  logic [NUM_SUMS*SUM_GROUPS-1:0][4:0] group_count;
  logic [NUM_SUMS-1:0][6:0] sum_count_r;
  logic [NUM_SUMS-1:0][6:0] sum_count;
  logic [NEWLY_MASKED_W-1:0] total_count_r;
  logic [NEWLY_MASKED_W-1:0] total_count;

  always_comb begin
    newly_padded = '0;
    newly_padded[NUM_CHANNELS-1:0] = newly;
    group_count = '0;
    group_count[NUM_GROUPS-1:0] = group_count_r;
    for (int s = 0; s < NUM_SUMS; s++) begin
      sum_count[s] = '0;
      for (int g = 0; g < SUM_GROUPS; g++) begin
        sum_count[s] = sum_count[s] + 7'(group_count[s*SUM_GROUPS+g]);
      end
    end
    total_count = '0;
    for (int s = 0; s < NUM_SUMS; s++) begin
      total_count = total_count + NEWLY_MASKED_W'(sum_count_r[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_count_r <= '0;
      sum_count_r   <= '0;
      total_count_r <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_count_r[g] <= 5'($countones(newly_padded[g*GROUP_CHANNELS+:GROUP_CHANNELS]));
      end
      sum_count_r   <= sum_count;
      total_count_r <= total_count;
    end
  end

  if (NUM_CHANNELS < 1 || NUM_CHANNELS >= 2 ** NEWLY_MASKED_W) begin : g_unsupported
    $error(
        "lia_input_automask: %0d channels overflow the %0d-bit count", NUM_CHANNELS, NEWLY_MASKED_W
    );
  end

  assign o_newly_masked = total_count_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (($past(
      automask
  ) & ~automask & ~$past(
      i_clear
  )) == '0));

  a_set_in_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !capture |-> (set == '0));

  a_parity_error_sets_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (set & parity_error) == '0);
`endif

endmodule
