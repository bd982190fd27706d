package lia_clct_pkg;

  import lia_common_pkg::*;

  // chamber geometry
  localparam int MAX_CFEBS = 7;
  localparam int CFEB_DISTRIPS = 8;
  localparam int CFEB_LINES = NUM_LAYERS * CFEB_DISTRIPS;
  localparam int DISTRIP_HALF_STRIPS = 4;
  localparam int CFEB_HALF_STRIPS = CFEB_DISTRIPS * DISTRIP_HALF_STRIPS;
  localparam int CLCT_KEY_LAYER = 2;

  // patterns
  localparam int NUM_PATTERNS = 5;
  localparam int PATTERN_REACH = 5;
  localparam int PATTERN_OFFSETS = 2 * PATTERN_REACH + 1;
  localparam int PATTERN_W = 3;
  localparam int LAYERS_W = 3;
  localparam int DRIFT_SLOTS = 16;

  // settings and counts
  localparam int BX_DELAY_W = 3;
  localparam int PERSISTENCE_W = 4;
  localparam int AUTOMASK_WINDOW_W = 16;
  localparam int HOT_THRESHOLD_W = 6;
  localparam int DRIFT_DELAY_W = $clog2(DRIFT_SLOTS);
  localparam int GHOST_DISTANCE_W = 3;
  localparam int TRIAD_COUNT_W = $clog2(CFEB_LINES + 1);
  localparam int NEWLY_MASKED_W = 10;
  localparam int CLCT_COUNT_W = 2;

  // clct word
  localparam int CLCT_KEY_W = 8;
  localparam int CLCT_BXN_W = 5;

  // output fixed delay after the validation bx
  localparam int CLCT_OUTPUT_DELAY = 6;

  typedef struct packed {
    logic [CLCT_BXN_W-1:0] bxn;
    logic [CLCT_KEY_W-1:0] key;
    logic [PATTERN_W-1:0]  pattern;
    logic [LAYERS_W-1:0]   layers;
    logic                  valid;
  } clct_t;

  typedef struct packed {
    clct_t clct1;
    clct_t clct0;
  } clct_word_t;

  // validated candidate of one key
  typedef struct packed {
    logic                 valid;
    logic [LAYERS_W-1:0]  layers;
    logic [PATTERN_W-1:0] pattern;
  } clct_cand_t;

  // bit o + PATTERN_REACH of layer l selects half-strip offset o
  typedef logic [NUM_LAYERS-1:0][PATTERN_OFFSETS-1:0] pattern_t;

  // per cfeb timing, voted
  typedef struct packed {
    logic                  enable;
    logic [BX_DELAY_W-1:0] bx_delay;
    logic [PHASE_W-1:0]    sample_phase;
  } cfeb_cfg_t;

  localparam cfeb_cfg_t CFEB_CFG_DEFAULT = '{enable: 1'b1, bx_delay: '0, sample_phase: '0};

  // power-up patterns, layer 5 first; each layer is its centre and two neighbours
  localparam pattern_t PATTERN_STRAIGHT = {11'h070, 11'h070, 11'h070, 11'h020, 11'h070, 11'h070};
  localparam pattern_t PATTERN_MILD_POS = {11'h1C0, 11'h0E0, 11'h0E0, 11'h020, 11'h038, 11'h038};
  localparam pattern_t PATTERN_MILD_NEG = {11'h01C, 11'h038, 11'h038, 11'h020, 11'h0E0, 11'h0E0};
  localparam pattern_t PATTERN_STEEP_POS = {11'h700, 11'h380, 11'h0E0, 11'h020, 11'h038, 11'h00E};
  localparam pattern_t PATTERN_STEEP_NEG = {11'h007, 11'h00E, 11'h038, 11'h020, 11'h0E0, 11'h380};

  // voted configuration of the cathode block
  typedef struct packed {
    // comparator input
    logic [PERSISTENCE_W-1:0]          persistence;
    logic                              automask_enable;
    logic [AUTOMASK_WINDOW_W-1:0]      automask_window;
    logic [HOT_THRESHOLD_W-1:0]        hot_threshold;
    // pattern finder, ghost cancellation
    pattern_t [NUM_PATTERNS-1:0]       patterns;
    logic [LAYERS_W-1:0]               pretrig_threshold;
    logic [PATTERN_W-1:0]              pretrig_min_pattern;
    logic [LAYERS_W-1:0]               valid_threshold;
    logic [PATTERN_W-1:0]              valid_min_pattern;
    logic [DRIFT_DELAY_W-1:0]          drift_delay;
    logic [GHOST_DISTANCE_W-1:0]       ghost_distance;
    // fast control
    fast_cfg_t                         fast;
  } clct_cfg_t;

  localparam clct_cfg_t CLCT_CFG_DEFAULT = '{
      persistence: 4'd6,
      automask_enable: 1'b1,
      automask_window: 16'd1024,
      hot_threshold: 6'd20,
      patterns: {
        PATTERN_STRAIGHT, PATTERN_MILD_POS, PATTERN_MILD_NEG, PATTERN_STEEP_POS, PATTERN_STEEP_NEG
      },
      pretrig_threshold: 3'd3,
      pretrig_min_pattern: 3'd0,
      valid_threshold: 3'd4,
      valid_min_pattern: 3'd0,
      drift_delay: 4'd2,
      ghost_distance: 3'd3,
      fast: FAST_CFG_DEFAULT
  };

  // trigger event pulses for the counters
  typedef struct packed {
    logic                    pretrig;
    logic                    skipped;
    logic [CLCT_COUNT_W-1:0] clcts;
  } clct_trig_events_t;

endpackage
