module lia_clct_triad_check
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

  localparam int WIDTH = 2;
  localparam int COUNT_W = $clog2(WIDTH + 1);
  localparam int HISTORY = 3;
  localparam logic [PHASE_W-1:0] DECODE_PHASE = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] COUNT_PHASE = PHASE_W'(4);

  // state codes of the unit
  localparam logic [2:0] UNIT_IDLE = 3'd0;
  localparam logic [2:0] UNIT_START = 3'd1;
  localparam logic [2:0] UNIT_STRIP = 3'd2;
  localparam logic [2:0] UNIT_DONE = 3'd3;
  localparam logic [2:0] UNIT_HELD = 3'd4;
  localparam logic [2:0] UNIT_HELD_ZERO = 3'd5;

  // environment
  logic [PHASE_W-1:0] phase;
  logic [WIDTH-1:0] bits;
  logic hold;
  logic bits_real;
  logic real_r;
  logic step;

  // the phase is free in every cycle, which covers the phase counter
  assign phase = i_stim[2:0];
  assign bits = i_stim[3+:WIDTH];
  assign hold = (i_stim[11:8] == '0);

  // real bits form a prefix of the stream after reset, and only a hold can start a new one
  assign bits_real = hold ? i_stim[12] : (real_r || i_stim[12]);
  assign step = i_rst_n && (phase == DECODE_PHASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      real_r <= 1'b0;
    end else if (step) begin
      real_r <= bits_real;
    end
  end

  logic [  WIDTH-1:0] start;
  logic [  WIDTH-1:0] done;
  logic [  WIDTH-1:0] strip;
  logic [  WIDTH-1:0] half_strip;
  logic [COUNT_W-1:0] triads;

  lia_clct_triad #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase),
      .i_bits(bits),
      .i_real(bits_real),
      .i_hold(hold),
      .o_start(start),
      .o_done(done),
      .o_strip(strip),
      .o_half_strip(half_strip),
      .o_triads(triads)
  );

  // reference decoders
  logic [WIDTH-1:0] ref_held_r;
  logic [WIDTH-1:0] ref_zero_r;
  logic [WIDTH-1:0] ref_at_free_r;
  logic [WIDTH-1:0] ref_at_strip_r;
  logic [WIDTH-1:0] ref_at_half_strip_r;
  logic [WIDTH-1:0] ref_strip_r;
  logic [WIDTH-1:0] ref_emit_r;
  logic [WIDTH-1:0] ref_emit_strip_r;
  logic [WIDTH-1:0] ref_emit_half_strip_r;
  logic [WIDTH-1:0] ref_held;
  logic [WIDTH-1:0] ref_idle;
  logic [WIDTH-1:0] ref_reset_bit_free;

  lia_clct_triad_ref #(
      .WIDTH(WIDTH)
  ) u_ref (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_step(step),
      .i_hold(hold),
      .i_bits(bits),
      .i_real(bits_real),
      .o_held_r(ref_held_r),
      .o_zero_r(ref_zero_r),
      .o_at_free_r(ref_at_free_r),
      .o_at_strip_r(ref_at_strip_r),
      .o_at_half_strip_r(ref_at_half_strip_r),
      .o_strip_r(ref_strip_r),
      .o_emit_r(ref_emit_r),
      .o_emit_strip_r(ref_emit_strip_r),
      .o_emit_half_strip_r(ref_emit_half_strip_r),
      .o_held(ref_held),
      .o_idle(ref_idle),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_released(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_reset_bit_free(ref_reset_bit_free)
  );

  // triads of the bx
  logic [COUNT_W-1:0] ref_triads_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_triads_r <= '0;
    end else begin
      ref_triads_r <= (phase == COUNT_PHASE) ? COUNT_W'($countones(ref_emit_r)) : '0;
    end
  end

  // last three bits read, newest in entry 0, with whether each was read held or idle
  logic [HISTORY-1:0][WIDTH-1:0] bits_history_r;
  logic [HISTORY-1:0][WIDTH-1:0] held_history_r;
  logic [HISTORY-1:0][WIDTH-1:0] idle_history_r;
  logic [HISTORY-1:0] real_history_r;
  logic [HISTORY-1:0] hold_history_r;

  // a reset counts as a hold on every bit before the first one read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_history_r <= '0;
      held_history_r <= '1;
      idle_history_r <= '0;
      real_history_r <= '0;
      hold_history_r <= '1;
    end else if (step) begin
      bits_history_r <= {bits_history_r[HISTORY-2:0], bits};
      held_history_r <= {held_history_r[HISTORY-2:0], ref_held};
      idle_history_r <= {idle_history_r[HISTORY-2:0], ref_idle};
      real_history_r <= {real_history_r[HISTORY-2:0], bits_real};
      hold_history_r <= {hold_history_r[HISTORY-2:0], hold};
    end
  end

  // properties of the bits of a hit dated j, read two steps ago
  logic [WIDTH-1:0] start_bit_ok;
  logic [WIDTH-1:0] any_held;
  logic any_hold;
  logic [WIDTH-1:0] triad_complete;
  logic [WIDTH-1:0] start_model;
  logic [WIDTH-1:0] hit_model;

  always_comb begin
    any_hold = |hold_history_r;
    for (int c = 0; c < WIDTH; c++) begin
      start_bit_ok[c] = bits_history_r[2][c] && real_history_r[2];
      any_held[c] = held_history_r[0][c] || held_history_r[1][c] || held_history_r[2][c];
      triad_complete[c] = idle_history_r[2][c] && bits_history_r[2][c] && !hold_history_r[1]
          && !hold_history_r[0];
      start_model[c] = (start[c] == (!ref_held_r[c] && ref_at_strip_r[c]));
      hit_model[c] = (done[c] == ref_emit_r[c]) && (!done[c]
          || (strip[c] == ref_emit_strip_r[c] && half_strip[c] == ref_emit_half_strip_r[c]));
    end
  end

  // the unit's state for each reference state, which makes the proof inductive
  logic [WIDTH-1:0] free;
  logic [WIDTH-1:0] state_match;

  always_comb begin
    for (int c = 0; c < WIDTH; c++) begin
      free[c] = !ref_held_r[c] && real_r;
      case (3'(u_dut.state_r[c]))
        UNIT_HELD: state_match[c] = ref_held_r[c] && !ref_zero_r[c];
        UNIT_HELD_ZERO: state_match[c] = ref_held_r[c] && ref_zero_r[c] && real_r;
        UNIT_START: state_match[c] = free[c] && ref_at_strip_r[c];
        UNIT_STRIP: begin
          state_match[c] = free[c] && ref_at_half_strip_r[c] && u_dut.strip_r[c] == ref_strip_r[c];
        end
        UNIT_DONE: state_match[c] = free[c] && ref_at_free_r[c] && ref_emit_r[c];
        UNIT_IDLE: state_match[c] = free[c] && ref_at_free_r[c] && !ref_emit_r[c];
        default: state_match[c] = 1'b0;
      endcase
    end
  end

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
      assert (hit_model == '1);
      assert (start_model == '1);
      assert (triads == ref_triads_r);
      assert ((done & ~start_bit_ok) == '0);
      assert ((done & any_held) == '0);
      assert (!(any_hold && done != '0));
      assert ((triad_complete & ~done) == '0);
      assert (step -> (ref_reset_bit_free == '0));
      assert (state_match == '1);
    end
  end
`else
  a_triad_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_model == '1);

  a_triad_start_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_model == '1);

  a_triad_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) triads == ref_triads_r);

  a_triad_start_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done & ~start_bit_ok) == '0);

  a_triad_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done & any_held) == '0);

  a_triad_hold_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_hold |-> done == '0);

  a_triad_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (triad_complete & ~done) == '0);

  a_triad_reset_bits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> ref_reset_bit_free == '0);

  a_triad_state_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_match == '1);
`endif

endmodule
