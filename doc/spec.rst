==========================
ribbon-trace specification
==========================

ribbon-trace is a passive analyzer for the parallel host bus between the
controller CPU and the PWM and current-sense logic of a motor-drive ASIC. It
registers the bus pins, rebuilds every bus cycle, counts each phase in clocks,
checks the counts against programmable limits, triggers on programmable
conditions, keeps a circular history around the trigger in flops and is read
out over a 32-bit Wishbone B4 classic slave. On the bus side it has inputs
only: it never drives or stalls the bus.

The bus is the one driven by the KS8695PX host-bus BFM (reference document,
the ``ks8695px_bfm`` entity and its state machine ``ibcsm``): chip select, a
read strobe, one write strobe per byte lane, ready, a word address and data.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

   bus pins ──► rt_pin_frontend ──► rt_cycle_decoder ──► rt_timing_checker ──► rt_trigger ───────► rt_stamper
   i_trip   ──►  (pin registers,     (framing FSM,         (limits, 9-bit        (rt_trig_match x2,     (deltas,
                  rt_sync_2ff,        phase counters,       violation code)       rt_trig_seq, Nth       TS_WRAP
                  edge detect)        descriptor)  ◄─ timeout ─┘                  event, mark, o_trig)   marker)
                        │ trip event ──────────────────────────────────────────────►│                     │
                                                                                                          ▼
   Wishbone ◄──► rt_wb_slave ◄──► rt_regs ◄── status / readout ── rt_capture_ctrl ◄── rt_rec_fifo ◄───────┘
                 (protocol)      (CSRs,                            (states, pointers,  (4 entries,
                                  window,                           pack / unpack)      4 in, 1 out)
                                  irq)                                    │ ▲
                                                                          ▼ │
                                                                     rt_flop_ram (DEPTH x REC_W flops)

Units
-----

===================== ===============================================================
unit                  job
===================== ===============================================================
rt_pkg                types: record and descriptor structs, record kinds, violation
                      bits, register offsets and reset values, width limits
rt_pin_frontend       one register stage on every bus pin; i_trip through
                      rt_sync_2ff and a registered rising-edge detect
rt_sync_2ff           two-flop synchronizer wrapper, the only one in the block
rt_cycle_decoder      framing FSM, phase counters, kind / lanes / address / data
                      capture, one cycle descriptor per cycle
rt_timing_checker     limit compares and structural flags into the violation
                      code; live ready timeout back to the decoder
rt_trig_match         one comparator set (address, data by byte lane, kind,
                      violation mask); one for each trigger stage
rt_trig_seq           sequence mode: a stage-A event opens the window, only
                      stage-B events inside it reach the counter; window expiry,
                      SEQ_ARMED
rt_trigger            the two stages' source enables, trip alignment, Nth-event
                      counter, mark, FORCE, o_trig
rt_stamper            timestamp deltas, TS_WRAP marker
rt_rec_fifo           small multi-write, single-read record queue
rt_capture_ctrl       capture states, pointers, pre-trigger count, post-trigger
                      stop count, buffer write and readout translation, record
                      pack and unpack
rt_flop_ram           the buffer: DEPTH x REC_W flops, one write and one read
                      port, data not reset
rt_wb_slave           Wishbone B4 classic protocol: one registered ACK or ERR per
                      strobe
rt_regs               register file, buffer window, statistics, interrupt
ribbon_trace          top level: parameters checks and wiring only
===================== ===============================================================

Parameters
==========

========= ====================== ======= =============================================
name      range                  default meaning
========= ====================== ======= =============================================
DATA_W    8, 16, 32              16      data bus width; one write strobe per byte
ADDR_W    1 to 16                4       word address bits (bus address ADDR_W+1:2)
DEPTH     16 to 128, power of 2  64      capture buffer records
TS_W      8 to 24                16      timestamp delta width
TCNT_W    4 to 12                8       phase counter and phase limit width
========= ====================== ======= =============================================

A value out of range stops elaboration with a message naming the parameter.

Derived widths:

=========== ====================================== ==========================
name        value                                  at the defaults
=========== ====================================== ==========================
LANES       DATA_W / 8                             2
PTR_W       log2(DEPTH)                            6
WCNT_W      max(TCNT_W, 7)                         8
REC_W       13 + LANES + ADDR_W + DATA_W + TS_W    51
=========== ====================================== ==========================

The structs of ``rt_pkg`` are laid out at the widest parameter set (DATA_W 32,
ADDR_W 16, TS_W 24, counters 12 bits). A narrower build zero-extends every
field; only the buffer stores exactly REC_W bits a record.

Pins
====

=============== ====== ============== ==================================================
port            dir    width          meaning
=============== ====== ============== ==================================================
i_clk           in     1              50 MHz clock, bus and Wishbone
i_rst_n         in     1              synchronous reset, active low
i_bus_cs_n      in     1              chip select, active low
i_bus_rd_n      in     1              read strobe, active low
i_bus_wr_n      in     LANES          write strobe per byte lane, active low
                                      (wr_1_n, wr_0_n at DATA_W 16)
