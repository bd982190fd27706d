package lia_common_pkg;

  // bunch crossing timing
  localparam int PHASES = 8;
  localparam int PHASE_W = 3;
  localparam int BXN_W = 12;
  localparam int BX_FREE_W = 10;
  localparam int L1A_NUM_W = 24;
  localparam int DEFAULT_ORBIT = 3564;

  // chamber
  localparam int NUM_LAYERS = 6;

  // strobes, in the order used by every per-strobe vector
  localparam int STROBE_BX0 = 0;
  localparam int STROBE_BC_RESET = 1;
  localparam int STROBE_L1A = 2;
  localparam int STROBE_RESYNC = 3;
  localparam int STROBE_TEST_PULSE = 4;
  localparam int NUM_STROBES = 5;

  // jtag access protocol
  localparam int TAP_IR_LENGTH = 4;
  localparam logic [3:0] TAP_IR_CAPTURE = 4'b0101;
  localparam logic [3:0] TAP_IR_IDCODE = 4'h1;
  localparam logic [3:0] TAP_IR_ADDRESS = 4'h2;
  localparam logic [3:0] TAP_IR_WRITE = 4'h3;
  localparam logic [3:0] TAP_IR_READ = 4'h4;
  localparam logic [3:0] TAP_IR_WRITE_INC = 4'h5;
  localparam logic [3:0] TAP_IR_READ_INC = 4'h6;
  localparam logic [3:0] TAP_IR_BYPASS = 4'hF;
  localparam int TAP_ADDRESS_LENGTH = 16;
  localparam int TAP_DATA_LENGTH = 32;

  // fast control settings, voted
  typedef struct packed {
    logic [3:0]           strobe_min_width;
    logic [3:0]           strobe_max_width;
    logic                 auto_resync;
    logic [BXN_W-1:0]     orbit_length;
    logic [BXN_W-1:0]     bxn_offset;
    logic [L1A_NUM_W-1:0] l1a_offset;
  } fast_cfg_t;

  localparam fast_cfg_t FAST_CFG_DEFAULT = '{
      strobe_min_width: 4'd2,
      strobe_max_width: 4'd6,
      auto_resync: 1'b0,
      orbit_length: 12'(DEFAULT_ORBIT),
      bxn_offset: '0,
      l1a_offset: '0
  };

  // fast control record of one BX, published in phase 4 of the next BX
  typedef struct packed {
    logic [BX_FREE_W-1:0] bx_free;
    logic [BXN_W-1:0]     bxn;
    logic                 l1a;
    logic [L1A_NUM_W-1:0] l1a_number;
    logic                 bx0;
    logic                 bc_reset;
    logic                 resync;
    logic                 test_pulse;
    logic                 bx0_error_flag;
  } bx_rec_t;

  // event pulses for the counters, one cycle each
  typedef struct packed {
    logic [NUM_STROBES-1:0] accepted;
    logic [NUM_STROBES-1:0] glitch;
    logic [NUM_STROBES-1:0] too_wide;
    logic                   bx0_error;
  } fast_events_t;

endpackage
