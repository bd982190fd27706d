module lia_cfg_read
  import lia_cfg_fast_pkg::*;
  import lia_pkg::*;
  import lia_reg_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_GROUPS = NUM_SLICES * NUM_LAYERS,
    localparam int SLOT_W = $clog2(SPY_BX),
    localparam int WORD_W = 5
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_rd_req,
    input  logic      [            15:0]       i_rd_addr,
    output logic                               o_rd_valid,
    output logic      [            31:0]       o_rd_data,
    // sources, the fast control fields of i_cfg are read from i_fast
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fast_cfg_t                          i_fast,
    input  logic      [            31:0]       i_scratch,
    input  logic      [            31:0]       i_status,
    input  logic      [            31:0]       i_spy_status,
    input  logic      [NUM_CHANNELS-1:0]       i_hot_mask,
    input  logic      [NUM_CHANNELS-1:0]       i_inject_pattern,
    input  logic      [  NUM_GROUPS-1:0][ 2:0] i_phase_delay,
    input  logic      [NUM_CHANNELS-1:0]       i_automask,
    input  logic      [            31:0][31:0] i_counts,
    // spy words
    output logic                               o_spy_rd_req,
    output logic      [      SLOT_W-1:0]       o_spy_rd_slot,
    output logic      [      WORD_W-1:0]       o_spy_rd_word,
    input  logic                               i_spy_rd_valid,
    input  logic      [            31:0]       i_spy_rd_data
);

  localparam int MASK_WORDS = NUM_CHANNELS / 32;
  localparam int DELAY_WORD_BITS = LIA_PHASE_DELAY_GROUPS_PER_WORD * LIA_PHASE_DELAY_BITS;
  localparam int DELAY_WORDS = (NUM_GROUPS + LIA_PHASE_DELAY_GROUPS_PER_WORD - 1) /
      LIA_PHASE_DELAY_GROUPS_PER_WORD;
  localparam int ARRAY_SHIFT = 6;
  localparam int COUNT_SHIFT = 5;
  localparam int SPY_SHIFT = 9;

  typedef enum logic [2:0] {
    AREA_NONE     = 3'd0,
    AREA_CONTROL  = 3'd1,
    AREA_DELAY    = 3'd2,
    AREA_HOT_MASK = 3'd3,
    AREA_PATTERN  = 3'd4,
    AREA_AUTOMASK = 3'd5,
    AREA_COUNTER  = 3'd6,
    AREA_SPY      = 3'd7
  } area_e;

  // candidate words, the array areas share one
  localparam int WORD_CONTROL = 0;
  localparam int WORD_ARRAY = 1;
  localparam int NUM_WORDS = 2;

  area_e area;
  logic [31:0] control_word;
  logic [31:0] array_word;
  logic [NUM_WORDS-1:0][31:0] words;
  logic [SLOT_W-1:0] spy_slot_r;
  logic [WORD_W-1:0] spy_word_r;
  logic [DELAY_WORDS*DELAY_WORD_BITS-1:0] delay_flat;
  logic [5:0] array_index;
  logic [7:0] delay_index;

  assign array_index = i_rd_addr[ARRAY_SHIFT-1:0];
  assign delay_index = i_rd_addr[7:0];
  assign delay_flat  = (DELAY_WORDS * DELAY_WORD_BITS)'(i_phase_delay);

  // address decode
  always_comb begin
    area = AREA_NONE;
    if (i_rd_addr[15:8] == LIA_REG_ID[15:8]) begin
      area = AREA_CONTROL;
    end else if (i_rd_addr[15:8] == LIA_REG_PHASE_DELAY[15:8]) begin
      if (int'(delay_index) < DELAY_WORDS) begin
        area = AREA_DELAY;
      end
    end else if (int'(array_index) < MASK_WORDS) begin
      if (i_rd_addr[15:ARRAY_SHIFT] == LIA_REG_HOT_MASK[15:ARRAY_SHIFT]) begin
        area = AREA_HOT_MASK;
      end else if (i_rd_addr[15:ARRAY_SHIFT] == LIA_REG_INJECT_PATTERN[15:ARRAY_SHIFT]) begin
        area = AREA_PATTERN;
      end else if (i_rd_addr[15:ARRAY_SHIFT] == LIA_REG_AUTOMASK[15:ARRAY_SHIFT]) begin
        area = AREA_AUTOMASK;
      end
    end
    if (i_rd_addr[15:COUNT_SHIFT] == LIA_REG_CNT_PRETRIG[15:COUNT_SHIFT]) begin
      area = AREA_COUNTER;
    end
    if (i_rd_addr[15:SPY_SHIFT] == LIA_REG_SPY_DATA[15:SPY_SHIFT]
        && int'(i_rd_addr[WORD_W-1:0]) < MASK_WORDS) begin
      area = AREA_SPY;
    end
  end

  // control registers from the voted configuration
  always_comb begin
    control_word = '0;
    case (i_rd_addr)
      LIA_REG_ID: begin
        control_word[LIA_ID_REVISION_SHIFT+:LIA_ID_REVISION_BITS] = LIA_ID_REVISION_VALUE;
        control_word[LIA_ID_NUM_SLICES_SHIFT+:LIA_ID_NUM_SLICES_BITS] = 8'(NUM_SLICES);
        control_word[LIA_ID_SIGNATURE_SHIFT+:LIA_ID_SIGNATURE_BITS] = LIA_ID_SIGNATURE_VALUE;
      end
      LIA_REG_SCRATCH: control_word = i_scratch;
      LIA_REG_STATUS: control_word = i_status;
      LIA_REG_INPUT_CTRL: begin
        control_word[LIA_INPUT_CTRL_FILTER_WIDTH_SHIFT+:LIA_INPUT_CTRL_FILTER_WIDTH_BITS] =
            i_cfg.filter_width;
        control_word[LIA_INPUT_CTRL_STRETCH_SHIFT+:LIA_INPUT_CTRL_STRETCH_BITS] = i_cfg.stretch;
        control_word[LIA_INPUT_CTRL_LOCKOUT_SHIFT+:LIA_INPUT_CTRL_LOCKOUT_BITS] = i_cfg.lockout;
        control_word[LIA_INPUT_CTRL_MASK_ALL_SHIFT] = i_cfg.mask_all;
      end
      LIA_REG_INJECT_CTRL: begin
        control_word[LIA_INJECT_CTRL_MODE_SHIFT+:LIA_INJECT_CTRL_MODE_BITS] = i_cfg.inject_mode;
        control_word[LIA_INJECT_CTRL_ON_TEST_PULSE_SHIFT] = i_cfg.inject_on_test_pulse;
        control_word[LIA_INJECT_CTRL_KEY_SHIFT+:LIA_INJECT_CTRL_KEY_BITS] = i_cfg.inject_key;
        control_word[LIA_INJECT_CTRL_SLICES_SHIFT+:LIA_INJECT_CTRL_SLICES_BITS] =
            i_cfg.inject_slices;
        control_word[LIA_INJECT_CTRL_DELAY_SHIFT+:LIA_INJECT_CTRL_DELAY_BITS] = i_cfg.inject_delay;
      end
      LIA_REG_AUTOMASK_CTRL: begin
        control_word[LIA_AUTOMASK_CTRL_WINDOW_SHIFT+:LIA_AUTOMASK_CTRL_WINDOW_BITS] =
            i_cfg.automask_window;
        control_word[LIA_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT+:LIA_AUTOMASK_CTRL_HOT_THRESHOLD_BITS] =
            i_cfg.hot_threshold;
        control_word[LIA_AUTOMASK_CTRL_ENABLE_SHIFT] = i_cfg.automask_enable;
      end
      LIA_REG_TRIG_CTRL: begin
        control_word[LIA_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT+:LIA_TRIG_CTRL_PRETRIG_THRESHOLD_BITS] =
            i_cfg.pretrig_threshold;
        control_word[LIA_TRIG_CTRL_VALID_THRESHOLD_SHIFT+:LIA_TRIG_CTRL_VALID_THRESHOLD_BITS] =
            i_cfg.valid_threshold;
        control_word[LIA_TRIG_CTRL_DRIFT_DELAY_SHIFT+:LIA_TRIG_CTRL_DRIFT_DELAY_BITS] =
            i_cfg.drift_delay;
        control_word[LIA_TRIG_CTRL_TRIG_MODE_SHIFT+:LIA_TRIG_CTRL_TRIG_MODE_BITS] = i_cfg.trig_mode;
        control_word[LIA_TRIG_CTRL_PREF_MODE_SHIFT+:LIA_TRIG_CTRL_PREF_MODE_BITS] = i_cfg.pref_mode;
        control_word[LIA_TRIG_CTRL_GHOST_DISTANCE_SHIFT+:LIA_TRIG_CTRL_GHOST_DISTANCE_BITS] =
            i_cfg.ghost_distance;
      end
      LIA_REG_COLLISION_ENVELOPE: begin
        control_word[LIA_ENVELOPE_SHIFT+:LIA_ENVELOPE_BITS] = LIA_ENVELOPE_BITS'(i_cfg.collision_envelope);
      end
      LIA_REG_ACCEL_ENVELOPE: begin
        control_word[LIA_ENVELOPE_SHIFT+:LIA_ENVELOPE_BITS] = LIA_ENVELOPE_BITS'(i_cfg.accel_envelope);
      end
      LIA_REG_FAST_CTRL: control_word = cfg_fast_ctrl_word(i_fast);
      LIA_REG_ORBIT: control_word = cfg_orbit_word(i_fast);
      LIA_REG_L1A_OFFSET: begin
        control_word[LIA_L1A_OFFSET_SHIFT+:LIA_L1A_OFFSET_BITS] = i_cfg.l1a_offset;
      end
      LIA_REG_READOUT_CTRL: begin
        control_word[LIA_READOUT_CTRL_L1A_LATENCY_SHIFT+:LIA_READOUT_CTRL_L1A_LATENCY_BITS] =
            i_cfg.l1a_latency;
        control_word[LIA_READOUT_CTRL_WINDOW_SHIFT+:LIA_READOUT_CTRL_WINDOW_BITS] = i_cfg.window;
        control_word[LIA_READOUT_CTRL_PRE_BINS_SHIFT+:LIA_READOUT_CTRL_PRE_BINS_BITS] =
            i_cfg.pre_bins;
      end
      LIA_REG_READOUT_ID: begin
        control_word[LIA_READOUT_ID_DUMP_MODE_SHIFT+:LIA_READOUT_ID_DUMP_MODE_BITS] =
            i_cfg.dump_mode;
        control_word[LIA_READOUT_ID_CHAMBER_ID_SHIFT+:LIA_READOUT_ID_CHAMBER_ID_BITS] =
            i_cfg.chamber_id;
      end
      LIA_REG_SPY_CTRL: begin
        control_word[LIA_SPY_CTRL_TRIGGER_SHIFT+:LIA_SPY_CTRL_TRIGGER_BITS] = i_cfg.spy_trigger;
        control_word[LIA_SPY_CTRL_POST_SHIFT+:LIA_SPY_CTRL_POST_BITS] = i_cfg.spy_post;
        control_word[LIA_SPY_CTRL_BXN_SHIFT+:LIA_SPY_CTRL_BXN_BITS] = i_cfg.spy_bxn;
      end
      LIA_REG_SPY_STATUS: control_word = i_spy_status;
      default: control_word = '0;
    endcase
  end

  // array words, one region per request
  always_comb begin
    array_word = '0;
    if (area == AREA_DELAY) begin
      for (int w = 0; w < DELAY_WORDS; w++) begin
        if (int'(delay_index) == w) begin
          array_word[DELAY_WORD_BITS-1:0] = delay_flat[DELAY_WORD_BITS*w+:DELAY_WORD_BITS];
        end
      end
    end
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (int'(array_index) == w) begin
        if (area == AREA_HOT_MASK) begin
          array_word = i_hot_mask[32*w+:32];
        end
        if (area == AREA_PATTERN) begin
          array_word = i_inject_pattern[32*w+:32];
        end
        if (area == AREA_AUTOMASK) begin
          array_word = i_automask[32*w+:32];
        end
      end
    end
    if (area == AREA_COUNTER) begin
      array_word = i_counts[i_rd_addr[COUNT_SHIFT-1:0]];
    end
  end

  // candidate word of the addressed area
  always_comb begin
    words = '0;
    words[WORD_CONTROL] = control_word;
    words[WORD_ARRAY] = array_word;
  end

  lia_cfg_read_stages #(
      .NUM_WORDS(NUM_WORDS),
      .LATE(1'b1)
  ) u_stages (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_req(i_rd_req),
      .i_hit(area != AREA_NONE),
      .i_index((area == AREA_CONTROL) ? 1'(WORD_CONTROL) : 1'(WORD_ARRAY)),
      .i_words(words),
      .i_late(area == AREA_SPY),
      .i_late_valid(i_spy_rd_valid),
      .i_late_data(i_spy_rd_data),
      .o_late_req(o_spy_rd_req),
      .o_rd_valid(o_rd_valid),
      .o_rd_data(o_rd_data)
  );

  // spy word address of the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spy_slot_r <= '0;
      spy_word_r <= '0;
    end else if (i_rd_req) begin
      spy_slot_r <= i_rd_addr[WORD_W+:SLOT_W];
      spy_word_r <= i_rd_addr[WORD_W-1:0];
    end
  end

  assign o_spy_rd_slot = spy_slot_r;
  assign o_spy_rd_word = spy_word_r;

endmodule
