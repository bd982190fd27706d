package lia_ref_pkg;

  typedef lia_ref_fast_pkg::lia_ref_bx_t lia_ref_bx_t;

  `include "lia_ref_cfg.svh"
  `include "lia_ref_crc.svh"
  `include "lia_ref_fast.svh"
  `include "lia_ref_regs.svh"
  `include "lia_ref_trigger.svh"
  `include "lia_ref_readout.svh"
  `include "lia_ref_spy.svh"

endpackage