i_bus_rdy_n     in     1              ready from the target, active low; high is a
                                      wait state
i_bus_addr      in     ADDR_W         word address, bus address bits ADDR_W+1:2
i_bus_data      in     DATA_W         data
i_trip          in     1              overcurrent comparator, asynchronous
i_wb_cyc        in     1              Wishbone cycle
i_wb_stb        in     1              Wishbone strobe
i_wb_we         in     1              Wishbone write enable
i_wb_adr        in     10             Wishbone word address, byte address bits 11:2
i_wb_sel        in     4              Wishbone byte selects
i_wb_dat        in     32             Wishbone write data
o_wb_dat        out    32             Wishbone read data
o_wb_ack        out    1              Wishbone acknowledge
o_wb_err        out    1              Wishbone error
o_irq           out    1              interrupt, level, registered
o_trig          out    1              one-clock pulse when the trigger fires, registered
=============== ====== ============== ==================================================

Clock and reset
===============

One clock, ``i_clk``, 50 MHz (20 ns), shared by the host bus and Wishbone. The
bus pins are synchronous to it: one register stage, no synchronizer.
``i_trip`` is asynchronous and is the only signal that crosses into the clock
domain; it goes through ``rt_sync_2ff``.

``i_rst_n`` is synchronous and active low. It resets all control state: FSMs,
pointers, counters, valid bits, pin-sample registers of chip select, strobes and
ready, and the registers. Data registers (buffer contents, addresses, data and
record payloads in flight) are not reset; every output that could depend on
them is qualified by a reset valid bit or by the records-held count. Reset in
any state returns the block to idle: decoder IDLE, capture IDLE, no records
held, no record or descriptor emitted by the reset itself.

Clock numbering used below: *sample k* is the value of the pins at clock
edge k, held in the front-end registers during clock k (the period after
edge k).

Pin front end
=============

Every bus pin is registered once. Active-low pins are inverted after the
register, so the rest of the block sees active-high ``cs``, ``rd``, ``wr[]``
and ``wait`` (``wait`` = ``i_bus_rdy_n`` high). Chip select, strobes and ready
are reset to inactive; address and data are not reset.

``i_trip`` goes through ``rt_sync_2ff`` (two flops, reset low) and a
registered rising-edge detect. The trip event is a one-clock pulse, high in
the clock after the synchronizer output first shows the new level: for an edge
first sampled at edge p the event is high in clock p+2 (one clock later if
the first flop went metastable).

Minimum pulse: ``i_trip`` must stay high, and then low, for at least one clock
period plus the flop setup and hold window (20 ns nominal). Such a pulse gives
exactly one trip event; a one-clock and a two-clock pulse each give one. A
shorter pulse may give one event or none, never two. Events are therefore at
least two clocks apart.

Bus phase model
===============

The decoder and the checker work on the registered samples, one a clock.
``strobe`` = ``rd`` or any ``wr`` lane.

The nominal cycles of the reference BFM (``idle``, ``address_setup``,
``cs_setup``, ``stall_1`` to ``stall_3``, ``hold`` for writes, ``finish``):

::

   clock        idle  as    cs    st1   st2   st3  (hold)  finish idle ...
   cs_n          1     1     0     0     0     0     0       1
   rd_n/wr_n     1     1     1     0     0     0     1       1
   address      old   new   new   new   new   new   new     new
                      └T_as┘└T_cs┘└──── T_st ───┘ └T_hold┘
   read: 7 clocks a cycle back to back; write: 8.

Cycle framing
-------------

::

                     cs & !strobe                      strobe
            ┌────────────────────────► CS_SETUP ─────────────────────┐
            │                            │ !cs & !strobe: close       │
          IDLE ── strobe (any cs) ───────┼───────────────────────► STROBE ◄──┐
            ▲                            │                           │   │    │ strobe: close this
            │ !cs (any strobe)           │                 !strobe & cs    │    │ cycle, open the next
          RESYNC ◄──── timeout: close ───┼───────────────────────────┘   ▼    │
            ▲                            │                               HOLD ─┘
            │                            └──── !cs & !strobe: close ◄──── (also from STROBE)
            └── cs: stay

The decoder has five states. In every state, a sample with chip select and
every strobe inactive is an *idle sample*.

=========== ======================================================================
state       per sample
=========== ======================================================================
IDLE        strobe: open a cycle in STROBE (T_cs = 0; NO_CS if !cs).
            cs and no strobe: open a cycle in CS_SETUP, T_cs = 1.
            idle sample: stay.
CS_SETUP    cs and no strobe: T_cs += 1.
            strobe: the strobe begins, go to STROBE (NO_CS if !cs).
            idle sample: close (a cycle without strobe, kind CS_ONLY), go IDLE.
