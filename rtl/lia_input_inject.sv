module lia_input_inject
  import lia_pkg::*;
#(
    parameter  int NUM_SLICES   = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_KEYS     = NUM_SLICES * SLICE_WIRE_GROUPS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic         [     PHASE_W-1:0] i_phase,
    input  logic                            i_test_pulse,
    input  logic                            i_fire,
    input  inject_mode_e                    i_mode,
    input  logic                            i_on_test_pulse,
    input  logic         [             3:0] i_key,
    input  logic         [  MAX_SLICES-1:0] i_slices,
    input  logic         [             7:0] i_delay,
    input  logic         [NUM_CHANNELS-1:0] i_pattern,
    output logic                            o_fire,
    output logic         [NUM_CHANNELS-1:0] o_pattern
);

  localparam logic [PHASE_W-1:0] CAPTURE_PHASE = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] ARM_PHASE = PHASE_W'(3);
  localparam int COUNT_W = 9;

  // layer offsets of the collision track, stored with +2 bias
  localparam int COLLISION_OFFSET[NUM_LAYERS] = '{0, 1, 2, 2, 3, 4};

  logic capture;
  logic waiting_r;
  logic [COUNT_W-1:0] count_r;
  logic fire_r;
  logic test_fire;

  assign capture   = (i_phase == CAPTURE_PHASE);
  assign test_fire = capture && i_test_pulse && i_on_test_pulse && (i_mode != INJECT_OFF);

  // countdown in capture phases; a register fire in phase 0 of bx k first meets the
  // captures of bx k-1 and bx k, so it waits two more than a test pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      count_r <= '0;
      fire_r <= 1'b0;
    end else begin
      fire_r <= (i_phase == ARM_PHASE) && waiting_r && (count_r == '0) && (i_mode != INJECT_OFF);
      if (i_fire) begin
        waiting_r <= 1'b1;
        count_r   <= COUNT_W'(i_delay) + COUNT_W'(2);
      end else if (test_fire) begin
        waiting_r <= 1'b1;
        count_r   <= COUNT_W'(i_delay);
      end else if (capture && waiting_r) begin
        if (count_r == '0) begin
          waiting_r <= 1'b0;
        end else begin
          count_r <= count_r - COUNT_W'(1);
        end
      end
    end
  end

  assign o_fire = fire_r;

  // built-in tracks
  logic [SLICE_WIRE_GROUPS-1:0] key_select;
  logic [NUM_CHANNELS-1:0] collision_track;
  logic [NUM_CHANNELS-1:0] accel_track;

  always_comb begin
    for (int i = 0; i < SLICE_WIRE_GROUPS; i++) begin
      key_select[i] = (i_key == 4'(i));
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_track
    localparam int SLICE = c / SLICE_CHANNELS;
    localparam int LAYER = (c % SLICE_CHANNELS) / SLICE_WIRE_GROUPS;
    localparam int WIRE_GROUP = SLICE * SLICE_WIRE_GROUPS + c % SLICE_WIRE_GROUPS;
    localparam int COLLISION_KEY = WIRE_GROUP + 2 - COLLISION_OFFSET[LAYER];

    if (COLLISION_KEY >= 0 && COLLISION_KEY < NUM_KEYS) begin : g_collision
      assign collision_track[c] = key_select[COLLISION_KEY%SLICE_WIRE_GROUPS]
          && i_slices[COLLISION_KEY/SLICE_WIRE_GROUPS];
    end else begin : g_outside
      assign collision_track[c] = 1'b0;
    end

    assign accel_track[c] = key_select[WIRE_GROUP%SLICE_WIRE_GROUPS]
        && i_slices[WIRE_GROUP/SLICE_WIRE_GROUPS];
  end

  always_comb begin
    case (i_mode)
      INJECT_COLLISION: o_pattern = collision_track;
      INJECT_ACCEL: o_pattern = accel_track;
      INJECT_PATTERN: o_pattern = i_pattern;
      default: o_pattern = '0;
    endcase
  end

`ifndef SYNTHESIS
  a_fire_in_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fire |-> capture);

  a_register_fire_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire |-> (i_phase == '0));
`endif

endmodule
