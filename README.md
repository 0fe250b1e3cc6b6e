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

The repository also holds a companion block for the same drive, **hb_bridge**, the host-bus slave
that turns the CPU's host-bus cycles into Wishbone accesses ([section below](#hb_bridge-host-bus-to-wishbone-bridge)).
Each block has its own top, unit prefix, file list, specification and tests, and builds alone.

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
  `rtl/ribbon_trace.f`), `hb_*` (file list `rtl/hb_bridge.f`); `rtl/lint_waivers.vlt` holds the
  Verilator waivers (there are none).
- `tb/unit/`: unit benches; `tb/top/`: the ribbon-trace top-level bench and its cover points
  (`rt_top_cover.sv`); `tb/hb_top/`: the hb_bridge bench, its cover points (`hb_top_cover.sv`) and
  the system test; `tb/common/`: the BFM-ported host-bus model, the Wishbone master and protocol
  checker; `tb/gls/`: the reset checks of the synthesized netlists (`tb_gls_reset.sv`,
  `tb_gls_hb_reset.sv`). Each test folder registers its tests in a `test.mk`.
- `tb/coverage.mk`, `tb/coverage_exclusions.txt`: the coverage target and its one exclusion file.
- `tests/cases/mutants.tsv` (ribbon-trace) and `tests/cases/hb_mutants.tsv` (hb_bridge): the tables
  of deliberate test bugs of `make mutants` (`tests/mutants.mk`, `tests/mutant_run.sh`). No test input is taken from elsewhere, so there is no `tests/fixtures/`.
- `formal/`: SymbiYosys proofs (`*.sby`, wrappers `fv_*.sv`) and `formal/formal.mk`.
- `flow/`: OpenROAD flow settings (`config.mk`, `constraint.sdc`), the layout report reader
  (`pnr_report.tcl`), the release targets (`release.mk`) and the elaboration checks (`elab.tcl`).
- `doc/spec.rst`, `doc/hb_bridge.rst`: the specifications.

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
make pnr PNR_BLOCK=hb_bridge PNR_SET=default  # the same for hb_bridge (also PNR_SET=max)
make gls GLS_BLOCK=hb_bridge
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
  line, branch and user coverage.
- `coverage`: merges the coverage data of every test run with verilator_coverage, counts the line and
  branch points of the files in `rtl/` (both blocks) after the exclusions of
  `tb/coverage_exclusions.txt` (each with its reason), fails below 90 % lines or 90 % branches or on
  any data it cannot read, and counts the test plans' cover bins of each block on their own
  (`tb/top/rt_top_cover.sv`, `tb/hb_top/hb_top_cover.sv`), listing every bin no test hits; a cover
  file that gives no bin fails it.
- `mutants`: applies each of the 30 one-line faults of each block's table (`tests/cases/mutants.tsv`,
  `tests/cases/hb_mutants.tsv`) to a copy of the tree under `build/mutants/`, builds and runs the
  test the table names, judges each table on its own (30 faults, 15 control and 15 datapath, at
  most two waived), and fails on a survivor that is not waived, on a build error, a time-out or a
  stale table line (none of which is a kill).
- `pnr` (outside CI): the stock OpenROAD flow on sky130hd, slow (ss, 100 C, 1.60 V) and fast (ff,
  -40 C, 1.95 V) corners, 20 ns clock, 4 ns input and output delays on every port; then
  `flow/pnr_report.tcl` fails on an unrouted net, a router DRC or antenna violation, a port without a
  delay, or negative setup or hold slack at either corner (timed per corner on the final database
  with its extracted parasitics). `make pnr-report` reads a finished run again.
- `gls` (outside CI): the flow's synthesis of the default set; (a) a top-level test on the netlist
  with the kit's sky130hd cell models in Verilator (`top_nominal`; for hb_bridge
  `hb_top_random_d16_b2_s1`), (b) the block's reset bench of `tb/gls/` in Icarus: all flops and the
  data pins start unknown, and from the last reset clock on every output (ribbon-trace: o_wb_ack,
  o_wb_err, o_irq, o_trig, o_wb_dat; hb_bridge: rdy_n, the output enable, CYC, STB and the error
  status) must be known; then bus traffic must end as the specification says.

Tests register themselves in a `test.mk` beside their bench (see the comment in the Makefile). The
ribbon-trace top-level bench drives the pins with the host model of `tb/common` (ported from the
KS8695PX host-bus BFM, state machine `ibcsm`: its four timing knobs per cycle, ready as an input), a
ready and read-data driver, an `i_trip` driver and the Wishbone master in `tb/common`; a reference
model written from the specification predicts every record, the status, the statistics, `o_irq`,
`o_trig` and the sequencer state every clock, and a scoreboard reads the whole buffer through the
window. As a second opinion, `top_sigrok` dumps the bus pins to VCD and decodes them with sigrok-cli's
parallel decoder, clocked on the rising edge of the lane-0 write strobe, against the write data read
back from the buffer.