STROBE      strobe: a strobe clock (counts below); if the live wait run
            exceeds the timeout limit, close now with TIMEOUT and go RESYNC.
            no strobe, cs: the strobe has ended, go HOLD, T_hold = 1.
            idle sample: close, go IDLE.
HOLD        no strobe, cs: T_hold += 1.
            strobe: close this cycle and open the next one in STROBE in the
            same sample (second strobe under a held chip select).
            idle sample: close, go IDLE.
RESYNC      cs inactive (any strobe): go IDLE. cs active: stay. Nothing opens
            in RESYNC and no cycle's phase is counted: the live wait run is
            0 (the address-setup run goes on, as in every state).
=========== ======================================================================

A cycle therefore opens when chip select goes active from IDLE or when a
strobe is active in IDLE (with or without chip select; a new strobe, or one
still active when RESYNC ends), and closes at the
first idle sample, at a ready timeout, or when a new strobe starts under a
chip select still held after a strobe ended.

RESYNC waits for chip select to go inactive, and for nothing else: the host
that held chip select through the timeout has given the cycle up once it
releases chip select. A strobe still active then opens a new cycle from IDLE
by IDLE's rule, a strobe without chip select (NO_CS); with ready still off it
times out again. After the timeout of a strobe without chip select, chip
select is already inactive and RESYNC lasts one clock: a strobe without chip
select held with ready off gives a TIMEOUT record every L_to + 2 clocks.

After reset the decoder is in IDLE. A cycle in progress when reset is released
is decoded from the first sample after reset, as if it opened there, with
address setup 0: the decoder input of the last reset clock is the pin
registers' reset value, not a pin sample, and starts no address-setup run.

Bounds:

- Two closes fall in consecutive samples only when a second strobe under a
  held chip select closes one cycle and the next sample is idle, closing the
  one-clock cycle it opened; the next close is then at least two samples later.
  In any L consecutive samples at most floor(L/2) + 1 cycles close. The fastest
  legal rate (chip select one clock low, one high, or strobe, gap, strobe under
  one chip select) loses no cycle.
- The decoder is in IDLE in the clock after any idle sample: at most two
  clock edges after the pins show chip select and every strobe inactive.
- In RESYNC, the decoder is in IDLE in the clock after a sample with chip
  select inactive, whatever the strobes do: at most two clock edges after
  the pins show chip select inactive.

Phase counts
------------

Every count saturates at 2^TCNT_W - 1; the wait counts saturate at
2^WCNT_W - 1. Saturated counts never wrap.

=========== ============================================================ ==============
count       clocks counted                                               nominal
=========== ============================================================ ==============
T_as        samples immediately before the open with chip select         1
            inactive and the address equal to its value at the open
            sample; 0 for the second cycle under a held chip select
T_cs        CS_SETUP samples of the cycle (cs, no strobe, after the      1
            open); for the second cycle under a held chip select, the
            T_hold of the cycle it follows
T_st        strobe samples of the cycle, wait states included            3
T_wait      strobe samples with ``wait`` (rdy_n high)                    0
wait_run    the longest run of consecutive wait strobe samples           0
T_hold      HOLD samples (no strobe, chip select still active)           1 write, 0
                                                                         read
lane_cnt[i] strobe samples with write lane i active                      3 / 0
=========== ============================================================ ==============

T_as is kept by a run counter that runs in every state: ``as_run`` is 0 on a
sample with chip select active; on a sample with chip select inactive it is
``as_run + 1`` if the previous sample also had chip select inactive and the
same address, else 1. At an open in sample t, T_as = ``as_run(t-1)`` if the
address at t equals the address at t-1, else 0. ``as_run`` resets to 0 and
stays 0 on the input of the last reset clock.

Captured per cycle:

- kind: WRITE if any write lane was active in a strobe sample; else READ if
  the read strobe was; else CS_ONLY (chip select without strobe);
- byte enables: the write lanes active in any strobe sample for WRITE, all
  lanes for READ, none for CS_ONLY;
- address and data: the sample of the last strobe clock (for a timeout, the
  timeout clock); for CS_ONLY, the last CS_SETUP sample.

Timing checker
==============

The checker compares each descriptor's counts with the limits in force at the
close and registers the 9-bit violation code with the cycle. Phase limits are
TCNT_W bits wide; the timeout limit is WCNT_W bits wide. A limit of 0 never
flags.

Flags, each raised if and only if its rule holds:

===== ================= ===============================================================
bit   name              raised iff
===== ================= ===============================================================
0     SHORT_AS          T_as < L_as
1     SHORT_CS          T_cs < L_cs
2     SHORT_ST          T_st < L_st
3     SHORT_HOLD        kind is WRITE, the cycle did not close by timeout, and
                        T_hold < L_hold
4     NO_CS             chip select was inactive at the first strobe sample
5     RW_BOTH           a strobe sample had the read strobe and a write lane active
6     CS_LOST           chip select was active at the first strobe sample and
                        inactive at a later strobe sample
