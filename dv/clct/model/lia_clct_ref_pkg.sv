package lia_clct_ref_pkg;

  import lia_common_pkg::*;
  import lia_clct_pkg::*;
  import lia_ref_fast_pkg::*;

  `include "lia_clct_ref_regs.svh"
  `include "lia_clct_ref.svh"

endpackage
