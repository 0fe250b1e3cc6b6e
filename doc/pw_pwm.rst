======================================
pw_pwm: three-phase PWM with dead time
======================================

pw_pwm is the gate-signal generator of the motor drive: one counter, three
compares (one per phase U, V, W) and, for each phase, a complementary pair of
gate outputs (high side and low side) with programmable dead time, polarity,
force and a main output enable that the overcurrent trip latch clears. It is
a 32-bit Wishbone B4 classic register slave. Period, prescaler, compares,
dead times, forces and the repetition count are double-buffered and load
only at the update event.

It is a block of its own: top module ``pw_pwm``, unit prefix ``pw_``,
package ``pw_pkg``, file list ``rtl/pw_pwm.f``. Besides its own units it uses
the shared register-slave front end ``cm_wb_regif``. It meets the other
drive blocks by plain synchronous one-clock pulses and levels: o_sync_zero
and o_sync_peak start the ADC sequencer, o_edge opens the trip latch's
blanking windows, and the trip latch's o_trip comes back as i_kill.

The safety-relevant part is the dead-time generator and the output stage:
the high and low side of a phase are never active together at the pins,
every turn-on follows its dead time, and i_kill makes all six outputs
inactive in the next clock, whatever the registers hold.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

               ┌──────────────────────────────── pw_pwm ────────────────────────────────┐
   i_wb_* ───► │ cm_wb_regif ──req──► pw_regs (CSRs, shadows, active copies, status,    │ ──► o_wb_dat/ack/err
               │             ◄─err,──  irq)        │ active PSC, PERIOD, REP    ▲ load  │ ──► o_irq
               │               rdata   │ CMP, FORCE▼ DT_RISE/FALL ▼           │       │
   i_sync_in ─►│            ┌──────────┼─► pw_timebase (prescaler, counter,     │       │ ──► o_sync_zero
               │            │          │   direction, repetition, update event)─┘       │ ──► o_sync_peak
               │            │          │        │ counter, direction                     │
               │            │          ▼        ▼                                        │
               │            │   pw_compare x3 (reference and force → demand, registered) │
               │            │          │ demand U, V, W                                  │
               │            │          ▼                                                 │
               │            │   pw_deadtime x3 (turn-on delay per side, no state of the  │
               │            │          │  outputs of its own)                            │
               │            │          ▼ high/low on in the next clock                   │
   i_kill ───► │            └──► pw_outstage (main enable, kill, polarity, six output    │ ──► o_pwm_h[2:0]
               │                  flops, turn-on pulses) ── enable of the next clock ──► │ ──► o_pwm_l[2:0]
               │                                            (to pw_deadtime)            │ ──► o_edge[2:0]
               └────────────────────────────────────────────────────────────────────────┘

Units
-----

============== =================================================================
unit           job
============== =================================================================
pw_pkg         register offsets, field positions, reset values, the force and
               demand encodings, parameter limits
pw_timebase    prescaler, counter and direction in both modes, software and
               sync loads, zero and peak steps, repetition counter, update
               event, o_sync_zero and o_sync_peak
pw_compare     one phase: the reference from counter, direction and compare,
               the force, the registered demand (off, high side, low side)
pw_deadtime    one phase: the turn-on delay of each side after the demand
               enters its level; a demand shorter than the delay gives no pulse
pw_outstage    the main output enable (set, clear, kill, refusal), polarity,
               the six output flops and the turn-on pulses o_edge
pw_regs        register file behind cm_wb_regif: decode, ERR rules, shadows,
               active copies, status, interrupt enables, o_irq
pw_pwm         top: parameter checks, wiring, the block-level assertions
============== =================================================================

Parameters
==========

====== ======== ======= =================================================
name   range    default meaning
====== ======== ======= =================================================
CNT_W  8 to 16  16      counter width; period up to 2^CNT_W - 1 steps
DT_W   10 to 16 10      dead-time register width, in clocks
====== ======== ======= =================================================

Out-of-range values stop elaboration with ``$fatal`` and a message naming the
parameter. The prescaler is 8 bits (divide by 1 to 256) and the repetition
count 8 bits at every set; a compare is CNT_W + 1 bits wide, so that a
compare above the largest period (100 % duty in up mode) exists at every
PERIOD.

Lint and elaboration sets: default (CNT_W 16, DT_W 10); narrowest
(CNT_W 8, DT_W 10); widest (CNT_W 16, DT_W 16).

Pins
====

============ ===== ===== ===============================================================
port         dir   width meaning
============ ===== ===== ===============================================================
i_clk        in    1     50 MHz clock
i_rst_n      in    1     synchronous reset, active low
i_wb_cyc     in    1     Wishbone cycle
i_wb_stb     in    1     Wishbone strobe
i_wb_we      in    1     Wishbone write enable
i_wb_adr     in    10    byte address bits 11:2 (a 4 KiB window)
i_wb_sel     in    4     byte selects
i_wb_dat     in    32    write data
o_wb_dat     out   32    read data, registered, valid with ACK
o_wb_ack     out   1     acknowledge, registered, one clock after the request
o_wb_err     out   1     error, registered, one clock after the request
o_pwm_h      out   3     high-side gate outputs U, V, W at the pins, after polarity;
                         flops
