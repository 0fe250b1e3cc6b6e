# ribbon-trace

A passive bus analyzer, in synthesizable SystemVerilog, for the parallel host bus between the
controller CPU and the PWM and current-sense logic of a motor-drive ASIC. It registers the bus pins,
rebuilds every bus cycle (type, byte lanes, address, data), counts each phase in clocks, checks the
counts against programmable limits, triggers on programmable conditions (one stage, or a two-stage
sequence within a clock window), keeps a circular history around the trigger in flops, stops a
programmable number of records after it, and is read out over a 32-bit Wishbone B4 classic slave. On
the bus side it has inputs only. One 50 MHz clock; target library sky130hd.

The specification is [doc/spec.rst](doc/spec.rst): units, phase model, violation rules, record
format, trigger stages and sequence mode, capture control, register map and latencies.

The repository also holds the companion blocks for the same drive: **hb_bridge**, the host-bus
slave that turns the CPU's host-bus cycles into Wishbone accesses
([section below](#hb_bridge-host-bus-to-wishbone-bridge)), and the drive's own blocks
([section below](#the-drive-blocks)): **pw_pwm** (three-phase PWM with dead time), **ot_trip**
(overcurrent trip latch with blanking), **ud_port** (UART debug port into Wishbone) and
**as_adc_seq** (SPI ADC sequencer locked to the PWM). Each block has its own top, unit prefix, file
list, specification and tests, and builds alone.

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

- `rtl/`: the designs, one module per file: `rt_*` and `ribbon_trace.sv` (file list
  `rtl/ribbon_trace.f`), `hb_*` (`rtl/hb_bridge.f`), `pw_*` (`rtl/pw_pwm.f`), `ot_*`
  (`rtl/ot_trip.f`), `ud_*` (`rtl/ud_port.f`), `as_*` (`rtl/as_adc_seq.f`), and the two shared
  wrappers of the drive blocks, `cm_sync_2ff.sv` (two-flop synchronizer) and `cm_wb_regif.sv`
  (Wishbone register-slave front end), listed in the file lists that use them;
  `rtl/lint_waivers.vlt` holds the Verilator waivers (there are none).
- `tb/unit/`: unit benches; `tb/top/`: the ribbon-trace top-level bench and its cover points
  (`rt_top_cover.sv`); `tb/hb_top/`: the hb_bridge bench, its cover points (`hb_top_cover.sv`) and
  the system test; `tb/common/`: the BFM-ported host-bus model, the Wishbone master and protocol
  checker; `tb/pw_top/`, `tb/ot_top/`, `tb/ud_top/` (with the system test `ud_sys`),
  `tb/as_top/`: the drive blocks' top-level benches, reference models and cover points;
  `tb/drive_loop/` (pw_pwm and ot_trip wired together) and `tb/drive_sys/` (all blocks);
  `tb/gls/`: the reset checks of the synthesized netlists (`tb_gls_reset.sv`, `tb_gls_hb_reset.sv`,
  `tb_gls_pw_reset.sv`, `tb_gls_ot_reset.sv`, `tb_gls_ud_reset.sv`, `tb_gls_as_reset.sv`). Each
  test folder registers its tests in a `test.mk`.
- `tb/coverage.mk`, `tb/coverage_exclusions.txt`, `tb/coverage_scope.vlt`: the coverage target, its
  one exclusion file and the Verilator configuration that keeps the counters to the RTL.
- `tests/cases/mutants.tsv` (ribbon-trace), `hb_mutants.tsv`, `pw_mutants.tsv`, `ot_mutants.tsv`,
  `ud_mutants.tsv`, `as_mutants.tsv`: the tables of deliberate test bugs of `make mutants`
  (`tests/mutants.mk`, `tests/mutant_run.sh`), one per block. No test input is taken from
  elsewhere, so there is no `tests/fixtures/`.
- `formal/`: SymbiYosys proofs (`*.sby`, wrappers `fv_*.sv`) and `formal/formal.mk`.
- `flow/`: OpenROAD flow settings (`config.mk`, `constraint.sdc`), the layout report reader
  (`pnr_report.tcl`), the release targets (`release.mk`) and the elaboration checks (`elab.tcl`).
- `doc/spec.rst`, `doc/hb_bridge.rst`, `doc/pw_pwm.rst`, `doc/ot_trip.rst`, `doc/ud_port.rst`,
  `doc/as_adc_seq.rst`: the specifications.

## Build and test

Tools: Verilator 5 (with verilator_coverage), slang, Verible, Yosys with read_slang, SymbiYosys,
sigrok-cli; for the release checks also OpenROAD with the OpenROAD flow scripts (`$FLOW_HOME`), the
sky130A kit (`$PDK_ROOT`) and Icarus Verilog. `.ci/run` installs sigrok-cli (Debian's package, with
libsigrokdecode's protocol decoders) when it is missing and fails if any other tool is absent.

```
make lint elab formal test coverage mutants   # the CI command (.ci/run)
make run-NAME                                 # one test; logs in build/test/run/NAME/
make pnr PNR_SET=default                      # release check: layout, default parameters
make pnr PNR_SET=max                          # release check: layout, widest parameters
make gls                                      # release check: the synthesized netlist
make pnr PNR_BLOCK=hb_bridge PNR_SET=default  # the same for another block (also PNR_SET=max):
make gls GLS_BLOCK=hb_bridge                  #   hb_bridge, pw_pwm, ot_trip, ud_port, as_adc_seq
```

- `lint`: Verilator `-Wall --lint-only` and slang `-Wextra` on each block's RTL at its default,
  narrowest and widest parameter sets, and Verible's format check over `rtl/`, `tb/` and `formal/`.
- `elab`: Yosys (read_slang) reads each block at the three sets; `flow/elab.tcl` fails on a latch,
  a combinational loop, or an undriven or multiply driven net.
- `formal`: every task of `formal/*.sby`, in parallel; a task passes only on PASS (an undecided or
  timed-out proof fails). Each property is also a concurrent assertion in its RTL module, run in
  every simulation.
- `test`: every unit, top-level and system test, with assertions on, from random initial state
  (`--x-initial unique`, `+verilator+rand+reset+2`), on fixed seeds; it ends with the line
  `test: N passed, N failed` and fails on any failure not in the known-issues list (a known failure
  runs, is reported as `XFAIL` and does not fail the target). The test builds carry Verilator's
  line, branch, toggle, expression and user coverage, counted in the RTL only
  (`tb/coverage_scope.vlt`: the benches get no counters; the test plans' cover points stay).
  Once a build's binary is linked, its precompiled headers (about 200 MB each), objects and
  archives are removed, so that the hundred-odd test and mutant builds of a full run fit on a
  small disk; `.ci/run` prints the free space before and after the run and the size of `build/`.
- `coverage`: merges the coverage data of every test run with verilator_coverage, counts the line,
  branch, toggle (each bit of each signal, each way) and expression (each term) points of the files
  in `rtl/` (all blocks) after the exclusions of `tb/coverage_exclusions.txt` (each with its
  reason), prints the four figures per block and per file and lists every point never hit
  (`build/cov/uncovered.txt`), fails below 90 % of any of the four kinds or on any data it cannot
  read, and counts the test plans' cover bins of each block on their own (one cover file per
  block, registered by its `test.mk`), listing every bin no test hits; a cover file that gives no
  bin fails it.
- `mutants`: applies each of the 30 one-line faults of each block's table (`tests/cases/*mutants.tsv`)
  to a copy of the tree under `build/mutants/`, builds and runs the test the table names, first
  with the RTL's own assertions turned into cover statements (the bench's checks alone), then, if
  the bench passes, with them; judges each table on its own (30 faults, 15 control and 15
  datapath, at most two waived), and fails on a survivor that is not waived, on a row whose kill
  column (`bench`, `assertion`, `none` for a waived survivor, or `known` for a survivor that is
  not waived and stands in the known-issues list) is not what the runs gave, on a waived row whose
  equivalence proof (`formal/equiv/`, run by `formal/equiv/equiv.sh`) is missing or does not
  pass, on a build error, a time-out or a stale table line (none of which is a kill). A `known`
  row is reported as a known failure and does not fail the target.
- `pnr` (outside CI): the stock OpenROAD flow on sky130hd, slow (ss, 100 C, 1.60 V) and fast (ff,
  -40 C, 1.95 V) corners, 20 ns clock, an input or output delay on every port (table below); then
  `flow/pnr_report.tcl` fails on an unrouted net, a router DRC or antenna violation, a port without a
  delay, or negative setup or hold slack at either corner (timed per corner on the final database
  with its extracted parasitics), and prints the worst setup and hold slack through the host-bus
  ports per corner. `make pnr-report` reads a finished run again.
- `gls` (outside CI): the flow's synthesis of the default set; (a) a top-level test on the netlist
  with the kit's sky130hd cell models in Verilator (`top_nominal`; for the other blocks the one
  named in `flow/release.mk`), (b) the block's reset bench of `tb/gls/` in Icarus: all flops and
  the data pins start unknown, and from the last reset clock on every output (ribbon-trace:
  o_wb_ack, o_wb_err, o_irq, o_trig, o_wb_dat; hb_bridge: rdy_n, the output enable, CYC, STB and
  the error status; the drive blocks: their control and interface outputs) must be known; then
  traffic must behave as the specification says.

Port delays (`flow/constraint.sdc`), in ns after the clock edge. The host-bus figures come from the
KS8695PX host-bus BFM's timing generics: the host changes address, chip select and strobes at 3 ns
(Taddr, Tcs, Trd, Twr), drives write data at 6 ns (Tdata_oe) and releases it at 2 ns (Tdata_z), and
needs rdy_n stable from 3 ns before its edge to 1 ns after (Tsh_ibc_rdy_n) and read data from 2 ns
before to 1 ns after (Tsh_ibc_data). ribbon_trace samples the pins at the host's edge, so a target's
ready may change from 1 to 17 ns and data (read data, or the host's write data) from 1 to 18 ns.

| block | ports | -max | -min |
|---|---|---|---|
| ribbon_trace | i_bus_addr, i_bus_cs_n, i_bus_rd_n, i_bus_wr_n (inputs) | 3 | 3 |
| ribbon_trace | i_bus_rdy_n (input) | 17 | 1 |
| ribbon_trace | i_bus_data (input) | 18 | 1 |
| hb_bridge | i_hb_addr, i_hb_cs_n, i_hb_rd_n, i_hb_wr_n (inputs) | 3 | 3 |
| hb_bridge | i_hb_data (input) | 6 | 2 |
| hb_bridge | o_hb_rdy_n (output: the host's setup 3 ns, hold 1 ns) | 3 | -1 |
| hb_bridge | o_hb_data, o_hb_data_oe (outputs: setup 2 ns, hold 1 ns; the enable decides when read data reaches the bus) | 2 | -1 |
| every block | every other port (Wishbone, i_rst_n, i_trip, interrupts, the drive blocks' ports) | 4 (20 % of the period) | 4 |

The drive blocks' constraints are what they were for their layouts below: the host-bus figures
apply to ribbon_trace and hb_bridge only.

Tests register themselves in a `test.mk` beside their bench (see the comment in the Makefile). The
ribbon-trace top-level bench drives the pins with the host model of `tb/common` (ported from the
KS8695PX host-bus BFM, state machine `ibcsm`: its four timing knobs per cycle, ready as an input), a
ready and read-data driver, an `i_trip` driver and the Wishbone master in `tb/common`; a reference
model written from the specification predicts every record, the status, the statistics, `o_irq`,
`o_trig` and the sequencer state every clock, and a scoreboard reads the whole buffer through the
window. As a second opinion, `top_sigrok` (DATA_W 16), `top_sigrok_w8` and `top_sigrok_w32` dump
the bus pins to VCD and decode them with sigrok-cli's parallel decoder, clocked on the rising edge
of the lane-0 write strobe, against the write data read back from the buffer; the script decodes
eight data lines a run, one run per byte lane, and joins the lanes.

## Status

Release 2.0 (ID register 0x5254_0200). Built and run at the top level: the pin front end and cycle
decoder, the timing checker with its nine violation flags, the trigger (two comparator sets; address,
data by byte lane, kind, violation and trip sources; sequence mode with a clock window; Nth event up
to 255; FORCE), the stamper with the timestamp-wrap marker, the record FIFO, capture control with the
exact pre-trigger count and the post-trigger stop count, the flop buffer, and the Wishbone slave with
the register file, buffer window, statistics and interrupt.

What was run, and what it gave (each figure names the make target that measured it; `make lint` to
`make mutants` ran in one `.ci/run` in a clean clone of commit 9fb0956 with CI=true and an empty
HOME; the commits after it change README.md, the layout report reader (`flow/pnr_report.tcl`)
and the flow settings (`flow/config.mk`), which no CI target reads, and the top-level bench's
record compare (one field compare for the scoreboard and `top_resync_cs`), after which
`top_resync_cs`, `top_timeout`, `top_nominal` and `top_directed_d16_w8` were run and pass, not the
whole `.ci/run`):

- `make lint`: clean for all six blocks at their three parameter sets, with no waiver.
- `make elab`: no latch, loop, undriven or multiply driven net, all six blocks, three sets each.
- `make formal`: 124 tasks (36 of ribbon-trace, 40 of hb_bridge, the rest of the drive blocks,
  in their sections), all PASS: full proofs by abc pdr
  or k-induction, and cover runs that show the properties are not vacuous. ribbon-trace: the capture control at DEPTH 16, 32, 64
  (default set) and 128 (widest set), each as a model task (abc pdr: the ports against the wrapper's
  model of the specification) and a property task (k-induction: pointers never overrun, pre-trigger
  count exact, post-trigger count never exceeded, with the model's checks assumed; both must pass);
  the cycle decoder (IDLE the clock after any idle sample, and after a RESYNC sample with chip
  select inactive, whatever the strobes do; nothing opens while RESYNC holds under chip select;
  the close-rate bound) and timing checker at the default and widest counter widths; the trigger's
  sequence window at the default and widest data widths, with the full 16-bit WINDOW; the Wishbone
  slave; the statistics (one per counted record, saturating at 2^32 - 1 without wrapping, cleared on
  ARM; `regs_stats`). hb_bridge: its four properties at four parameter sets with i_wb_timeout free
  (section below).
- `make test`: 308 (146 of ribbon-trace, 48 of hb_bridge with its system test, 20 of pw_pwm, 25 of ot_trip, 36 of ud_port with its system test, 31 of as_adc_seq, and drive_loop and drive_sys) tests, all pass, none a known failure (per block in its section). The targets of the requirements, printed as `TARGET` lines by the `top_target_*`, `top_target_seq_*` and `top_target_post_*` tests at DEPTH 16, 64 and 128 and
  DATA_W 8, 16 and 32 (nine builds), each with sequence mode off, sequence mode on, and the
  post-trigger stop count on (513 lines):
  - no record lost with back-to-back nominal cycles: `lost=0` on all 27 runs;
  - the trigger record preceded by exactly the programmed number of pre-trigger records: exact for
    PRE_DEPTH 0, DEPTH/2 and DEPTH-1 on all 27 runs;
  - every phase one clock under its limit flagged and none at the limit: 4 of 4 flagged under and 0
    of 4 at the limit, for address setup, chip-select setup, strobe, hold and the ready timeout (one
    clock over), at limits 2, 2, 4, 2 with timeout 5, at the requirements' defaults 1, 1, 3, 1 with
    timeout 64 (one under the address and chip-select limits is zero setup clocks), and at the
    largest phase limits 2^TCNT_W - 1 (there the timeout limit is 2^WCNT_W - 2, the largest that can
    flag: the wait run saturates at 2^WCNT_W - 1), on all 27 runs.
- `top_sigrok`, `top_sigrok_w8`, `top_sigrok_w32` (in `make test`, DEPTH 64 at DATA_W 16, 8 and
  32): sigrok-cli's parallel decoder agrees with the recorded write data, 24 of 24 words each.
- `hb_sys` (in `make test`): the bridge driven by the host model, ribbon_trace watching its pins
  (the bridge's rdy_n included): 54 records read back through ribbon-trace's window match the
  accesses (kind, byte enables, address, data, delta), none flagged at the default limits except the
  three cycles with an injected fault, each with its expected flag.
- `make coverage`: over the files of `rtl/` (all blocks), after the exclusions of
  `tb/coverage_exclusions.txt` (the packages, the assertion-only sections, case defaults no state
  reaches, the delta and mark fields a cycle record carries as 0 before the stamper, each with its
  reason): 100.0 % of line points (411 of 411), 99.8 % of branches (519 of 520), 98.3 % of toggle points (42,614 of 43,358) and 99.1 % of expression terms (1,455 of 1,468). Per block (line, branch, toggle, expression): ribbon_trace 100.0 / 99.2 / 99.8 / 97.2 %, hb_bridge 100 / 100 / 99.2 / 100 %, pw_pwm 100 / 100 / 98.7 / 100 %, ot_trip 100 / 100 / 93.2 / 100 % (ot_regs 86.4 % of toggles: constant-zero bits of its read images), ud_port 100 / 100 / 99.5 / 100 %, as_adc_seq 100 / 100 / 97.8 / 100 %. Never hit in
  ribbon-trace and hb_bridge: constant bits inside live signals (the high bits of hb_host's byte
  address, rt_regs' word-aligned byte address bits, zero-extension bits), the timestamp bits above
  16 at TS_W 17 to 24 (2^16 to 2^23 idle clocks), the lane-mismatch terms of the DATA_W 8 builds,
  and the statistics' saturation branch of `rt_regs.sv` (proven by `regs_stats`; Known issues).
  The toggle figure counts a register's random start value and its reset as a toggle each way
  (Known issues); measured by hand from an all-zero start, ribbon-trace and hb_bridge give 97.9 %
  of toggles. Cover points: every bin of every block's cover file hit: rt_top_cover 99 of 99, hb_top_cover 58 of 58, pw_top_cover 64 of 64, ot_top_cover 108 of 108, ud_top_cover 69 of 69, as_top_cover 69 of 69.
- `make mutants`: 180 faults in six tables, 4 at a time. ribbon-trace's 30 (`tests/cases/mutants.tsv`, 15 control, 15 datapath,
  drawn once with shuf, seed 20261219, on the release-2 RTL): 29 killed by the bench alone (the test with the RTL's assertions turned into covers), 1 survivor waived as equivalent (m09, its proof rerun and passing; Known issues), 0 errors; hb_bridge's, pw_pwm's, ot_trip's and as_adc_seq's 30 each (sections
  below): 30 killed by the bench alone, 0 errors; ud_port's 30: 27 killed by the bench alone, u05
  and u07 waived as equivalent (their proofs rerun and passing), u22 a known failure (Known
  issues), 0 errors. Each fault is first run with the RTL's assertions turned into covers: a kill
  there is the bench's own checks.
- `.ci/run` (all six targets, in a clean clone of commit 9fb0956, CI=true, empty HOME): passed in
  about 86 min (lint and elab, formal, test, coverage, then mutants for 180 faults 4 at a time; the
  stages were not timed one by one), on this 8-core machine while two layout runs (7 cores) and,
  for its first half hour, a netlist build and simulation shared it. `build/` held 2.1 GB at the
  end (each build keeps its binary only).
- `make gls GLS_NETLIST=...` (default set; the netlist of the flow's synthesis step in the first
  default-set layout run below, from the RTL of commit f3315c1, which is the RTL of
  `rtl/ribbon_trace.f` at this commit too, 9,977 cell instances; the second run's synthesis gave
  the same netlist, line for line but for source-path attributes; benches of commit 9fb0956): (a)
  `top_nominal` on the netlist with the kit's sky130hd cell models in Verilator: TEST PASSED, 1,441
  checks in 1,694 clocks, as on the RTL (build 1,653 s on a loaded machine, simulation 39 s); (b)
  Icarus from unknown values: every output (o_wb_ack, o_wb_err, o_irq, o_trig, o_wb_dat) known
  from the last reset clock on for 327 clocks, and 66 register and window reads each with exactly
  one of ACK or ERR: TEST PASSED, 393 checks. PASSED.
  The netlist build runs at -O0: Verilator 5.052 at -O2 gives wrong window reads on the kit's cell
  models (the same netlist with the cells' Liberty functions passes at -O2, and Icarus shows no
  difference between the two).
- `make pnr PNR_SET=default` (RTL of commit f3315c1, which is the RTL of `rtl/ribbon_trace.f` at
  this commit too; flow settings and constraints of this commit; slow ss 100 C 1.60 V and fast ff
  -40 C 1.95 V; 20 ns clock; the port delays of the table above): PASSED: all 10,884 signal nets
  routed, no router DRC or antenna violation; worst slack: slow setup +1.843 ns, hold +0.751 ns;
  fast setup +2.101 ns, hold +0.243 ns; through the host-bus inputs: slow setup +1.843 ns, hold
  +0.767 ns; fast setup +2.101 ns, hold +0.824 ns (the worst setup path of the block starts at a
  host-bus input, which may change 18 ns after the edge); 9,977 cells after synthesis, 17,438
  standard cells placed (0.1943 mm2 of cells on a 0.4919 mm2 die, 41 %). 49 min on 4 cores of a
  loaded machine. This is the second run on this RTL: the first, at the default 1 um margin
  between core and die, put the last VSS strap of metal 4 on the core's right edge, and detailed
  route kept 15 metal-3 spacing violations between the pins on that edge and the strap's via pads
  through 16 iterations; it was stopped, and the set now has a 4 um margin (`flow/config.mk`).
- `make pnr PNR_SET=max` (DEPTH 128, DATA_W 32, ADDR_W 16, TS_W 24, TCNT_W 12, at 25 % core
  utilization; RTL of commit f3315c1, as above; flow settings and constraints of this commit for
  this set; same corners, clock and port delays): PASSED: all 27,330 signal nets routed, no router
  DRC or antenna violation; worst slack: slow setup +1.175 ns, hold +0.263 ns; fast setup +1.971
  ns, hold +0.225 ns; through the host-bus inputs: slow setup +1.175 ns, hold +0.263 ns; fast
  setup +1.971 ns, hold +0.589 ns (the worst setup path starts at a host-bus input); 24,735 cells
  after synthesis, 54,805 standard cells placed (0.5914 mm2 of cells on a 2.0164 mm2 die, 30 %).
  178 min on 4 cores of a loaded machine, about 1 h 45 min of it in detailed route and its antenna
  repair (40 antenna violations after the first pass, 0 after the fifth).

## hb_bridge: host-bus to Wishbone bridge

The slave side of the host bus that ribbon-trace watches: each host-bus cycle becomes one Wishbone B4
classic access (32-bit master, no bursts), with posted writes through a write buffer of WBUF_DEPTH
entries (0: not posted), host-bus order kept, a no-answer timeout, sticky error causes with the first
error's address, a bad-cycle count and an interrupt. Top `hb_bridge` (`rtl/hb_bridge.sv`), package
`hb_pkg`, units `hb_host`, `hb_wbuf`, `hb_wb_master`, `hb_err`; file list `rtl/hb_bridge.f`; it uses
nothing of ribbon-trace's RTL. The specification, with its ports, timing diagrams and the bound on
every host cycle, is [doc/hb_bridge.rst](doc/hb_bridge.rst). Parameters: DATA_W 8, 16, 32 (16);
ADDR_W 1 to 16 (4); WB_BASE (0); WBUF_DEPTH 0 to 8 (2); ERR_VALUE (0xDEAD_BEEF).

What was run for hb_bridge (in the same targets as ribbon-trace; figures from the `.ci/run` above
unless a release target is named):

- `make lint`, `make elab`: clean at the default set, the narrowest (DATA_W 8, ADDR_W 1,
  WBUF_DEPTH 0) and the widest (DATA_W 32, ADDR_W 16, WBUF_DEPTH 8).
- `make formal`: 40 tasks, all PASS: one Wishbone access per host cycle and none outside one
  (`hb_access`); rdy_n never released before a read's or non-posted write's answer (`hb_ready`); every
  host cycle within the bound (N + 1) x (T_eff + 2) + 1 wait states (`hb_bound`); CYC and STB held
  until ACK, ERR or the timeout, and an access never longer than T_eff + 1 clocks (`hb_wb`); each at
  four sets (DATA_W, ADDR_W, WBUF_DEPTH): the default (16, 4, 2), the widest (32, 16, 8), (8, 2, 2)
  and the narrowest with writes not posted (8, 1, 0), with i_wb_timeout free (0 to 255, changing in
  any clock), by k-induction with invariants that tie the wrapper's observers to the units' state;
  and a cover run (`hb_cover`) at the same sets that reaches a read released, a timeout, a full
  queue, a timeout input changing during an access and a host cycle of exactly the bound. The
  `prove_*` and `cover_*` tasks take a host that holds each strobe until it has seen ready for as
  many strobe clocks as it needs; the `any_*` tasks (`-G HOLD=0`) take any host, whose strobe may end at any clock: the same
  properties over the cycles the bridge takes, an abandoned cycle's request performed once before
  the next is taken, and the bound with N counting a request still held in ISSUE (up to
  ENTRIES + 1), with a cover run that reaches abandoned reads and writes and N = ENTRIES + 1. Each
  property is also a concurrent assertion in the RTL.
- `make test`: 48 tests: unit benches of hb_host (a clock-by-clock model of the host side at five
  parameter sets, directed and random), hb_wbuf, hb_wb_master and hb_err; the block's top-level
  bench (host model from `tb/common`, a Wishbone memory model with random wait states, ERR, ACK with
  ERR and no answer, and a reference model that predicts every Wishbone access, host read value,
  wait-state count and the error status every clock), directed and random on fixed seeds at DATA_W
  8, 16 and 32 with WBUF_DEPTH 0, 2 and 8, with reset in operation and abandoned strobes (also while
  the queue is full); and `hb_sys`, the system test with ribbon_trace.
- `make coverage`: its RTL counts with ribbon-trace's (above); the test plan's 58 cover bins
  (`tb/hb_top/hb_top_cover.sv`, doc/hb_bridge.rst, Test plan) are all hit.
- `make mutants`: its own 30 faults (`tests/cases/hb_mutants.tsv`, 15 control, 15 datapath, drawn
  once with shuf, seed 20261219, across hb_host, hb_wbuf, hb_wb_master, hb_err and hb_bridge):
  30 killed by the bench alone, 0 errors.
- `make gls GLS_BLOCK=hb_bridge` (default set, netlist of the RTL of commit 2361a69, which is the
  RTL of `rtl/hb_bridge.f` at this commit too; 698 cell instances): (a) `hb_top_random_d16_b2_s1`
  on the netlist in Verilator: TEST PASSED, 41,844 checks; (b) Icarus from unknown values: every
  reset and control output known from the last reset clock on, then 9 host cycles and 7 accesses as
  the specification says: TEST PASSED, 199 checks. PASSED.
- `make pnr PNR_BLOCK=hb_bridge PNR_SET=default` (RTL and constraints of commit ebd5e8c, which
  are the RTL of `rtl/hb_bridge.f` and `flow/constraint.sdc` at this commit too; host-bus port
  delays of the table above): PASSED: all 962 signal nets routed, no router DRC or antenna
  violation; worst slack at 20 ns: slow setup +8.874 ns, hold +0.908 ns; fast setup +13.884 ns,
  hold +0.255 ns; through the host-bus ports: slow inputs setup +13.723 / hold +1.503 ns, outputs
  +13.034 / +2.851 ns; fast inputs +14.134 / +1.778 ns, outputs +14.576 / +0.344 ns; 698 cells
  after synthesis, 1,220 standard cells placed (0.0112 mm2 on a 0.0246 mm2 die). 6 minutes on 1
  core. (The host-bus figures were read by `make pnr-report` on the finished run, once the
  report reader printed them.)
- `make pnr PNR_BLOCK=hb_bridge PNR_SET=max` (DATA_W 32, ADDR_W 16, WBUF_DEPTH 8; same RTL and
  constraints): PASSED: all 1,836 signal nets routed, no router DRC or antenna violation; slow
  setup +9.579 ns, hold +0.908 ns; fast setup +13.875 ns, hold +0.115 ns; through the host-bus
  ports: slow inputs +13.409 / +1.294 ns, outputs +12.839 / +2.061 ns; fast inputs +14.209 /
  +1.686 ns, outputs +14.518 / +0.115 ns; 1,359 cells after synthesis, 2,726 placed (0.0314 mm2
  on a 0.0718 mm2 die). 21 minutes on 1 core of a loaded machine. The flow's hold repair after
  clock-tree synthesis inserted 34 hold buffers at the default set and 36 at the widest.
- CYC, the queue's ready and the request now each sit in a statement of their own, apart from the
  terms that take the other side's answer, so that Verilator reports no UNOPTFLAT in any build of
  the block (the loop it saw was at block level, not a real one; Yosys's loop check finds none).

## The drive blocks

Four more companion blocks for the same drive, each usable alone (own top, prefix, package, file
list, specification, tests, proofs, mutant table and release checks), meeting each other by plain
synchronous one-clock pulses and levels. The three register slaves (pw_pwm, ot_trip, as_adc_seq)
take a 4 KiB Wishbone window (byte address bits 11:2) through the shared front end
`rtl/cm_wb_regif.sv`; every asynchronous input goes through the shared two-flop synchronizer
`rtl/cm_sync_2ff.sv`. No block imports another block's package.

```
            o_sync_zero / o_sync_peak ------------------------> as_adc_seq i_trig_zero / i_trig_peak
  pw_pwm    o_edge[2:0] (a gate output turned on) ------------> ot_trip i_blank[2:0]
            o_sync_zero ---------------------------------------> ot_trip i_cycle
            i_kill <-------------------------------------------- ot_trip o_trip
  as_adc_seq o_limit ------------------------------------------> ot_trip i_ext
  comparator pins (asynchronous) -------------------------------> ot_trip i_cmp[N_CH-1:0]
```

Two benches wire them together: `tb/drive_loop/` (pw_pwm and ot_trip alone: the kill latency from
the comparator pin, blanking, cycle-by-cycle and latched recovery) and `tb/drive_sys/` (hb_bridge,
driven by the host-bus model, masters a bench address decoder with pw_pwm at 0x0000, ot_trip at
0x1000 and as_adc_seq at 0x2000; ribbon_trace watches the host bus; every host cycle recorded, none flagged, the ADC samples locked to the PWM, an out-of-window result tripping the PWM off through the trip latch).

### pw_pwm: three-phase PWM with dead time

[doc/pw_pwm.rst](doc/pw_pwm.rst). One counter of CNT_W bits (8 to 16, default 16) with an 8-bit
prescaler, up (edge-aligned) or up-down (center-aligned), start, stop, software load, repetition
count and a phase load on i_sync_in; three compares, each giving one phase's reference; period,
prescaler, compares, dead times and forces double-buffered and loaded only at the update event (at
zero, at the peak or both) or in every stopped clock; per phase a dead-time generator (rising and
falling dead times of DT_W bits, 10 to 16, default 10; a pulse shorter than its dead time gives no
pulse) and the output stage: polarity per output, a force per phase (itself dead-timed), the main
output enable, all six outputs straight from flops. i_kill makes all six inactive in the next clock
and clears the enable; a set while i_kill is high is refused and flagged. Outputs o_sync_zero,
o_sync_peak, o_edge[2:0], o_irq (update event, kill, refused enable; W1C status and an enable per
cause).

What was run for pw_pwm (figures from the `.ci/run` above unless another target is named):

- `make lint`, `make elab`: clean at the default set (CNT_W 16, DT_W 10), the narrowest (CNT_W 8)
  and the widest (CNT_W 16, DT_W 16).
- `make formal`: `pw_gate` (no overlap, dead-time spacing, the exact turn-on rule, kill and
  disable give inactive outputs, the enable rises only after a set with i_kill low; any demand,
  dead times changing in any clock; at DT_W 10 and 16), `pw_top` (at the ports, every input free:
  kill and the enable at the pins, one ACK or ERR per strobe, shadow loads only at an update event
  or while stopped; at the three sets), and the cover runs `pw_cover`: all PASS.
- `make test`: unit benches of the time base, compare, dead-time generator and output stage, each
  against its own model of doc/pw_pwm.rst; the top-level bench (reference model of counter,
  compare, dead time and output stage, a gate-signal monitor that measures every pulse and gap at
  the six pins, Wishbone writes at random clocks, kill and sync drivers): directed (the
  specification's timing diagrams typed in and compared clock by clock), sweep, drift and random
  tests at the three sets, with resets in operation. TARGET lines, in both counter modes: no
  overlap and no gap shorter than its dead time, every turn-on exactly its dead time after the
  reference edge (or absent), duty and period exact every period, no drift over 3,012 periods, 0
  mid-period changes of the active copies, every output inactive in the first clock after i_kill:
  0 violations in every run (e.g. `pw_top_random_def_s1`: 0 in 7,612 gaps, 8,759 turn-ons and
  12,865 periods in up mode; 0 in 6,150, 6,546 and 9,714 in up-down mode).
- `make mutants MUT_TABLES=tests/cases/pw_mutants.tsv` (and in the `.ci/run` above): 30 faults (15 control, 15 datapath): 30 killed by the bench alone, 0 survived, 0 errors (drawn once with shuf, seed 20261219, over the pw_ units but the package: 411 candidate lines); one of them (p17, the reset value of the active prescaler copy) survived at first and got a new check, a read of every register in the first clock after a reset.
- `make pnr PNR_BLOCK=pw_pwm PNR_SET=default` (RTL of commit 5e1e24b, which is the RTL of
  `rtl/pw_pwm.f` at this commit too): PASSED: all 2,954 signal nets routed, no router DRC or
  antenna violation; slow setup +7.949 ns, hold +0.930 ns; fast setup +11.645 ns, hold +0.306 ns;
  2,754 cells after synthesis, 3,667 placed (0.0249 mm2 on a 0.0634 mm2 die). 43 min on 2 cores
  of a loaded machine.
- `make pnr PNR_BLOCK=pw_pwm PNR_SET=max` (CNT_W 16, DT_W 16; same RTL): PASSED: all 3,124 signal
  nets routed, no router DRC or antenna violation; slow setup +7.643 ns, hold +0.928 ns; fast setup
  +11.662 ns, hold +0.305 ns; 2,926 cells after synthesis, 3,869 placed (0.0266 mm2 on a 0.0682 mm2
  die). 80 min on 2 cores of a loaded machine.
- `make gls GLS_BLOCK=pw_pwm`: (default set; netlist of the RTL of commit ef85225, which is the RTL of
  `rtl/pw_pwm.f` at this commit too; 2,754 cell instances): (a) `pw_top_random_def_s1` on the
  netlist: TEST PASSED, 831,778 checks (779,833 clocks compared with the model, every TARGET line
  0); (b) Icarus from unknown values: the six gate outputs inactive from the clock after the first
  reset edge, every output but the read data known and at its reset value from the last reset
  clock on, then register reset values, ERR cases, an up-mode timing diagram of the
  specification, a one-clock kill, a refused enable, a sync load and a reset with the outputs
  active: TEST PASSED, 753 checks. PASSED.

### ot_trip: overcurrent trip latch with blanking

[doc/ot_trip.rst](doc/ot_trip.rst). N_CH comparator channels (1 to 8, default 4), each through
cm_sync_2ff, with an enable, a polarity and a digital filter of F consecutive clocks (0 to 255;
F = 0 is no filter); BLANK_N blanking windows (1 to 8, default 3), each (re)opened by its i_blank
pulse for a programmable number of clocks and chosen per channel by a mask, holding the channel's
filter in reset; trip sources: a qualified channel outside blanking, i_ext and a software force;
latched or cycle-by-cycle mode (cleared at the next i_cycle once the cause is gone). o_trip comes
from a flop, 2 + F + 1 clocks after the comparator pin outside blanking; it never falls while a
cause holds. Status: sticky causes, the first cause, a saturating 16-bit trip count, the open
windows; a write-one clear, refused (and flagged) while a cause is active; configuration writes
while tripped are ERR; o_irq a level with an enable per cause.

What was run for ot_trip (figures from the `.ci/run` above unless another target is named):

- `make lint`, `make elab`: clean at the default set (N_CH 4, BLANK_N 3), the narrowest (1, 1) and
  the widest (8, 8).
- `make formal`: `ot_trip` (o_trip rises exactly at the stated latency of every qualified channel
  outside blanking, at three sets; it never rises without a cause, never falls while a cause holds;
  a refused clear changes nothing; one ACK or ERR per strobe; each at the default and widest sets)
  and the cover runs `ot_cover`: all PASS, by k-induction with invariants that tie the wrapper's
  model to the units' registers.
- `make test`: unit benches of ot_channel, ot_blank, ot_latch and ot_regs at three sets each, and
  the top-level bench (reference model of doc/ot_trip.rst compared every clock; a comparator-pin
  driver that changes a pin at any point inside a clock, pulses of any length at any phase of a
  window): targets, directed, reset and random tests at the three sets, with resets in operation.
  TARGET lines on every channel at F = 0, 1, 2 and 255: latency from the pin 3, 4, 5 and 258
  clocks (2 + F + 1) in every trial; a pulse one clock shorter than the filter never trips, one of
  the filter's length always does; no pulse inside a window trips a blanked channel, a pulse from
  the first pin clock after the window trips it at the same latency; o_trip never low while a
  cause holds, and every clear while a cause holds refused.
- `drive_loop` (in `make test`): pw_pwm and ot_trip wired as the drive wires them: all six gate
  outputs inactive 4, 5, 6 and 259 clocks after the comparator pin at F = 0, 1, 2 and 255 (ot_trip's
  2 + F + 1 and pw_pwm's one clock from i_kill); pulses inside the turn-on windows never trip;
  cycle-by-cycle mode resumes switching in the next period once the enable is set again, latched
  mode only after a clear and the enable.
- `make mutants MUT_TABLES=tests/cases/ot_mutants.tsv` (and in the `.ci/run` above): 30 faults (15 control, 15 datapath): 30 killed by the bench alone, 0 survived, 0 errors (drawn once with shuf, seed 20261219, over ot_channel, ot_blank, ot_latch, ot_regs and ot_trip: 286 candidate lines).
- `make gls GLS_BLOCK=ot_trip` (default set; 1,377 cell instances): (a) `ot_top_random_def_s1` on
  the netlist: TEST PASSED, 22,633 checks; (b) Icarus from unknown values: o_trip, o_irq, ACK and
  ERR known from the last reset clock on, then reset values, the F = 2 latency, blanking, clears,
  the force, i_ext with i_cycle and a reset while tripped: TEST PASSED, 590 checks. PASSED (RTL of
  commit b104b36, unchanged since but for cm_wb_regif's statement split).
- `make pnr PNR_BLOCK=ot_trip PNR_SET=default` (RTL of commit 9f93d58; b104b36 only moved text):
  all 1,569 signal nets routed, no router DRC or antenna violation; slow setup +10.736 ns, hold
  +0.896 ns; fast setup +11.641 ns, hold +0.264 ns; 1,377 cells after synthesis, 1,902 placed
  (0.0134 mm2 on a 0.0336 mm2 die). 55 min on 2 cores of a loaded machine.
- `make pnr PNR_BLOCK=ot_trip PNR_SET=max` (N_CH 8, BLANK_N 8; same RTL): all 3,330 signal nets
  routed, no router DRC or antenna violation; slow setup +9.439 ns, hold +0.898 ns; fast setup
  +11.660 ns, hold +0.265 ns; 3,044 cells after synthesis, 4,093 placed (0.0287 mm2 on a 0.0724 mm2
  die). 58 min on 2 cores.

### ud_port: UART debug port into Wishbone

[doc/ud_port.rst](doc/ud_port.rst). A Wishbone B4 classic master (32 bits, one access at a time,
no-answer timeout) driven by binary command frames over a UART (8N1, LSB first): read (1 to 256
words), write (1 to WR_WORDS words, default 16) and ping, with byte selects, a 32-bit address,
auto-increment or a fixed address and a CRC-8 (CRC-8/ROHC); write data is held in the port until
the frame's CRC checks, so a frame with a bad CRC, a framing error, a break, a gap or a lost byte
writes nothing. Every frame gets exactly one response (status, the word where a burst stopped, the
read data, CRC-8). CLK_DIV clocks a bit (16 to 65535, default 139: the UART forum post's 115200
baud from 16 MHz); the receiver samples each bit at clock floor(CLK_DIV/2) of the bit counted
from the start edge after the synchronizer (bit b at pin sample s + b x CLK_DIV + 69 at 139).
Receive and transmit FIFOs whose depths, with the divisor and the timeout, must meet the relations
that elaboration checks (doc/ud_port.rst, Parameters), so that no byte is lost with frames back to
back.

What was run for ud_port (figures from the `.ci/run` above unless another target is named):

- `make lint`, `make elab`: clean at the default set, the narrowest (CLK_DIV 16, WR_WORDS 1,
  RX_DEPTH 14, TX_DEPTH 2, WB_TIMEOUT 1, GAP_BITS 2) and the widest (CLK_DIV 65535, WR_WORDS 32,
  RX_DEPTH 256, TX_DEPTH 64, WB_TIMEOUT 65535, GAP_BITS 65535).
- `make formal`: `ud_cmd` (a frame that fails its CRC starts no write; exactly one response per
  frame; the parser back in IDLE within the stated bound after a break or a gap; at WR_WORDS 2 and
  32) and `ud_wb` (one access at a time, CYC and STB held until ACK, ERR or the timeout; at
  timeouts 1, 4, 256 and 65535), with cover runs: all PASS.
- `make test`: unit benches of ud_rx (clock by clock from the pin samples, at CLK_DIV 139, 16, 17
  and 100), of ud_tx, ud_fifo and ud_wb_master, and of ud_cmd (the engine alone against its own model
  of the specification with its own CRC-8: an RX entry source of every kind, a TX FIFO sink with
  random room, a master stub with random ACK, ERR and timeout; every opcode and status code, the
  field rules, DRAIN, breaks and gaps, the Latencies table clock by clock, random frames and resets
  in operation, at WR_WORDS 16, 1 and 5); the top-level bench (a UART line model with
  bit-time error, glitch, framing-error and break knobs, a receiver that measures every bit of
  o_tx, a Wishbone memory model with random waits, ERR and no answer, and a reference model of the
  command engine that predicts every Wishbone access and every response byte, with its own
  CRC-8): basic, errors (every status code), pin, gap, reset (mid-frame and mid-access), overrun,
  skew, burst, random (also with resets of 1 to 3 clocks in two rounds of three, the models reset
  in step: `ud_top_random_rst_d139`, `ud_top_random_rst_d17`) and directed tests at CLK_DIV 139,
  16, 17, 100 and 65535; and `ud_sys`, the
  port driving ribbon_trace's Wishbone slave: it arms a capture of 40 host-bus cycles from the host
  model and reads the buffer back over the UART, 33 records matching the reference. TARGET lines:
  every bit on o_tx exactly CLK_DIV clocks (10,320 bits at 139; also at 16, 17, 100 and 65535);
  bits right only at pin sample s + 139 b + 69 received 10 of 10, the same bits one clock early or
  late received wrong (also at 16, 17 and 100); 0 errors at 134.83 and 143.17 clocks a bit (139 x
  0.97 and x 1.03), frames back to back, in both directions; a 256-word read and a WR_WORDS write
  back to back with wait states up to the timeout: 1,032 of 1,032 response bytes right, 0 idle
  clocks between or inside the responses (also at 16, 17, 100 and the narrowest set; at 65535 one
  short write frame).
- `make mutants`: `tests/cases/ud_mutants.tsv`, 30 faults (15 control, 15 datapath, drawn once with
  shuf, seed 20261219, over the ud_ units but the package: 475 candidate lines): 27 killed by the
  bench alone; u05 (the header index's reset value) and u07 (the entry kind held in clocks with no
  entry) survive and are waived as equivalent, each with a SymbiYosys proof that make mutants
  reruns (`formal/equiv/ud_u05.sby`: in HDR, the only state that reads the index, it has always
  been written since the last reset; `formal/equiv/ud_u07.sby`: a miter of ud_rx and the mutant,
  the same o_valid in every clock and the same entry whenever o_valid is high); u22 (ones read
  past DEPTH) survives and is a known failure, not waived (Known issues).
- `make gls GLS_BLOCK=ud_port` (default set; netlist of the RTL of commit 5e1e24b, which is the RTL
  of `rtl/ud_port.f` at this commit too; 4,701 cell instances): PASSED. The netlist came from make
  gls's own synthesis step in a first run, whose (a) on the random rounds (`ud_top_random_d139`,
  4.9 million clocks) ran past the 3,600 s guard on the loaded machine; the test of (a) is now
  `ud_top_burst`, and the second run took that netlist (`GLS_NETLIST=`). (a) `ud_top_burst` on the
  netlist: the 256-word read and 16-word write back to back with waits up to 255, 1,032 of 1,032
  response bytes right, 0 idle clocks, every one of 10,320 bits on o_tx 139 clocks: TEST PASSED,
  1,494,581 checks (netlist build 424 s, simulation 2,020 s); (b) Icarus from unknown values
  (tb/gls/tb_gls_ud_reset.sv): o_tx, CYC and STB known and idle from the last reset clock on,
  every o_tx bit 139 clocks, a ping, a write, a read with wait states, a bad CRC, a timeout and a
  reset while a response is sent at the specification's latencies: TEST PASSED, 133,483 checks.
- `make pnr PNR_BLOCK=ud_port PNR_SET=default` (RTL of commit 5e1e24b, which is the RTL of
  `rtl/ud_port.f` at this commit too): PASSED: all 5,202 signal nets routed, no router DRC or
  antenna violation; slow setup +7.123 ns, hold +0.813 ns; fast setup +14.417 ns, hold +0.243 ns;
  4,701 cells after synthesis, 8,437 placed (0.0961 mm2 on a 0.2391 mm2 die). 53 min on 2 cores
  of a loaded machine.
- `make pnr PNR_BLOCK=ud_port PNR_SET=max` (CLK_DIV 65535, WR_WORDS 32, RX_DEPTH 256, TX_DEPTH 64,
  WB_TIMEOUT 65535, GAP_BITS 65535; same RTL): PASSED: all 10,155 signal nets routed, no router DRC
  or antenna violation; slow setup +5.010 ns, hold +0.843 ns; fast setup +14.739 ns, hold +0.245
  ns; 9,173 cells after synthesis, 17,441 placed (0.2149 mm2 on a 0.5363 mm2 die). 84 min on 2
  cores of a loaded machine.

### as_adc_seq: SPI ADC sequencer locked to the PWM

[doc/as_adc_seq.rst](doc/as_adc_seq.rst). An SPI master (modes 0 to 3, MSB first, frames of 8 to
32 bits, SCLK = i_clk / (2 x (DIV + 1)), CS_N chip selects of 1 to 4, default 4, with CS setup,
hold and quiet time; i_miso through cm_sync_2ff with a take point that allows for its delay); a
sequence table of SEQ_N entries (1 to 16, default 8: chip select and command word) run once per
trigger (i_trig_zero, i_trig_peak or software, every Mth, after a programmable delay), the first
CS edge exactly 3 + DELAY clocks after the trigger; a pipelined-ADC option; double-buffered results
(shift and width select the frame's bits) latched at the sequence end, a sequence count and a done
interrupt; overrun (a trigger while a sequence runs: dropped, counted, flagged, interrupt); a window
compare per entry driving o_limit (a level until cleared) and its interrupt.

What was run for as_adc_seq (figures from the `.ci/run` above unless another target is named):

- `make lint`, `make elab`: clean at the default set (SEQ_N 8, CS_N 4), the narrowest (1, 1) and
  the widest (16, 4).
- `make formal`: `as_props` (one chip select active at a time; a sequence never starts while one
  runs; the CPU-visible result set changes only at a sequence end; one ACK or ERR per strobe; each
  at the three sets) and the cover runs `as_cover`: all PASS.
- `make test`: unit benches of as_spi_master (every mode at DIV 0 to 255, CS times 0 and 255, the
  MISO delay table: delays up to the table's bound at its smallest DIV received right, one DIV
  lower lost), as_seq (clock by clock against a model of trigger, prescale, overrun, delay and
  frame issue), as_result (every SHIFT and WIDTH over frames of 8 to 32 bits, the result path's
  clocks, the window compare, the limit flags and their clears, the double buffer at sequence
  ends, plain and pipelined) and as_regs (behind cm_wb_regif: every register's reset value, RW
  fields by byte lane, every unmapped offset ERR, the lock, the sticky flags, OVR_COUNT saturation,
  the interrupt, random traffic; offsets and reset values typed from the specification, not taken
  from as_pkg), each with resets in operation; the top-level bench (plain and pipelined SPI ADC models with per-channel values and
  a MISO delay knob, an SPI timing monitor, a trigger driver, the reference model of
  doc/as_adc_seq.rst compared every clock) at four sets, with resets in operation. TARGET lines:
  the first CS edge exactly 3 + DELAY clocks after 3,000 of 3,000 triggers from each source (1,000
  PWM periods at DELAY 0, 37 and 1000); SPI timing in all four modes at DIV 0, 7 and 255 as
  programmed, MOSI stable around every sampling edge; 85 results, 0 mismatches against the ADC
  model, plain and pipelined; 299 of 299 triggers inside a running sequence counted, 36 of 36
  outside started a sequence, none lost.
- `drive_sys` (in `make test`): hb_bridge (DATA_W 32, ADDR_W 12) driven by the host model sets up the PWM
  (up-down, period 500 clocks, dead times 3), the trip latch (i_ext, latched) and the sequencer
  (four entries on the PWM's o_sync_zero, DELAY 10, a window per entry); the first CS edge at
  o_sync_zero + 13 (3 + DELAY) in 9 of 9 sequences and every frame 68 clocks after the last; an
  ADC value outside its window raises o_limit at the frame's CS fall + 69, o_trip at + 70 and all
  six gate outputs inactive from + 71 (ot_trip's one clock from i_ext, pw_pwm's one clock from
  i_kill); the status of the three blocks and the bridge read back through the bridge as the
  specifications state; 51 of 51 host cycles recorded by ribbon_trace, none flagged at its default
  limits: TEST PASSED, 333 checks.
- `make mutants`: `tests/cases/as_mutants.tsv`, 30 faults (15 control, 15 datapath, drawn once with
  shuf, seed 20261219, over the as_ units but the package: 545 candidate lines): all 30 killed by
  the bench alone (one after a new partial-lane write check of SPI_TIME), 0 survived, 0 errors
  (each row run with tests/mutant_run.sh as make mutants runs it; the whole table again in the
  `.ci/run` of the Status section).
- `make gls GLS_BLOCK=as_adc_seq` (default set; netlist of the RTL of commit 5e1e24b, which is the
  RTL of `rtl/as_adc_seq.f` at this commit too; 5,916 cell instances): PASSED. (a)
  `as_top_random_d` on the netlist: 201,945 clocks compared against the model, 692 frames timed,
  124 results: TEST PASSED, 256,520 checks (netlist build 534 s, simulation 336 s on a loaded
  machine); (b) Icarus from unknown values (tb/gls/tb_gls_as_reset.sv): outputs known from the
  last reset clock on at their reset values, register reset values and ERR rules, the lock, an
  overrun, two sequences with their frame timing, results, o_limit, interrupts and a reset in a
  frame: TEST PASSED, 929 checks.
- `make pnr PNR_BLOCK=as_adc_seq PNR_SET=default` (RTL of commit 5e1e24b, which is the RTL of
  `rtl/as_adc_seq.f` at this commit too): PASSED: all 6,111 signal nets routed, no router DRC or
  antenna violation; slow setup +8.495 ns, hold +0.675 ns; fast setup +11.245 ns, hold +0.205 ns;
  5,916 cells after synthesis, 8,176 placed (0.0640 mm2 on a 0.1618 mm2 die). 86 min on 2 cores
  of a loaded machine.
- `make pnr PNR_BLOCK=as_adc_seq PNR_SET=max` (SEQ_N 16, CS_N 4; same RTL): PASSED: all 10,132
  signal nets routed, no router DRC or antenna violation; slow setup +6.287 ns, hold +0.875 ns;
  fast setup +11.652 ns, hold +0.242 ns; 9,986 cells after synthesis, 13,713 placed (0.1061 mm2
  on a 0.2708 mm2 die). 125 min on 2 cores of a loaded machine.


## Known issues

- Mutant m09 (reset value of rt_trig_seq's window counter) survives and is waived: the counter is
  loaded by every stage-A event before it is read, so its reset value never reaches an output.
  `formal/equiv/rt_m09.sby`, a SymbiYosys miter of the two from reset (abc pdr and k-induction),
  proves every output equal and is rerun by make mutants. The waivers' proofs (m09, u05, u07) are
  SymbiYosys miters and property proofs, not eqy or mcy, which the requirements name: eqy starts
  the registers from any value and cannot show a reset-value equivalence.
- `make gls` builds the netlist at -O0: Verilator 5.052 at -O2 returns wrong window reads on the
  kit's sky130hd cell models (the netlist with the cells' Liberty functions passes at -O2).
- The statistics counters' saturation at 2^32 - 1 is not reached by any simulation (it needs 2^32
  cycles): it is proven (`regs_stats`) and asserted, but it stays an RTL branch point that
  `make coverage` reports as never hit.
- A limit written in the very clock a cycle closes is not tested: the timeout uses the limit of the
  close clock and the flags the limit of the clock after. Limit writes are refused while capturing,
  so this cannot reach a record or the statistics.
- The sigrok cross-check runs on clean write cycles only (its clock is the lane-0 write strobe), at
  DATA_W 8, 16 and 32 with DEPTH 64.
- In sequence mode a record that is both a stage-A and a stage-B event only arms (doc/spec.rst,
  Sequence mode), so identical A and B settings never fire: the rule, not a fault.
- The toggle figure of `make coverage` counts a register's random start value (the tests start
  from random state) and its reset as one toggle each way, so it overstates what the tests do:
  ribbon-trace and hb_bridge give 99.7 % as counted and 97.9 % from an all-zero start (measured by
  hand, not by a make target); the drive blocks were not measured from a zero start.
- Exclusions name whole signals, not bits: constant bits inside live signals (the high bits of
  hb_host's byte address, the word-aligned low bits of rt_regs' byte address, zero-extension
  bits) stay counted as never hit.
- Verilator still reports UNOPTFLAT in ribbon-trace's builds (`ribbon_trace` req_valid,
  `rt_cycle_decoder` strobe_cnt and live_run): loops at block level, not real ones (Yosys's loop
  check finds none); left as they are. The other five blocks show none.
- The decoder proof's two k-induction tasks (`cycle_decoder` prove_free_kind and
  prove_free_max_kind) follow RESYNC only through its first 6 samples with chip select active
  (RESYNC_SPAN 6): at the ports a RESYNC held under chip select looks like CS_SETUP, STROBE or
  HOLD for any number of clocks, so a port-level observer is not inductive at depth 8. The abc pdr
  tasks prove the RESYNC properties for RESYNC of any length, at all four sets.
- The ribbon_trace watchers of the hb_bridge and drive system benches (`tb_hb_top`,
  `tb_drive_sys`) model neither reset in operation nor a second strobe under a held chip select,
  which their tests do not reach, and none of their tests reaches a ready timeout followed by chip
  select released under a strobe; the RESYNC rule is tested by the decoder unit bench
  (`decoder_timeout_resync`, `decoder_fault_combined`, the random streams) and at the top level
  (`top_resync_cs`, `top_timeout`).
- ud_port: mutant u22 (`ud_flop_ram` reads ones past DEPTH instead of zeros) survives and is not
  waived: the table already waives two (u05, u07), the most a table may. Only o_wb_dat of a read
  access can change, which the specification leaves undefined (Pins), so no test written from the
  specification can catch it; `formal/equiv/ud_u22.sby` proves that the FIFOs never read their
  storage past DEPTH and that the engine requests no write while the write buffer is read there.
  Its kill column is `known`: make mutants reports it as a known failure and does not fail on it.
  A specification that defines o_wb_dat of a read would let a test catch it. The drawn table
  thus misses the requirements' rule (a survivor gets a new test or an equivalence proof, at most
  two waived) by this one row, after two attempts.
- ud_port: the read burst's CYC-low spacing between accesses is not checked at the top level (the
  ud_cmd unit bench checks the request clocks). The largest-divisor test (`ud_top_short_dmax`,
  about 10 million clocks) has a 1800 s wall-clock guard.
- as_adc_seq: in pipelined mode the result goes to the entry before it, which pairs correctly only
  when consecutive entries use the same converter (the specification's rule).
- pw_pwm: the gate outputs reset to 0 with active-high polarity; a board whose gate driver is
  active low sees its gates on through reset until software writes the polarity (the
  specification's reset values; a reset-polarity parameter would be the remedy).
- ot_trip: configuration writes are ERR while tripped, so a comparator stuck active can only be
  cleared by reset (the specification's rule). The seeded mutant draw put no fault inside ot_channel
  or ot_blank (their logic is killed through the mask and polarity wiring faults only).
- drive_sys runs one seed with no reset in operation and no random round; o_sync_peak is wired but
  not selected as a trigger; ribbon_trace's i_trip is not wired to o_trip; trip clear and recovery
  are tested in tb/drive_loop only.
- CI time: the `.ci/run` above took about 86 minutes on this 8-core machine, with two layout runs sharing it, over the half-hour aim; on a 2-core machine the test and
  mutant builds take longer still.
