# Timing of ribbon_trace and hb_bridge: one 50 MHz clock for the host bus and
# Wishbone; every other port gets an input or output delay of 20 % of the
# period.
current_design $::env(DESIGN_NAME)

set clk_period 20.0
set io_delay [expr {$clk_period * 0.2}]

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# i_trip is asynchronous; it is constrained like the other inputs so that the
# path into the first synchronizer flop stays short.
set_input_delay $io_delay -clock i_clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock i_clk [all_outputs]
