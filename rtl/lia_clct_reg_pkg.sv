package lia_clct_reg_pkg;

  // the map is shared with the software header, so the rtl reads only part of it
  /* verilator lint_off UNUSEDPARAM */

  import lia_common_pkg::*;
  import lia_cfg_fast_pkg::*;
  import lia_clct_pkg::*;

  function automatic logic [31:0] clct_field_mask(int shift, int bits);
    return ((32'd1 << bits) - 32'd1) << shift;
  endfunction

  // jtag
  localparam int LIA_CLCT_IR_LENGTH = TAP_IR_LENGTH;
  localparam logic [3:0] LIA_CLCT_IR_CAPTURE = TAP_IR_CAPTURE;
  localparam logic [3:0] LIA_CLCT_IR_IDCODE = TAP_IR_IDCODE;
  localparam logic [3:0] LIA_CLCT_IR_ADDRESS = TAP_IR_ADDRESS;
  localparam logic [3:0] LIA_CLCT_IR_WRITE = TAP_IR_WRITE;
  localparam logic [3:0] LIA_CLCT_IR_READ = TAP_IR_READ;
  localparam logic [3:0] LIA_CLCT_IR_WRITE_INC = TAP_IR_WRITE_INC;
  localparam logic [3:0] LIA_CLCT_IR_READ_INC = TAP_IR_READ_INC;
  localparam logic [3:0] LIA_CLCT_IR_BYPASS = TAP_IR_BYPASS;
  localparam logic [31:0] LIA_CLCT_IDCODE = {4'h1, 16'hC1C7, 11'h000, 1'b1};
  localparam int LIA_CLCT_ADDRESS_LENGTH = TAP_ADDRESS_LENGTH;
  localparam int LIA_CLCT_DATA_LENGTH = TAP_DATA_LENGTH;

  // register addresses
  localparam logic [15:0] LIA_CLCT_REG_ID = 16'h0000;
  localparam logic [15:0] LIA_CLCT_REG_SCRATCH = 16'h0001;
  localparam logic [15:0] LIA_CLCT_REG_STATUS = 16'h0002;
  localparam logic [15:0] LIA_CLCT_REG_COMMAND = 16'h0003;
  localparam logic [15:0] LIA_CLCT_REG_INPUT_CTRL = 16'h0010;
  localparam logic [15:0] LIA_CLCT_REG_AUTOMASK_CTRL = 16'h0012;
  localparam logic [15:0] LIA_CLCT_REG_TRIG_CTRL = 16'h0020;
  localparam logic [15:0] LIA_CLCT_REG_FAST_CTRL = 16'h0030;
  localparam logic [15:0] LIA_CLCT_REG_ORBIT = 16'h0031;
  localparam logic [15:0] LIA_CLCT_REG_CFEB_CTRL = 16'h0040;
  localparam logic [15:0] LIA_CLCT_REG_PATTERN = 16'h0100;
  localparam logic [15:0] LIA_CLCT_REG_HOT_MASK = 16'h0200;
  localparam logic [15:0] LIA_CLCT_REG_AUTOMASK = 16'h0280;
  localparam logic [15:0] LIA_CLCT_REG_CNT_PRETRIG = 16'h0300;
  localparam logic [15:0] LIA_CLCT_REG_CNT_CLCT = 16'h0301;
  localparam logic [15:0] LIA_CLCT_REG_CNT_SKIPPED = 16'h0302;
  localparam logic [15:0] LIA_CLCT_REG_CNT_BX0_ERROR = 16'h0303;
  localparam logic [15:0] LIA_CLCT_REG_CNT_UPSET = 16'h0304;
  localparam logic [15:0] LIA_CLCT_REG_CNT_AUTOMASKED = 16'h0305;
  localparam logic [15:0] LIA_CLCT_REG_CNT_GLITCH = 16'h0310;
  localparam logic [15:0] LIA_CLCT_REG_CNT_TOO_WIDE = 16'h0318;
  localparam logic [15:0] LIA_CLCT_REG_CNT_TRIADS = 16'h0320;
  localparam logic [15:0] LIA_CLCT_REG_CNT_TRANSITIONS = 16'h0340;

  // array layout
  localparam int LIA_CLCT_LINES_PER_CFEB = CFEB_LINES;
  localparam int LIA_CLCT_MAX_CFEBS = MAX_CFEBS;
  localparam int LIA_CLCT_NUM_PATTERNS = NUM_PATTERNS;
  localparam int LIA_CLCT_NUM_LAYERS = NUM_LAYERS;
  localparam int LIA_CLCT_PATTERN_STRIDE = 8;
  localparam int LIA_CLCT_TRANSITIONS_STRIDE = 8;
  localparam int LIA_CLCT_PATTERN_REACH = PATTERN_REACH;

  // strobe index of CNT_GLITCH and CNT_TOO_WIDE
  localparam int LIA_CLCT_STROBE_BX0 = STROBE_BX0;
  localparam int LIA_CLCT_STROBE_BC_RESET = STROBE_BC_RESET;
  localparam int LIA_CLCT_STROBE_RESYNC = STROBE_RESYNC;

  // ID
  localparam int LIA_CLCT_ID_REVISION_SHIFT = 0;
  localparam int LIA_CLCT_ID_REVISION_BITS = 8;
  localparam int LIA_CLCT_ID_NUM_CFEBS_SHIFT = 8;
  localparam int LIA_CLCT_ID_NUM_CFEBS_BITS = 8;
  localparam int LIA_CLCT_ID_SIGNATURE_SHIFT = 16;
  localparam int LIA_CLCT_ID_SIGNATURE_BITS = 16;
  localparam logic [7:0] LIA_CLCT_ID_REVISION_VALUE = 8'h01;
  localparam logic [15:0] LIA_CLCT_ID_SIGNATURE_VALUE = 16'h434C;

  // STATUS
  localparam int LIA_CLCT_STATUS_BX0_ERROR_SHIFT = 0;
  localparam int LIA_CLCT_STATUS_UPSET_SHIFT = 1;

  // COMMAND
  localparam int LIA_CLCT_COMMAND_CLEAR_UPSET_SHIFT = 0;

  // INPUT_CTRL
  localparam int LIA_CLCT_INPUT_CTRL_PERSISTENCE_SHIFT = 0;
  localparam int LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS = PERSISTENCE_W;

  // AUTOMASK_CTRL
  localparam int LIA_CLCT_AUTOMASK_CTRL_WINDOW_SHIFT = 0;
  localparam int LIA_CLCT_AUTOMASK_CTRL_WINDOW_BITS = AUTOMASK_WINDOW_W;
  localparam int LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT = 16;
  localparam int LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_BITS = HOT_THRESHOLD_W;
  localparam int LIA_CLCT_AUTOMASK_CTRL_ENABLE_SHIFT = 24;

  // TRIG_CTRL
  localparam int LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT = 0;
  localparam int LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_BITS = LAYERS_W;
  localparam int LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_SHIFT = 4;
  localparam int LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_BITS = PATTERN_W;
  localparam int LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_SHIFT = 8;
  localparam int LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_BITS = LAYERS_W;
  localparam int LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_SHIFT = 12;
  localparam int LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_BITS = PATTERN_W;
  localparam int LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_SHIFT = 16;
  localparam int LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_BITS = DRIFT_DELAY_W;
  localparam int LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_SHIFT = 20;
  localparam int LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_BITS = GHOST_DISTANCE_W;

  // FAST_CTRL and ORBIT, laid out as in the other blocks
  localparam int LIA_CLCT_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT = CFG_FAST_CTRL_MIN_WIDTH_SHIFT;
  localparam int LIA_CLCT_FAST_CTRL_STROBE_MIN_WIDTH_BITS = CFG_FAST_CTRL_MIN_WIDTH_BITS;
  localparam int LIA_CLCT_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT = CFG_FAST_CTRL_MAX_WIDTH_SHIFT;
  localparam int LIA_CLCT_FAST_CTRL_STROBE_MAX_WIDTH_BITS = CFG_FAST_CTRL_MAX_WIDTH_BITS;
  localparam int LIA_CLCT_FAST_CTRL_AUTO_RESYNC_SHIFT = CFG_FAST_CTRL_AUTO_RESYNC_SHIFT;
  localparam int LIA_CLCT_ORBIT_LENGTH_SHIFT = CFG_ORBIT_LENGTH_SHIFT;
  localparam int LIA_CLCT_ORBIT_LENGTH_BITS = CFG_ORBIT_LENGTH_BITS;
  localparam int LIA_CLCT_ORBIT_BXN_OFFSET_SHIFT = CFG_ORBIT_BXN_OFFSET_SHIFT;
  localparam int LIA_CLCT_ORBIT_BXN_OFFSET_BITS = CFG_ORBIT_BXN_OFFSET_BITS;

  // CFEB_CTRL
  localparam int LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_SHIFT = 0;
  localparam int LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_BITS = PHASE_W;
  localparam int LIA_CLCT_CFEB_CTRL_BX_DELAY_SHIFT = 4;
  localparam int LIA_CLCT_CFEB_CTRL_BX_DELAY_BITS = BX_DELAY_W;
  localparam int LIA_CLCT_CFEB_CTRL_ENABLE_SHIFT = 8;

  // PATTERN, bit o + LIA_CLCT_PATTERN_REACH selects half-strip offset o
  localparam int LIA_CLCT_PATTERN_MASK_SHIFT = 0;
  localparam int LIA_CLCT_PATTERN_MASK_BITS = PATTERN_OFFSETS;

  // layouts of the triplicated register copies
  typedef struct packed {
    logic                                                 enable;
    logic [LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_BITS-1:0] hot_threshold;
    logic [LIA_CLCT_AUTOMASK_CTRL_WINDOW_BITS-1:0]        window;
  } automask_ctrl_t;

  typedef struct packed {
    logic [LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_BITS-1:0]      ghost_distance;
    logic [LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_BITS-1:0]         drift_delay;
    logic [LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_BITS-1:0]   valid_min_pattern;
    logic [LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_BITS-1:0]     valid_threshold;
    logic [LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_BITS-1:0] pretrig_min_pattern;
    logic [LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_BITS-1:0]   pretrig_threshold;
  } trig_ctrl_t;

  // field masks in place
  localparam logic [31:0] LIA_CLCT_ID_REVISION_MASK = clct_field_mask(
      LIA_CLCT_ID_REVISION_SHIFT, LIA_CLCT_ID_REVISION_BITS
  );
  localparam logic [31:0] LIA_CLCT_ID_NUM_CFEBS_MASK = clct_field_mask(
      LIA_CLCT_ID_NUM_CFEBS_SHIFT, LIA_CLCT_ID_NUM_CFEBS_BITS
  );
  localparam logic [31:0] LIA_CLCT_ID_SIGNATURE_MASK = clct_field_mask(
      LIA_CLCT_ID_SIGNATURE_SHIFT, LIA_CLCT_ID_SIGNATURE_BITS
  );
  localparam logic [31:0] LIA_CLCT_STATUS_BX0_ERROR_MASK = clct_field_mask(
      LIA_CLCT_STATUS_BX0_ERROR_SHIFT, 1
  );
  localparam logic [31:0] LIA_CLCT_STATUS_UPSET_MASK = clct_field_mask(
      LIA_CLCT_STATUS_UPSET_SHIFT, 1
  );
  localparam logic [31:0] LIA_CLCT_COMMAND_CLEAR_UPSET_MASK = clct_field_mask(
      LIA_CLCT_COMMAND_CLEAR_UPSET_SHIFT, 1
  );
  localparam logic [31:0] LIA_CLCT_INPUT_CTRL_PERSISTENCE_MASK = clct_field_mask(
      LIA_CLCT_INPUT_CTRL_PERSISTENCE_SHIFT, LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS
  );
  localparam logic [31:0] LIA_CLCT_AUTOMASK_CTRL_WINDOW_MASK = clct_field_mask(
      LIA_CLCT_AUTOMASK_CTRL_WINDOW_SHIFT, LIA_CLCT_AUTOMASK_CTRL_WINDOW_BITS
  );
  localparam logic [31:0] LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_MASK = clct_field_mask(
      LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT, LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_BITS
  );
  localparam logic [31:0] LIA_CLCT_AUTOMASK_CTRL_ENABLE_MASK = clct_field_mask(
      LIA_CLCT_AUTOMASK_CTRL_ENABLE_SHIFT, 1
  );
  localparam logic [31:0] LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_MASK = clct_field_mask(
      LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT, LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_BITS
  );
  localparam logic [31:0] LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_MASK = clct_field_mask(
      LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_SHIFT, LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_BITS
  );
  localparam logic [31:0] LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_MASK = clct_field_mask(
      LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_SHIFT, LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_BITS
  );
  localparam logic [31:0] LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_MASK = clct_field_mask(
      LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_SHIFT, LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_BITS
  );
  localparam logic [31:0] LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_MASK = clct_field_mask(
      LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_SHIFT, LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_BITS
  );
  localparam logic [31:0] LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_MASK = clct_field_mask(
      LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_SHIFT, LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_BITS
  );
  localparam logic [31:0] LIA_CLCT_FAST_CTRL_STROBE_MIN_WIDTH_MASK = clct_field_mask(
      LIA_CLCT_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT, LIA_CLCT_FAST_CTRL_STROBE_MIN_WIDTH_BITS
  );
  localparam logic [31:0] LIA_CLCT_FAST_CTRL_STROBE_MAX_WIDTH_MASK = clct_field_mask(
      LIA_CLCT_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT, LIA_CLCT_FAST_CTRL_STROBE_MAX_WIDTH_BITS
  );
  localparam logic [31:0] LIA_CLCT_FAST_CTRL_AUTO_RESYNC_MASK = clct_field_mask(
      LIA_CLCT_FAST_CTRL_AUTO_RESYNC_SHIFT, 1
  );
  localparam logic [31:0] LIA_CLCT_ORBIT_LENGTH_MASK = clct_field_mask(
      LIA_CLCT_ORBIT_LENGTH_SHIFT, LIA_CLCT_ORBIT_LENGTH_BITS
  );
  localparam logic [31:0] LIA_CLCT_ORBIT_BXN_OFFSET_MASK = clct_field_mask(
      LIA_CLCT_ORBIT_BXN_OFFSET_SHIFT, LIA_CLCT_ORBIT_BXN_OFFSET_BITS
  );
  localparam logic [31:0] LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_MASK = clct_field_mask(
      LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_SHIFT, LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_BITS
  );
  localparam logic [31:0] LIA_CLCT_CFEB_CTRL_BX_DELAY_MASK = clct_field_mask(
      LIA_CLCT_CFEB_CTRL_BX_DELAY_SHIFT, LIA_CLCT_CFEB_CTRL_BX_DELAY_BITS
  );
  localparam logic [31:0] LIA_CLCT_CFEB_CTRL_ENABLE_MASK = clct_field_mask(
      LIA_CLCT_CFEB_CTRL_ENABLE_SHIFT, 1
  );
  localparam logic [31:0] LIA_CLCT_PATTERN_MASK_MASK = clct_field_mask(
      LIA_CLCT_PATTERN_MASK_SHIFT, LIA_CLCT_PATTERN_MASK_BITS
  );

  /* verilator lint_on UNUSEDPARAM */

endpackage
