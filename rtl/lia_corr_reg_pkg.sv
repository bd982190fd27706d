package lia_corr_reg_pkg;

  // the map is shared with the software header, so the rtl reads only part of it
  /* verilator lint_off UNUSEDPARAM */

  import lia_common_pkg::*;
  import lia_cfg_fast_pkg::*;
  import lia_corr_pkg::*;

  function automatic logic [31:0] corr_field_mask(int shift, int bits);
    return ((32'd1 << bits) - 32'd1) << shift;
  endfunction

  // jtag
  localparam int LIA_CORR_IR_LENGTH = TAP_IR_LENGTH;
  localparam logic [3:0] LIA_CORR_IR_CAPTURE = TAP_IR_CAPTURE;
  localparam logic [3:0] LIA_CORR_IR_IDCODE = TAP_IR_IDCODE;
  localparam logic [3:0] LIA_CORR_IR_ADDRESS = TAP_IR_ADDRESS;
  localparam logic [3:0] LIA_CORR_IR_WRITE = TAP_IR_WRITE;
  localparam logic [3:0] LIA_CORR_IR_READ = TAP_IR_READ;
  localparam logic [3:0] LIA_CORR_IR_WRITE_INC = TAP_IR_WRITE_INC;
  localparam logic [3:0] LIA_CORR_IR_READ_INC = TAP_IR_READ_INC;
  localparam logic [3:0] LIA_CORR_IR_BYPASS = TAP_IR_BYPASS;
  localparam logic [31:0] LIA_CORR_IDCODE = {4'h1, 16'hC022, 11'h000, 1'b1};
  localparam int LIA_CORR_ADDRESS_LENGTH = TAP_ADDRESS_LENGTH;
  localparam int LIA_CORR_DATA_LENGTH = TAP_DATA_LENGTH;

  // register addresses
  localparam logic [15:0] LIA_CORR_REG_ID = 16'h0000;
  localparam logic [15:0] LIA_CORR_REG_SCRATCH = 16'h0001;
  localparam logic [15:0] LIA_CORR_REG_STATUS = 16'h0002;
  localparam logic [15:0] LIA_CORR_REG_COMMAND = 16'h0003;
  localparam logic [15:0] LIA_CORR_REG_ALCT_CTRL = 16'h0010;
  localparam logic [15:0] LIA_CORR_REG_CLCT_CTRL = 16'h0011;
  localparam logic [15:0] LIA_CORR_REG_MATCH_CTRL = 16'h0020;
  localparam logic [15:0] LIA_CORR_REG_FAST_CTRL = 16'h0030;
  localparam logic [15:0] LIA_CORR_REG_ORBIT = 16'h0031;
  localparam logic [15:0] LIA_CORR_REG_CNT_ALCT_IN = 16'h0300;
  localparam logic [15:0] LIA_CORR_REG_CNT_CLCT_IN = 16'h0301;
  localparam logic [15:0] LIA_CORR_REG_CNT_LCT_MATCHED = 16'h0302;
  localparam logic [15:0] LIA_CORR_REG_CNT_LCT_ALCT_ONLY = 16'h0303;
  localparam logic [15:0] LIA_CORR_REG_CNT_LCT_CLCT_ONLY = 16'h0304;
  localparam logic [15:0] LIA_CORR_REG_CNT_ALCT_UNMATCHED = 16'h0305;
  localparam logic [15:0] LIA_CORR_REG_CNT_CLCT_UNMATCHED = 16'h0306;
  localparam logic [15:0] LIA_CORR_REG_CNT_LCT_LOST = 16'h0307;
  localparam logic [15:0] LIA_CORR_REG_CNT_FLUSHED = 16'h0308;
  localparam logic [15:0] LIA_CORR_REG_CNT_BX0_ERROR = 16'h0309;
  localparam logic [15:0] LIA_CORR_REG_CNT_UPSET = 16'h030A;
  localparam logic [15:0] LIA_CORR_REG_CNT_GLITCH = 16'h0310;
  localparam logic [15:0] LIA_CORR_REG_CNT_TOO_WIDE = 16'h0318;
  localparam logic [15:0] LIA_CORR_REG_CNT_CAPTURE_ERROR = 16'h0320;
  localparam logic [15:0] LIA_CORR_REG_CNT_FORMAT_ERROR = 16'h0322;
  localparam logic [15:0] LIA_CORR_REG_CNT_BXN_ERROR = 16'h0324;
  localparam logic [15:0] LIA_CORR_REG_CNT_TRANSITIONS = 16'h0340;

  // control register of each input, by input index
  localparam logic [15:0] LIA_CORR_REG_INPUT_CTRL[NUM_INPUTS] = '{
      LIA_CORR_REG_ALCT_CTRL,
      LIA_CORR_REG_CLCT_CTRL
  };

  // array layout
  localparam int LIA_CORR_NUM_INPUTS = NUM_INPUTS;
  localparam int LIA_CORR_INPUT_ALCT = INPUT_ALCT;
  localparam int LIA_CORR_INPUT_CLCT = INPUT_CLCT;
  localparam int LIA_CORR_TRANSITIONS_STRIDE = 8;

  // strobe index of CNT_GLITCH and CNT_TOO_WIDE
  localparam int LIA_CORR_STROBE_BX0 = STROBE_BX0;
  localparam int LIA_CORR_STROBE_BC_RESET = STROBE_BC_RESET;
  localparam int LIA_CORR_STROBE_RESYNC = STROBE_RESYNC;

  // ID
  localparam int LIA_CORR_ID_REVISION_SHIFT = 0;
  localparam int LIA_CORR_ID_REVISION_BITS = 8;
  localparam int LIA_CORR_ID_SIGNATURE_SHIFT = 16;
  localparam int LIA_CORR_ID_SIGNATURE_BITS = 16;
  localparam logic [7:0] LIA_CORR_ID_REVISION_VALUE = 8'h01;
  localparam logic [15:0] LIA_CORR_ID_SIGNATURE_VALUE = 16'h4352;
  localparam logic [31:0] LIA_CORR_ID_VALUE = {8'h43, 8'h52, 8'h00, 8'h01};

  // STATUS
  localparam int LIA_CORR_STATUS_BX0_ERROR_SHIFT = 0;
  localparam int LIA_CORR_STATUS_UPSET_SHIFT = 1;
  localparam int LIA_CORR_STATUS_SYNC_ERROR_SHIFT = 2;
  localparam int LIA_CORR_STATUS_FORMAT_ERROR_SHIFT = 3;

  // COMMAND
  localparam int LIA_CORR_COMMAND_CLEAR_UPSET_SHIFT = 0;
  localparam int LIA_CORR_COMMAND_CLEAR_SYNC_ERROR_SHIFT = 1;
  localparam int LIA_CORR_COMMAND_CLEAR_FORMAT_ERROR_SHIFT = 2;

  // ALCT_CTRL
  localparam int LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_SHIFT = 0;
  localparam int LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_BITS = PHASE_W;
  localparam int LIA_CORR_ALCT_CTRL_BX_DELAY_SHIFT = 4;
  localparam int LIA_CORR_ALCT_CTRL_BX_DELAY_BITS = BX_DELAY_W;
  localparam int LIA_CORR_ALCT_CTRL_ENABLE_SHIFT = 8;
  localparam int LIA_CORR_ALCT_CTRL_BXN_CHECK_SHIFT = 9;
  localparam int LIA_CORR_ALCT_CTRL_BXN_DIFF_SHIFT = 16;
  localparam int LIA_CORR_ALCT_CTRL_BXN_DIFF_BITS = BXN_DIFF_W;

  // CLCT_CTRL, as ALCT_CTRL
  localparam int LIA_CORR_CLCT_CTRL_SAMPLE_PHASE_SHIFT = LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_SHIFT;
  localparam int LIA_CORR_CLCT_CTRL_SAMPLE_PHASE_BITS = LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_BITS;
  localparam int LIA_CORR_CLCT_CTRL_BX_DELAY_SHIFT = LIA_CORR_ALCT_CTRL_BX_DELAY_SHIFT;
  localparam int LIA_CORR_CLCT_CTRL_BX_DELAY_BITS = LIA_CORR_ALCT_CTRL_BX_DELAY_BITS;
  localparam int LIA_CORR_CLCT_CTRL_ENABLE_SHIFT = LIA_CORR_ALCT_CTRL_ENABLE_SHIFT;
  localparam int LIA_CORR_CLCT_CTRL_BXN_CHECK_SHIFT = LIA_CORR_ALCT_CTRL_BXN_CHECK_SHIFT;
  localparam int LIA_CORR_CLCT_CTRL_BXN_DIFF_SHIFT = LIA_CORR_ALCT_CTRL_BXN_DIFF_SHIFT;
  localparam int LIA_CORR_CLCT_CTRL_BXN_DIFF_BITS = LIA_CORR_ALCT_CTRL_BXN_DIFF_BITS;

  // MATCH_CTRL
  localparam int LIA_CORR_MATCH_CTRL_HALF_WIDTH_SHIFT = 0;
  localparam int LIA_CORR_MATCH_CTRL_HALF_WIDTH_BITS = HALF_WIDTH_W;
  localparam int LIA_CORR_MATCH_CTRL_ALCT_ONLY_SHIFT = 4;
  localparam int LIA_CORR_MATCH_CTRL_CLCT_ONLY_SHIFT = 5;

  // FAST_CTRL and ORBIT, laid out as in the other blocks
  localparam int LIA_CORR_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT = CFG_FAST_CTRL_MIN_WIDTH_SHIFT;
  localparam int LIA_CORR_FAST_CTRL_STROBE_MIN_WIDTH_BITS = CFG_FAST_CTRL_MIN_WIDTH_BITS;
  localparam int LIA_CORR_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT = CFG_FAST_CTRL_MAX_WIDTH_SHIFT;
  localparam int LIA_CORR_FAST_CTRL_STROBE_MAX_WIDTH_BITS = CFG_FAST_CTRL_MAX_WIDTH_BITS;
  localparam int LIA_CORR_FAST_CTRL_AUTO_RESYNC_SHIFT = CFG_FAST_CTRL_AUTO_RESYNC_SHIFT;
  localparam int LIA_CORR_ORBIT_ORBIT_LENGTH_SHIFT = CFG_ORBIT_LENGTH_SHIFT;
  localparam int LIA_CORR_ORBIT_ORBIT_LENGTH_BITS = CFG_ORBIT_LENGTH_BITS;
  localparam int LIA_CORR_ORBIT_BXN_OFFSET_SHIFT = CFG_ORBIT_BXN_OFFSET_SHIFT;
  localparam int LIA_CORR_ORBIT_BXN_OFFSET_BITS = CFG_ORBIT_BXN_OFFSET_BITS;

  // layouts of the triplicated register copies, one input layout for both inputs
  typedef struct packed {
    logic [LIA_CORR_ALCT_CTRL_BXN_DIFF_BITS-1:0]     bxn_diff;
    logic                                            bxn_check;
    logic                                            enable;
    logic [LIA_CORR_ALCT_CTRL_BX_DELAY_BITS-1:0]     bx_delay;
    logic [LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_BITS-1:0] sample_phase;
  } input_ctrl_t;

  typedef struct packed {
    logic                                           clct_only;
    logic                                           alct_only;
    logic [LIA_CORR_MATCH_CTRL_HALF_WIDTH_BITS-1:0] half_width;
  } match_ctrl_t;

  // field masks in place
  localparam logic [31:0] LIA_CORR_ID_REVISION_MASK = corr_field_mask(
      LIA_CORR_ID_REVISION_SHIFT, LIA_CORR_ID_REVISION_BITS
  );
  localparam logic [31:0] LIA_CORR_ID_SIGNATURE_MASK = corr_field_mask(
      LIA_CORR_ID_SIGNATURE_SHIFT, LIA_CORR_ID_SIGNATURE_BITS
  );
  localparam logic [31:0] LIA_CORR_STATUS_BX0_ERROR_MASK = corr_field_mask(
      LIA_CORR_STATUS_BX0_ERROR_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_STATUS_UPSET_MASK = corr_field_mask(
      LIA_CORR_STATUS_UPSET_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_STATUS_SYNC_ERROR_MASK = corr_field_mask(
      LIA_CORR_STATUS_SYNC_ERROR_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_STATUS_FORMAT_ERROR_MASK = corr_field_mask(
      LIA_CORR_STATUS_FORMAT_ERROR_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_COMMAND_CLEAR_UPSET_MASK = corr_field_mask(
      LIA_CORR_COMMAND_CLEAR_UPSET_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_COMMAND_CLEAR_SYNC_ERROR_MASK = corr_field_mask(
      LIA_CORR_COMMAND_CLEAR_SYNC_ERROR_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_COMMAND_CLEAR_FORMAT_ERROR_MASK = corr_field_mask(
      LIA_CORR_COMMAND_CLEAR_FORMAT_ERROR_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_MASK = corr_field_mask(
      LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_SHIFT, LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_BITS
  );
  localparam logic [31:0] LIA_CORR_ALCT_CTRL_BX_DELAY_MASK = corr_field_mask(
      LIA_CORR_ALCT_CTRL_BX_DELAY_SHIFT, LIA_CORR_ALCT_CTRL_BX_DELAY_BITS
  );
  localparam logic [31:0] LIA_CORR_ALCT_CTRL_ENABLE_MASK = corr_field_mask(
      LIA_CORR_ALCT_CTRL_ENABLE_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_ALCT_CTRL_BXN_CHECK_MASK = corr_field_mask(
      LIA_CORR_ALCT_CTRL_BXN_CHECK_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_ALCT_CTRL_BXN_DIFF_MASK = corr_field_mask(
      LIA_CORR_ALCT_CTRL_BXN_DIFF_SHIFT, LIA_CORR_ALCT_CTRL_BXN_DIFF_BITS
  );
  localparam logic [31:0] LIA_CORR_CLCT_CTRL_SAMPLE_PHASE_MASK = LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_MASK;
  localparam logic [31:0] LIA_CORR_CLCT_CTRL_BX_DELAY_MASK = LIA_CORR_ALCT_CTRL_BX_DELAY_MASK;
  localparam logic [31:0] LIA_CORR_CLCT_CTRL_ENABLE_MASK = LIA_CORR_ALCT_CTRL_ENABLE_MASK;
  localparam logic [31:0] LIA_CORR_CLCT_CTRL_BXN_CHECK_MASK = LIA_CORR_ALCT_CTRL_BXN_CHECK_MASK;
  localparam logic [31:0] LIA_CORR_CLCT_CTRL_BXN_DIFF_MASK = LIA_CORR_ALCT_CTRL_BXN_DIFF_MASK;
  localparam logic [31:0] LIA_CORR_MATCH_CTRL_HALF_WIDTH_MASK = corr_field_mask(
      LIA_CORR_MATCH_CTRL_HALF_WIDTH_SHIFT, LIA_CORR_MATCH_CTRL_HALF_WIDTH_BITS
  );
  localparam logic [31:0] LIA_CORR_MATCH_CTRL_ALCT_ONLY_MASK = corr_field_mask(
      LIA_CORR_MATCH_CTRL_ALCT_ONLY_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_MATCH_CTRL_CLCT_ONLY_MASK = corr_field_mask(
      LIA_CORR_MATCH_CTRL_CLCT_ONLY_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_FAST_CTRL_STROBE_MIN_WIDTH_MASK = corr_field_mask(
      LIA_CORR_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT, LIA_CORR_FAST_CTRL_STROBE_MIN_WIDTH_BITS
  );
  localparam logic [31:0] LIA_CORR_FAST_CTRL_STROBE_MAX_WIDTH_MASK = corr_field_mask(
      LIA_CORR_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT, LIA_CORR_FAST_CTRL_STROBE_MAX_WIDTH_BITS
  );
  localparam logic [31:0] LIA_CORR_FAST_CTRL_AUTO_RESYNC_MASK = corr_field_mask(
      LIA_CORR_FAST_CTRL_AUTO_RESYNC_SHIFT, 1
  );
  localparam logic [31:0] LIA_CORR_ORBIT_ORBIT_LENGTH_MASK = corr_field_mask(
      LIA_CORR_ORBIT_ORBIT_LENGTH_SHIFT, LIA_CORR_ORBIT_ORBIT_LENGTH_BITS
  );
  localparam logic [31:0] LIA_CORR_ORBIT_BXN_OFFSET_MASK = corr_field_mask(
      LIA_CORR_ORBIT_BXN_OFFSET_SHIFT, LIA_CORR_ORBIT_BXN_OFFSET_BITS
  );

  /* verilator lint_on UNUSEDPARAM */

endpackage