7     LANE_MISMATCH     two write lanes with nonzero lane_cnt have different
                        lane_cnt (saturated counts compared)
8     TIMEOUT           L_to != 0 and wait_run > L_to
===== ================= ===============================================================

So a phase one clock under its limit is flagged and one at the limit is not;
a wait run one over the timeout is flagged and one at it is not. A limit at its
largest value flags any count below it; the timeout limit at 2^WCNT_W - 1 never
flags, as the run counter saturates there.

Ready timeout. The decoder hands the checker its live wait run: the run
including the current sample (0 on a sample that is not a wait strobe sample).
The checker returns ``timeout = L_to != 0 and live_run > L_to``, combinationally,
and the decoder closes the cycle in that sample. The descriptor then has
wait_run = L_to + 1 and the ``timeout`` observation, and the record carries
the sample of the timeout clock. The decoder goes to RESYNC until chip select
is inactive.

A violating cycle is recorded like any other, with its code. Combined faults
raise every bit whose rule holds: a strobe without chip select also has
T_cs = 0 and so SHORT_CS at a nonzero L_cs.

Records
=======

====== ====================== ===========================================================
bits   field                  note
====== ====================== ===========================================================
3      kind                   READ 0, WRITE 1, TRIP 2, FORCE 3, TS_WRAP 4, CS_ONLY 5;
                              6 and 7 reserved
1      mark                   set on the trigger record only
LANES  byte enables           zero for TRIP, FORCE, TS_WRAP and CS_ONLY
ADDR_W address                bus address bits ADDR_W+1:2; zero for event and marker records
DATA_W data                   zero for event and marker records
9      violation              zero for event and marker records
TS_W   delta                  clocks since the previous record's stamping clock
====== ====================== ===========================================================

Buffer word (REC_W bits), most significant first:
``{kind, mark, be[LANES-1:0], addr[ADDR_W-1:0], data[DATA_W-1:0], viol[8:0], delta[TS_W-1:0]}``.
The layout is private to ``rt_capture_ctrl``, which packs on write and unpacks
on read.

Readout layout in the Wishbone window, the same at every parameter set (unused
bits read 0):

===== ==========================================================================
word  contents
===== ==========================================================================
0     data, zero-extended
1     address [15:0], byte enables [19:16], kind [26:24], mark [31]
2     delta [23:0]
3     violation code [8:0]
===== ==========================================================================

Record sources
--------------

======= ============================================================================
source  record
======= ============================================================================
cycle   every cycle whose checked descriptor reaches the trigger stage in a
        capturing clock
trip    every trip event that reaches the trigger stage in a capturing clock
force   FORCE_TRIGGER while capturing and before the trigger has fired: a marked
        FORCE record
marker  TS_WRAP, when 2^TS_W - 1 clocks pass with no record while capturing
======= ============================================================================

Pipeline and latencies
----------------------

=================================== ===========================================
step                                clock
=================================== ===========================================
pins sampled (close sample)         k
descriptor out of the decoder       k+1
checked cycle out of the checker    k+2
trigger stage (match, count, mark)  k+2, registered out at k+3
o_trig pulse                        k+3
stamping clock                      k+3
in the record FIFO                  k+4
in the buffer                       written at the end of k+4 when the FIFO was
                                    empty; at most 2 clocks later under the
                                    worst-case load (FIFO section)
=================================== ===========================================

A trip event high in clock j (front-end output) is delayed two clocks in the
trigger, to stand where a cycle closed in sample j stands, and is stamped in
clock j+3. A FORCE pulse from the registers in clock f is stamped in clock
f+1.

Timestamps
==========

``rt_stamper`` keeps ``ts``, the clocks since the last reference event. ARM
is the first reference: in the ARM pulse clock a, ``ts`` is loaded with 1, so
in clock a+n it reads n. A record stamped in clock s gets delta = ``ts`` and
``ts`` is reloaded with 1: the delta of the first record after ARM is s - a,
and each later delta is the distance between stamping clocks. The sum of the
deltas up to a record is its stamping clock minus a.

Records of one clock are stamped in a fixed order, cycle, trip, force; the
first gets ``ts`` and the later ones get 0.

TS_WRAP marker: in a capturing clock with no record and ``ts`` = 2^TS_W - 1,
the stamper emits a TS_WRAP record with delta 2^TS_W - 1 and reloads ``ts``
with 1. A record that arrives in that clock takes the delta itself and no
marker is written. Deltas therefore never exceed 2^TS_W - 1, and a marker never
shares its clock with another record.

Record FIFO
===========

``rt_rec_fifo`` takes up to four records a clock (the three sources and the
marker) in slot order and gives one a clock to the capture control, which
always drains it. A record written at the end of clock s can leave in clock
s+1.

Worst-case load in L consecutive clocks: at most floor(L/2) + 1 cycle records
(Bounds, above), at most ceil(L/2) trip records (trip events are two clocks
apart) and one FORCE a capture. A marker comes only after 2^TS_W - 1 clocks
without a record, by which time the FIFO has drained, so it never adds to a
queue. So at most L + 2 records arrive while L - 1 leave, and the occupancy
never exceeds

  max over L of (L + 2 - (L - 1)) = 3.

