`ifndef LIA_TB_PINS_SVH
`define LIA_TB_PINS_SVH

// One JTAG driver and its block pins PINS_tck, PINS_tms, PINS_tdi, PINS_trst_n, PINS_tdo and
// PINS_tdo_en, each indexed by INDEX where the pins are arrays (for example [ANODE]). The macro can
// stand once per chain in a module that declares clk, rst_n and cycle. The pins change in the
// middle of each cycle, so that the block samples them as if set at the edge.
`define LIA_TB_JTAG_PINS(JTAG, PINS, INDEX = ) \
  initial begin \
    JTAG = new(); \
    fork \
      JTAG.run(); \
    join_none \
  end \
 \
  always @(posedge clk) begin \
    ->JTAG.tick; \
  end \
 \
  always @(negedge clk) begin \
    PINS``_tck INDEX = JTAG.tck; \
    PINS``_tms INDEX = JTAG.tms; \
    PINS``_tdi INDEX = JTAG.tdi; \
    PINS``_trst_n INDEX = JTAG.trst_n; \
    JTAG.tdo = PINS``_tdo INDEX; \
    JTAG.tdo_en = PINS``_tdo_en INDEX; \
    JTAG.block_rst_n = rst_n; \
    JTAG.block_cycle = cycle; \
  end

// cycle watchdog, first statement of the clocked block that drives the pins
`define LIA_TB_WATCHDOG \
  cycles_run++; \
  if (cycles_run > watchdog_limit) begin \
    $display("TEST %s FAILED: cycle watchdog after %0d cycles", test_name, cycles_run); \
    $fatal(1, "watchdog"); \
  end

// plusargs TEST, SEED and WATCHDOG, read before the test starts
`define LIA_TB_PLUSARGS \
  begin \
    automatic int seed = 1; \
    void'($value$plusargs("TEST=%s", test_name)); \
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed)); \
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit)); \
  end

`endif
