module lia_clct_input
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter  int NUM_CFEBS       = 7,
    localparam int NUM_LINES       = CFEB_LINES * NUM_CFEBS,
    localparam int NUM_HALF_STRIPS = CFEB_HALF_STRIPS * NUM_CFEBS
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic      [       PHASE_W-1:0]                      i_phase,
    input  logic      [     NUM_LINES-1:0]                      i_comparator,
    // the shared configuration is read field by field
    /* verilator lint_off UNUSEDSIGNAL */
    input  clct_cfg_t                                           i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cfeb_cfg_t [     NUM_CFEBS-1:0]                      i_cfeb_cfg,
    input  logic      [     NUM_LINES-1:0]                      i_hot_mask,
    input  logic      [     NUM_LINES-1:0]                      i_automask_clear,
    output logic      [    NUM_LAYERS-1:0][NUM_HALF_STRIPS-1:0] o_persist,
    output logic      [     NUM_LINES-1:0]                      o_automask,
    output logic      [     NUM_CFEBS-1:0][  TRIAD_COUNT_W-1:0] o_triads,
    output logic      [     NUM_CFEBS-1:0][         PHASES-1:0] o_transitions,
    output logic      [NEWLY_MASKED_W-1:0]                      o_newly_masked
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] DECODE_PHASE = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] AUTOMASK_PHASE = PHASE_W'(4);
  localparam logic [14:0] HALF_WINDOW_DEFAULT = CLCT_CFG_DEFAULT.automask_window[15:1];

  // settings of the previous bx
  logic [NUM_CFEBS-1:0][BX_DELAY_W-1:0] delay_previous_r;
  logic [NUM_CFEBS-1:0] enable_previous_r;
  logic [NUM_CFEBS-1:0] hold_r;
  logic [NUM_LINES-1:0] setting_mask_r;
  logic [NUM_LINES-1:0] setting_mask;

  always_comb begin
    for (int f = 0; f < NUM_CFEBS; f++) begin
      setting_mask[f*CFEB_LINES+:CFEB_LINES] = i_hot_mask[f*CFEB_LINES+:CFEB_LINES]
          | {CFEB_LINES{!i_cfeb_cfg[f].enable}};
    end
  end

  // bit k - 1 is read in phase 3 of bx k, while hold_r compares bx k with bx k - 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_previous_r <= {NUM_CFEBS{CFEB_CFG_DEFAULT.bx_delay}};
      enable_previous_r <= {NUM_CFEBS{CFEB_CFG_DEFAULT.enable}};
      hold_r <= '0;
      setting_mask_r <= '0;
    end else begin
      for (int f = 0; f < NUM_CFEBS; f++) begin
        hold_r[f] <= (i_cfeb_cfg[f].bx_delay != delay_previous_r[f])
            || (i_cfeb_cfg[f].enable != enable_previous_r[f]);
      end
      if (i_phase == LAST_PHASE) begin
        for (int f = 0; f < NUM_CFEBS; f++) begin
          delay_previous_r[f]  <= i_cfeb_cfg[f].bx_delay;
          enable_previous_r[f] <= i_cfeb_cfg[f].enable;
        end
        setting_mask_r <= setting_mask;
      end
    end
  end

  // sampling, delay and decoders per cfeb
  logic [NUM_LINES-1:0] bits;
  logic [NUM_CFEBS-1:0] bits_real;
  logic [NUM_CFEBS-1:0] phase_changed;
  logic [NUM_LINES-1:0] start;
  logic [NUM_LINES-1:0] done;
  logic [NUM_LINES-1:0] strip;
  logic [NUM_LINES-1:0] half_strip;

  for (genvar f = 0; f < NUM_CFEBS; f++) begin : g_cfeb
    lia_clct_input_sample #(
        .WIDTH(CFEB_LINES)
    ) u_sample (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_comparator(i_comparator[f*CFEB_LINES+:CFEB_LINES]),
        .i_phase(i_phase),
        .i_sample_phase(i_cfeb_cfg[f].sample_phase),
        .i_bx_delay(i_cfeb_cfg[f].bx_delay),
        .o_bits(bits[f*CFEB_LINES+:CFEB_LINES]),
        .o_real(bits_real[f]),
        .o_phase_changed(phase_changed[f]),
        .o_transitions(o_transitions[f])
    );

    lia_clct_triad #(
        .WIDTH(CFEB_LINES)
    ) u_triad (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_phase(i_phase),
        .i_bits(bits[f*CFEB_LINES+:CFEB_LINES]),
        .i_real(bits_real[f]),
        .i_hold(hold_r[f] || phase_changed[f]),
        .o_start(start[f*CFEB_LINES+:CFEB_LINES]),
        .o_done(done[f*CFEB_LINES+:CFEB_LINES]),
        .o_strip(strip[f*CFEB_LINES+:CFEB_LINES]),
        .o_half_strip(half_strip[f*CFEB_LINES+:CFEB_LINES]),
        .o_triads(o_triads[f])
    );
  end

  // automatic mask
  logic [14:0] half_window;
  logic [NUM_LINES-1:0] automask;
  logic [NUM_LINES-1:0] stuck_level;

  assign half_window = (i_cfg.automask_window[15:1] == '0) ? 15'd1 : i_cfg.automask_window[15:1];

  // the stuck detector ORs in every cycle, so each aligned bit is shown in its decode cycle alone
  assign stuck_level = (i_phase == DECODE_PHASE) ? bits : '1;

  lia_input_automask #(
      .NUM_CHANNELS(NUM_LINES),
      .NEWLY_MASKED_W(NEWLY_MASKED_W),
      .CAPTURE_PHASE(AUTOMASK_PHASE),
      .HALF_WINDOW_DEFAULT(HALF_WINDOW_DEFAULT)
  ) u_automask (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_enable(i_cfg.automask_enable),
      .i_half_window(half_window),
      .i_hot_threshold(i_cfg.hot_threshold),
      .i_filtered(stuck_level),
      .i_edges(start),
      .i_clear(i_automask_clear),
      .o_automask(automask),
      .o_newly_masked(o_newly_masked)
  );

  assign o_automask = automask;

  // one-shots
  lia_clct_input_persist #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_persist (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_mask(setting_mask_r | automask),
      .i_done(done),
      .i_strip(strip),
      .i_half_strip(half_strip),
      .i_persistence(i_cfg.persistence),
      .o_persist(o_persist)
  );

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_clear_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_automask_clear != '0) |-> (i_phase
      == '0));

  a_cfeb_cfg_at_bx_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      (i_phase != '0) |-> $stable(
      i_cfeb_cfg
  ));
`endif

endmodule