The FIFO has REC_FIFO_DEPTH = 4 entries; an assertion checks that it never
overflows. ARM flushes it. No record is lost while capturing, at any bus
timing.

Trigger
=======

``rt_trig_match`` is one comparator set, combinational, on a cycle record:

- address: ``(addr & amask) == (aval & amask)``;
- data: for every byte lane i, with ``m`` the lane's eight bits of ``dmask``:
  the lane passes if ``m`` is 0, or if the cycle carried the lane
  (``be[i]``) and ``(data & m) == (dval & m)`` on it; the data compare is
  true if every lane passes;
- kind: ``kind == READ and kind_rd`` or ``kind == WRITE and kind_wr``;
- violation: ``(viol & vmask) != 0``.

Its outputs are ``cycle_hit`` (address, data and kind all true) and
``viol_hit``.

Byte lanes and the data compare. A write carries only the lanes whose strobe
was active (its byte enables); what the data pins show on the other lanes was
never written, so a mask bit on such a lane fails the compare rather than
matching whatever the bus floats. A read carries every lane (its byte enables
are all ones).

================================ ================ ==========================================
mask bits on lane i              lane i carried   lane i in the data compare
================================ ================ ==========================================
none                             yes or no        passes
some                             yes              passes iff the masked bits equal ``dval``
some                             no               fails: the value was never on the bus
================================ ================ ==========================================

For example at DATA_W 16, a write of lane 0 only (``wr_0_n``) with
``dmask`` = 0x00FF compares its low byte; with ``dmask`` = 0xFF00 or 0xFFFF it
never matches, whatever the pins show on the high byte; a read with either
mask compares the bits as they were sampled.

Stages and sources
------------------

The trigger has two stages, each a full comparator set with its own source
enables. Stage B is the release-1 trigger: TRIG_CTRL's sources and kinds and
TRIG_ADDR_*, TRIG_DATA_*, TRIG_VIOL_MASK. Stage A has the same fields in
TRIGA_CTRL and TRIGA_*. For each stage:

- a cycle record is an event of the stage if (SRC_CYCLE and cycle_hit) or
  (SRC_VIOL and viol_hit), with the stage's comparator set;
- a trip record is an event of the stage if its SRC_TRIP.

Events are taken while capturing and before the trigger fires; ARM clears the
counter. With count N from TRIG_CTRL, the trigger fires once per arm, on the
Nth counted event; N = 0 means events never fire (only FORCE_TRIGGER or STOP
end the pre-trigger phase). When a cycle and a trip record arrive in one
clock, the cycle is taken first: with N - 2 events counted and both counted,
the trip fires; with N - 1, the cycle does.

With sequence mode off (SEQ_CTRL.SEQ_EN 0, the reset value) every stage-B
event is counted and stage A is not looked at: the behaviour is release 1's.

Sequence mode
-------------

With SEQ_EN set, ``rt_trig_seq`` sits between the two stages' events and the
counter. A stage-A event *arms* stage B and opens a window of W clocks, W
from SEQ_CTRL.WINDOW; stage-B events are counted only while the window is
open. W = 0 means no limit: once armed, stage B stays armed.

::

   trigger-stage clock   t_a    t_a+1   ...    t_a+W   t_a+W+1
   A event               ──▲──
   window                  [══════════════════════]
   B event counted         (1)  yes     ...     yes      no: expired,
                                                          count cleared
   STATUS.SEQ_ARMED      ______/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_______

   (1) only a trip record after an A cycle record of the same clock

Rules, records of one clock taken in order (cycle, then trip):

- A record that is a stage-A event arms (or re-arms) stage B and is not
  counted as a B event, even if it also matches stage B; B needs a later
  record. A trip B event after an A cycle record in the same clock is later,
  and counts.
- A B event in trigger-stage clock t counts if an A event came in clock t_a
  with t_a < t <= t_a + W (or t = t_a as above), with no expiry in between.
  A B event exactly W clocks after A counts; one clock later it does not.
- A new A event while the window is open restarts the window from its own
  clock; the count is kept.
- The window expires in clock t_a + W + 1 if no A event came since: the
  sequencer waits for A again and the count is cleared in that clock, before
  that clock's records are taken (an A cycle record in it re-arms).
- The sequencer waits for A, with no window open, whenever the trigger stage
  takes no events: outside capture, in the ARM clock and after the trigger has
  fired.
- The mark goes on the firing B record; ``o_trig`` pulses as below; FORCE
  fires at any time, as in release 1.

STATUS.SEQ_ARMED reads 1 while the window is open, from the clock after the A
event to clock t_a + W, and 0 in any clock the stage takes no events (the ARM
clock, the first clock after STOP, the clock after the trigger fires). A
window closed that way never reopens without a new A event, and the count it
held is not used again: the stage takes events again only after an ARM, which
clears the count. The sequencer registers are locked while capturing, like
the other trigger registers.

