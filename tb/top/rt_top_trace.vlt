`verilator_config
// The traced build dumps the bus pins for sigrok, whose VCD input reads
// 1-bit signals only: keep the packages' constants out of the dump.
tracing_off -file "*rtl/rt_pkg.sv"
tracing_off -file "*tb/common/hbus_host_pkg.sv"
