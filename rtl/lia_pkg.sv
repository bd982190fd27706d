package lia_pkg;

  // chamber geometry
  localparam int MAX_SLICES = 7;
  localparam int NUM_LAYERS = lia_common_pkg::NUM_LAYERS;
  localparam int SLICE_WIRE_GROUPS = 16;
  localparam int SLICE_CHANNELS = NUM_LAYERS * SLICE_WIRE_GROUPS;
  localparam int GROUP_CHANNELS = 16;
  localparam int KEY_LAYER = 2;
  localparam int ENV_OFFSETS = 5;

  // timing
  localparam int PHASES = lia_common_pkg::PHASES;
  localparam int PHASE_W = lia_common_pkg::PHASE_W;
  localparam int BXN_W = lia_common_pkg::BXN_W;
  localparam int BX_FREE_W = lia_common_pkg::BX_FREE_W;
  localparam int L1A_NUM_W = lia_common_pkg::L1A_NUM_W;
  localparam int DEFAULT_ORBIT = lia_common_pkg::DEFAULT_ORBIT;

  // lct
  localparam int KEY_W = 7;
  localparam int LCT_BXN_W = 5;
  localparam int QUALITY_W = 2;

  // readout
  localparam int RING_DEPTH = 512;
  localparam int RING_ADDR_W = 9;
  localparam int ROWS_PER_BX = 4;
  localparam int ROW_SLICE_BITS = SLICE_CHANNELS / ROWS_PER_BX;
  localparam int MAX_LATENCY = 480;
  localparam int MAX_WINDOW = 32;
  localparam int WINDOW_W = 6;
  localparam int PRE_BINS_W = 5;
  localparam int LATENCY_W = 9;
  localparam int MAX_DATA_EVENTS = 8;
  localparam int DESC_DEPTH = 32;
  localparam int DESC_ADDR_W = 5;
  localparam int BIN_DEPTH = 256;
  localparam int BIN_ADDR_W = 8;
  localparam int PENDING_W = 6;
  localparam int BUSY_LEVEL = 6;
  localparam int WORDS_PER_SLICE = SLICE_CHANNELS / 32;
  localparam int WORD_COUNT_W = 16;

  // spy
  localparam int SPY_BX = 16;

  // strobes, in the order used by every per-strobe vector
  localparam int STROBE_BX0 = lia_common_pkg::STROBE_BX0;
  localparam int STROBE_BC_RESET = lia_common_pkg::STROBE_BC_RESET;
  localparam int STROBE_L1A = lia_common_pkg::STROBE_L1A;
  localparam int STROBE_RESYNC = lia_common_pkg::STROBE_RESYNC;
  localparam int STROBE_TEST_PULSE = lia_common_pkg::STROBE_TEST_PULSE;
  localparam int NUM_STROBES = lia_common_pkg::NUM_STROBES;

  // event word markers, bits 31:28
  localparam logic [3:0] MARKER_HEADER0 = 4'hA;
  localparam logic [3:0] MARKER_HEADER1 = 4'hB;
  localparam logic [3:0] MARKER_HEADER2 = 4'hC;
  localparam logic [3:0] MARKER_FRAME = 4'hD;
  localparam logic [3:0] MARKER_TRAILER = 4'hE;

  typedef enum logic [1:0] {
    INJECT_OFF       = 2'd0,
    INJECT_COLLISION = 2'd1,
    INJECT_ACCEL     = 2'd2,
    INJECT_PATTERN   = 2'd3
  } inject_mode_e;

  typedef enum logic [1:0] {
    TRIG_EITHER     = 2'd0,
    TRIG_ACCEL_ONLY = 2'd1,
    TRIG_COLL_ONLY  = 2'd2,
    TRIG_ACCEL_VETO = 2'd3
  } trig_mode_e;

  typedef enum logic [1:0] {
    PREF_IGNORE_ACCEL = 2'd0,
    PREF_COLLISION    = 2'd1,
    PREF_ACCEL        = 2'd2,
    PREF_IGNORE_COLL  = 2'd3
  } pref_mode_e;

  typedef enum logic [1:0] {
    DUMP_NONE  = 2'd0,
    DUMP_FULL  = 2'd1,
    DUMP_LOCAL = 2'd2,
    DUMP_FULL3 = 2'd3
  } dump_mode_e;

  typedef enum logic [1:0] {
    SPY_IMMEDIATE = 2'd0,
    SPY_NEXT_LCT  = 2'd1,
    SPY_BXN_MATCH = 2'd2,
    SPY_NEVER     = 2'd3
  } spy_trigger_e;

  typedef struct packed {
    logic [LCT_BXN_W-1:0] bxn;
    logic [KEY_W-1:0]     key;
    logic                 accel;
    logic [QUALITY_W-1:0] quality;
    logic                 valid;
  } lct_t;

  typedef struct packed {
    lct_t lct1;
    lct_t lct0;
  } lct_word_t;

  // voted configuration, one copy driven to every unit
  typedef struct packed {
    // input conditioning
    logic [3:0]                       filter_width;
    logic [3:0]                       stretch;
    logic [1:0]                       lockout;
    logic                             mask_all;
    inject_mode_e                     inject_mode;
    logic                             inject_on_test_pulse;
    logic [3:0]                       inject_key;
    logic [MAX_SLICES-1:0]            inject_slices;
    logic [7:0]                       inject_delay;
    logic                             automask_enable;
    logic [15:0]                      automask_window;
    logic [5:0]                       hot_threshold;
    // pattern finder, ghost cancellation and sort
    logic [NUM_LAYERS-1:0][ENV_OFFSETS-1:0] collision_envelope;
    logic [NUM_LAYERS-1:0][ENV_OFFSETS-1:0] accel_envelope;
    logic [2:0]                       pretrig_threshold;
    logic [2:0]                       valid_threshold;
    logic [3:0]                       drift_delay;
    trig_mode_e                       trig_mode;
    pref_mode_e                       pref_mode;
    logic [1:0]                       ghost_distance;
    // fast control
    logic [3:0]                       strobe_min_width;
    logic [3:0]                       strobe_max_width;
    logic                             auto_resync;
    logic [BXN_W-1:0]                 orbit_length;
    logic [BXN_W-1:0]                 bxn_offset;
    logic [L1A_NUM_W-1:0]             l1a_offset;
    // readout
    logic [LATENCY_W-1:0]             l1a_latency;
    logic [WINDOW_W-1:0]              window;
    logic [PRE_BINS_W-1:0]            pre_bins;
    dump_mode_e                       dump_mode;
    logic [11:0]                      chamber_id;
    // spy
    spy_trigger_e                     spy_trigger;
    logic [3:0]                       spy_post;
    logic [BXN_W-1:0]                 spy_bxn;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      filter_width: 4'd2,
      stretch: 4'd6,
      lockout: 2'd1,
      mask_all: 1'b0,
      inject_mode: INJECT_OFF,
      inject_on_test_pulse: 1'b0,
      inject_key: 4'd5,
      inject_slices: '1,
      inject_delay: 8'd0,
      automask_enable: 1'b1,
      automask_window: 16'd1024,
      hot_threshold: 6'd20,
      collision_envelope: {5'b11100, 5'b11100, 5'b01100, 5'b00100, 5'b00110, 5'b00111},
      accel_envelope: {5'b00100, 5'b00100, 5'b00100, 5'b00100, 5'b00100, 5'b00100},
      pretrig_threshold: 3'd2,
      valid_threshold: 3'd4,
      drift_delay: 4'd3,
      trig_mode: TRIG_EITHER,
      pref_mode: PREF_COLLISION,
      ghost_distance: 2'd2,
      strobe_min_width: 4'd2,
      strobe_max_width: 4'd6,
      auto_resync: 1'b0,
      orbit_length: 12'(DEFAULT_ORBIT),
      bxn_offset: '0,
      l1a_offset: '0,
      l1a_latency: 9'd120,
      window: 6'd8,
      pre_bins: 5'd2,
      dump_mode: DUMP_FULL,
      chamber_id: '0,
      spy_trigger: SPY_NEXT_LCT,
      spy_post: 4'd4,
      spy_bxn: '0
  };

  // one-cycle commands from the register bus
  typedef struct packed {
    logic inject_fire;
    logic spy_arm;
  } cmd_t;

  // fast control record, settings and event pulses shared with the cathode block
  typedef lia_common_pkg::bx_rec_t bx_rec_t;
  typedef lia_common_pkg::fast_cfg_t fast_cfg_t;
  typedef lia_common_pkg::fast_events_t fast_events_t;

  // event descriptor
  typedef struct packed {
    logic [L1A_NUM_W-1:0]  l1a_number;
    logic [BXN_W-1:0]      bxn;
    logic                  overflow;
    logic                  lost;
    logic                  bx0_error;
    logic                  upset;
    logic [WINDOW_W-1:0]   window;
    logic [PRE_BINS_W-1:0] pre_bins;
    dump_mode_e            dump_mode;
    logic [BIN_ADDR_W-1:0] first_bin;
  } desc_t;

  // per-bin flags kept beside the bin buffer
  typedef struct packed {
    logic                  lct_present;
    logic [MAX_SLICES-1:0] slice_hits;
  } bin_summary_t;

  // event pulses for the counters, one cycle each
  typedef struct packed {
    logic       pretrig;
    logic [1:0] lcts;
  } trig_events_t;

  typedef struct packed {
    logic [9:0] automasked;
  } input_events_t;

  typedef struct packed {
    logic l1a_with_data;
    logic overflow;
    logic lost;
  } match_events_t;

  // validated candidate of one key
  typedef struct packed {
    logic       valid;
    logic [2:0] layers;
    logic       accel;
  } cand_t;

endpackage
