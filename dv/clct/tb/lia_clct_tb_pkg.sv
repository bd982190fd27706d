package lia_clct_tb_pkg;

  `include "lia_tb_fast_driver.svh"
  `include "lia_clct_tb_frontend.svh"
  `include "lia_clct_tb_chamber.svh"
  `include "lia_clct_tb_scoreboard.svh"

endpackage
