module lia_clct_cfg_read
  import lia_common_pkg::*;
  import lia_cfg_fast_pkg::*;
  import lia_clct_pkg::*;
  import lia_clct_reg_pkg::*;
#(
    parameter  int NUM_CFEBS   = 7,
    localparam int NUM_LINES   = NUM_CFEBS * CFEB_LINES,
    localparam int MASK_WORDS  = (NUM_LINES + TAP_DATA_LENGTH - 1) / TAP_DATA_LENGTH,
    localparam int COUNT_SHIFT = 7
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_rd_req,
    input  logic      [TAP_ADDRESS_LENGTH-1:0]                      i_rd_addr,
    output logic                                                    o_rd_valid,
    output logic      [   TAP_DATA_LENGTH-1:0]                      o_rd_data,
    // sources
    input  clct_cfg_t                                               i_cfg,
    input  cfeb_cfg_t [         NUM_CFEBS-1:0]                      i_cfeb_cfg,
    input  logic      [   TAP_DATA_LENGTH-1:0]                      i_scratch,
    input  logic      [   TAP_DATA_LENGTH-1:0]                      i_status,
    input  logic      [         NUM_LINES-1:0]                      i_hot_mask,
    input  logic      [         NUM_LINES-1:0]                      i_automask,
    input  logic      [  (1<<COUNT_SHIFT)-1:0][TAP_DATA_LENGTH-1:0] i_counts
);

  localparam int ARRAY_SHIFT = 7;
  localparam int PATTERN_SHIFT = 8;
  localparam int PATTERN_INDEX_W = 6;

  typedef enum logic [2:0] {
    AREA_NONE     = 3'd0,
    AREA_CONTROL  = 3'd1,
    AREA_PATTERN  = 3'd2,
    AREA_HOT_MASK = 3'd3,
    AREA_AUTOMASK = 3'd4,
    AREA_COUNTER  = 3'd5
  } area_e;

  // candidate words, one per area, the two mask areas share one
  localparam int WORD_CONTROL = 0;
  localparam int WORD_PATTERN = 1;
  localparam int WORD_MASK = 2;
  localparam int WORD_COUNTER = 3;
  localparam int NUM_WORDS = 4;
  localparam int WORD_INDEX_W = 2;

  area_e area;
  logic [TAP_DATA_LENGTH-1:0] control_word;
  logic [TAP_DATA_LENGTH-1:0] pattern_word;
  logic [TAP_DATA_LENGTH-1:0] mask_word;
  logic [NUM_WORDS-1:0][TAP_DATA_LENGTH-1:0] words;
  logic [WORD_INDEX_W-1:0] word_index;
  logic [MASK_WORDS*TAP_DATA_LENGTH-1:0] hot_mask_words;
  logic [MASK_WORDS*TAP_DATA_LENGTH-1:0] automask_words;
  logic [PATTERN_INDEX_W-1:0] pattern_index;
  logic [ARRAY_SHIFT-1:0] array_index;

  assign pattern_index = i_rd_addr[PATTERN_INDEX_W-1:0];
  assign array_index   = i_rd_addr[ARRAY_SHIFT-1:0];

  // mask words, bits above the last line read zero
  always_comb begin
    hot_mask_words = '0;
    automask_words = '0;
    hot_mask_words[NUM_LINES-1:0] = i_hot_mask;
    automask_words[NUM_LINES-1:0] = i_automask;
  end

  // address decode
  always_comb begin
    area = AREA_NONE;
    if (i_rd_addr[15:PATTERN_SHIFT] == LIA_CLCT_REG_ID[15:PATTERN_SHIFT]) begin
      area = AREA_CONTROL;
    end else if (i_rd_addr[15:PATTERN_SHIFT] == LIA_CLCT_REG_PATTERN[15:PATTERN_SHIFT]) begin
      area = AREA_PATTERN;
    end else if (i_rd_addr[15:ARRAY_SHIFT] == LIA_CLCT_REG_HOT_MASK[15:ARRAY_SHIFT]) begin
      area = AREA_HOT_MASK;
    end else if (i_rd_addr[15:ARRAY_SHIFT] == LIA_CLCT_REG_AUTOMASK[15:ARRAY_SHIFT]) begin
      area = AREA_AUTOMASK;
    end else if (i_rd_addr[15:COUNT_SHIFT] == LIA_CLCT_REG_CNT_PRETRIG[15:COUNT_SHIFT]) begin
      area = AREA_COUNTER;
    end
  end

  // control registers from the voted configuration
  always_comb begin
    control_word = '0;
    case (i_rd_addr)
      LIA_CLCT_REG_ID: begin
        control_word[LIA_CLCT_ID_REVISION_SHIFT+:LIA_CLCT_ID_REVISION_BITS] =
            LIA_CLCT_ID_REVISION_VALUE;
        control_word[LIA_CLCT_ID_NUM_CFEBS_SHIFT+:LIA_CLCT_ID_NUM_CFEBS_BITS] = 8'(NUM_CFEBS);
        control_word[LIA_CLCT_ID_SIGNATURE_SHIFT+:LIA_CLCT_ID_SIGNATURE_BITS] =
            LIA_CLCT_ID_SIGNATURE_VALUE;
      end
      LIA_CLCT_REG_SCRATCH: control_word = i_scratch;
      LIA_CLCT_REG_STATUS: control_word = i_status;
      LIA_CLCT_REG_INPUT_CTRL: begin
        control_word[LIA_CLCT_INPUT_CTRL_PERSISTENCE_SHIFT+:LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS] =
            i_cfg.persistence;
      end
      LIA_CLCT_REG_AUTOMASK_CTRL: begin
        control_word[LIA_CLCT_AUTOMASK_CTRL_WINDOW_SHIFT+:LIA_CLCT_AUTOMASK_CTRL_WINDOW_BITS] =
            i_cfg.automask_window;
        control_word[
            LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT
            +:
            LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_BITS
        ] = i_cfg.hot_threshold;
        control_word[LIA_CLCT_AUTOMASK_CTRL_ENABLE_SHIFT] = i_cfg.automask_enable;
      end
      LIA_CLCT_REG_TRIG_CTRL: begin
        control_word[
            LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT
            +:
            LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_BITS
        ] = i_cfg.pretrig_threshold;
        control_word[
            LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_SHIFT
            +:
            LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_BITS
        ] = i_cfg.pretrig_min_pattern;
        control_word[
            LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_SHIFT
            +:
            LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_BITS
        ] = i_cfg.valid_threshold;
        control_word[
            LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_SHIFT
            +:
            LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_BITS
        ] = i_cfg.valid_min_pattern;
        control_word[LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_SHIFT+:LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_BITS] =
            i_cfg.drift_delay;
        control_word[
            LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_SHIFT
            +:
            LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_BITS
        ] = i_cfg.ghost_distance;
      end
      LIA_CLCT_REG_FAST_CTRL: control_word = cfg_fast_ctrl_word(i_cfg.fast);
      LIA_CLCT_REG_ORBIT: control_word = cfg_orbit_word(i_cfg.fast);
      default: control_word = '0;
    endcase
    for (int f = 0; f < NUM_CFEBS; f++) begin
      if (int'(i_rd_addr) == int'(LIA_CLCT_REG_CFEB_CTRL) + f) begin
        control_word[
            LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_SHIFT
            +:
            LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_BITS
        ] = i_cfeb_cfg[f].sample_phase;
        control_word[LIA_CLCT_CFEB_CTRL_BX_DELAY_SHIFT+:LIA_CLCT_CFEB_CTRL_BX_DELAY_BITS] =
            i_cfeb_cfg[f].bx_delay;
        control_word[LIA_CLCT_CFEB_CTRL_ENABLE_SHIFT] = i_cfeb_cfg[f].enable;
      end
    end
  end

  // pattern layer masks, addressed by pattern and layer
  always_comb begin
    pattern_word = '0;
    for (int n = 0; n < NUM_PATTERNS; n++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (int'(pattern_index) == LIA_CLCT_PATTERN_STRIDE * n + l) begin
          pattern_word[LIA_CLCT_PATTERN_MASK_SHIFT+:LIA_CLCT_PATTERN_MASK_BITS] =
              i_cfg.patterns[n][l];
        end
      end
    end
    if (i_rd_addr[PATTERN_SHIFT-1:PATTERN_INDEX_W] != '0) begin
      pattern_word = '0;
    end
  end

  // hot mask and automatic mask words
  always_comb begin
    mask_word = '0;
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (int'(array_index) == w) begin
        if (area == AREA_HOT_MASK) begin
          mask_word = hot_mask_words[TAP_DATA_LENGTH*w+:TAP_DATA_LENGTH];
        end
        if (area == AREA_AUTOMASK) begin
          mask_word = automask_words[TAP_DATA_LENGTH*w+:TAP_DATA_LENGTH];
        end
      end
    end
  end

  // candidate word of the addressed area
  always_comb begin
    words = '0;
    words[WORD_CONTROL] = control_word;
    words[WORD_PATTERN] = pattern_word;
    words[WORD_MASK] = mask_word;
    words[WORD_COUNTER] = i_counts[i_rd_addr[COUNT_SHIFT-1:0]];
    case (area)
      AREA_PATTERN: word_index = WORD_INDEX_W'(WORD_PATTERN);
      AREA_HOT_MASK, AREA_AUTOMASK: word_index = WORD_INDEX_W'(WORD_MASK);
      AREA_COUNTER: word_index = WORD_INDEX_W'(WORD_COUNTER);
      default: word_index = WORD_INDEX_W'(WORD_CONTROL);
    endcase
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lia_cfg_read_stages #(
      .NUM_WORDS(NUM_WORDS)
  ) u_stages (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_req(i_rd_req),
      .i_hit(area != AREA_NONE),
      .i_index(word_index),
      .i_words(words),
      .i_late(1'b0),
      .i_late_valid(1'b0),
      .i_late_data('0),
      .o_late_req(),
      .o_rd_valid(o_rd_valid),
      .o_rd_data(o_rd_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