FORCE and the mark
------------------

FORCE_TRIGGER while capturing and before the trigger has fired always fires:
it writes a FORCE record with the mark. A FORCE in a clock where a cycle or
trip record fires is dropped, and so is a FORCE after the trigger has fired.

The mark goes on the firing record, and ``o_trig`` pulses for one clock, in
the clock the marked record leaves the trigger (k+3). o_trig pulses for every
firing, also one whose record the next clock's ARM drops.

Capture control
===============

::

            ARM (any state)
     ┌───────────────────────────────────────────────────────────┐
     ▼                                                           │
   IDLE ──ARM──► PRE ──marked record written──► POST ──post count──► DONE
                  │ \                             │
                  │  \── marked record written,   │
                  │      PRE_DEPTH = DEPTH-1 ──────┼──────────────► DONE
                  └── STOP ──► STOPPED ◄── STOP ──┘

Capturing means PRE or POST. ARM from any state clears the pointers, the
trigger, the stamper, the FIFO and the statistics and enters PRE. Records whose
trigger stage is the ARM clock or earlier belong to the old capture and are
dropped wherever they are (trigger output, stamper, FIFO, buffer write); no
TS_WRAP marker is made in the ARM clock. The first records of the new capture
are those at the trigger stage in the clock after ARM; a trip event already in
the trigger's alignment delay is one of them if it reaches the stage then. STOP ends PRE
or POST and is ignored elsewhere. A record is written to the buffer only in a
capturing clock; in the STOP clock and after DONE, FIFO records are drained and
dropped.

Pointers (PTR_W bits, modulo DEPTH):

- ``wr_ptr``: the next slot; 0 at ARM; advances with every write.
- ``written``: records written since ARM, saturating at DEPTH.
- ``pre_held`` = min(written, PRE_DEPTH) in PRE.
- At the write of the marked record (in PRE): ``trig_ptr`` = ``wr_ptr``,
  ``start_ptr`` = ``trig_ptr`` - ``pre_held``, trigger index = ``pre_held``,
  held = ``pre_held`` + 1, and the post count is set to the room left,
  DEPTH - 1 - PRE_DEPTH, or with POST_COUNT.ENABLE to
  min(POST_COUNT.COUNT, DEPTH - 1 - PRE_DEPTH). With a post count of 0 the
  state goes straight to DONE: the trigger record is the last one kept.
- In POST, each write decrements the post count and increments held; the write
  that brings it to 0 ends the capture in DONE.
- STOP in PRE keeps the last min(written, DEPTH) records:
  ``start_ptr`` = ``wr_ptr`` - held, no trigger index. STOP in POST keeps what
  is held.
- Readout index i (0 the oldest held) is slot ``start_ptr + i``, for i < held.

The trigger record is thus preceded by exactly min(PRE_DEPTH, records before
it since ARM) records, and at most DEPTH - 1 - PRE_DEPTH follow it (at most
min(COUNT, DEPTH - 1 - PRE_DEPTH) with the post-trigger stop count enabled). Held never
exceeds DEPTH, and no write in POST lands on a held slot (the pre-trigger slots
are ``trig_ptr - pre_held`` to ``trig_ptr - 1``; the last post write is
``trig_ptr + DEPTH - 1 - PRE_DEPTH``).

Status (STATUS register): state; TRIGGERED (the marked record was written since
ARM); records held (in PRE: min(written, DEPTH); in POST, DONE and STOPPED:
the held count above; in IDLE: 0); trigger index (valid with TRIGGERED).

Reset during capture returns to IDLE with nothing held; the buffer contents
are not cleared and cannot be read (held = 0).

Wishbone slave
==============

Wishbone B4 classic, 32-bit data, 4 KiB byte space addressed by
``i_wb_adr[11:2]``; no pipelined mode, no bursts, no RTY.

::

   clock        c          c+1         c+2
   cyc & stb  ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\__________
   ack or err ____________/‾‾‾‾‾‾‾‾\__________
   o_wb_dat   ------------< read  >----------
   write done                       ▲ (end of c+1)

- A request is the first clock c with CYC and STB high and no response in
  that clock. The response (ACK or ERR, and the read data) is decided in clock
  c and registered; it shows in clock c+1, ANDed with CYC and STB, so no ACK or
  ERR is ever high while CYC or STB is low.
- Exactly one ACK or ERR per request. A master that keeps STB high after the
  response starts a new request in c+2.
- A master that drops STB (or CYC) before the response abandons the request:
  no ACK or ERR, and a write has no effect.
- A write takes effect at the end of its ACK clock, c+1, with the address,
  data and SEL registered in clock c. SEL is honoured on every writable byte.
- Read data is zero with ERR.

ERR cases:

