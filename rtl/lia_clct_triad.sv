module lia_clct_triad
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter  int WIDTH   = CFEB_LINES,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [PHASE_W-1:0] i_phase,
    input  logic [  WIDTH-1:0] i_bits,
    input  logic               i_real,
    input  logic               i_hold,
    output logic [  WIDTH-1:0] o_start,
    output logic [  WIDTH-1:0] o_done,
    output logic [  WIDTH-1:0] o_strip,
    output logic [  WIDTH-1:0] o_half_strip,
    output logic [COUNT_W-1:0] o_triads
);

  localparam logic [PHASE_W-1:0] DECODE_PHASE = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] COUNT_PHASE = PHASE_W'(4);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_START,
    STATE_STRIP,
    STATE_DONE,
    STATE_HELD,
    STATE_HELD_ZERO
  } state_e;

  state_e [WIDTH-1:0] state_r;
  state_e [WIDTH-1:0] current;
  state_e [WIDTH-1:0] state_nxt;
  logic [WIDTH-1:0] strip_r;
  logic [WIDTH-1:0] half_strip_r;
  logic [WIDTH-1:0] done;
  logic [COUNT_W-1:0] triads_r;
  logic decode;

  assign decode = (i_phase == DECODE_PHASE);

  // a hold replaces the state for the bit being read
  always_comb begin
    for (int c = 0; c < WIDTH; c++) begin
      current[c] = i_hold ? STATE_HELD : state_r[c];
      case (current[c])
        STATE_IDLE, STATE_DONE: state_nxt[c] = i_bits[c] ? STATE_START : STATE_IDLE;
        STATE_START: state_nxt[c] = STATE_STRIP;
        STATE_STRIP: state_nxt[c] = STATE_DONE;
        STATE_HELD_ZERO: begin
          if (i_bits[c]) begin
            state_nxt[c] = STATE_HELD;
          end else begin
            state_nxt[c] = i_real ? STATE_IDLE : STATE_HELD_ZERO;
          end
        end
        default: state_nxt[c] = (i_real && !i_bits[c]) ? STATE_HELD_ZERO : STATE_HELD;
      endcase
    end
  end

  // decoders
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {WIDTH{STATE_HELD}};
      strip_r <= '0;
      half_strip_r <= '0;
    end else if (decode) begin
      state_r <= state_nxt;
      for (int c = 0; c < WIDTH; c++) begin
        if (current[c] == STATE_START) begin
          strip_r[c] <= i_bits[c];
        end
        if (current[c] == STATE_STRIP) begin
          half_strip_r[c] <= i_bits[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < WIDTH; c++) begin
      o_start[c] = (state_r[c] == STATE_START);
      done[c] = (state_r[c] == STATE_DONE);
    end
  end

  assign o_done = done;
  assign o_strip = strip_r;
  assign o_half_strip = half_strip_r;

  // triads of the bx, masked or not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      triads_r <= '0;
    end else begin
      triads_r <= (i_phase == COUNT_PHASE) ? COUNT_W'($countones(done)) : '0;
    end
  end

  assign o_triads = triads_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  logic [WIDTH-1:0] enter_done;
  logic [WIDTH-1:0] enter_strip;
  logic [WIDTH-1:0] enter_start;
  logic [WIDTH-1:0] release_hold;
  logic [WIDTH-1:0] start_ok;
  logic [WIDTH-1:0] release_ok;
  logic [WIDTH-1:0] not_held;
  logic [WIDTH-1:0] from_strip;
  logic [WIDTH-1:0] from_start;

  always_comb begin
    for (int c = 0; c < WIDTH; c++) begin
      enter_done[c] = (state_nxt[c] == STATE_DONE);
      enter_strip[c] = (state_nxt[c] == STATE_STRIP);
      enter_start[c] = (state_nxt[c] == STATE_START);
      release_hold[c] = (current[c] inside {STATE_HELD, STATE_HELD_ZERO})
          && !(state_nxt[c] inside {STATE_HELD, STATE_HELD_ZERO});
      start_ok[c] = (current[c] inside {STATE_IDLE, STATE_DONE}) && i_bits[c] && i_real;
      release_ok[c] = (current[c] == STATE_HELD_ZERO) && (state_nxt[c] == STATE_IDLE)
          && i_real && !i_bits[c];
      not_held[c] = !(current[c] inside {STATE_HELD, STATE_HELD_ZERO});
      from_strip[c] = (current[c] == STATE_STRIP);
      from_start[c] = (current[c] == STATE_START);
    end
  end

  // a triad is emitted only after a start and its strip bit
  a_done_after_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode |-> (enter_done & ~from_strip)
      == '0);

  a_strip_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode |-> (enter_strip & ~from_start)
      == '0);

  a_start_is_real_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode |-> (enter_start & ~start_ok) == '0);

  a_release_after_two_real_zeros :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode |-> (release_hold & ~release_ok)
      == '0);

  a_reset_bits_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (decode && !i_real) |-> (not_held == '0));

  a_state_changes_at_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (state_r != $past(
      state_r
  )) |-> ($past(
      i_phase
  ) == DECODE_PHASE));

  a_triads_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (triads_r != '0) |-> ($past(
      i_phase
  ) == COUNT_PHASE));
`endif

endmodule