o_pwm_l      out   3     low-side gate outputs U, V, W at the pins, after polarity;
                         flops
o_sync_zero  out   1     one-clock pulse: the first clock the counter shows 0 after a
                         zero step; flop
o_sync_peak  out   1     one-clock pulse: the first clock the counter shows the peak
                         after a peak step; flop
o_edge       out   3     one-clock pulse per phase: the first clock a gate output of
                         that phase is active; flop
o_irq        out   1     interrupt, level: any status bit with its enable set; flop
i_kill       in    1     level, synchronous (the trip latch's o_trip): outputs inactive
                         in the next clock, main enable cleared
i_sync_in    in    1     one-clock pulse, synchronous: loads the counter with PHASE when
                         CFG.SYNC_EN is 1
============ ===== ===== ===============================================================

Phase index 0, 1, 2 is U, V, W in every 3-bit port and register field. Every
output is a flop, and all but o_wb_dat are reset; there is no path from an
input to an output without a flop.

Clock and reset
===============

One clock, ``i_clk``, 50 MHz. i_kill and i_sync_in come from blocks on the
same clock and are not synchronized.

Clock numbering: *clock n* is the period after edge n; a register "in clock
n" holds the value loaded at edge n; an input "in clock n" is its value
sampled at edge n+1. A Wishbone request in clock n is the clock in which
cm_wb_regif's request is valid (o_req_valid); a write takes effect at edge
n+1 (the register shows it in clock n+1) and ACK or ERR is in clock n+1.
A master that keeps CYC and STB high after the answer starts its next
request in the clock after the answer. ACK and ERR are ANDed with CYC and
STB. A write or command takes effect in its request clock, even if the
master drops STB before the answer.

``i_rst_n`` is synchronous and active low. It resets all state: every
register of the map to its reset value, the counter (0, up), the prescaler
count, the repetition counter, the demands (off), the dead-time counters,
the main enable (0), polarity (0: active high), the six output flops (0,
which is the inactive level at polarity 0), o_edge, o_sync_zero,
o_sync_peak, o_irq and the Wishbone ACK and ERR. From the clock after the
first reset edge, all six outputs are inactive, and they stay inactive in
the first clock after reset is released (the demands leave reset off and the
main enable 0). Let r be the first clock after the last reset edge: an OUTEN
write requested in clock r, with a dead time of 0, gives the first active
output in clock r + 2, the earliest an output can be active. o_wb_dat is a
data register (not reset; meaningful only with ACK).

Time base
=========

The counter advances one *step* per prescaler *tick*. With the counter
running (CTRL.RUN = 1 in clock n), clock n is a tick when the prescaler
count equals the active PSC; the count then restarts at 0, else it counts
up. With the counter stopped the prescaler count is 0 and there are no
ticks. A tick clock is the last clock of a counter value: the counter shows
its new value from the next clock. A counter value therefore lasts PSC + 1
clocks while running; the value held at a start lasts PSC + 1 clocks from
the first running clock, and a loaded value PSC + 1 clocks from the clock it
appears.

Counter modes
-------------

Write P for the active PERIOD (1 to 2^CNT_W - 1; 0 is refused with ERR),
c for the counter, and *up*/*down* for the direction flag. In a tick clock:

======== ================================= ============= =================
mode     condition (in this order)         next c, dir   step kind
======== ================================= ============= =================
up       c >= P                            0, up         zero step
up       c + 1 = P                         P, up         peak step
up       otherwise                         c + 1, up     -
up-down  up and c + 1 >= P                 P', down      peak step
up-down  down and c <= 1                   0, up         zero step
up-down  up (otherwise)                    c + 1, up     -
up-down  down (otherwise)                  c - 1, down   -
======== ================================= ============= =================

P' is the PERIOD active in the next clock: the shadow PERIOD if this clock
is an update event, else P. So a half-period of the up-down counter is
always counted with one period value: an update at the peak gives a down
half of the new period; an update at zero gives an up half of the new one.

Consequences, for a counter that starts at 0 up and is not loaded:

- up (edge-aligned): 0, 1, ..., P, 0, ...: a period is P + 1 steps,
  (P + 1) x (PSC + 1) clocks; the zero step ends it, the peak step is the
  step to P.
- up-down (center-aligned): 0, 1, ..., P - 1 counted up, P, P - 1, ..., 1
  counted down, 0, ...: a period is 2 x P steps, 2 x P x (PSC + 1) clocks;
  each half-period is P steps. The value P is always flagged down and 0 up.

A counter loaded above the period (CNT write, or a sync load with
PHASE > P) is not clamped: in up mode the next tick is a zero step; in
up-down mode counting up the next tick is a peak step (to P'), counting down
it counts down to 1 and then makes a zero step. In up mode the direction
flag is set to up by every step and ignored by the counter and compares.

Start, stop and loads
---------------------

- CTRL.RUN written 1 in clock w: running from clock w+1; the first tick is
  in clock w+1+PSC. Written 0: stopped from clock w+1; the counter and
  direction hold, the prescaler count is 0.
- Software load: a CNT write (accepted only while stopped, else ERR) in
  clock w: counter and direction show the written value in clock w+1.
- Sync load: with CFG.SYNC_EN = 1, i_sync_in high in clock n (running or
  stopped): the counter shows PHASE and the direction PHASE.DIR in clock
  n+1 (PHASE as it is in clock n), and the prescaler count is 0 in clock n+1 (the loaded value lasts
  PSC + 1 clocks while running). A sync load in a tick clock replaces the
  step: there is then no zero or peak step, no sync pulse, no update event
  and no repetition count in that clock. A CNT write and a sync load cannot
  meet (the write needs the counter stopped, so no tick); if both come in
  one clock the CNT write wins.
- Locking two PWMs: a master's o_sync_zero into a slave's i_sync_in loads
  the slave one clock after the master shows 0; with PSC = 0 on both and
  the same PERIOD and mode, PHASE = 1 (up) makes the two counters equal from
  that clock on.

Sync pulses
-----------

o_sync_zero is high in clock s+1 exactly when clock s is a tick with a zero
step; o_sync_peak likewise for a peak step. So each pulse is in the first
clock the counter shows 0 (or P) after a step; it is one clock long even if
the value lasts PSC + 1 clocks, and a load gives no pulse. In up mode there
is a peak pulse too (the step to P).

Repetition counter and update event
-----------------------------------

The *update candidates* are, in up mode, the zero steps; in up-down mode
the steps that CFG.UPD selects: 0 the zero steps, 1 the peak steps, 2 both
(3 is reserved; a CFG write with UPD = 3 is ERR).

The repetition counter (8 bits, readable at REP_CNT) holds the REP register
while stopped (it copies REP in every stopped clock). At a candidate in
clock s:

- repetition counter 0: clock s is an *update event*; the counter is
  reloaded with REP (the register value in clock s);
- else it counts down by one and there is no update event.

So the update event comes at every (REP + 1)th candidate: every REP + 1
periods in up mode, every REP + 1 periods in up-down mode with UPD 0 or 1
(at zero or at the peak), and every REP + 1 half-periods in up-down mode
with UPD 2. The first update event after a start is the (REP + 1)th
candidate.

Double buffering
----------------

Shadow registers: PSC, PERIOD, CMP_U, CMP_V, CMP_W, DT_RISE, DT_FALL, FORCE.
Each has an active copy, readable at its own offset. The active copies are
loaded from the shadows (their values in the load clock) at the edge that
ends

- an update event clock s: the active copies show the new values in
  clock s+1, the same clock as the counter shows the value of the step
  (0 at zero, P' at the peak);
- every clock while stopped (CTRL.RUN = 0 in that clock): a shadow write in
  clock w shows in the shadow in clock w+1 and in the active copy in clock
  w+2.

At no other edge does an active copy change. A shadow write in the update
event clock itself is not in that load (the shadow shows it one clock
later); it is loaded at the next update event. Every register is one
32-bit write, so an active value is never half old, half new; the compares
of the three phases are loaded together. A write at any clock changes only
a shadow, which the counter, compares and dead-time generators never read
(except P' above, which is read only at an update event, when it becomes
active): a write therefore never changes a period, a pulse or a dead time
already under way.

Compare and reference
=====================

Per phase, from the counter value c, the direction and the phase's active
compare C (CNT_W + 1 bits) in clock k, the reference is

================= =============================
mode              reference high when
================= =============================
up                c < C
up-down, up       c < C
up-down, down     c <= C and C > 0
================= =============================

and the phase's *demand* is registered from it and the active force F of
clock k, in clock k+1:

================ ===================================
FORCE field      demand in clock k+1
================ ===================================
0 normal         high side if the reference is high,
                 low side if it is low
1 both off       off
2 high side on   high side
3 low side on    low side
================ ===================================

High-side reference time per period (steps; x (PSC + 1) for clocks):

======== ========================= ===============================
mode     reference high            0 % and 100 %
======== ========================= ===============================
up       min(C, P + 1) of P + 1    C = 0: never high; C > P: always
up-down  2 x min(C, P) of 2 x P    C = 0: never high; C >= P: always
======== ========================= ===============================

C = 0 is never high in any state, also at a counter loaded as 0 counting
down (the only way the counter shows 0 flagged down). In up mode the
high-side reference starts at the zero step (edge-aligned).
In up-down mode it is symmetric about the zero: high for the last C down
steps (values C down to 1) and the first C up steps (0 to C - 1). At 0 % and
100 % the demand is constant from the first clock those values are active,
so no edge is made at all in either mode.

Dead-time generator
===================

Each phase has its own generator; the active DT_RISE applies to the high
side and DT_FALL to the low side, in clocks (not prescaled, 0 to
2^DT_W - 1).

The generator's input is the *effective demand* e of clock n: the phase's
demand when the outputs are enabled in clock n+1 (the enable of the next
clock, see Output stage), else off. A *run* of level X is a sequence of
clocks m, m+1, ... with e = X, where clock m-1 had e not X (or was a reset
clock). The delay d of a run is DT_RISE (X high side) or DT_FALL (low side)
as active in clock m, its first clock.

- The side of level X is on in clock n+1 if and only if clock n belongs to
  a run of X that started in clock m with n - m >= d.
- So a side turns off in the clock after its run ends (at once), and turns
  on d clocks after the run's first clock, plus the register stage: a run
  that lasts L clocks gives an on-time of L - d clocks, and none when
  L <= d (a short demand is suppressed, never shortened into a glitch).
- Between one side turning off and the other turning on, both are off for
  at least d clocks of the turn-on: the other side's run can only start
  when this one has ended. With d = 0 the two sides switch at the same edge
  and are never on together.
- The force, the main enable and a kill act through e, so each is dead-
  timed the same way: a force from high to low side, or an enable, is a
  new run and waits its delay; leaving a level (force off, kill, disable)
  turns the side off at once.

Output stage
============

Main enable
-----------

OUTEN.MOE is the main output enable, held in pw_outstage. Its value in the
next clock (*enable of the next clock*, en) is, from the inputs of clock n:

==================================================== ==================
clock n                                              MOE in clock n+1
==================================================== ==================
i_kill high                                          0
OUTEN write, byte 0 selected, bit 0 = 1, i_kill low  1
OUTEN write, byte 0 selected, bit 0 = 0              0
otherwise                                            unchanged
==================================================== ==================

An OUTEN write with bit 0 = 1 (byte 0 selected) in a clock with i_kill high
is *refused*: MOE is 0 in the next clock and STATUS.REFUSED is set. The
write is still answered with ACK (it is no bus error).

Outputs
-------

Per phase p, with on_h and on_l the generator's sides of the next clock:

   o_pwm_h[p] in clock n+1 = (on_h and en) xor POL_H[p]
   o_pwm_l[p] in clock n+1 = (on_l and en) xor POL_L[p]

with POL the value in clock n+1 (a POL write shows at the pins in the clock
the register shows it). Polarity 0 is active high (inactive level 0),
1 active low (inactive level 1). An output is *active* when it differs
from its polarity bit.

So:

- i_kill high in clock n: all six outputs inactive in clock n+1, and
  MOE = 0; they stay inactive until MOE is set again by a write with
  i_kill low, and then each side waits its dead time (the enable starts a
  new run);
- MOE cleared by a write in clock w: all six inactive in clock w+1;
- an output is active in a clock only if MOE is 1 in that clock;
- disabled (MOE = 0) the outputs are inactive, whatever the counter, the
  compares and the forces do.

POL can be written only while MOE is 0 (a POL write while MOE is 1 is ERR),
so the inactive level never changes under an active output.

o_edge[p] is high in clock n+1 if o_pwm_h[p] is active in clock n+1 and
was inactive in clock n, or o_pwm_l[p] likewise: the first clock of a turn-on, the
trip latch's blanking start.

Latencies
=========

In clocks, for a counter running with active values constant.

=============================================== ======================================
from                                            to
=============================================== ======================================
counter shows value c in clock k                reference of c registered as demand
                                                in clock k+1
demand enters level X in clock k+1 (a run       side X on from clock k+2+d (d its
starts, outputs enabled)                        dead time), if the run lasts > d
demand leaves level X in clock k+1              side X off in clock k+2
counter step (tick clock s)                     new counter value, o_sync_zero /
                                                o_sync_peak, active copies (update
                                                event) in clock s+1
update event in clock s                         STATUS.UPD and o_irq in s+1; the new
                                                compares act on the outputs from s+3
                                                (turn-off) / s+3+d (turn-on)
i_kill high in clock n                          outputs inactive in n+1; MOE 0,
                                                STATUS.KILL, o_irq in n+1
OUTEN set in clock w (i_kill low)               MOE 1 in w+1; a side whose demand
                                                is present turns on in w+1+d
OUTEN clear in clock w                          outputs inactive in w+1
i_sync_in in clock n (SYNC_EN)                  counter shows PHASE in n+1
CTRL.RUN set in clock w                         first tick in w+1+PSC
Wishbone request in clock n                     ACK/ERR and read data in n+1;
                                                a write shows in its register in n+1
shadow write in clock w, stopped                active copy in w+2
status event in clock n                         status bit and o_irq in n+1
=============================================== ======================================

The counter-to-pin latency is thus 2 clocks for a turn-off and 2 + d for a
turn-on: the high side turns on in clock k+2+DT_RISE where k is the first
clock the counter shows the value at which the reference rises, and the low
side turns off in clock k+2.

Timing diagrams
===============

Columns are clocks; the counter runs from 0 up at clock 0 with the outputs
enabled, polarity 0, force normal; ``dem`` is the demand (O off, H high
side, L low side); ``edge`` is o_edge of the phase; ``zero`` and ``peak``
are o_sync_zero and o_sync_peak.

Up mode, P = 4, PSC = 0, C = 2, DT_RISE = DT_FALL = 1
-----------------------------------------------------

::

   clock    0  1  2  3  4  5  6  7  8  9 10 11 12
   counter  0  1  2  3  4  0  1  2  3  4  0  1  2
   zero     0  0  0  0  0  1  0  0  0  0  1  0  0
   peak     0  0  0  0  1  0  0  0  0  1  0  0  0
   ref      1  1  0  0  0  1  1  0  0  0  1  1  0
   dem      O  H  H  L  L  L  H  H  L  L  L  H  H
   o_pwm_h  0  0  0  1  0  0  0  0  1  0  0  0  0
   o_pwm_l  0  0  0  0  0  1  1  0  0  0  1  1  0
   edge     0  0  0  1  0  1  0  0  1  0  1  0  0

Period 5 clocks (P + 1). The reference is high 2 of 5 clocks, the high side
on 1 (2 - DT_RISE), the low side on 2 (3 - DT_FALL). The first demand at
clock 1 is a run from off (the enable before clock 0): the high side turns
on at clock 3 = 1 + 1 + d.

Up-down mode, P = 4, PSC = 0, C = 2, DT_RISE = DT_FALL = 1
----------------------------------------------------------

::

   clock    0  1  2  3  4  5  6  7  8  9 10 11 12 13 14 15 16 17
   counter  0  1  2  3  4  3  2  1  0  1  2  3  4  3  2  1  0  1
   dir      u  u  u  u  d  d  d  d  u  u  u  u  d  d  d  d  u  u
   zero     0  0  0  0  0  0  0  0  1  0  0  0  0  0  0  0  1  0
   peak     0  0  0  0  1  0  0  0  0  0  0  0  1  0  0  0  0  0
   ref      1  1  0  0  0  0  1  1  1  1  0  0  0  0  1  1  1  1
   dem      O  H  H  L  L  L  L  H  H  H  H  L  L  L  L  H  H  H
   o_pwm_h  0  0  0  1  0  0  0  0  0  1  1  1  0  0  0  0  0  1
   o_pwm_l  0  0  0  0  0  1  1  1  0  0  0  0  0  1  1  1  0  0
   edge     0  0  0  1  0  1  0  0  0  1  0  0  0  1  0  0  0  1

Period 8 clocks (2 x P). The reference is high 4 clocks (2 x C) around the
zero (clocks 6 to 9: counter 2, 1 down, 0, 1 up); the high side is on 3, the
low side 3 (4 - 1).

Up-down mode, P = 4, C = 1, DT_RISE = 2, DT_FALL = 1: a short pulse
---------------------------------------------------------------------

::

   clock    7  8  9 10 11 12 13 14 15 16 17
   counter  1  0  1  2  3  4  3  2  1  0  1
   ref      1  1  0  0  0  0  0  0  1  1  0
   dem      L  H  H  L  L  L  L  L  L  H  H
   o_pwm_h  0  0  0  0  0  0  0  0  0  0  0
   o_pwm_l  1  1  0  0  0  1  1  1  1  1  0
   edge     0  0  0  0  0  1  0  0  0  0  0

(Columns from clock 7 of a run started at clock 0.) The high-side demand
lasts 2 clocks, not more than DT_RISE = 2: no high-side pulse at all. The
low side turns off at clock 9 and back on at clock 12, after its own dead
time counted from its new run at clock 10.

Up mode with prescaler, P = 3, PSC = 1, C = 2, DT_RISE = 1, DT_FALL = 2
-----------------------------------------------------------------------

::

   clock    0  1  2  3  4  5  6  7  8  9 10 11 12 13 14 15 16 17
   counter  0  0  1  1  2  2  3  3  0  0  1  1  2  2  3  3  0  0
   zero     0  0  0  0  0  0  0  0  1  0  0  0  0  0  0  0  1  0
   peak     0  0  0  0  0  0  1  0  0  0  0  0  0  0  1  0  0  0
   ref      1  1  1  1  0  0  0  0  1  1  1  1  0  0  0  0  1  1
   dem      O  H  H  H  H  L  L  L  L  H  H  H  H  L  L  L  L  H
   o_pwm_h  0  0  0  1  1  1  0  0  0  0  0  1  1  1  0  0  0  0
   o_pwm_l  0  0  0  0  0  0  0  0  1  1  0  0  0  0  0  0  1  1

Period 8 clocks ((P + 1) x (PSC + 1)); reference high 4, high side 3, low
side 2 (4 - DT_FALL).

Update event, up mode, REP = 0, PERIOD 4 then 2
------------------------------------------------

::

   clock              s-2  s-1   s    s+1  s+2  s+3  s+4
   counter             2    3    4    0    1    2    0
   tick                1    1    1    1    1    1    1
   zero step                          (s: zero step, update event)
   PERIOD (shadow)     2    2    2    2    2    2    2
   PERIOD (active)     4    4    4    2    2    2    2
   o_sync_zero         0    0    0    1    0    0    1
   STATUS.UPD          0    0    0    1    1    1    1
   o_irq (UPD enabled) 0    0    0    1    1    1    1

The shadow was written before clock s. The period that ends at clock s is
counted with 4 (5 clocks), the next one with 2 (3 clocks: s+1 to s+3).

Kill and enable
---------------

::

   clock            n-1   n   n+1  n+2  ...  w   w+1  w+2  w+3
   i_kill            0    1    0    0         0    0    0    0
   OUTEN write                                1 (set)
   MOE               1    1    0    0         0    1    1    1
   dem (phase)       H    H    H    H         H    H    H    H
   o_pwm_h           1    1    0    0         0    0    0    1     (DT_RISE = 2)
   STATUS.KILL       0    0    1    1         1    1    1    1

The high side is inactive from clock n+1; the enable written in clock w
starts a new run: the high side is on again at clock w+1+2.

Registers
=========

Byte offsets in the 4 KiB window; every register is 32 bits; unused bits
read 0 and ignore writes. A write takes only the selected byte lanes
(the register's current value in the others); the ERR rules look at the
value after that merge. A read returns the values of the request clock
and has no side effects.

====== =========== ====== =========================== ===============================
offset name        access reset                       fields
====== =========== ====== =========================== ===============================
0x000  ID          RO     0x5057_0100                 "PW", version 1.0
0x004  CTRL        RW     0                           [0] RUN
0x008  OUTEN       RW     0                           [0] MOE (main output enable)
0x00C  CFG         RW (a) 0                           [0] MODE (0 up, 1 up-down),
                                                      [2:1] UPD (0 zero, 1 peak,
                                                      2 both; 3 ERR), [4] SYNC_EN
0x010  POL         RW (b) 0                           [2:0] POL_H U, V, W;
                                                      [6:4] POL_L U, V, W (1 active low)
0x014  STATUS      W1C    0                           [0] UPD, [1] KILL, [2] REFUSED;
                                                      [8] KILL_IN (RO: i_kill in the
                                                      request clock)
0x018  IRQ_EN      RW     0                           [2:0] enable of STATUS[2:0]
0x01C  CNT         RW (a) 0                           [CNT_W-1:0] counter, [31] DIR
                                                      (1 down); read: live value
0x020  PHASE       RW     0                           [CNT_W-1:0] sync load value,
                                                      [31] DIR of the load
0x040  PSC         RW sh  0                           [7:0] prescaler (divide by PSC+1)
0x044  PERIOD      RW sh  2^CNT_W - 1                 [CNT_W-1:0] P; 0 is ERR (c)
0x048  CMP_U       RW sh  0                           [CNT_W:0] compare of phase U
0x04C  CMP_V       RW sh  0                           [CNT_W:0] compare of phase V
0x050  CMP_W       RW sh  0                           [CNT_W:0] compare of phase W
0x054  DT_RISE     RW sh  0                           [DT_W-1:0] high-side dead time
0x058  DT_FALL     RW sh  0                           [DT_W-1:0] low-side dead time
0x05C  FORCE       RW sh  0                           [1:0] U, [5:4] V, [9:8] W
                                                      (0 normal, 1 both off,
                                                      2 high on, 3 low on)
0x060  REP         RW     0                           [7:0] repetition count
0x080  PSC_ACT     RO     0                           active PSC
0x084  PERIOD_ACT  RO     2^CNT_W - 1                 active PERIOD
0x088  CMP_U_ACT   RO     0                           active CMP_U
0x08C  CMP_V_ACT   RO     0                           active CMP_V
0x090  CMP_W_ACT   RO     0                           active CMP_W
0x094  DT_RISE_ACT RO     0                           active DT_RISE
0x098  DT_FALL_ACT RO     0                           active DT_FALL
0x09C  FORCE_ACT   RO     0                           active FORCE
0x0A0  REP_CNT     RO     0                           [7:0] repetition counter
====== =========== ====== =========================== ===============================

``sh``: a shadow register, read back as written; its active copy is the
register 0x40 above it (Double buffering). REP is read by the repetition
counter at each update event and while stopped (Repetition counter).

Answered with ERR (the write has no effect at all):

- any access to an offset not in the table;
- a write to a read-only register (ID and 0x080 to 0x0A0);
- (a) a write to CFG or CNT while the counter runs (CTRL.RUN = 1 in the
  request clock); a CFG write with UPD = 3 at any time;
- (b) a write to POL while OUTEN.MOE = 1 in the request clock;
- (c) a PERIOD write whose value, bits CNT_W-1:0 after the lane merge, is 0.

Every other write is answered with ACK and takes effect, including a
refused enable (STATUS.REFUSED) and any write of CTRL, OUTEN, STATUS,
IRQ_EN, PHASE, REP and the shadows while running.

Status and interrupt
--------------------

================ ====================================================
STATUS bit       set in clock n+1 by, in clock n
================ ====================================================
UPD [0]          an update event
KILL [1]         i_kill high (every clock it is high)
REFUSED [2]      an OUTEN write with bit 0 = 1 refused (i_kill high)
================ ====================================================

A bit is cleared by a STATUS write with a 1 in it (byte 0 selected); an
event in the same clock wins (the bit stays set), so KILL cannot be cleared
while i_kill is high. o_irq is a flop equal in every clock to the OR of
the bits of STATUS[2:0] AND IRQ_EN[2:0] of that clock (it follows an event, a clear or
an enable write in the next clock).

Unit interfaces
===============

Every unit has i_clk and i_rst_n. pw_pkg types used on ports:
``pw_force_e`` (2 bits: FORCE_NORMAL 0, FORCE_OFF 1, FORCE_HIGH 2,
FORCE_LOW 3, the FORCE field values) and ``pw_dem_e`` (2 bits: DEM_OFF 0,
DEM_HIGH 1 (high side), DEM_LOW 2 (low side); 3 never occurs).

pw_timebase #(CNT_W):

============== ===== ========= ==================================================
port           dir   width     meaning
============== ===== ========= ==================================================
i_run          in    1         CTRL.RUN
i_mode_updown  in    1         CFG.MODE
i_upd_sel      in    2         CFG.UPD
i_sync_en      in    1         CFG.SYNC_EN
i_sync_in      in    1         the top's i_sync_in
i_phase        in    CNT_W     PHASE value
i_phase_dir    in    1         PHASE.DIR
i_cnt_wr       in    1         an accepted CNT write this clock
i_cnt_wdata    in    CNT_W     its value (after the lane merge)
i_cnt_wdir     in    1         its DIR
i_psc          in    8         active PSC
i_period       in    CNT_W     active PERIOD (P)
i_period_sh    in    CNT_W     shadow PERIOD (P' at an update event)
i_rep          in    8         REP
o_cnt          out   CNT_W     counter (flop)
o_dir          out   1         direction, 1 down (flop)
o_rep_cnt      out   8         repetition counter (flop)
o_upd_event    out   1         this clock is an update event
o_load         out   1         the active copies load at this clock's edge:
                               update event or stopped
o_sync_zero    out   1         flop
o_sync_peak    out   1         flop
============== ===== ========= ==================================================

pw_compare #(CNT_W), one per phase:

============== ===== ========== ==========================================
port           dir   width      meaning
============== ===== ========== ==========================================
i_cnt          in    CNT_W      counter
i_dir          in    1          direction
i_mode_updown  in    1          CFG.MODE
i_cmp          in    CNT_W+1    active compare
i_force        in    pw_force_e active force of the phase
o_dem          out   pw_dem_e   demand (flop, reset off)
============== ===== ========== ==========================================

pw_deadtime #(DT_W), one per phase:

============== ===== ========= ==================================================
port           dir   width     meaning
============== ===== ========= ==================================================
i_dem          in    pw_dem_e  demand of the phase
i_en           in    1         enable of the next clock (from pw_outstage)
i_dt_rise      in    DT_W      active DT_RISE
i_dt_fall      in    DT_W      active DT_FALL
o_on_h_nxt     out   1         the high side is on in the next clock
o_on_l_nxt     out   1         the low side is on in the next clock
============== ===== ========= ==================================================

The effective demand is i_dem when i_en is 1, else off; the outputs follow
the Dead-time generator rule, as combinational functions of it and the
unit's state (the previous effective demand and a down-counter).

pw_outstage:

============== ===== ========= ==================================================
port           dir   width     meaning
============== ===== ========= ==================================================
i_kill         in    1         the top's i_kill
i_en_wr        in    1         accepted OUTEN write with byte 0 selected
i_en_wdata     in    1         its bit 0
i_pol_wr       in    1         accepted POL write
i_pol_h        in    3         its POL_H (after the lane merge)
i_pol_l        in    3         its POL_L
i_on_h_nxt     in    3         the generators' high sides of the next clock
i_on_l_nxt     in    3         the generators' low sides of the next clock
o_en_nxt       out   1         enable of the next clock (to the generators)
o_moe          out   1         MOE (flop)
o_refused      out   1         this clock's OUTEN set is refused
o_pol_h        out   3         POL_H (flop)
o_pol_l        out   3         POL_L (flop)
o_pwm_h        out   3         flops
o_pwm_l        out   3         flops
o_edge         out   3         flops
============== ===== ========= ==================================================

pw_regs #(CNT_W, DT_W) takes cm_wb_regif's request side, the time base's
o_cnt, o_dir, o_rep_cnt, o_upd_event and o_load, pw_outstage's o_moe,
o_pol_h, o_pol_l and o_refused and i_kill, and gives every register value
above to the units and o_irq.

Verification
============

The block's tests and reference model are written from this document, not
from the RTL: unit benches of pw_timebase, pw_compare, pw_deadtime and
pw_outstage, and a top-level bench with its own reference model of counter,
compare, dead time and output stage (clock by clock, predicting every pin,
sync pulse, o_edge, o_irq and register read), a gate-signal monitor that
measures every pulse and gap at the pins, and a register-write driver that
writes at random clocks, with i_kill and i_sync_in driven at random clocks,
reset in operation, directed and random runs on fixed seeds, at the default,
narrowest and widest parameter sets.

Properties to prove (each also a concurrent assertion in its module, run in
every simulation):

1. No overlap: for each phase, o_pwm_h and o_pwm_l are never active together
   (after polarity), for any register writes and inputs.
2. Dead-time spacing: a side turns on only after its demand's run has lasted
   its delay d (active at the run's first clock); so between one side being
   on and the other turning on there are at least d clocks with both off.
3. Shadow loads only at the update event: an active copy changes only at
   the edge after an update event or a stopped clock.
4. Kill: i_kill high in clock n gives all six outputs inactive in clock
   n+1; the outputs are inactive in every clock with MOE 0, and MOE rises
   only after an OUTEN set in a clock with i_kill low.
5. Exactly one ACK or ERR per strobe, in the clock after the request, none
   without a strobe.

Further invariants asserted in the modules: the prescaler count never
exceeds the active PSC; a sync pulse only in the clock after a tick;
o_edge only with a turn-on; o_irq equal to the OR of enabled status bits;
the demand is never high and low side at once.

Targets, each printed as a TARGET line by make test, in both counter
modes, at several periods, prescalers, dead times and compares, with
register writes at random clocks:

- no overlap and dead-time spacing at the pins: 0 violations;
- dead time exact: every turn-on exactly its delay after its run's first
  clock, and none for a shorter run: 0 mismatches;
- duty and period exact against the model: on-time = reference on-time -
  dead time; period (P + 1) x (PSC + 1) in up mode, 2 x P x (PSC + 1) in
  up-down mode, with no drift over 1,000 periods: 0 mismatches;
- updates only at the update event: 0 mid-period changes of an active copy;
- kill: every output inactive in the first clock after i_kill is high, from
  any state: 0 violations.

Test plan: cover points
-----------------------

================ =============================================================
group            bins
================ =============================================================
mode x update    up; up-down at zero, at the peak, both
period           P = 1; P small (2 to 7); P = 2^CNT_W - 1
prescaler        PSC 0; PSC > 0; PSC 255
repetition       REP 0; REP > 0; an update event after REP + 1 candidates
duty             C = 0; 0 < C < P; C = P; C > P (each mode)
dead time        d = 0; run shorter than d; run equal to d; run one longer
force            each value; each change between values while running
loads            sync load while running; sync load in a tick clock; CNT write
                 while stopped; a load above the period in each mode
update           shadow write in the update event clock; write while stopped;
                 PERIOD change larger and smaller at zero and at the peak
output stage     kill while an output is active; kill and OUTEN set in one
                 clock (refused); enable with a demand present; POL change
                 while disabled; each polarity
Wishbone         ACK; ERR unmapped; ERR read-only; ERR CFG / CNT running; ERR
                 UPD = 3; ERR POL with MOE; ERR PERIOD 0; partial byte write
status           each bit set; clear while the event is present; o_irq rise
                 and fall
reset            reset while outputs are active; reset while running
================ =============================================================

Release checks: ``make pnr PNR_BLOCK=pw_pwm`` at the default and widest
sets (50 MHz on sky130hd, no negative slack at the slow and fast corners),
and ``make gls GLS_BLOCK=pw_pwm``: a top-level test on the synthesized
netlist, and every output known from the last reset clock in Icarus from
unknown values.
