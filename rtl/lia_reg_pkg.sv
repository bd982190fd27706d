package lia_reg_pkg;

  // the map is shared with the software header, so the rtl reads only part of it
  /* verilator lint_off UNUSEDPARAM */

  import lia_cfg_fast_pkg::*;
  import lia_pkg::*;

  function automatic logic [31:0] field_mask(int shift, int bits);
    return ((32'd1 << bits) - 32'd1) << shift;
  endfunction

  // jtag
  localparam int LIA_IR_LENGTH = lia_common_pkg::TAP_IR_LENGTH;
  localparam logic [3:0] LIA_IR_CAPTURE = lia_common_pkg::TAP_IR_CAPTURE;
  localparam logic [3:0] LIA_IR_IDCODE = lia_common_pkg::TAP_IR_IDCODE;
  localparam logic [3:0] LIA_IR_ADDRESS = lia_common_pkg::TAP_IR_ADDRESS;
  localparam logic [3:0] LIA_IR_WRITE = lia_common_pkg::TAP_IR_WRITE;
  localparam logic [3:0] LIA_IR_READ = lia_common_pkg::TAP_IR_READ;
  localparam logic [3:0] LIA_IR_WRITE_INC = lia_common_pkg::TAP_IR_WRITE_INC;
  localparam logic [3:0] LIA_IR_READ_INC = lia_common_pkg::TAP_IR_READ_INC;
  localparam logic [3:0] LIA_IR_BYPASS = lia_common_pkg::TAP_IR_BYPASS;
  localparam logic [31:0] LIA_IDCODE = {4'h1, 16'hA1C7, 11'h000, 1'b1};
  localparam int LIA_ADDRESS_LENGTH = lia_common_pkg::TAP_ADDRESS_LENGTH;
  localparam int LIA_DATA_LENGTH = lia_common_pkg::TAP_DATA_LENGTH;

  // register addresses
  localparam logic [15:0] LIA_REG_ID = 16'h0000;
  localparam logic [15:0] LIA_REG_SCRATCH = 16'h0001;
  localparam logic [15:0] LIA_REG_STATUS = 16'h0002;
  localparam logic [15:0] LIA_REG_COMMAND = 16'h0003;
  localparam logic [15:0] LIA_REG_INPUT_CTRL = 16'h0010;
  localparam logic [15:0] LIA_REG_INJECT_CTRL = 16'h0011;
  localparam logic [15:0] LIA_REG_AUTOMASK_CTRL = 16'h0012;
  localparam logic [15:0] LIA_REG_TRIG_CTRL = 16'h0020;
  localparam logic [15:0] LIA_REG_COLLISION_ENVELOPE = 16'h0021;
  localparam logic [15:0] LIA_REG_ACCEL_ENVELOPE = 16'h0022;
  localparam logic [15:0] LIA_REG_FAST_CTRL = 16'h0030;
  localparam logic [15:0] LIA_REG_ORBIT = 16'h0031;
  localparam logic [15:0] LIA_REG_L1A_OFFSET = 16'h0032;
  localparam logic [15:0] LIA_REG_READOUT_CTRL = 16'h0040;
  localparam logic [15:0] LIA_REG_READOUT_ID = 16'h0041;
  localparam logic [15:0] LIA_REG_SPY_CTRL = 16'h0050;
  localparam logic [15:0] LIA_REG_SPY_STATUS = 16'h0051;
  localparam logic [15:0] LIA_REG_PHASE_DELAY = 16'h0100;
  localparam logic [15:0] LIA_REG_HOT_MASK = 16'h0200;
  localparam logic [15:0] LIA_REG_INJECT_PATTERN = 16'h0240;
  localparam logic [15:0] LIA_REG_AUTOMASK = 16'h0280;
  localparam logic [15:0] LIA_REG_CNT_PRETRIG = 16'h0300;
  localparam logic [15:0] LIA_REG_CNT_LCT = 16'h0301;
  localparam logic [15:0] LIA_REG_CNT_L1A = 16'h0302;
  localparam logic [15:0] LIA_REG_CNT_EVENTS_SENT = 16'h0303;
  localparam logic [15:0] LIA_REG_CNT_OVERFLOW = 16'h0304;
  localparam logic [15:0] LIA_REG_CNT_LOST = 16'h0305;
  localparam logic [15:0] LIA_REG_CNT_BX0_ERROR = 16'h0306;
  localparam logic [15:0] LIA_REG_CNT_UPSET = 16'h0307;
  localparam logic [15:0] LIA_REG_CNT_AUTOMASKED = 16'h0308;
  localparam logic [15:0] LIA_REG_CNT_GLITCH = 16'h0310;
  localparam logic [15:0] LIA_REG_CNT_TOO_WIDE = 16'h0318;
  localparam logic [15:0] LIA_REG_SPY_DATA = 16'h0400;

  // array layout
  localparam int LIA_CHANNEL_WORDS_PER_SLICE = 3;
  localparam int LIA_PHASE_DELAY_BITS = 3;
  localparam int LIA_PHASE_DELAY_GROUPS_PER_WORD = 8;
  localparam int LIA_SPY_SLOTS = SPY_BX;
  localparam int LIA_SPY_SLOT_STRIDE = 32;
  localparam int LIA_ENVELOPE_LAYER_BITS = ENV_OFFSETS;

  // strobe index of CNT_GLITCH and CNT_TOO_WIDE
  localparam int LIA_STROBE_BX0 = STROBE_BX0;
  localparam int LIA_STROBE_BC_RESET = STROBE_BC_RESET;
  localparam int LIA_STROBE_L1A = STROBE_L1A;
  localparam int LIA_STROBE_RESYNC = STROBE_RESYNC;
  localparam int LIA_STROBE_TEST_PULSE = STROBE_TEST_PULSE;

  // ID
  localparam int LIA_ID_REVISION_SHIFT = 0;
  localparam int LIA_ID_REVISION_BITS = 8;
  localparam int LIA_ID_NUM_SLICES_SHIFT = 8;
  localparam int LIA_ID_NUM_SLICES_BITS = 8;
  localparam int LIA_ID_SIGNATURE_SHIFT = 16;
  localparam int LIA_ID_SIGNATURE_BITS = 16;
  localparam logic [7:0] LIA_ID_REVISION_VALUE = 8'h01;
  localparam logic [15:0] LIA_ID_SIGNATURE_VALUE = 16'h4C41;

  // STATUS
  localparam int LIA_STATUS_PENDING_SHIFT = 0;
  localparam int LIA_STATUS_PENDING_BITS = PENDING_W;
  localparam int LIA_STATUS_BUSY_SHIFT = 6;
  localparam int LIA_STATUS_BX0_ERROR_SHIFT = 7;
  localparam int LIA_STATUS_UPSET_SHIFT = 8;
  localparam int LIA_STATUS_SPY_ARMED_SHIFT = 9;
  localparam int LIA_STATUS_SPY_DONE_SHIFT = 10;

  // COMMAND
  localparam int LIA_COMMAND_INJECT_FIRE_SHIFT = 0;
  localparam int LIA_COMMAND_SPY_ARM_SHIFT = 1;
  localparam int LIA_COMMAND_CLEAR_UPSET_SHIFT = 2;

  // INPUT_CTRL
  localparam int LIA_INPUT_CTRL_FILTER_WIDTH_SHIFT = 0;
  localparam int LIA_INPUT_CTRL_FILTER_WIDTH_BITS = 4;
  localparam int LIA_INPUT_CTRL_STRETCH_SHIFT = 4;
  localparam int LIA_INPUT_CTRL_STRETCH_BITS = 4;
  localparam int LIA_INPUT_CTRL_LOCKOUT_SHIFT = 8;
  localparam int LIA_INPUT_CTRL_LOCKOUT_BITS = 2;
  localparam int LIA_INPUT_CTRL_MASK_ALL_SHIFT = 12;

  // INJECT_CTRL
  localparam int LIA_INJECT_CTRL_MODE_SHIFT = 0;
  localparam int LIA_INJECT_CTRL_MODE_BITS = 2;
  localparam int LIA_INJECT_CTRL_ON_TEST_PULSE_SHIFT = 2;
  localparam int LIA_INJECT_CTRL_KEY_SHIFT = 4;
  localparam int LIA_INJECT_CTRL_KEY_BITS = 4;
  localparam int LIA_INJECT_CTRL_SLICES_SHIFT = 8;
  localparam int LIA_INJECT_CTRL_SLICES_BITS = MAX_SLICES;
  localparam int LIA_INJECT_CTRL_DELAY_SHIFT = 16;
  localparam int LIA_INJECT_CTRL_DELAY_BITS = 8;

  // AUTOMASK_CTRL
  localparam int LIA_AUTOMASK_CTRL_WINDOW_SHIFT = 0;
  localparam int LIA_AUTOMASK_CTRL_WINDOW_BITS = 16;
  localparam int LIA_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT = 16;
  localparam int LIA_AUTOMASK_CTRL_HOT_THRESHOLD_BITS = 6;
  localparam int LIA_AUTOMASK_CTRL_ENABLE_SHIFT = 24;

  // TRIG_CTRL
  localparam int LIA_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT = 0;
  localparam int LIA_TRIG_CTRL_PRETRIG_THRESHOLD_BITS = 3;
  localparam int LIA_TRIG_CTRL_VALID_THRESHOLD_SHIFT = 4;
  localparam int LIA_TRIG_CTRL_VALID_THRESHOLD_BITS = 3;
  localparam int LIA_TRIG_CTRL_DRIFT_DELAY_SHIFT = 8;
  localparam int LIA_TRIG_CTRL_DRIFT_DELAY_BITS = 4;
  localparam int LIA_TRIG_CTRL_TRIG_MODE_SHIFT = 12;
  localparam int LIA_TRIG_CTRL_TRIG_MODE_BITS = 2;
  localparam int LIA_TRIG_CTRL_PREF_MODE_SHIFT = 14;
  localparam int LIA_TRIG_CTRL_PREF_MODE_BITS = 2;
  localparam int LIA_TRIG_CTRL_GHOST_DISTANCE_SHIFT = 16;
  localparam int LIA_TRIG_CTRL_GHOST_DISTANCE_BITS = 2;

  // COLLISION_ENVELOPE and ACCEL_ENVELOPE, layer L at LIA_ENVELOPE_LAYER_BITS * L
  localparam int LIA_ENVELOPE_SHIFT = 0;
  localparam int LIA_ENVELOPE_BITS = NUM_LAYERS * ENV_OFFSETS;

  // FAST_CTRL and ORBIT, laid out as in the other blocks
  localparam int LIA_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT = CFG_FAST_CTRL_MIN_WIDTH_SHIFT;
  localparam int LIA_FAST_CTRL_STROBE_MIN_WIDTH_BITS = CFG_FAST_CTRL_MIN_WIDTH_BITS;
  localparam int LIA_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT = CFG_FAST_CTRL_MAX_WIDTH_SHIFT;
  localparam int LIA_FAST_CTRL_STROBE_MAX_WIDTH_BITS = CFG_FAST_CTRL_MAX_WIDTH_BITS;
  localparam int LIA_FAST_CTRL_AUTO_RESYNC_SHIFT = CFG_FAST_CTRL_AUTO_RESYNC_SHIFT;
  localparam int LIA_ORBIT_LENGTH_SHIFT = CFG_ORBIT_LENGTH_SHIFT;
  localparam int LIA_ORBIT_LENGTH_BITS = CFG_ORBIT_LENGTH_BITS;
  localparam int LIA_ORBIT_BXN_OFFSET_SHIFT = CFG_ORBIT_BXN_OFFSET_SHIFT;
  localparam int LIA_ORBIT_BXN_OFFSET_BITS = CFG_ORBIT_BXN_OFFSET_BITS;

  // L1A_OFFSET
  localparam int LIA_L1A_OFFSET_SHIFT = 0;
  localparam int LIA_L1A_OFFSET_BITS = L1A_NUM_W;

  // READOUT_CTRL
  localparam int LIA_READOUT_CTRL_L1A_LATENCY_SHIFT = 0;
  localparam int LIA_READOUT_CTRL_L1A_LATENCY_BITS = LATENCY_W;
  localparam int LIA_READOUT_CTRL_WINDOW_SHIFT = 16;
  localparam int LIA_READOUT_CTRL_WINDOW_BITS = WINDOW_W;
  localparam int LIA_READOUT_CTRL_PRE_BINS_SHIFT = 24;
  localparam int LIA_READOUT_CTRL_PRE_BINS_BITS = PRE_BINS_W;

  // READOUT_ID
  localparam int LIA_READOUT_ID_DUMP_MODE_SHIFT = 0;
  localparam int LIA_READOUT_ID_DUMP_MODE_BITS = 2;
  localparam int LIA_READOUT_ID_CHAMBER_ID_SHIFT = 16;
  localparam int LIA_READOUT_ID_CHAMBER_ID_BITS = 12;

  // SPY_CTRL
  localparam int LIA_SPY_CTRL_TRIGGER_SHIFT = 0;
  localparam int LIA_SPY_CTRL_TRIGGER_BITS = 2;
  localparam int LIA_SPY_CTRL_POST_SHIFT = 4;
  localparam int LIA_SPY_CTRL_POST_BITS = 4;
  localparam int LIA_SPY_CTRL_BXN_SHIFT = 16;
  localparam int LIA_SPY_CTRL_BXN_BITS = BXN_W;

  // SPY_STATUS
  localparam int LIA_SPY_STATUS_ARMED_SHIFT = 0;
  localparam int LIA_SPY_STATUS_DONE_SHIFT = 1;
  localparam int LIA_SPY_STATUS_TRIGGER_SLOT_SHIFT = 4;
  localparam int LIA_SPY_STATUS_TRIGGER_SLOT_BITS = 4;
  localparam int LIA_SPY_STATUS_NEXT_SLOT_SHIFT = 8;
  localparam int LIA_SPY_STATUS_NEXT_SLOT_BITS = 4;

  // field masks in place
  localparam logic [31:0] LIA_ID_REVISION_MASK = field_mask(
      LIA_ID_REVISION_SHIFT, LIA_ID_REVISION_BITS
  );
  localparam logic [31:0] LIA_ID_NUM_SLICES_MASK = field_mask(
      LIA_ID_NUM_SLICES_SHIFT, LIA_ID_NUM_SLICES_BITS
  );
  localparam logic [31:0] LIA_ID_SIGNATURE_MASK = field_mask(
      LIA_ID_SIGNATURE_SHIFT, LIA_ID_SIGNATURE_BITS
  );
  localparam logic [31:0] LIA_STATUS_PENDING_MASK = field_mask(
      LIA_STATUS_PENDING_SHIFT, LIA_STATUS_PENDING_BITS
  );
  localparam logic [31:0] LIA_STATUS_BUSY_MASK = field_mask(LIA_STATUS_BUSY_SHIFT, 1);
  localparam logic [31:0] LIA_STATUS_BX0_ERROR_MASK = field_mask(LIA_STATUS_BX0_ERROR_SHIFT, 1);
  localparam logic [31:0] LIA_STATUS_UPSET_MASK = field_mask(LIA_STATUS_UPSET_SHIFT, 1);
  localparam logic [31:0] LIA_STATUS_SPY_ARMED_MASK = field_mask(LIA_STATUS_SPY_ARMED_SHIFT, 1);
  localparam logic [31:0] LIA_STATUS_SPY_DONE_MASK = field_mask(LIA_STATUS_SPY_DONE_SHIFT, 1);
  localparam logic [31:0] LIA_COMMAND_INJECT_FIRE_MASK = field_mask(
      LIA_COMMAND_INJECT_FIRE_SHIFT, 1
  );
  localparam logic [31:0] LIA_COMMAND_SPY_ARM_MASK = field_mask(LIA_COMMAND_SPY_ARM_SHIFT, 1);
  localparam logic [31:0] LIA_COMMAND_CLEAR_UPSET_MASK = field_mask(
      LIA_COMMAND_CLEAR_UPSET_SHIFT, 1
  );
  localparam logic [31:0] LIA_INPUT_CTRL_FILTER_WIDTH_MASK = field_mask(
      LIA_INPUT_CTRL_FILTER_WIDTH_SHIFT, LIA_INPUT_CTRL_FILTER_WIDTH_BITS
  );
  localparam logic [31:0] LIA_INPUT_CTRL_STRETCH_MASK = field_mask(
      LIA_INPUT_CTRL_STRETCH_SHIFT, LIA_INPUT_CTRL_STRETCH_BITS
  );
  localparam logic [31:0] LIA_INPUT_CTRL_LOCKOUT_MASK = field_mask(
      LIA_INPUT_CTRL_LOCKOUT_SHIFT, LIA_INPUT_CTRL_LOCKOUT_BITS
  );
  localparam logic [31:0] LIA_INPUT_CTRL_MASK_ALL_MASK = field_mask(
      LIA_INPUT_CTRL_MASK_ALL_SHIFT, 1
  );
  localparam logic [31:0] LIA_INJECT_CTRL_MODE_MASK = field_mask(
      LIA_INJECT_CTRL_MODE_SHIFT, LIA_INJECT_CTRL_MODE_BITS
  );
  localparam logic [31:0] LIA_INJECT_CTRL_ON_TEST_PULSE_MASK = field_mask(
      LIA_INJECT_CTRL_ON_TEST_PULSE_SHIFT, 1
  );
  localparam logic [31:0] LIA_INJECT_CTRL_KEY_MASK = field_mask(
      LIA_INJECT_CTRL_KEY_SHIFT, LIA_INJECT_CTRL_KEY_BITS
  );
  localparam logic [31:0] LIA_INJECT_CTRL_SLICES_MASK = field_mask(
      LIA_INJECT_CTRL_SLICES_SHIFT, LIA_INJECT_CTRL_SLICES_BITS
  );
  localparam logic [31:0] LIA_INJECT_CTRL_DELAY_MASK = field_mask(
      LIA_INJECT_CTRL_DELAY_SHIFT, LIA_INJECT_CTRL_DELAY_BITS
  );
  localparam logic [31:0] LIA_AUTOMASK_CTRL_WINDOW_MASK = field_mask(
      LIA_AUTOMASK_CTRL_WINDOW_SHIFT, LIA_AUTOMASK_CTRL_WINDOW_BITS
  );
  localparam logic [31:0] LIA_AUTOMASK_CTRL_HOT_THRESHOLD_MASK = field_mask(
      LIA_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT, LIA_AUTOMASK_CTRL_HOT_THRESHOLD_BITS
  );
  localparam logic [31:0] LIA_AUTOMASK_CTRL_ENABLE_MASK = field_mask(
      LIA_AUTOMASK_CTRL_ENABLE_SHIFT, 1
  );
  localparam logic [31:0] LIA_TRIG_CTRL_PRETRIG_THRESHOLD_MASK = field_mask(
      LIA_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT, LIA_TRIG_CTRL_PRETRIG_THRESHOLD_BITS
  );
  localparam logic [31:0] LIA_TRIG_CTRL_VALID_THRESHOLD_MASK = field_mask(
      LIA_TRIG_CTRL_VALID_THRESHOLD_SHIFT, LIA_TRIG_CTRL_VALID_THRESHOLD_BITS
  );
  localparam logic [31:0] LIA_TRIG_CTRL_DRIFT_DELAY_MASK = field_mask(
      LIA_TRIG_CTRL_DRIFT_DELAY_SHIFT, LIA_TRIG_CTRL_DRIFT_DELAY_BITS
  );
  localparam logic [31:0] LIA_TRIG_CTRL_TRIG_MODE_MASK = field_mask(
      LIA_TRIG_CTRL_TRIG_MODE_SHIFT, LIA_TRIG_CTRL_TRIG_MODE_BITS
  );
  localparam logic [31:0] LIA_TRIG_CTRL_PREF_MODE_MASK = field_mask(
      LIA_TRIG_CTRL_PREF_MODE_SHIFT, LIA_TRIG_CTRL_PREF_MODE_BITS
  );
  localparam logic [31:0] LIA_TRIG_CTRL_GHOST_DISTANCE_MASK = field_mask(
      LIA_TRIG_CTRL_GHOST_DISTANCE_SHIFT, LIA_TRIG_CTRL_GHOST_DISTANCE_BITS
  );
  localparam logic [31:0] LIA_ENVELOPE_MASK = field_mask(LIA_ENVELOPE_SHIFT, LIA_ENVELOPE_BITS);
  localparam logic [31:0] LIA_FAST_CTRL_STROBE_MIN_WIDTH_MASK = field_mask(
      LIA_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT, LIA_FAST_CTRL_STROBE_MIN_WIDTH_BITS
  );
  localparam logic [31:0] LIA_FAST_CTRL_STROBE_MAX_WIDTH_MASK = field_mask(
      LIA_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT, LIA_FAST_CTRL_STROBE_MAX_WIDTH_BITS
  );
  localparam logic [31:0] LIA_FAST_CTRL_AUTO_RESYNC_MASK = field_mask(
      LIA_FAST_CTRL_AUTO_RESYNC_SHIFT, 1
  );
  localparam logic [31:0] LIA_ORBIT_LENGTH_MASK = field_mask(
      LIA_ORBIT_LENGTH_SHIFT, LIA_ORBIT_LENGTH_BITS
  );
  localparam logic [31:0] LIA_ORBIT_BXN_OFFSET_MASK = field_mask(
      LIA_ORBIT_BXN_OFFSET_SHIFT, LIA_ORBIT_BXN_OFFSET_BITS
  );
  localparam logic [31:0] LIA_L1A_OFFSET_MASK = field_mask(
      LIA_L1A_OFFSET_SHIFT, LIA_L1A_OFFSET_BITS
  );
  localparam logic [31:0] LIA_READOUT_CTRL_L1A_LATENCY_MASK = field_mask(
      LIA_READOUT_CTRL_L1A_LATENCY_SHIFT, LIA_READOUT_CTRL_L1A_LATENCY_BITS
  );
  localparam logic [31:0] LIA_READOUT_CTRL_WINDOW_MASK = field_mask(
      LIA_READOUT_CTRL_WINDOW_SHIFT, LIA_READOUT_CTRL_WINDOW_BITS
  );
  localparam logic [31:0] LIA_READOUT_CTRL_PRE_BINS_MASK = field_mask(
      LIA_READOUT_CTRL_PRE_BINS_SHIFT, LIA_READOUT_CTRL_PRE_BINS_BITS
  );
  localparam logic [31:0] LIA_READOUT_ID_DUMP_MODE_MASK = field_mask(
      LIA_READOUT_ID_DUMP_MODE_SHIFT, LIA_READOUT_ID_DUMP_MODE_BITS
  );
  localparam logic [31:0] LIA_READOUT_ID_CHAMBER_ID_MASK = field_mask(
      LIA_READOUT_ID_CHAMBER_ID_SHIFT, LIA_READOUT_ID_CHAMBER_ID_BITS
  );
  localparam logic [31:0] LIA_SPY_CTRL_TRIGGER_MASK = field_mask(
      LIA_SPY_CTRL_TRIGGER_SHIFT, LIA_SPY_CTRL_TRIGGER_BITS
  );
  localparam logic [31:0] LIA_SPY_CTRL_POST_MASK = field_mask(
      LIA_SPY_CTRL_POST_SHIFT, LIA_SPY_CTRL_POST_BITS
  );
  localparam logic [31:0] LIA_SPY_CTRL_BXN_MASK = field_mask(
      LIA_SPY_CTRL_BXN_SHIFT, LIA_SPY_CTRL_BXN_BITS
  );
  localparam logic [31:0] LIA_SPY_STATUS_ARMED_MASK = field_mask(LIA_SPY_STATUS_ARMED_SHIFT, 1);
  localparam logic [31:0] LIA_SPY_STATUS_DONE_MASK = field_mask(LIA_SPY_STATUS_DONE_SHIFT, 1);
  localparam logic [31:0] LIA_SPY_STATUS_TRIGGER_SLOT_MASK = field_mask(
      LIA_SPY_STATUS_TRIGGER_SLOT_SHIFT, LIA_SPY_STATUS_TRIGGER_SLOT_BITS
  );
  localparam logic [31:0] LIA_SPY_STATUS_NEXT_SLOT_MASK = field_mask(
      LIA_SPY_STATUS_NEXT_SLOT_SHIFT, LIA_SPY_STATUS_NEXT_SLOT_BITS
  );

  // field values
  localparam int LIA_INJECT_MODE_OFF = int'(INJECT_OFF);
  localparam int LIA_INJECT_MODE_COLLISION = int'(INJECT_COLLISION);
  localparam int LIA_INJECT_MODE_ACCEL = int'(INJECT_ACCEL);
  localparam int LIA_INJECT_MODE_PATTERN = int'(INJECT_PATTERN);
  localparam int LIA_TRIG_MODE_EITHER = int'(TRIG_EITHER);
  localparam int LIA_TRIG_MODE_ACCEL_ONLY = int'(TRIG_ACCEL_ONLY);
  localparam int LIA_TRIG_MODE_COLL_ONLY = int'(TRIG_COLL_ONLY);
  localparam int LIA_TRIG_MODE_ACCEL_VETO = int'(TRIG_ACCEL_VETO);
  localparam int LIA_PREF_MODE_IGNORE_ACCEL = int'(PREF_IGNORE_ACCEL);
  localparam int LIA_PREF_MODE_COLLISION = int'(PREF_COLLISION);
  localparam int LIA_PREF_MODE_ACCEL = int'(PREF_ACCEL);
  localparam int LIA_PREF_MODE_IGNORE_COLL = int'(PREF_IGNORE_COLL);
  localparam int LIA_DUMP_MODE_NONE = int'(DUMP_NONE);
  localparam int LIA_DUMP_MODE_FULL = int'(DUMP_FULL);
  localparam int LIA_DUMP_MODE_LOCAL = int'(DUMP_LOCAL);
  localparam int LIA_DUMP_MODE_FULL3 = int'(DUMP_FULL3);
  localparam int LIA_SPY_TRIGGER_IMMEDIATE = int'(SPY_IMMEDIATE);
  localparam int LIA_SPY_TRIGGER_NEXT_LCT = int'(SPY_NEXT_LCT);
  localparam int LIA_SPY_TRIGGER_BXN_MATCH = int'(SPY_BXN_MATCH);
  localparam int LIA_SPY_TRIGGER_NEVER = int'(SPY_NEVER);

  /* verilator lint_on UNUSEDPARAM */

endpackage
