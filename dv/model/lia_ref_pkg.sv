package lia_ref_pkg;

  typedef struct {
    int bxn;
    bit l1a;
    int l1a_number;
    bit bx0;
    bit bc_reset;
    bit resync;
    bit test_pulse;
    bit bx0_error_flag;
  } lia_ref_bx_t;

  `include "lia_ref_cfg.svh"
  `include "lia_ref_crc.svh"
  `include "lia_ref_fast.svh"
  `include "lia_ref_regs.svh"
  `include "lia_ref_trigger.svh"
  `include "lia_ref_readout.svh"

endpackage
