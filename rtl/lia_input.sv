module lia_input
  import lia_pkg::*;
#(
    parameter  int NUM_SLICES   = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_GROUPS   = NUM_SLICES * NUM_LAYERS
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic          [NUM_CHANNELS-1:0]      i_wire,
    input  logic          [     PHASE_W-1:0]      i_phase,
    // the shared structs are read field by field
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_rec_t                               i_bx_rec,
    input  cfg_t                                  i_cfg,
    input  cmd_t                                  i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NUM_CHANNELS-1:0]      i_hot_mask,
    input  logic          [NUM_CHANNELS-1:0]      i_inject_pattern,
    input  logic          [  NUM_GROUPS-1:0][2:0] i_phase_delay,
    input  logic          [NUM_CHANNELS-1:0]      i_automask_clear,
    output logic          [NUM_CHANNELS-1:0]      o_hits,
    output logic          [NUM_CHANNELS-1:0]      o_raw_edges,
    output logic          [NUM_CHANNELS-1:0]      o_stretched,
    output logic          [NUM_CHANNELS-1:0]      o_automask,
    output input_events_t                         o_events
);

  // clamped settings
  logic [ 3:0] filter_width;
  logic [ 7:0] width_ok;
  logic [ 1:0] lockout;
  logic [14:0] half_window;

  assign filter_width = (i_cfg.filter_width == '0) ? 4'd1 :
      (i_cfg.filter_width > 4'd8) ? 4'd8 : i_cfg.filter_width;
  assign lockout = (i_cfg.lockout == '0) ? 2'd1 : i_cfg.lockout;
  assign half_window = (i_cfg.automask_window[15:1] == '0) ? 15'd1 : i_cfg.automask_window[15:1];

  // width_ok[k]: a run of k earlier high samples plus the current one passes
  always_comb begin
    for (int k = 0; k < 8; k++) begin
      width_ok[k] = (4'(k + 1) >= filter_width);
    end
  end

  // The front end takes delayed sample a through the phase delay in cycle a + 2 and the filter in
  // cycle a + 3, so both settings are delayed to match, and a change in BX B acts from sample 8B.
  localparam int DELAY_STAGES = 2;
  localparam int WIDTH_STAGES = 3;

  logic [DELAY_STAGES-1:0][NUM_GROUPS-1:0][2:0] phase_delay_r;
  logic [WIDTH_STAGES-1:0][7:0] width_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_delay_r <= {DELAY_STAGES{i_phase_delay}};
      width_ok_r <= {WIDTH_STAGES{width_ok}};
    end else begin
      phase_delay_r <= {phase_delay_r[DELAY_STAGES-2:0], i_phase_delay};
      width_ok_r <= {width_ok_r[WIDTH_STAGES-2:0], width_ok};
    end
  end

  // front end per 16-channel group
  logic [NUM_CHANNELS-1:0] filtered;
  logic [NUM_CHANNELS-1:0] edges;
  logic [NUM_CHANNELS-1:0] qualified;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    lia_input_front #(
        .WIDTH(GROUP_CHANNELS)
    ) u_front (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_wire(i_wire[g*GROUP_CHANNELS+:GROUP_CHANNELS]),
        .i_phase(i_phase),
        .i_delay(phase_delay_r[DELAY_STAGES-1][g]),
        .i_width_ok(width_ok_r[WIDTH_STAGES-1]),
        .i_lockout(lockout),
        .o_filtered(filtered[g*GROUP_CHANNELS+:GROUP_CHANNELS]),
        .o_edges(edges[g*GROUP_CHANNELS+:GROUP_CHANNELS]),
        .o_qualified(qualified[g*GROUP_CHANNELS+:GROUP_CHANNELS])
    );
  end

  // injector
  logic fire;
  logic [NUM_CHANNELS-1:0] pattern;

  lia_input_inject #(
      .NUM_SLICES(NUM_SLICES)
  ) u_inject (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_test_pulse(i_bx_rec.test_pulse),
      .i_fire(i_cmd.inject_fire),
      .i_mode(i_cfg.inject_mode),
      .i_on_test_pulse(i_cfg.inject_on_test_pulse),
      .i_key(i_cfg.inject_key),
      .i_slices(i_cfg.inject_slices),
      .i_delay(i_cfg.inject_delay),
      .i_pattern(i_inject_pattern),
      .o_fire(fire),
      .o_pattern(pattern)
  );

  // automatic mask
  logic [NUM_CHANNELS-1:0] automask;
  logic [9:0] newly_masked;

  lia_input_automask #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CAPTURE_PHASE(3'd4),
      .HALF_WINDOW_DEFAULT(15'(CFG_DEFAULT.automask_window >> 1))
  ) u_automask (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_enable(i_cfg.automask_enable),
      .i_half_window(half_window),
      .i_hot_threshold(i_cfg.hot_threshold),
      .i_filtered(filtered),
      .i_edges(edges),
      .i_clear(i_automask_clear),
      .o_automask(automask),
      .o_newly_masked(newly_masked)
  );

  // mask, capture and one-shots
  logic [NUM_CHANNELS-1:0] mask;

  assign mask = i_hot_mask | {NUM_CHANNELS{i_cfg.mask_all}} | automask;

  lia_input_capture #(
      .NUM_SLICES(NUM_SLICES)
  ) u_capture (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_edges(edges),
      .i_qualified(qualified),
      .i_fire(fire),
      .i_pattern(pattern),
      .i_mask(mask),
      .i_stretch(i_cfg.stretch),
      .o_hits(o_hits),
      .o_raw_edges(o_raw_edges),
      .o_stretched(o_stretched)
  );

  assign o_automask = automask;
  assign o_events.automasked = newly_masked;

endmodule