## Status

Release 2.0 (ID register 0x5254_0200). Built and run at the top level: the pin front end and cycle
decoder, the timing checker with its nine violation flags, the trigger (two comparator sets; address,
data by byte lane, kind, violation and trip sources; sequence mode with a clock window; Nth event up
to 255; FORCE), the stamper with the timestamp-wrap marker, the record FIFO, capture control with the
exact pre-trigger count and the post-trigger stop count, the flop buffer, and the Wishbone slave with
the register file, buffer window, statistics and interrupt.

What was run, and what it gave (each figure names the make target that measured it; `make lint` to
`make mutants` ran in one `.ci/run` in a clean clone with CI=true and an empty HOME):

- `make lint`: clean for both blocks at their three parameter sets, with no waiver.
- `make elab`: no latch, loop, undriven or multiply driven net, both blocks, three sets each.
- `make formal`: 76 tasks (36 of ribbon-trace, 40 of hb_bridge), all PASS: full proofs by abc pdr
  or k-induction, and cover runs that show the properties are not vacuous. ribbon-trace: the capture control at DEPTH 16, 32, 64
  (default set) and 128 (widest set), each as a model task (abc pdr: the ports against the wrapper's
  model of the specification) and a property task (k-induction: pointers never overrun, pre-trigger
  count exact, post-trigger count never exceeded, with the model's checks assumed; both must pass);
  the cycle decoder and timing checker at the default and widest counter widths; the trigger's
  sequence window at the default and widest data widths, with the full 16-bit WINDOW; the Wishbone
  slave; the statistics (one per counted record, saturating at 2^32 - 1 without wrapping, cleared on
  ARM; `regs_stats`). hb_bridge: its four properties at four parameter sets with i_wb_timeout free
  (section below).
- `make test`: 190 tests (142 of ribbon-trace, 48 of hb_bridge with the system test), all pass, none
  a known failure. The targets of the requirements, printed as `TARGET` lines by the `top_target_*`, `top_target_seq_*` and `top_target_post_*` tests at DEPTH 16, 64 and 128 and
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
- `top_sigrok` (in `make test`): sigrok-cli's parallel decoder agrees with the recorded write data.
- `hb_sys` (in `make test`): the bridge driven by the host model, ribbon_trace watching its pins
  (the bridge's rdy_n included): 54 records read back through ribbon-trace's window match the
  accesses (kind, byte enables, address, data, delta), none flagged at the default limits except the
  three cycles with an injected fault, each with its expected flag.
- `make coverage`: over the files of `rtl/` (both blocks), 99.0 % of line points
  (197 of 199) and 99.5 % of branches (189 of 190), after the exclusions of
  `tb/coverage_exclusions.txt`: the two packages and ribbon_trace.sv (no statements), and the
  assertion-only code of six ribbon-trace units. Never hit: a `case` of `hb_host.sv` and of
  `hb_wb_master.sv` each (the FSMs' default items) and the statistics' saturation branch of
  `rt_regs.sv` (proven by `regs_stats` instead; Known issues). Cover points: all 99 bins of
  `rt_top_cover` and all 58 of `hb_top_cover` hit.
- `make mutants`: ribbon-trace's 30 faults (`tests/cases/mutants.tsv`, 15 control, 15 datapath,
  drawn once with shuf, seed 20261219, on the release-2 RTL): 29 killed by their tests, 1 survivor
  waived as equivalent (m09, Known issues), 0 errors; hb_bridge's 30 (section below): 30 killed.
- `.ci/run` (all six targets, in a clean clone of this tree before its last README edit, CI=true,
  empty HOME): passed in 21 min (1,236 s) on this 8-core machine.
- `make gls` (default set; synthesized netlist of the RTL at commit e99671d, 9,791 cell instances;
  rtl/ differs from this commit's in assertions only, which synthesis does not read): (a)
  `top_nominal` on the netlist with the kit's sky130hd cell models in Verilator: TEST PASSED, 1,441 checks in 1,694 clocks, as on the RTL; (b) Icarus from unknown
  values: every output (o_wb_ack, o_wb_err, o_irq, o_trig, o_wb_dat) known from the last reset
  clock on for 327 clocks, and 66 register and window reads each with exactly one of ACK or ERR.
  The netlist build runs at -O0: Verilator 5.052 at -O2 gives wrong window reads on the kit's cell
  models (the same netlist with the cells' Liberty functions passes at -O2, and Icarus shows no
  difference between the two).
- `make pnr PNR_SET=default` (RTL at commit 20ed1cb: rtl/ has since changed in assertions, which
  synthesis does not read, and in rt_trigger's event terms, rewritten with one term, which a Yosys
  equivalence check of the two rt_trigger versions at the default parameters, run by hand and not a
  make target, proved equivalent; slow ss 100 C 1.60 V and fast ff -40 C 1.95 V;
  20 ns clock; 4 ns input and output delays on every port): all 10,734 signal nets routed, no router
  DRC or antenna violation; worst slack: slow setup +5.153 ns, hold +0.763 ns; fast setup +11.613 ns,
  hold +0.252 ns; 9,900 cells after synthesis, 17,285 standard cells placed (0.193 mm2 of cells on a
  0.483 mm2 die, 40 %). About 2 h 15 min on 4 cores of a loaded machine.
- `make pnr PNR_SET=max` (DEPTH 128, DATA_W 32, ADDR_W 16, TS_W 24, TCNT_W 12, at 25 % core
  utilization; RTL at commit c6bb60a, rtl/ since changed in assertions only; same corners, clock and
  port delays): all 27,243 signal nets routed, no router DRC or antenna violation; worst slack: slow
  setup +4.636 ns, hold +0.791 ns; fast setup +11.468 ns, hold +0.248 ns; 24,590 cells after
  synthesis, 54,764 standard cells placed (0.591 mm2 of cells on a 2.014 mm2 die, 30 %). 134 min on
  4 cores of a loaded machine, 1 h 44 min of it in detailed route. This is the third run at this
  set: the first, on the release-1 RTL at 35 % utilization, left about 20,000 router violations
  after its first detailed-route iteration and was stopped; the second, with these settings, was
  stopped in detailed route when the work had to land.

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
  `prove_*` and `cover_*` tasks take a host that holds each strobe until it sees ready, as the BFM
  does; the `any_*` tasks (`-G HOLD=0`) take any host, whose strobe may end at any clock: the same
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
  once with shuf, seed 20261219, across hb_host, hb_wbuf, hb_wb_master, hb_err and hb_bridge): 30 killed by their tests (in every run a failed RTL assertion is among the errors),
  none survived, 0 errors.
- `make gls GLS_BLOCK=hb_bridge` (default set, netlist of the RTL of this commit; 698 cell
  instances): (a) `hb_top_random_d16_b2_s1` on the netlist in Verilator: TEST PASSED, 41,844 checks;
  (b) Icarus from unknown values: every reset and control output known from the last reset clock on,
  then 9 host cycles and 7 accesses as the specification says: TEST PASSED, 199 checks. PASSED.
- `make pnr PNR_BLOCK=hb_bridge PNR_SET=default`: all 928 signal nets routed, no router DRC or antenna
  violation; worst slack at 20 ns: slow setup +8.863 ns, hold +0.913 ns; fast setup +11.631 ns, hold
  +0.257 ns; 698 cells after synthesis, 1,187 standard cells placed (0.0109 mm2 on a 0.0246 mm2 die).
  13 minutes on 2 cores.
- `make pnr PNR_BLOCK=hb_bridge PNR_SET=max` (DATA_W 32, ADDR_W 16, WBUF_DEPTH 8): all 1,777 signal
  nets routed, no router DRC or antenna violation; slow setup +8.720 ns, hold +0.909 ns; fast setup
  +11.544 ns, hold +0.255 ns; 1,359 cells after synthesis, 2,662 placed (0.0309 mm2 on a 0.0718 mm2
  die). 19 minutes on 2 cores. Both layouts were run again on the RTL of this commit (4 and 8 minutes
  on 3 cores), with the same figures.


## Known issues

- Mutant m09 (reset value of rt_trig_seq's window counter) survives and is waived: the counter is
  loaded by every stage-A event before it is read, so its reset value never reaches an output. A
  SymbiYosys miter of the two designs from reset (abc pdr) passed; eqy cannot show it, as it starts
  the registers from any value.
- `make gls` builds the netlist at -O0: Verilator 5.052 at -O2 returns wrong window reads on the
  kit's sky130hd cell models (the netlist with the cells' Liberty functions passes at -O2).
- The statistics counters' saturation at 2^32 - 1 is not reached by any simulation (it needs 2^32
  cycles): it is proven (`regs_stats`) and asserted, but it stays the one RTL branch point
  `make coverage` reports as never hit.
- A limit written in the very clock a cycle closes is not tested: the timeout uses the limit of the
  close clock and the flags the limit of the clock after. Limit writes are refused while capturing,
  so this cannot reach a record or the statistics.
- The sigrok cross-check runs on the default build only, and on clean write cycles (its clock is the
  lane-0 write strobe).
- In sequence mode a record that is both a stage-A and a stage-B event only arms (doc/spec.rst,
  Sequence mode), so identical A and B settings never fire: the rule, not a fault.
- The time of `.ci/run` above was measured on an 8-core machine; on a 2-core machine the test and
  mutant builds take longer than the half-hour aim.

