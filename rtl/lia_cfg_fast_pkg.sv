package lia_cfg_fast_pkg;

  import lia_common_pkg::*;

  // FAST_CTRL
  localparam int CFG_FAST_CTRL_MIN_WIDTH_SHIFT = 0;
  localparam int CFG_FAST_CTRL_MIN_WIDTH_BITS = 4;
  localparam int CFG_FAST_CTRL_MAX_WIDTH_SHIFT = 4;
  localparam int CFG_FAST_CTRL_MAX_WIDTH_BITS = 4;
  localparam int CFG_FAST_CTRL_AUTO_RESYNC_SHIFT = 8;

  // ORBIT
  localparam int CFG_ORBIT_LENGTH_SHIFT = 0;
  localparam int CFG_ORBIT_LENGTH_BITS = BXN_W;
  localparam int CFG_ORBIT_BXN_OFFSET_SHIFT = 16;
  localparam int CFG_ORBIT_BXN_OFFSET_BITS = BXN_W;

  // layouts of the triplicated register copies
  typedef struct packed {
    logic                                    auto_resync;
    logic [CFG_FAST_CTRL_MAX_WIDTH_BITS-1:0] max_width;
    logic [CFG_FAST_CTRL_MIN_WIDTH_BITS-1:0] min_width;
  } cfg_fast_ctrl_t;

  typedef struct packed {
    logic [CFG_ORBIT_BXN_OFFSET_BITS-1:0] bxn_offset;
    logic [CFG_ORBIT_LENGTH_BITS-1:0]     length;
  } cfg_orbit_t;

  // register words as read back, the anode's l1a_offset has no place in them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TAP_DATA_LENGTH-1:0] cfg_fast_ctrl_word(fast_cfg_t fast);
    logic [TAP_DATA_LENGTH-1:0] word;
    word = '0;
    word[CFG_FAST_CTRL_MIN_WIDTH_SHIFT+:CFG_FAST_CTRL_MIN_WIDTH_BITS] = fast.strobe_min_width;
    word[CFG_FAST_CTRL_MAX_WIDTH_SHIFT+:CFG_FAST_CTRL_MAX_WIDTH_BITS] = fast.strobe_max_width;
    word[CFG_FAST_CTRL_AUTO_RESYNC_SHIFT] = fast.auto_resync;
    return word;
  endfunction

  function automatic logic [TAP_DATA_LENGTH-1:0] cfg_orbit_word(fast_cfg_t fast);
    logic [TAP_DATA_LENGTH-1:0] word;
    word = '0;
    word[CFG_ORBIT_LENGTH_SHIFT+:CFG_ORBIT_LENGTH_BITS] = fast.orbit_length;
    word[CFG_ORBIT_BXN_OFFSET_SHIFT+:CFG_ORBIT_BXN_OFFSET_BITS] = fast.bxn_offset;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
