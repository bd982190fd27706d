package lia_corr_ref_pkg;

  import lia_common_pkg::*;
  import lia_corr_pkg::*;
  import lia_ref_fast_pkg::*;

  `include "lia_corr_ref_regs.svh"
  `include "lia_corr_ref.svh"

endpackage
