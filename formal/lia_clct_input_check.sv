module lia_clct_input_check
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter int CHECKED = 2
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int HISTORY = 3;
  localparam int STAGES = 8;
  localparam int REMAINING_W = 4;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] DECODE_PHASE = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] LOAD_PHASE = PHASE_W'(4);

  // state codes of the decoder
  localparam logic [2:0] UNIT_IDLE = 3'd0;
  localparam logic [2:0] UNIT_START = 3'd1;
  localparam logic [2:0] UNIT_STRIP = 3'd2;
  localparam logic [2:0] UNIT_DONE = 3'd3;
  localparam logic [2:0] UNIT_HELD = 3'd4;
  localparam logic [2:0] UNIT_HELD_ZERO = 3'd5;

  // last cause of a hold, for the simulation's count
  localparam logic [2:0] CAUSE_RESET = 3'd0;
  localparam logic [2:0] CAUSE_DELAY = 3'd1;
  localparam logic [2:0] CAUSE_ENABLE = 3'd2;
  localparam logic [2:0] CAUSE_PHASE = 3'd3;
  localparam logic [2:0] CAUSE_SEVERAL = 3'd4;

  // time base
  logic [PHASE_W-1:0] phase_r;
  logic boundary;
  logic step;
  logic load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + PHASE_W'(1);
    end
  end

  assign boundary = (phase_r == LAST_PHASE);
  assign step = i_rst_n && (phase_r == DECODE_PHASE);
  assign load = i_rst_n && (phase_r == LOAD_PHASE);

  // settings hold within a bx, and each is free at the boundary when its gate is open
  cfeb_cfg_t cfeb_cfg_r;
  logic [CFEB_LINES-1:0] hot_mask_r;
  logic [CFEB_LINES-1:0] hot_mask_stage_r;
  logic [3:0] persistence_r;
  logic automask_enable_r;
  logic [15:0] automask_window_r;
  logic [5:0] hot_threshold_r;
  logic [CFEB_LINES-1:0] comparator;
  logic [CFEB_LINES-1:0] automask_clear;
  clct_cfg_t cfg;

  assign comparator = i_stim[CFEB_LINES-1:0];

  // the hot mask is drawn a cycle ahead because the stimulus is too narrow for all settings
  always_ff @(posedge i_clk) begin
    hot_mask_stage_r <= i_stim[127:80];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfeb_cfg_r <= i_stim[54:48];
      hot_mask_r <= i_stim[127:80];
      persistence_r <= i_stim[78:75];
      automask_enable_r <= i_stim[79];
      automask_window_r <= i_stim[95:80];
      hot_threshold_r <= i_stim[101:96];
    end else if (boundary) begin
      if (i_stim[58:55] == '0) begin
        cfeb_cfg_r.sample_phase <= i_stim[50:48];
      end
      if (i_stim[62:59] == '0) begin
        cfeb_cfg_r.bx_delay <= i_stim[53:51];
      end
      if (i_stim[67:63] == '0) begin
        cfeb_cfg_r.enable <= i_stim[54];
      end
      if (i_stim[70:68] == '0) begin
        hot_mask_r <= hot_mask_stage_r & {CFEB_LINES{i_stim[71]}};
      end
      if (i_stim[74:72] == '0) begin
        persistence_r <= i_stim[78:75];
        automask_enable_r <= i_stim[79];
        automask_window_r <= i_stim[95:80];
        hot_threshold_r <= i_stim[101:96];
      end
    end
  end

  assign automask_clear = (phase_r == '0 && i_stim[58:55] == '0) ? i_stim[127:80] : '0;

  always_comb begin
    cfg = CLCT_CFG_DEFAULT;
    cfg.persistence = persistence_r;
    cfg.automask_enable = automask_enable_r;
    cfg.automask_window = automask_window_r;
    cfg.hot_threshold = hot_threshold_r;
  end

  logic [NUM_LAYERS-1:0][CFEB_HALF_STRIPS-1:0] persist;
  logic [CFEB_LINES-1:0] automask;

  lia_clct_input #(
      .NUM_CFEBS(1)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_comparator(comparator),
      .i_cfg(cfg),
      .i_cfeb_cfg(cfeb_cfg_r),
      .i_hot_mask(hot_mask_r),
      .i_automask_clear(automask_clear),
      .o_persist(persist),
      .o_automask(automask),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_triads(),
      .o_transitions(),
      .o_newly_masked()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // checked lines, spread over the cfeb with the first and the last among them
  logic [CHECKED-1:0] line_comparator;
  logic [CHECKED-1:0] line_automask;
  logic [CHECKED-1:0] line_hot_mask;
  logic [CHECKED-1:0] done;
  logic [CHECKED-1:0] strip;
  logic [CHECKED-1:0] half_strip;
  logic [CHECKED-1:0][2:0] state;
  logic [CHECKED-1:0][DISTRIP_HALF_STRIPS-1:0] line_persist;
  logic [CHECKED-1:0][STAGES-1:0] delay_line;
  logic [CHECKED-1:0][HISTORY-1:0] mask_line;
  logic [CHECKED-1:0][DISTRIP_HALF_STRIPS-1:0][REMAINING_W-1:0] remaining;

  for (genvar k = 0; k < CHECKED; k++) begin : g_line
    localparam int LINE = (CHECKED == 1) ? 0 : k * (CFEB_LINES - 1) / (CHECKED - 1);
    localparam int LAYER = LINE / CFEB_DISTRIPS;
    localparam int DISTRIP = LINE % CFEB_DISTRIPS;

    assign line_comparator[k] = comparator[LINE];
    assign line_automask[k] = automask[LINE];
    assign line_hot_mask[k] = hot_mask_r[LINE];
    assign done[k] = u_dut.done[LINE];
    assign strip[k] = u_dut.strip[LINE];
    assign half_strip[k] = u_dut.half_strip[LINE];
    assign state[k] = 3'(u_dut.g_cfeb[0].u_triad.state_r[LINE]);
    for (genvar d = 0; d < STAGES; d++) begin : g_stage
      assign delay_line[k][d] = u_dut.g_cfeb[0].u_sample.delay_r[d][LINE];
    end
    for (genvar i = 0; i < HISTORY; i++) begin : g_mask
      assign mask_line[k][i] = u_dut.u_persist.mask_r[i][LINE];
    end
    assign remaining[k] = u_dut.u_persist.remaining_r[LINE];
    assign line_persist[k] = persist[LAYER][DISTRIP_HALF_STRIPS*DISTRIP+:DISTRIP_HALF_STRIPS];
  end

  // bits taken from the pins, one per bx at the sample phase in effect
  logic [CHECKED-1:0] taken_r;
  logic [CHECKED-1:0] taken;

  assign taken = (phase_r == cfeb_cfg_r.sample_phase) ? line_comparator : taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else begin
      taken_r <= taken;
    end
  end

  // entry d holds the bx taken d + 1 bx ago: its bits, whether it followed reset, and whether its
  // sample phase differs from that of the bx before
  logic [STAGES-1:0][CHECKED-1:0] taken_history_r;
  logic [STAGES-1:0] after_reset_r;
  logic [STAGES-1:0] phase_moved_r;
  logic [PHASE_W-1:0] previous_phase_r;
  logic [2:0] previous_delay_r;
  logic previous_enable_r;
  logic [CHECKED-1:0] previous_setting_mask_r;
  logic first_bx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_history_r <= '0;
      after_reset_r <= '0;
      phase_moved_r <= '0;
      previous_phase_r <= '0;
      previous_delay_r <= '0;
      previous_enable_r <= 1'b0;
      previous_setting_mask_r <= '0;
      first_bx_r <= 1'b1;
    end else if (boundary) begin
      taken_history_r <= {taken_history_r[STAGES-2:0], taken};
      after_reset_r <= {after_reset_r[STAGES-2:0], 1'b1};
      phase_moved_r <= {
        phase_moved_r[STAGES-2:0], !first_bx_r && (cfeb_cfg_r.sample_phase != previous_phase_r)
      };
      previous_phase_r <= cfeb_cfg_r.sample_phase;
      previous_delay_r <= cfeb_cfg_r.bx_delay;
      previous_enable_r <= cfeb_cfg_r.enable;
      previous_setting_mask_r <= line_hot_mask | {CHECKED{!cfeb_cfg_r.enable}};
      first_bx_r <= 1'b0;
    end
  end

  // aligned bit k - 1, read in bx k, and the events that hold the decoders from it
  logic [CHECKED-1:0] bits;
  logic bits_real;
  logic hold_delay;
  logic hold_enable;
  logic hold_phase;
  logic hold;

  assign bits = taken_history_r[cfeb_cfg_r.bx_delay];
  assign bits_real = after_reset_r[cfeb_cfg_r.bx_delay];
  assign hold_delay = !first_bx_r && (cfeb_cfg_r.bx_delay != previous_delay_r);
  assign hold_enable = !first_bx_r && (cfeb_cfg_r.enable != previous_enable_r);
  assign hold_phase = phase_moved_r[cfeb_cfg_r.bx_delay];
  assign hold = hold_delay || hold_enable || hold_phase;

  // reference decoders, held from reset
  logic [CHECKED-1:0] ref_held_r;
  logic [CHECKED-1:0] ref_zero_r;
  logic [CHECKED-1:0] ref_at_free_r;
  logic [CHECKED-1:0] ref_at_strip_r;
  logic [CHECKED-1:0] ref_at_half_strip_r;
  logic [CHECKED-1:0] ref_strip_r;
  logic [CHECKED-1:0] ref_emit_r;
  logic [CHECKED-1:0] ref_emit_strip_r;
  logic [CHECKED-1:0] ref_emit_half_strip_r;
  logic [CHECKED-1:0] ref_held;
  logic [CHECKED-1:0] ref_idle;
  logic [CHECKED-1:0] ref_released;
  logic [CHECKED-1:0] ref_reset_bit_free;

  lia_clct_triad_ref #(
      .WIDTH(CHECKED)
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
      .o_released(ref_released),
      .o_reset_bit_free(ref_reset_bit_free)
  );

  // last three aligned bits read, newest in entry 0, with whether each was read held or idle
  logic [HISTORY-1:0][CHECKED-1:0] bits_history_r;
  logic [HISTORY-1:0][CHECKED-1:0] held_history_r;
  logic [HISTORY-1:0][CHECKED-1:0] idle_history_r;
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

  // mask of each aligned bit read, with the automatic mask as it stands when the bit is read
  logic [HISTORY-1:0][CHECKED-1:0] mask_history_r;
  logic [HISTORY-1:0] enable_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_history_r   <= '0;
      enable_history_r <= '0;
    end else if (step) begin
      mask_history_r   <= {mask_history_r[HISTORY-2:0], previous_setting_mask_r | line_automask};
      enable_history_r <= {enable_history_r[HISTORY-2:0], previous_enable_r};
    end
  end

  // reference one-shots, loaded in bx j + 3 for the triad with aligned bx j
  logic [CHECKED-1:0][DISTRIP_HALF_STRIPS-1:0][REMAINING_W-1:0] ref_remaining_r;
  logic [CHECKED-1:0][DISTRIP_HALF_STRIPS-1:0] ref_persist;
  logic [REMAINING_W-1:0] length;
  logic persist_enable_r;

  assign length = (persistence_r == '0) ? REMAINING_W'(1) : persistence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_remaining_r  <= '0;
      persist_enable_r <= 1'b1;
    end else if (load) begin
      persist_enable_r <= enable_history_r[2];
      for (int c = 0; c < CHECKED; c++) begin
        for (int s = 0; s < DISTRIP_HALF_STRIPS; s++) begin
          if (mask_history_r[2][c]) begin
            ref_remaining_r[c][s] <= '0;
          end else if (ref_emit_r[c] && {ref_emit_strip_r[c], ref_emit_half_strip_r[c]} == 2'(s))
          begin
            ref_remaining_r[c][s] <= length;
          end else if (ref_remaining_r[c][s] != '0) begin
            ref_remaining_r[c][s] <= ref_remaining_r[c][s] - REMAINING_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CHECKED; c++) begin
      for (int s = 0; s < DISTRIP_HALF_STRIPS; s++) begin
        ref_persist[c][s] = (ref_remaining_r[c][s] != '0);
      end
    end
  end

  // properties of a hit raised in bx k, whose bits are aligned bits k - 3 to k - 1
  logic [CHECKED-1:0] hit_model;
  logic [CHECKED-1:0] hit_bits;
  logic [CHECKED-1:0] any_held;
  logic any_hold;
  logic [CHECKED-1:0] triad_complete;
  logic persist_model;
  logic disabled_quiet;

  always_comb begin
    any_hold = |hold_history_r;
    for (int c = 0; c < CHECKED; c++) begin
      hit_model[c] = (done[c] == ref_emit_r[c]) && (!done[c]
          || (strip[c] == ref_emit_strip_r[c] && half_strip[c] == ref_emit_half_strip_r[c]));
      hit_bits[c] = !done[c] || (bits_history_r[2][c] && real_history_r[2]
          && strip[c] == bits_history_r[1][c] && half_strip[c] == bits_history_r[0][c]);
      any_held[c] = held_history_r[0][c] || held_history_r[1][c] || held_history_r[2][c];
      triad_complete[c] = idle_history_r[2][c] && bits_history_r[2][c] && !hold_history_r[1]
          && !hold_history_r[0];
    end
    persist_model = (line_persist == ref_persist);
    disabled_quiet = persist_enable_r || (line_persist == '0);
  end

  // the unit's state for each reference state, which makes the proof inductive
  logic [CHECKED-1:0] free;
  logic [CHECKED-1:0] state_match;

  always_comb begin
    for (int c = 0; c < CHECKED; c++) begin
      free[c] = !ref_held_r[c] && real_history_r[0];
      case (state[c])
        UNIT_HELD: state_match[c] = ref_held_r[c] && !ref_zero_r[c];
        UNIT_HELD_ZERO: state_match[c] = ref_held_r[c] && ref_zero_r[c] && real_history_r[0];
        UNIT_START: state_match[c] = free[c] && ref_at_strip_r[c];
        UNIT_STRIP: begin
          state_match[c] = free[c] && ref_at_half_strip_r[c] && strip[c] == ref_strip_r[c];
        end
        UNIT_DONE: state_match[c] = free[c] && ref_at_free_r[c] && ref_emit_r[c];
        UNIT_IDLE: state_match[c] = free[c] && ref_at_free_r[c] && !ref_emit_r[c];
        default: state_match[c] = 1'b0;
      endcase
    end
  end

  // the delay line shifts in phase 2 and the reference history at the bx boundary
  logic line_match;

  always_comb begin
    line_match = 1'b1;
    for (int c = 0; c < CHECKED; c++) begin
      for (int d = 0; d < STAGES; d++) begin
        if (phase_r >= DECODE_PHASE) begin
          line_match &= delay_line[c][d] == taken_history_r[d][c];
        end else if (d < STAGES - 1) begin
          line_match &= delay_line[c][d] == taken_history_r[d+1][c];
        end
      end
      line_match &= remaining[c] == ref_remaining_r[c];
      for (int i = 0; i < HISTORY; i++) begin
        line_match &= mask_line[c][i] == mask_history_r[i][c];
      end
    end
    if (phase_r >= DECODE_PHASE) begin
      line_match &= u_dut.g_cfeb[0].u_sample.real_r == after_reset_r;
      line_match &= u_dut.g_cfeb[0].u_sample.changed_r == phase_moved_r;
    end else begin
      line_match &= u_dut.g_cfeb[0].u_sample.real_r[STAGES-2:0] == after_reset_r[STAGES-1:1];
      line_match &= u_dut.g_cfeb[0].u_sample.changed_r[STAGES-2:0] == phase_moved_r[STAGES-1:1];
    end
  end

  // last cause of a hold and releases, counted by the harness simulation
  logic [2:0] cause_r;
  logic [CHECKED-1:0] release_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_r <= CAUSE_RESET;
    end else if (step && hold) begin
      case ({hold_delay, hold_enable, hold_phase})
        3'b100: cause_r <= CAUSE_DELAY;
        3'b010: cause_r <= CAUSE_ENABLE;
        3'b001: cause_r <= CAUSE_PHASE;
        default: cause_r <= CAUSE_SEVERAL;
      endcase
    end
  end

  assign release_hold = step ? ref_released : '0;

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
      assert (hit_bits == '1);
      assert ((done & any_held) == '0);
      assert (!(any_hold && done != '0));
      assert ((triad_complete & ~done) == '0);
      assert (step -> (ref_reset_bit_free == '0));
      assert (persist_model);
      assert (disabled_quiet);
      assert (state_match == '1);
      assert (line_match);
    end
  end
`else
  a_input_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_model == '1);

  a_input_hit_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_bits == '1);

  a_input_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done & any_held) == '0);

  a_input_hold_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_hold |-> done == '0);

  a_input_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (triad_complete & ~done) == '0);

  a_input_reset_bits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> ref_reset_bit_free == '0);

  a_input_persist_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) persist_model);

  a_input_disabled_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disabled_quiet);

  a_input_state_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_match == '1);

  a_input_line_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_match);
`endif

endmodule
