package lia_corr_tb_pkg;

  `include "lia_tb_fast_driver.svh"
  `include "lia_corr_tb_source.svh"
  `include "lia_corr_tb_scoreboard.svh"

endpackage