- an address in 0x000-0x0FF that is not a register, and 0x100-0x7FF;
- a write to a read-only register (ID, CONFIG0, CONFIG1, STATUS, STAT_*) or to
  the window;
- a write to TRIG_*, TRIGA_*, SEQ_CTRL, PRE_DEPTH, POST_COUNT or LIMIT_*
  while capturing, or decided in the ARM pulse clock (it would commit in the
  first capturing clock); no effect;
- a window read while capturing;
- a window read at a record index at or beyond the records held.

Registers
=========

All registers are 32 bits; fields narrower than their slot ignore the upper
bits of a write and read them as 0. Access: RO read-only, RW read-write, W1
write one to act (reads 0), W1C write one to clear.

====== ================== ====== ===================== ==================================================
offset name               access reset                 fields
====== ================== ====== ===================== ==================================================
0x000  ID                 RO     0x5254_0200           "RT", release 2.0
0x004  CONFIG0            RO     parameters            [7:0] DEPTH, [15:8] DATA_W, [23:16] ADDR_W,
                                                       [31:24] TS_W
0x008  CONFIG1            RO     parameters            [7:0] TCNT_W, [15:8] WCNT_W, [23:16]
                                                       REC_FIFO_DEPTH
0x010  CTRL               W1     0                     [0] ARM, [1] STOP, [2] FORCE_TRIGGER; with
                                                       several ones only the first of ARM, STOP,
                                                       FORCE_TRIGGER acts
0x014  STATUS             RO     0                     [2:0] state (IDLE 0, PRE 1, POST 2, DONE 3,
                                                       STOPPED 4), [3] TRIGGERED, [15:8] records held,
                                                       [23:16] trigger index, [24] SEQ_ARMED
0x018  IRQ_STATUS         W1C    0                     [0] TRIGGERED, [1] DONE
0x01C  IRQ_ENABLE         RW     0                     [0] TRIGGERED, [1] DONE
0x020  TRIG_CTRL          RW     0x0000_0130           [0] SRC_CYCLE, [1] SRC_VIOL, [2] SRC_TRIP,
                                                       [4] KIND_READ, [5] KIND_WRITE, [15:8] COUNT (N)
0x024  TRIG_ADDR_VAL      RW     0                     [ADDR_W-1:0]
0x028  TRIG_ADDR_MASK     RW     0                     [ADDR_W-1:0]; 1 = compare this bit
0x02C  TRIG_DATA_VAL      RW     0                     [DATA_W-1:0]
0x030  TRIG_DATA_MASK     RW     0                     [DATA_W-1:0]; 1 = compare this bit
0x034  TRIG_VIOL_MASK     RW     0x1FF                 [8:0]
0x038  PRE_DEPTH          RW     0                     [PTR_W-1:0], 0 to DEPTH-1
0x03C  POST_COUNT         RW     0                     [0] ENABLE, [15:8] COUNT: post-trigger stop
                                                       count (Capture control)
0x040  LIMIT_AS           RW     1                     [TCNT_W-1:0]
0x044  LIMIT_CS           RW     1                     [TCNT_W-1:0]
0x048  LIMIT_ST           RW     3                     [TCNT_W-1:0]
0x04C  LIMIT_HOLD         RW     1                     [TCNT_W-1:0]
0x050  LIMIT_TIMEOUT      RW     64                    [WCNT_W-1:0]
0x060  STAT_CYCLES        RO     0                     cycle records since ARM, saturating
0x064  STAT_VIOL_CYCLES   RO     0                     of those, with a nonzero code, saturating
0x068  STAT_VIOL_OR       RO     0                     [8:0] OR of their codes
0x070  SEQ_CTRL           RW     0                     [0] SEQ_EN, [31:16] WINDOW (clocks, 0: no
                                                       limit)
0x074  TRIGA_CTRL         RW     0x0000_0030           stage A: [0] SRC_CYCLE, [1] SRC_VIOL,
                                                       [2] SRC_TRIP, [4] KIND_READ, [5] KIND_WRITE
0x078  TRIGA_ADDR_VAL     RW     0                     [ADDR_W-1:0]
0x07C  TRIGA_ADDR_MASK    RW     0                     [ADDR_W-1:0]
0x080  TRIGA_DATA_VAL     RW     0                     [DATA_W-1:0]
0x084  TRIGA_DATA_MASK    RW     0                     [DATA_W-1:0]
0x088  TRIGA_VIOL_MASK    RW     0x1FF                 [8:0]
0x800  WINDOW             RO     none                  record i, word w at 0x800 + 16 i + 4 w
====== ================== ====== ===================== ==================================================

CTRL and the configuration registers (TRIG_*, TRIGA_*, SEQ_CTRL, PRE_DEPTH,
POST_COUNT, LIMIT_*) act at the end of the ACK clock.
ARM, STOP and FORCE_TRIGGER reach the capture path as one-clock pulses in the
clock after the ACK clock (the ARM clock a of Timestamps). Statistics count the
cycle records that the trigger stage accepts (those it sees in a capturing
clock, Record sources), one clock later as they leave it; a record accepted in
the STOP clock or in the clock of the write that ends the capture is counted,
though it is not written. ARM clears them, and a record leaving the trigger
stage in the ARM clock is not counted.

