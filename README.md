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

Tools: Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys, sigrok-cli. `.ci/run` installs
sigrok-cli (Debian's package, with libsigrokdecode's protocol decoders) when it is missing and fails if
any other tool is absent.

```
make lint elab formal test   # the CI command (.ci/run)
make run-NAME                # one test; logs in build/test/run/NAME/
make pnr                     # layout with the OpenROAD flow, outside CI
```

- `lint`: Verilator `-Wall --lint-only` and slang `-Wextra` on the RTL at the default, narrowest and
  widest parameter sets, and Verible's format check over `rtl/`, `tb/` and `formal/`.
  `rtl/lint_waivers.vlt` holds the Verilator waivers; there are none.
- `elab`: Yosys (read_slang) reads the whole design at the three parameter sets; `flow/elab.tcl`
  fails on a latch, a combinational loop, or an undriven or multiply driven net.
- `formal`: SymbiYosys proofs (abc pdr or k-induction, each a full proof) of: buffer pointers never
  overrun, the pre-trigger count is exact, one ACK or ERR per request and none outside a bus cycle,
  the decoder idle in the clock after an idle sample, each checker flag if and only if its rule
  holds. Each property is also a concurrent assertion in its module, run in every simulation.
- `test`: every unit and top-level test, with assertions on, from random initial state
  (`--x-initial unique`, `+verilator+rand+reset+2`), on fixed seeds; it ends with the line
  `test: N passed, N failed` and fails on any unexpected failure.

Tests register themselves in a `test.mk` beside their bench (see the comment in the Makefile). The
top-level bench drives the pins with a host model ported from the KS8695PX host-bus BFM (state machine
`ibcsm`; its four timing knobs per cycle), a ready model, an `i_trip` driver and the Wishbone master
in `tb/common`; a reference model written from the specification predicts every record, the status,
the statistics, `o_irq` and `o_trig`, and a scoreboard reads the whole buffer through the window. As a
second opinion, `top_sigrok` dumps the bus pins to VCD and decodes them with sigrok-cli's parallel
decoder, clocked on the rising edge of the lane-0 write strobe, against the write data read back
from the buffer.

## Status

Release 1 features are built and run at the top level: the pin front end and cycle decoder, the
timing checker with its nine violation flags, the trigger (address, data, kind, violation and trip
sources, Nth event up to 255, FORCE), the stamper with the timestamp-wrap marker, the record FIFO,
capture control with the exact pre-trigger count, the flop buffer, and the Wishbone slave with the
register file, buffer window, statistics and interrupt.

What was run, and what it gave:

- `make lint`: clean at the three parameter sets, with no waiver.
- `make elab`: no latch, loop, undriven or multiply driven net at the three parameter sets.
- `make formal`: 15 tasks, all PASS (11 full proofs by abc pdr or k-induction, 4 cover runs). The
  capture-control proof runs at DEPTH 16 and 32; DEPTH 64 did not finish in 5 minutes and is not in
  the target.
- `make test`: 106 tests (unit benches for every unit, the top-level bench on nine builds),
  all pass. The three targets of the requirements, printed as `TARGET` lines by the `top_target_*`
  tests at DEPTH 16, 64 and 128 and DATA_W 8, 16 and 32 (nine builds):
  - no record lost with back-to-back nominal cycles: `lost=0` on all nine builds;
  - the trigger record preceded by exactly the programmed number of pre-trigger records: exact for
    PRE_DEPTH 0, DEPTH/2 and DEPTH-1 on all nine builds;
  - every phase one clock under its limit flagged and none at the limit: 4 of 4 flagged under and 0
    of 4 flagged at the limit, for address setup, chip-select setup, strobe, hold and the ready
    timeout, on all nine builds.
- `top_sigrok` (in `make test`): sigrok-cli's parallel decoder agrees with the recorded write data,
  24 words.
- `make pnr` (default parameters; slow ss 100 C 1.60 V and fast ff -40 C 1.95 V corners; 20 ns clock;
  4 ns input and output delays on every port), on the RTL as committed here: all 9,988 nets routed,
  no router DRC or antenna violation, worst setup slack +6.42 ns and worst hold slack +0.24 ns over
  both corners; 9,190 cells after synthesis, 16,285 standard cells placed (0.187 mm2 of cells on a
  0.467 mm2 die, 40 % utilization). It took about 40 minutes on 6 cores.

## Known issues

- Release 2 features are not built: the two-stage sequence trigger and the post-trigger stop count.
- The coverage and mutants targets are not written yet, and the release checks of the synthesized
  netlist (one top-level test on it, and leaving reset with every control output known when started
  from X in Icarus) have not been run.
- `make pnr` has been run at the default parameter set only (DEPTH 64, DATA_W 16); the widest set
  (DEPTH 128, DATA_W 32) has not been taken through layout.
- The statistics counters' saturation at 2^32 - 1 is not reached by any test (it needs 2^32 cycles).
- A limit written in the very clock a cycle closes is not tested: the timeout uses the limit of the
  close clock and the flags the limit of the clock after. Limit writes are refused while capturing,
  so this cannot reach a record or the statistics.
- The sigrok cross-check runs on the default build only, and on clean write cycles (its clock is the
  lane-0 write strobe).
