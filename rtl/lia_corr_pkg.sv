package lia_corr_pkg;

  import lia_common_pkg::*;

  // segment inputs, in the order of every per-input vector
  localparam int INPUT_ALCT = 0;
  localparam int INPUT_CLCT = 1;
  localparam int NUM_INPUTS = 2;
  localparam int SEGMENTS_PER_BX = 2;

  // segment fields
  localparam int SEG_BXN_W = 5;
  localparam int WG_KEY_W = 7;
  localparam int HS_KEY_W = 8;
  localparam int ALCT_QUALITY_W = 2;
  localparam int CLCT_PATTERN_W = 3;
  localparam int CLCT_LAYERS_W = 3;
  localparam int MAX_CLCT_PATTERN = 4;
  localparam int MAX_CLCT_LAYERS = 6;
  localparam int DEFAULT_WIRE_GROUPS = 112;
  localparam int DEFAULT_HALF_STRIPS = 224;

  // alignment and matching
  localparam int BX_DELAY_W = 4;
  localparam int DELAY_SLOTS = 1 << BX_DELAY_W;
  localparam int BXN_DIFF_W = 6;
  localparam int BXN_HISTORY = 1 << BXN_DIFF_W;
  localparam int HALF_WIDTH_W = 3;
  localparam int MAX_HALF_WIDTH = (1 << HALF_WIDTH_W) - 1;
  localparam int WINDOW_SLOTS = 2 * MAX_HALF_WIDTH + 1;

  // o_lct of aligned bx t is sent in bx t + 2h + LCT_OUTPUT_DELAY
  localparam int LCT_OUTPUT_DELAY = 3;

  // lct quality
  localparam int LCT_QUALITY_W = 4;
  localparam logic [LCT_QUALITY_W-1:0] QUALITY_NONE = 4'd0;
  localparam logic [LCT_QUALITY_W-1:0] QUALITY_ALCT_ONLY = 4'd1;
  localparam logic [LCT_QUALITY_W-1:0] QUALITY_CLCT_ONLY = 4'd2;
  localparam logic [LCT_QUALITY_W-1:0] QUALITY_ACCEL = 4'd3;
  localparam logic [LCT_QUALITY_W-1:0] QUALITY_COLLISION = 4'd4;
  localparam int MIN_QUALITY_LAYERS = 3;

  // counter increments per bx
  localparam int SEG_COUNT_W = $clog2(SEGMENTS_PER_BX + 1);
  localparam int LOST_COUNT_W = 5;
  localparam int FLUSHED_COUNT_W = 8;

  // anode lct half-word as the anode block sends it
  typedef struct packed {
    logic [SEG_BXN_W-1:0]      bxn;
    logic [WG_KEY_W-1:0]       key;
    logic                      accel;
    logic [ALCT_QUALITY_W-1:0] quality;
    logic                      valid;
  } alct_t;

  typedef struct packed {
    alct_t alct1;
    alct_t alct0;
  } alct_word_t;

  // cathode clct as the cathode block sends it
  typedef struct packed {
    logic [SEG_BXN_W-1:0]      bxn;
    logic [HS_KEY_W-1:0]       key;
    logic [CLCT_PATTERN_W-1:0] pattern;
    logic [CLCT_LAYERS_W-1:0]  layers;
    logic                      valid;
  } clct_t;

  typedef struct packed {
    clct_t clct1;
    clct_t clct0;
  } clct_word_t;

  localparam int ALCT_WORD_W = $bits(alct_word_t);
  localparam int CLCT_WORD_W = $bits(clct_word_t);

  // correlated lct
  typedef struct packed {
    logic                      valid;
    logic [LCT_QUALITY_W-1:0]  quality;
    logic [WG_KEY_W-1:0]       wg_key;
    logic [HS_KEY_W-1:0]       hs_key;
    logic [CLCT_PATTERN_W-1:0] pattern;
    logic                      accel;
    logic [SEG_BXN_W-1:0]      bxn;
    logic                      sync_error;
    logic [1:0]                zero;
  } lct_t;

  typedef struct packed {
    lct_t lct1;
    lct_t lct0;
  } lct_word_t;

  // per input settings, voted
  typedef struct packed {
    logic [BXN_DIFF_W-1:0] bxn_diff;
    logic                  bxn_check;
    logic                  enable;
    logic [BX_DELAY_W-1:0] bx_delay;
    logic [PHASE_W-1:0]    sample_phase;
  } input_cfg_t;

  localparam input_cfg_t INPUT_CFG_DEFAULT = '{
      bxn_diff: '0,
      bxn_check: 1'b0,
      enable: 1'b1,
      bx_delay: '0,
      sample_phase: '0
  };

  // matching settings, voted
  typedef struct packed {
    logic                    clct_only;
    logic                    alct_only;
    logic [HALF_WIDTH_W-1:0] half_width;
  } match_cfg_t;

  localparam match_cfg_t MATCH_CFG_DEFAULT = '{clct_only: 1'b0, alct_only: 1'b0, half_width: 3'd1};

  // voted configuration of the correlator
  typedef struct packed {
    input_cfg_t [NUM_INPUTS-1:0] inputs;
    match_cfg_t                  match;
    fast_cfg_t                   fast;
  } corr_cfg_t;

  localparam corr_cfg_t CORR_CFG_DEFAULT = '{
      inputs: {INPUT_CFG_DEFAULT, INPUT_CFG_DEFAULT},
      match: MATCH_CFG_DEFAULT,
      fast: FAST_CFG_DEFAULT
  };

  // input event counts of one bx, one-cycle pulses
  typedef struct packed {
    logic                       capture_error;
    logic [SEG_COUNT_W-1:0]     format_errors;
    logic [SEG_COUNT_W-1:0]     bxn_errors;
    logic [SEG_COUNT_W-1:0]     segments;
    logic [FLUSHED_COUNT_W-1:0] flushed;
  } input_events_t;

  // matching event counts of one bx, one-cycle pulses
  typedef struct packed {
    logic [SEG_COUNT_W-1:0]     alct_unmatched;
    logic [SEG_COUNT_W-1:0]     clct_unmatched;
    logic [FLUSHED_COUNT_W-1:0] flushed;
  } match_events_t;

  // lcts sent by kind and lcts lost, one-cycle pulses
  typedef struct packed {
    logic [SEG_COUNT_W-1:0]  matched;
    logic [SEG_COUNT_W-1:0]  alct_only;
    logic [SEG_COUNT_W-1:0]  clct_only;
    logic [LOST_COUNT_W-1:0] lost;
  } merge_events_t;

endpackage