Interrupt
=========

The capture control signals each event with a registered one-clock pulse in
the first clock that STATUS shows it: TRIGGERED in the clock after the marked
record's write, DONE in the first DONE clock. The register file sets the
IRQ_STATUS bit from that pulse, so IRQ_STATUS shows the event one clock after
STATUS does. A set in the same clock as a write-one-to-clear wins. ``o_irq`` is
a flop holding OR(IRQ_STATUS & IRQ_ENABLE) of the previous clock: a level,
cleared by clearing the status bit or the enable.

::

   clock                 w          w+1        w+2        w+3
   marked record write   ───▲ (end of w)
   STATUS.TRIGGERED      ___________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   IRQ_STATUS.TRIGGERED  ______________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   o_irq (enabled)       __________________________________/‾‾‾

Latency summary
===============

================================================ =============================
from                                             to, clocks
================================================ =============================
pin edge k (close sample)                        record stamped in k+3, in the
                                                 buffer at the end of k+4 to k+6
pin edge k (close sample)                        o_trig in k+3
i_trip edge first sampled at edge p              trip event p+2, stamped p+5
Wishbone request seen in clock c                 ACK or ERR in c+1
CTRL write request in clock c                    ARM / STOP / FORCE pulse in c+2
pins idle at edge k                              decoder IDLE after edge k+1
chip select inactive at edge k, in RESYNC        decoder IDLE after edge k+1
marked record written at the end of clock w      STATUS.TRIGGERED in w+1,
                                                 IRQ_STATUS in w+2, o_irq in w+3
IRQ_STATUS or IRQ_ENABLE change                  o_irq one clock later
================================================ =============================

Verification
============

- Unit tests for every unit and a top-level testbench, SystemVerilog on
  Verilator, directed and random on fixed seeds, from random initial state,
  with assertions on. The reference models and the tests are written from this
  document, not from the RTL.
- Top level: a host model ported from the KS8695PX host-bus BFM (idle,
  address setup, chip-select setup, strobe, hold, finish) with its four timing
  knobs set per cycle, the idle gap, byte lanes and fault injections; a ready
  model with per-cycle wait states (the host does not count a strobe clock
  with ready off toward its strobe length); a Wishbone master with a protocol
  checker; a reference model that predicts every record and the status; a
  scoreboard that reads the whole buffer through the window.
- Second opinion: the pins dumped to VCD and decoded by sigrok-cli's parallel
  decoder, clocked on the write strobe's rising edge, against the recorded
  write data.
- Formal (SymbiYosys, ``formal/``): buffer pointers never overrun; the
  pre-trigger count is exact; never more post-trigger records than the post
  count allows; one ACK or ERR per request and none outside a bus cycle; the
  decoder idle in the clock after an idle sample, and in RESYNC idle in the
  clock after a sample with chip select inactive; each checker flag if and only
  if its rule holds; in sequence mode the trigger fires only on a B event at
  most WINDOW clocks after an A event since the last ARM; the statistics
  count one per counted record, saturate at 2^32 - 1 without wrapping and
  clear on ARM. Each at the default and at the widest parameter set, the
  capture control also at DEPTH 16, 32, 64 and 128. The properties are
  stated at the units' ports (the statistics proof also ties the counters
  inside rt_regs to its model, as induction lemmas); each property is also a
  concurrent assertion in its module.
- Coverage (``make coverage``): line and branch points of the RTL, 90 % each,
  and the test plan's cover points in the top-level bench: each record kind,
  violation bit, capture state and transition, trigger source firing at N = 1,
  2 and 255, pre-trigger depths with full and short history, FIFO occupancy,
  TS_WRAP, window reads across the wrap, ERR cases and interrupt sources, trip
  pulses, and the sequence-mode and post-count cases.
- Mutants (``make mutants``): 30 one-line faults drawn across the units, each
  caught by a named test.
- Targets, measured at DEPTH 16, 64 and 128 and DATA_W 8, 16 and 32, with
  sequence mode off and on and with the post-trigger stop count off and on:
  no record lost with back-to-back nominal cycles; the trigger record
  preceded by exactly the programmed pre-trigger count whenever that many
  cycles came before it; every phase one clock under its limit flagged and
  none at the limit, at limits 2, 2, 4, 2 (timeout 5), at the defaults 1, 1,
  3, 1 (timeout 64) and at the largest phase limits 2^TCNT_W - 1.

Known issues
============

README.md, Known issues, keeps the list; those of the design are:

- The statistics counters' saturation at 2^32 - 1 is not reached by any test.
- A record that is both a stage-A and a stage-B event only arms (Sequence
  mode), so identical A and B settings never fire in sequence mode; this is
  the rule, not a fault, but a user can fall into it.
