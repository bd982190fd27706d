package lia_tb_pkg;

  `include "lia_tb_discriminator.svh"
  `include "lia_tb_chamber.svh"
  `include "lia_tb_fast_driver.svh"

endpackage
