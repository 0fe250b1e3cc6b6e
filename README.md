# ribbon-trace

A passive bus analyzer, in synthesizable SystemVerilog, for the parallel host bus between the
controller CPU and the PWM and current-sense logic of a motor-drive ASIC. It registers the bus pins,
rebuilds every bus cycle (type, byte lanes, address, data), counts each phase in clocks, checks the
counts against programmable limits, triggers on programmable conditions, keeps a circular history
around the trigger in flops and is read out over a 32-bit Wishbone B4 classic slave. On the bus side
it has inputs only. One 50 MHz clock; target library sky130hd.

The specification is [doc/spec.rst](doc/spec.rst): units, phase model, violation rules, record
format, capture control, register map and latencies.

## Ports

| port | dir | width | meaning |
|---|---|---|---|
| i_clk | in | 1 | 50 MHz clock, bus and Wishbone |
| i_rst_n | in | 1 | synchronous reset, active low |
| i_bus_cs_n, i_bus_rd_n | in | 1 | chip select, read strobe (active low) |
| i_bus_wr_n | in | DATA_W/8 | one write strobe per byte lane (active low) |
| i_bus_rdy_n | in | 1 | ready (active low; high is a wait state) |
| i_bus_addr | in | ADDR_W | word address, bus address bits ADDR_W+1:2 |
| i_bus_data | in | DATA_W | data |
| i_trip | in | 1 | overcurrent comparator, asynchronous |
| i_wb_cyc, i_wb_stb, i_wb_we | in | 1 | Wishbone B4 classic |
| i_wb_adr | in | 10 | byte address bits 11:2 |
| i_wb_sel | in | 4 | byte selects |
| i_wb_dat / o_wb_dat | in / out | 32 | write / read data |
| o_wb_ack, o_wb_err | out | 1 | one per request, in the clock after it |
| o_irq | out | 1 | interrupt level |
| o_trig | out | 1 | one-clock pulse when the trigger fires |

## Parameters

| name | range | default |
|---|---|---|
| DATA_W | 8, 16, 32 | 16 |
| ADDR_W | 1 to 16 | 4 |
| DEPTH | 16 to 128, power of two | 64 |
| TS_W | 8 to 24 | 16 |
| TCNT_W | 4 to 12 | 8 |

## Layout of the repository

- `rtl/`: the design, one module per file; `rtl/ribbon_trace.f` is the file list,
  `rtl/lint_waivers.vlt` the Verilator waivers.
- `tb/unit/`, `tb/top/`, `tb/common/`: unit benches, the top-level bench and the shared Wishbone
  master and protocol checker. Each test folder registers its tests in a `test.mk`.
- `tests/cases/`: test inputs written for this project; `tests/fixtures/`: files taken from elsewhere.
- `flow/`: OpenROAD flow settings, timing constraints and the elaboration checks.
- `doc/spec.rst`: the specification.

## Build and test

Tools: Verilator 5, slang, Verible, Yosys with read_slang, sigrok-cli; `.ci/run` installs sigrok-cli
from Debian when it is missing and fails if any other tool is absent.

```
make lint test elab     # the CI command
make run-NAME           # one test, logs in build/test/run/NAME/
make pnr                # layout with the OpenROAD flow (outside CI)
```

- `lint`: Verilator `-Wall --lint-only` and slang at the default, narrowest and widest parameter
  sets, and Verible's format check over `rtl/` and `tb/`.
- `test`: every unit and top-level test, with assertions on, from random initial state, on fixed
  seeds; it ends with the line `N passed, N failed` and fails on any unexpected failure.
- `elab`: Yosys reads the whole design at the three parameter sets and fails on a latch, a
  combinational loop, or an undriven or multiply driven net.

## Status

Work in progress; this section lists what runs.

## Known issues

- Release 2 features are not built: the two-stage sequence trigger and the post-trigger stop count.
- The coverage, formal and mutants targets are not written yet; `make pnr` has not been run to
  completion.
