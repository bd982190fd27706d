# ASAP7 time unit is the picosecond
set clock_period 3125
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name core_clk -period $clock_period [get_ports i_clk]
# Setup keeps 50 ps for the cycle-to-cycle jitter of the 320 MHz source and for
# variation that a single corner does not model.
set_clock_uncertainty -setup 50 [get_clocks core_clk]

# Hold launches and captures on the same edge, so jitter does not apply. The
# 10 ps covers on-chip variation between the launch and capture clock branches.
set_clock_uncertainty -hold 10 [get_clocks core_clk]

set data_inputs [get_ports {i_alct* i_clct* i_bx0 i_bc_reset i_resync i_tck i_tms i_tdi
  i_trst_n}]

# The segment, strobe and JTAG inputs are asynchronous and each enters a two-flop
# synchronizer, so only the path to the first flop is timed. It gets the same
# budget as a synchronous input, which keeps the pin-to-flop wire short and
# leaves the flop most of the cycle to resolve.
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs

# A hold check on an asynchronous input means nothing, because the first
# synchronizer flop may go metastable whatever the arrival time. Without this
# exception the router pads every such input with hold buffers. Every data
# input of this block is asynchronous.
set_false_path -hold -from $data_inputs

set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# The reset is timed like a data input once it is buffered in layout. Before
# placement its fanout of every flop is one unbuffered net, so synthesis times
# data pins only.
if {[info exists ::env(LIA_UNBUFFERED_RESET)] && $::env(LIA_UNBUFFERED_RESET)} {
  set_false_path -from [get_ports i_rst_n]
} else {
  set_input_delay -max $input_max -clock core_clk [get_ports i_rst_n]
  set_input_delay -min $input_min -clock core_clk [get_ports i_rst_n]
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
