module lia_clct_triad_ref #(
    parameter int WIDTH = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_step,
    input  logic             i_hold,
    input  logic [WIDTH-1:0] i_bits,
    input  logic             i_real,
    output logic [WIDTH-1:0] o_held_r,
    output logic [WIDTH-1:0] o_zero_r,
    output logic [WIDTH-1:0] o_at_free_r,
    output logic [WIDTH-1:0] o_at_strip_r,
    output logic [WIDTH-1:0] o_at_half_strip_r,
    output logic [WIDTH-1:0] o_strip_r,
    output logic [WIDTH-1:0] o_emit_r,
    output logic [WIDTH-1:0] o_emit_strip_r,
    output logic [WIDTH-1:0] o_emit_half_strip_r,
    output logic [WIDTH-1:0] o_held,
    output logic [WIDTH-1:0] o_idle,
    output logic [WIDTH-1:0] o_released,
    output logic [WIDTH-1:0] o_reset_bit_free
);

  typedef enum logic [1:0] {
    POSITION_FREE,
    POSITION_STRIP,
    POSITION_HALF_STRIP
  } position_e;

  logic [WIDTH-1:0] held_r;
  logic [WIDTH-1:0] zero_r;
  position_e [WIDTH-1:0] position_r;
  logic [WIDTH-1:0] strip_r;
  logic [WIDTH-1:0] emit_r;
  logic [WIDTH-1:0] emit_strip_r;
  logic [WIDTH-1:0] emit_half_strip_r;
  logic [WIDTH-1:0] held;
  logic [WIDTH-1:0] zero;
  logic [WIDTH-1:0] held_nxt;
  logic [WIDTH-1:0] zero_nxt;
  position_e [WIDTH-1:0] position_nxt;
  logic [WIDTH-1:0] emit;

  always_comb begin
    for (int c = 0; c < WIDTH; c++) begin
      held[c] = i_hold || held_r[c];
      zero[c] = !i_hold && zero_r[c];
      held_nxt[c] = held[c];
      zero_nxt[c] = zero[c];
      position_nxt[c] = i_hold ? POSITION_FREE : position_r[c];
      emit[c] = 1'b0;

      if (held[c]) begin
        // a reset bit neither counts as a zero nor ends a run of zeros
        if (i_real && i_bits[c]) begin
          zero_nxt[c] = 1'b0;
        end else if (i_real && zero[c]) begin
          held_nxt[c] = 1'b0;
          zero_nxt[c] = 1'b0;
        end else if (i_real) begin
          zero_nxt[c] = 1'b1;
        end
      end else begin
        case (position_r[c])
          POSITION_STRIP: position_nxt[c] = POSITION_HALF_STRIP;
          POSITION_HALF_STRIP: begin
            position_nxt[c] = POSITION_FREE;
            emit[c] = 1'b1;
          end
          default: position_nxt[c] = i_bits[c] ? POSITION_STRIP : POSITION_FREE;
        endcase
      end
    end
  end

  // held from reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '1;
      zero_r <= '0;
      position_r <= {WIDTH{POSITION_FREE}};
      strip_r <= '0;
      emit_r <= '0;
      emit_strip_r <= '0;
      emit_half_strip_r <= '0;
    end else if (i_step) begin
      held_r <= held_nxt;
      zero_r <= zero_nxt;
      position_r <= position_nxt;
      emit_r <= emit;
      for (int c = 0; c < WIDTH; c++) begin
        if (!held[c] && position_r[c] == POSITION_STRIP) begin
          strip_r[c] <= i_bits[c];
        end
        if (emit[c]) begin
          emit_strip_r[c] <= strip_r[c];
          emit_half_strip_r[c] <= i_bits[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < WIDTH; c++) begin
      o_at_free_r[c] = (position_r[c] == POSITION_FREE);
      o_at_strip_r[c] = (position_r[c] == POSITION_STRIP);
      o_at_half_strip_r[c] = (position_r[c] == POSITION_HALF_STRIP);
      o_idle[c] = !held[c] && (position_r[c] == POSITION_FREE);
      o_reset_bit_free[c] = !held[c] && !i_real;
    end
  end

  assign o_held_r = held_r;
  assign o_zero_r = zero_r;
  assign o_strip_r = strip_r;
  assign o_emit_r = emit_r;
  assign o_emit_strip_r = emit_strip_r;
  assign o_emit_half_strip_r = emit_half_strip_r;
  assign o_held = held;
  assign o_released = held & ~held_nxt;

endmodule
