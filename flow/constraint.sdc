# Timing of every block: one 50 MHz clock for the host bus and Wishbone. The
# on-chip ports get an input or output delay of 20 % of the period; the
# host-bus ports of ribbon_trace and hb_bridge get the host's own figures.
current_design $::env(DESIGN_NAME)

set clk_period 20.0
set io_delay [expr {$clk_period * 0.2}]

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# i_trip is asynchronous; it is constrained like the other inputs so that the
# path into the first synchronizer flop stays short.
set_input_delay $io_delay -clock i_clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock i_clk [all_outputs]

# Host-bus ports, from the KS8695PX host-bus BFM (generics): the host changes
# address, chip select and strobes 3 ns after its edge (Taddr, Tcs, Trd,
# Twr), drives write data at 6 ns (Tdata_oe) and releases it at 2 ns
# (Tdata_z); it needs rdy_n stable from 3 ns before its edge to 1 ns after
# (Tsh_ibc_rdy_n) and read data from 2 ns before to 1 ns after
# (Tsh_ibc_data). A target may so change rdy_n from 1 to 17 ns after an edge
# and read data from 1 to 18 ns.
proc bus_input_delay {ports max min} {
  set_input_delay -max $max -clock i_clk [get_ports $ports]
  set_input_delay -min $min -clock i_clk [get_ports $ports]
}
proc bus_output_delay {ports max min} {
  set_output_delay -max $max -clock i_clk [get_ports $ports]
  set_output_delay -min $min -clock i_clk [get_ports $ports]
}

switch -- $::env(DESIGN_NAME) {
  ribbon_trace {
    # The analyzer samples the pins at the host's edge: the host's own
    # changes, ready as any target may drive it, and data as read data or
    # the host's write data (from 2 to 6 ns).
    bus_input_delay {i_bus_cs_n i_bus_rd_n i_bus_wr_n* i_bus_addr*} 3.0 3.0
    bus_input_delay {i_bus_rdy_n} 17.0 1.0
    bus_input_delay {i_bus_data*} 18.0 1.0
  }
  hb_bridge {
    # The bridge is the target: its ready and read data must meet the host's
    # setup and hold. The data bus's output enable decides when read data
    # reaches the bus, so it has the read data's figures.
    bus_input_delay {i_hb_cs_n i_hb_rd_n i_hb_wr_n* i_hb_addr*} 3.0 3.0
    bus_input_delay {i_hb_data*} 6.0 2.0
    bus_output_delay {o_hb_rdy_n} 3.0 -1.0
    bus_output_delay {o_hb_data* o_hb_data_oe} 2.0 -1.0
  }
  default {
  }
}
