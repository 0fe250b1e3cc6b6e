=========================================================
as_adc_seq: SPI ADC sequencer locked to the PWM
=========================================================

as_adc_seq samples the drive's phase currents and bus voltage at a fixed
point of every PWM period. A trigger from the PWM (counter zero or peak), or
a software start, runs a table of SPI frames after a programmable delay; each
frame selects a chip select and sends a command word (the channel select of a
multiplexed ADC), and the frame's returned bits become that entry's result.
Results are double-buffered and latched at the end of the sequence, checked
against a window per entry, and a result outside its window drives
``o_limit`` to the overcurrent trip latch.

It is a block of its own: top module ``as_adc_seq``, unit prefix ``as_``,
package ``as_pkg``, file list ``rtl/as_adc_seq.f``. Its register slave is the
shared Wishbone front end ``cm_wb_regif`` and its MISO input goes through the
shared synchronizer ``cm_sync_2ff``; it uses no other block's RTL.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                 ┌──────────────────────────────── as_adc_seq ─────────────────────────────────┐
  i_trig_zero ──►│ as_seq                              as_spi_master                            │
  i_trig_peak ──►│ (trigger registers, select,  start  (SETUP/SHIFT/HOLD/QUIET FSM,             │──► o_spi_cs_n[CS_N-1:0]
                 │  prescale, delay counter,   ──────► SCLK divider, MOSI shift,                │──► o_spi_sclk
                 │  frame issue, overrun,  cs, cmd     MISO take point, rx shift)               │──► o_spi_mosi
                 │  sequence end)         ◄──────      ▲ cm_sync_2ff ◄───────────────────────────│◄── i_spi_miso
                 │      │  ▲  ready, rx_valid          │ rx word                                │
                 │      │  │                           ▼                                        │
                 │      │  └──── busy ──────────  as_result                                     │
                 │      │  tag (entry, valid)──► (bit select, window compare, working set,     │──► o_limit
                 │      │  seq_end ───────────►  CPU-visible set, limit flags)                 │
                 │      ▼                              ▲ windows, format                        │
                 │   as_regs (CSRs, table, status, counts, irq) ◄── cm_wb_regif ◄──────────────│◄── Wishbone slave
                 │                                                                              │──► o_irq
                 └──────────────────────────────────────────────────────────────────────────────┘

Units
-----

============== =================================================================
unit           job
============== =================================================================
as_pkg         register offsets, field positions and widths, reset values,
               parameter limits, FSM state types
as_spi_master  SPI master: chip selects, SCLK, MOSI, the frame FSM with CS
               setup, hold and quiet counts, the MISO synchronizer
               (cm_sync_2ff), the MISO take point and the receive shift
               register
as_seq         sequencer and trigger unit: trigger input registers, trigger
               select, prescale, software start, overrun detection, the delay
               counter, frame issue from the table, frame-to-entry tagging
               (plain and pipelined), the sequence end
as_result      result and limit unit: bit selection (shift, width), window
               compare, working result set, CPU-visible result set (the
               double buffer), per-entry limit flags, o_limit
as_regs        register file: decode, ERR rules, CSRs, the sequence table,
               the windows, status, counts, o_irq
as_adc_seq     top: parameter checks, cm_wb_regif, wiring, block-level
               assertions
============== =================================================================

Parameters
==========

====== ======= ======= ===================================================
name   range   default meaning
====== ======= ======= ===================================================
SEQ_N  1 to 16 8       entries of the sequence table (and result registers)
CS_N   1 to 4  4       chip selects (three phase-current converters and the
                       bus-voltage converter)
====== ======= ======= ===================================================

Out-of-range values stop elaboration with ``$fatal`` and a message naming the
parameter. Lint and elaboration sets: default (8, 4); narrowest SEQ_N 1,
CS_N 1; widest SEQ_N 16, CS_N 4.

Pins
====

============== ===== ====== ==========================================================
port           dir   width  meaning
============== ===== ====== ==========================================================
i_clk          in    1      50 MHz clock
i_rst_n        in    1      synchronous reset, active low
i_wb_cyc       in    1      Wishbone cycle
i_wb_stb       in    1      Wishbone strobe
i_wb_we        in    1      Wishbone write enable
i_wb_adr       in    10     byte address bits 11:2 (a 4 KiB window)
i_wb_sel       in    4      byte selects (writes honour them; reads ignore them)
i_wb_dat       in    32     write data
o_wb_dat       out   32     read data; registered
o_wb_ack       out   1      acknowledge; registered, one per strobe
o_wb_err       out   1      error; registered, one per strobe
i_trig_zero    in    1      one-clock pulse, the PWM's o_sync_zero
i_trig_peak    in    1      one-clock pulse, the PWM's o_sync_peak
o_spi_sclk     out   1      SPI clock; from a flop
o_spi_mosi     out   1      master out; from a flop
o_spi_cs_n     out   CS_N   chip selects, active low, at most one low; from flops
i_spi_miso     in    1      master in; asynchronous, through cm_sync_2ff
o_limit        out   1      level: any entry's limit flag set; from a flop
o_irq          out   1      interrupt, level; from a flop
============== ===== ====== ==========================================================

No port is added to this list. The trigger inputs are plain synchronous
pulses: a trigger is a clock with the input high (a pulse of two clocks is
two triggers).

Clock and reset
===============

One clock, ``i_clk``, 50 MHz. ``i_spi_miso`` is the only asynchronous input.

``i_rst_n`` is synchronous and active low. It resets every CSR (including the
table, the windows and the CPU-visible results) to the reset values of the
register map, the sequencer to IDLE (any sequence or pending delay is
dropped), the SPI master to IDLE with every chip select high, SCLK low
(CPOL's reset value), MOSI low, the synchronizer to 0, the prescale count,
the status bits, both counts, the limit flags, ``o_limit`` and ``o_irq``. Not
reset (data registers, never shown on an output without a reset valid bit):
the receive shift register, the result pipeline's payloads and the working
result set. A working entry is copied to the CPU-visible set only by a
sequence end, which follows a full sequence that wrote it, so no unreset
value reaches a register or pin.

Clock numbering: a value *in clock n* is the value between edge n and edge
n+1; a flop loaded at edge n shows its new value in clock n. An input
*in clock n* is sampled at edge n+1. A Wishbone request *in clock w* is the
clock with CYC and STB high that cm_wb_regif takes (its ACK or ERR is in
clock w+1); a write takes effect at edge w+1. A master that keeps CYC and
STB high after the answer starts its next request in the clock after the
answer. ACK and ERR are ANDed with CYC and STB. A write or command takes
effect in its request clock, even if the master drops STB before the answer.

Notation used below (all in clocks): ``H = DIV + 1`` (half an SCLK period),
``SU = SETUP + 1``, ``HD = HOLD + 1``, ``Q = QUIET + 1``, ``N = FRAME_BITS``.

SPI master
==========

Frame
-----

A frame drives one chip select low, runs N SCLK periods (2N edges) and
raises the chip select again. Edges are numbered 1 to 2N; odd edges are
*leading* (SCLK leaves its idle level CPOL), even edges *trailing*. With the
chip select falling in clock C (``o_spi_cs_n[cs]`` low from clock C):

================================= ==================================================
event                             clock
================================= ==================================================
CS falls (first CS edge)          C
SCLK edge j (1 to 2N)             C + SU + (j - 1) x H
last SCLK edge (2N), E_last       C + SU + (2N - 1) x H
CS rises                          R = E_last + HD
next CS fall, same sequence       R + Q
================================= ==================================================

So: CS setup (CS fall to the first SCLK edge) is SU = SETUP + 1 clocks; every
SCLK half period is H = DIV + 1 clocks, ``f_SCLK = f_clk / (2 x (DIV + 1))``;
CS hold (last SCLK edge to CS rise) is HD = HOLD + 1 clocks; quiet time (every
chip select high between two frames) is Q = QUIET + 1 clocks. The frame takes
``T_frame = SU + (2N - 1) x H + HD + Q`` clocks from CS fall to the next CS
fall. SCLK is at CPOL in every clock outside edges 1 to 2N (setup, hold,
quiet, idle); after edge 2N it is back at CPOL. While the master is idle
SCLK in clock n is CPOL of clock n-1 (a write of CPOL shows on the pin two
clocks after its request clock).

The frame word is ``CMD[N-1:0]`` of the entry, sent MSB first: bit i of the
frame (i = 0 first) is ``CMD[N-1-i]``; command bits above N-1 are not sent.
The received word has the first received bit in bit N-1 and the last in bit
0, zero-extended to 32 bits.

Modes
-----

============ ===== ===== ===================== ======================= ================
mode         CPOL  CPHA  SCLK idle             MOSI bit i (i >= 1)     slave samples,
                                               launched at edge        master takes at
============ ===== ===== ===================== ======================= ================
0            0     0     low                   2i (trailing)           odd edges
1            0     1     low                   2i + 1 (leading)        even edges
2            1     0     high                  2i (trailing)           odd edges
3            1     1     high                  2i + 1 (leading)        even edges
============ ===== ===== ===================== ======================= ================

MOSI shows bit 0 from the CS-fall clock C in every mode. It changes only in
the clock of a launch edge (the MOSI and SCLK flops load at the same clock
edge) and in the CS-rise clock R, where it goes to 0; it is 0 while no frame
runs. In CPHA 0 the last bit stays on MOSI from edge 2N-2 until R (edge 2N
launches nothing). So around every edge the slave samples on, MOSI is stable
for H clocks before and H clocks after (bit 0 in CPHA 0: SU clocks before
edge 1).

Sampling edge of frame bit i (the edge on which the slave samples MOSI bit i
and the master takes MISO bit i): edge 2i + 1 in CPHA 0, edge 2i + 2 in CPHA
1. Launch of MISO bit i by the slave: CS fall (bit 0, CPHA 0), edge 2i (CPHA
0, i >= 1), edge 2i + 1 (CPHA 1).

MISO take point and the synchronizer
------------------------------------

The master does not take MISO at the sampling edge; it takes, for bit i, the
pin value of the *take clock*

   ``P_i = (clock of bit i's sampling edge) + DIV``

which is the last clock before the slave's next launch edge (H - 1 clocks
after the sampling edge). The two-flop synchronizer shows the pin value of
clock P in clock P + 2; the receive shift register loads it at edge P + 3.
The take point is thus the latest clock at which the bit is still on the pin
for a slave with no hold time, and the synchronizer's two clocks are added
after it, not taken from the bit.

MISO delay d: the slave's bit launched by the SCLK edge of clock E (or by the
CS fall of clock C) is on ``i_spi_miso`` from clock E + d (or C + d), and the
previous bit stays until then. A bit is read correctly when its launch + d is
at or before its take clock:

- every bit launched by an SCLK edge: ``d <= 2 x DIV + 1``;
- bit 0 in CPHA 0 (launched by the CS fall): ``d <= SETUP + DIV + 1``;
- the last bit in CPHA 1 (taken DIV clocks after the last SCLK edge), for a
  slave that releases MISO d clocks after CS rises: ``HOLD >= DIV - d``
  (``HOLD >= DIV`` is always enough).

In time: d = ceil((t_ext + t_su) / 20 ns) - 1, where t_ext is the time from
the i_clk edge that loads the SCLK flop to the new bit at the ``i_spi_miso``
pin (clock-to-out, output pad, board, the converter's SCLK-to-MISO time,
board, input pad) and t_su the first synchronizer flop's setup time. The
condition ``d <= 2 x DIV + 1`` is ``t_ext + t_su <= 2 x (DIV + 1) x 20 ns``:
the round trip may take up to one full SCLK period. Smallest DIV for a delay
d: ``DIV_min = max(0, ceil((d - 1) / 2))``, with SETUP >= DIV so that bit 0
of CPHA 0 holds too.

===== =========================== ======= ===========
d     t_ext + t_su at most        DIV_min f_SCLK
===== =========================== ======= ===========
0, 1  40 ns                       0       25 MHz
2, 3  80 ns                       1       12.5 MHz
4, 5  120 ns                      2       8.33 MHz
6, 7  160 ns                      3       6.25 MHz
8, 9  200 ns                      4       5 MHz
2k,   40 x (k + 1) ns             k       25/(k+1) MHz
2k+1
===== =========================== ======= ===========

A slave model that changes MISO in the clock its SCLK edge appears at the
pin (zero delay) has d = 0.

Frame start, DIV 1, SETUP 1 (SU 2), all modes
---------------------------------------------

``b0``, ``b1`` ... are frame bits; ``Ti`` marks the take clock of bit i; the
MISO rows are the pin for a slave with d = 0.

::

   clock              -1   0    1    2    3    4    5    6    7    8    9    10   11
   o_spi_cs_n[cs]     1    0    0    0    0    0    0    0    0    0    0    0    0
   SCLK edge                         1         2         3         4         5
   o_spi_sclk CPOL 0  0    0    0    1    1    0    0    1    1    0    0    1    1
   o_spi_sclk CPOL 1  1    1    1    0    0    1    1    0    0    1    1    0    0
   o_spi_mosi CPHA 0  0    b0   b0   b0   b0   b1   b1   b1   b1   b2   b2   b2   b2
   o_spi_mosi CPHA 1  0    b0   b0   b0   b0   b0   b0   b1   b1   b1   b1   b2   b2
   miso d=0 CPHA 0    -    b0   b0   b0   b0   b1   b1   b1   b1   b2   b2   b2   b2
   miso d=0 CPHA 1    -    -    -    b0   b0   b0   b0   b1   b1   b1   b1   b2   b2
   take CPHA 0                            T0                  T1                  T2
   take CPHA 1                                      T0                  T1

CPHA 0 takes bit 0 in clock 3, bit 1 in 7, bit 2 in 11 (sampling edges 1, 3,
5 in clocks 2, 6, 10, plus DIV); CPHA 1 takes bit 0 in clock 5 and bit 1 in 9
(edges 2 and 4). With d = 3 (the largest for DIV 1) CPHA 0's b1 is on the pin
from clock 7, just in time for its take clock.

Frame end, N 8, DIV 1, SETUP 1, HOLD 1 (HD 2), QUIET 1 (Q 2), frame from clock 0
---------------------------------------------------------------------------------

Edge j is in clock 2j; E_last = 32; R = 34; the next frame's CS falls in
clock 36. ``F`` is the clock the receive word is complete (take of bit 7 plus
3).

::

   clock              26   27   28   29   30   31   32   33   34   35   36   37
   o_spi_cs_n[cs]     0    0    0    0    0    0    0    0    1    1    0    0
   SCLK edge          13        14        15        16
   o_spi_sclk CPOL 0  1    1    0    0    1    1    0    0    0    0    0    0
   o_spi_sclk CPOL 1  0    0    1    1    0    0    1    1    1    1    1    1
   o_spi_mosi CPHA 0  b6   b6   b7   b7   b7   b7   b7   b7   0    0    c0   c0
   o_spi_mosi CPHA 1  b6   b6   b6   b6   b7   b7   b7   b7   0    0    c0   c0
   take CPHA 0             T6                  T7
   take CPHA 1                       T6                  T7
   rx word CPHA 0                                            F
   rx word CPHA 1                                                      F

(c0: bit 0 of the next frame.) In general the receive word is complete in
clock ``F = P_(N-1) + 3``: ``E_last + 2`` in CPHA 0, ``E_last + DIV + 3`` in
CPHA 1.

Master FSM
----------

=========== ===================================================================
state       per clock
=========== ===================================================================
IDLE        chip selects high, SCLK = CPOL, MOSI 0; ready. A start (entry's
            chip select and command) loads CS low, MOSI = bit 0 and the setup
            count SETUP at the next edge: SETUP.
SETUP       count down; at 0 the next edge is edge 1: SHIFT with count DIV
SHIFT       count down; at 0 the next edge is the next SCLK edge (and the MOSI
            launch, if it is a launch edge), count DIV again; after edge 2N go
            HOLD with count HOLD
HOLD        count down; at 0 CS rises at the next edge: QUIET with count QUIET
QUIET       count down; at 0 ready: a start in this clock gives CS fall at the
            next edge (SETUP), else IDLE
=========== ===================================================================

The take counter and the receive shift register run beside this FSM: the
last take of a CPHA 1 frame falls in HOLD or QUIET, or after, and the receive
word is complete whatever the FSM state is then. A start is only given while
the master is ready (IDLE, or QUIET at count 0).

Sequence and triggers
=====================

Triggers
--------

Trigger sources: ``i_trig_zero`` (selected by CTRL.TRIG_SEL[0]),
``i_trig_peak`` (TRIG_SEL[1]) and the software start (a write of 1 to
START[0], always available). The inputs are registered once: an input high in
clock t, or a START write requested in clock t, is *evaluated* in clock t+1.

Prescale (hardware triggers only): in each clock of evaluation where a
selected hardware input is high (zero, peak, or both in one clock: one
event), the prescale count is compared with CTRL.PRESCALE: equal, the event
*fires* and the count returns to 0; otherwise the count increments and the
event is skipped. So the sequencer runs on every (PRESCALE + 1)-th selected
PWM event, the first being the (PRESCALE + 1)-th after reset or after the
last write to CTRL. Skipped events are counted whether or not a sequence
runs, so the sampling stays locked to every (PRESCALE + 1)-th period. A write
to CTRL clears the count at its effect edge; an event evaluated in the
request clock uses the old TRIG_SEL, PRESCALE and count and may still fire,
but its count step is lost. The software start bypasses the prescale.

A *trigger* is a clock of evaluation with a fired hardware event or a
software start (both in one clock: one trigger). A trigger in a clock with the
sequencer in IDLE is *accepted*; in any other clock it is an *overrun*: it is
dropped (no start, no change to the running sequence), the overrun count
increments (saturating at 65535) and STATUS.OVR is set.

Sequencer FSM
-------------

=========== ===================================================================
state       per clock
=========== ===================================================================
IDLE        an accepted trigger loads the delay count with DELAY: DELAY
DELAY       count 0: start frame 0 (the master is idle), go RUN; else count - 1
RUN         the master ready and frames left: start the next frame. All frames
            started, all results through the result path and the master ready:
            *sequence end*, go IDLE
=========== ===================================================================

Frames: a sequence runs ``M = LEN`` frames (LEN = SEQ_CFG.LEN_M1 + 1), or
``M = LEN + 1`` with SEQ_CFG.PIPE set. Frame k (k < LEN) uses table entry k:
its chip select ``CSSEL[k]`` and command ``CMD[k]``. In pipelined mode frame
LEN, the extra frame, repeats entry LEN-1: the same chip select and the same
command word; the converter returns entry LEN-1's conversion in it.

Result of frame k: plain, to entry k. Pipelined (converters that return the
previous conversion), to entry k-1; frame 0's word is discarded (no result,
no window compare).

Trigger to first CS edge
------------------------

The first CS edge of a sequence (the chip select of entry 0 falling) comes in
clock **t + 3 + DELAY** after a trigger input high in clock t (or a START
write requested in clock t), for every source, DELAY and PRESCALE: a fixed
latency of 3 clocks plus the programmed delay, with no jitter.

::

   clock            t     t+1   t+2   t+3   t+4   t+5   t+6
   i_trig_zero      1     0     0     0     0     0     0
   evaluated        -     1     -
   state            IDLE  IDLE  DELAY DELAY DELAY RUN   RUN
   delay count      -     -     2     1     0     -     -
   start frame 0    0     0     0     0     1     0     0
   o_spi_cs_n[cs0]  1     1     1     1     1     0     0
                                     (DELAY = 2: CS falls in t + 3 + 2)

Sequence timing
---------------

For a trigger input in clock t (accepted in clock t+1), in clocks:

======================================== ========================================
event                                    clock
======================================== ========================================
sequencer busy (STATUS.BUSY)             t+2 to Z
frame 0 CS fall                          C_0 = t + 3 + DELAY
frame k+1 CS fall                        C_(k+1) = C_k + T_frame
frame k receive word complete            F_k = C_k + SU + (2N-1) x H + 2 (CPHA 0)
                                         F_k = C_k + SU + (2N-1) x H + DIV + 3
                                         (CPHA 1)
frame k result in the working set,       F_k + 3
its limit flag and o_limit
sequence end                             Z = max(F_(M-1) + 3, R_(M-1) + QUIET),
                                         R_(M-1) = CS rise of the last frame
CPU-visible results, SEQ_COUNT,          Z + 1
STATUS.DONE
o_irq from DONE                          Z + 2
next trigger accepted                    a trigger input in clock Z or later
======================================== ========================================

The sequence end waits both for the last result and for the last frame's
quiet time, so the first frame of the next sequence always keeps the quiet
time after the last frame of this one and its latency stays fixed.

Overrun
-------

A trigger evaluated in clocks t+2 to Z (a trigger input, a fired prescale
event or a START write in clocks t+1 to Z-1) is an overrun: counted, flagged,
dropped. One overrun per clock at most. In the clock after the overrun's
evaluation OVR_COUNT shows it and STATUS.OVR is set; o_irq one clock later.
Triggers outside a sequence (evaluated in IDLE) are never lost.

Results and limits
==================

Bit selection
-------------

From the received word ``w`` (N bits, zero-extended), the result is

   ``result = (w >> SHIFT) & (2^WIDTH - 1)``, 16 bits, unsigned

with SHIFT = FORMAT.SHIFT (0 to 31) and WIDTH = FORMAT.WIDTH_M1 + 1 (1 to
16). Bits above the frame read 0 (SHIFT + WIDTH > N is allowed). Example: a
16-bit frame with 4 leading zeros and a 12-bit code, SHIFT 0, WIDTH 12.

Result path
-----------

Three register stages, for 50 MHz: in clock F+1 the selected value and its
entry; in clock F+2 the value and its two compares against the entry's window
(WINDOW of clock F+1); at edge F+3 the value is written to the working entry
and an out-of-window result sets the entry's limit flag. o_limit (a flop) is
high from clock F+3.

Window compare
--------------

Per entry: ``out = (result < LO) or (result > HI)``, unsigned, LO = WINDOW[15:0],
HI = WINDOW[31:16] (reset: LO 0, HI 0xFFFF, so nothing is out). LO > HI makes
every result out. The window may be written at any time; a compare uses the
window of the clock its result enters the compare stage.

A result out of its window sets ``LIMIT_FLAGS[entry]`` (sticky). ``o_limit``
is high exactly when any limit flag is set: ``o_limit = |LIMIT_FLAGS`` in
every clock. Clear: write 1 to the flag bits in LIMIT_FLAGS (W1C). A flag set
by a result in the clock of its clear stays set (the event wins). ``o_limit``
falls in the clock after the clear of the last set flag.

Double buffer
-------------

Results go to the working set as frames finish. At the sequence end (clock
Z) working entries 0 to LEN-1 are copied to the CPU-visible set (RESULT
registers) at edge Z+1; entries LEN to SEQ_N-1 keep their old visible
values. The CPU-visible set changes only at a sequence end (and by reset, to
0). SEQ_COUNT (16 bits, wrapping) increments at the same edge, and STATUS.DONE
is set (sticky). To read a coherent set, read SEQ_COUNT, the results, and
SEQ_COUNT again: equal counts mean one set. A read returns the value of its
request clock.

Registers
=========

Byte offsets in the 4 KiB window; 32-bit registers; fields not listed read 0
and ignore writes. Writes honour the byte selects (only selected lanes are
written or W1C-cleared; START needs lane 0). A value check is made on the
register's value after the lane merge. *Lock*: the write is ERR, with no
effect, in a clock with the sequencer busy (DELAY or RUN) or accepting a
trigger.

=========== =========== ======= ============== ==================================================
offset      name        access  reset          fields
=========== =========== ======= ============== ==================================================
0x000       ID          RO      0x4153_0100    ASCII "AS", version 1.0
0x004       CTRL        RW      0x0000_0000    [1:0] TRIG_SEL (bit 0 i_trig_zero, bit 1
                                               i_trig_peak); [15:8] PRESCALE (every
                                               PRESCALE+1-th event). Any write clears the
                                               prescale count. Never locked.
0x008       START       WO      -              write bit 0 = 1 (lane 0): software start.
                                               Reads return 0. Never locked (a start while
                                               busy is an overrun).
0x00C       STATUS      R/W1C   0x0000_0000    [0] DONE (W1C), [1] OVR (W1C; also clears
                                               OVR_COUNT), [2] LIMIT (RO, = o_limit),
                                               [3] BUSY (RO, sequencer in DELAY or RUN)
0x010       IRQ_EN      RW      0x0000_0000    [0] DONE, [1] OVR, [2] LIMIT
0x014       SEQ_CFG     RW lock 0x0000_0000    [3:0] LEN_M1 (entries - 1; >= SEQ_N is ERR);
                                               [8] PIPE
0x018       SPI_CFG     RW lock 0x0000_1000    [7:0] DIV; [13:8] FRAME_BITS (8 to 32, other
                                               values ERR); [16] CPOL; [17] CPHA
0x01C       SPI_TIME    RW lock 0x0000_0000    [7:0] SETUP; [15:8] HOLD; [23:16] QUIET
0x020       DELAY       RW lock 0x0000_0000    [15:0] DELAY, clocks
0x024       FORMAT      RW lock 0x0000_0F00    [4:0] SHIFT; [11:8] WIDTH_M1
0x028       SEQ_COUNT   RO      0x0000_0000    [15:0] sequences ended, wrapping
0x02C       OVR_COUNT   RO      0x0000_0000    [15:0] overruns, saturating at 0xFFFF
0x030       LIMIT_FLAGS R/W1C   0x0000_0000    [SEQ_N-1:0] per-entry limit flag
0x100+16k   CMD[k]      RW lock 0x0000_0000    [31:0] command word of entry k
0x104+16k   CSSEL[k]    RW lock 0x0000_0000    [1:0] chip select of entry k (>= CS_N is ERR)
0x108+16k   WINDOW[k]   RW      0xFFFF_0000    [15:0] LO, [31:16] HI
0x200+4k    RESULT[k]   RO      0x0000_0000    [15:0] CPU-visible result of entry k
=========== =========== ======= ============== ==================================================

k runs from 0 to SEQ_N-1. ERR, always with no effect:

- any access to an unmapped offset: everything not in the table, offset
  0x10C+16k, entries and results with k >= SEQ_N;
- a write to a read-only register (ID, SEQ_COUNT, OVR_COUNT, RESULT[k]);
- a write whose merged value fails a check (LEN_M1 >= SEQ_N, FRAME_BITS
  outside 8 to 32, CSSEL >= CS_N);
- a write to a locked register (SEQ_CFG, SPI_CFG, SPI_TIME, DELAY, FORMAT,
  CMD[k], CSSEL[k]) while the sequencer is busy or accepts a trigger in the
  request clock.

Writes never ERR because of the sequencer: CTRL, START, STATUS, IRQ_EN,
LIMIT_FLAGS, WINDOW[k]. W1C of STATUS.DONE or OVR (or LIMIT_FLAGS) in the
clock of a new event of that bit leaves it set; for OVR the count is then 1.

Interrupt
=========

Causes: DONE (a sequence end), OVR (an overrun), LIMIT (any limit flag), each
enabled by its IRQ_EN bit. ``o_irq`` is a flop, high in clock n+1 exactly
when ``STATUS[2:0] & IRQ_EN[2:0]`` is non-zero in clock n. It stays high
until the causes are cleared or disabled.

Latencies
=========

================================================= =====================================
from                                              to
================================================= =====================================
trigger input (or START request) in clock t       first CS fall in t + 3 + DELAY
bit i's sampling SCLK edge in clock E             take clock E + DIV; bit in the
                                                  receive shift register from E + DIV + 3
receive word complete in clock F                  result in working set, limit flag,
                                                  o_limit in F + 3
sequence end in clock Z                           RESULT, SEQ_COUNT, DONE in Z + 1;
                                                  o_irq in Z + 2
overrun evaluated in clock v                      OVR, OVR_COUNT in v + 1; o_irq v + 2
limit flag set in clock n                         o_irq in n + 1
W1C of the last limit flag requested in clock w   o_limit low in w + 1
Wishbone request in clock w                       ACK or ERR in w + 1
================================================= =====================================

Unit ports
==========

The unit benches drive these ports. Widths: ``AS_IDX_W`` = 4 (entry index),
``AS_CS_W`` = 2 (chip-select index), ``AS_RES_W`` = 16.

as_spi_master #(CS_N):

============== ===== ============ ==================================================
port           dir   width        meaning
============== ===== ============ ==================================================
i_div          in    8            DIV
i_frame_bits   in    6            N, 8 to 32
i_cpol         in    1            CPOL
i_cpha         in    1            CPHA
i_setup        in    8            SETUP
i_hold         in    8            HOLD
i_quiet        in    8            QUIET
i_start        in    1            start a frame (only while o_ready)
i_start_cs     in    2            its chip select (< CS_N)
i_start_cmd    in    32           its command word
o_ready        out   1            IDLE, or QUIET with count 0
o_rx_valid     out   1            one clock: the receive word is complete (clock F)
o_rx_data      out   32           the receive word, valid with o_rx_valid
o_spi_sclk,    out                the pins
o_spi_mosi,
o_spi_cs_n
i_spi_miso     in    1            the pin (synchronized inside)
============== ===== ============ ==================================================

The configuration inputs must be stable from a start to the end of that
frame's receive word and quiet time (the register lock gives this).

as_seq #(SEQ_N):

============== ===== ============== ================================================
port           dir   width          meaning
============== ===== ============== ================================================
i_trig_zero    in    1              the pin
i_trig_peak    in    1              the pin
i_sw_start     in    1              START write with bit 0 set, in its request clock
i_trig_sel     in    2              CTRL.TRIG_SEL
i_prescale     in    8              CTRL.PRESCALE
i_prescale_clr in    1              a CTRL write, in its request clock
i_delay        in    16             DELAY
i_len_m1       in    4              SEQ_CFG.LEN_M1
i_pipe         in    1              SEQ_CFG.PIPE
i_tab_cmd      in    SEQ_N x 32     CMD[k]
i_tab_cs       in    SEQ_N x 2      CSSEL[k]
o_busy         out   1              DELAY or RUN
o_accept       out   1              a trigger accepted this clock (IDLE)
o_overrun      out   1              a trigger dropped this clock
o_seq_end      out   1              sequence end (clock Z)
o_start        out   1              frame start to the master
o_start_cs     out   2              its chip select
o_start_cmd    out   32             its command word
i_ready        in    1              master o_ready
i_rx_valid     in    1              master o_rx_valid
o_res_valid    out   1              i_rx_valid of a frame whose result is kept
o_res_entry    out   4              its entry
i_res_busy     in    1              the result path holds a result not yet written
============== ===== ============== ================================================

as_result #(SEQ_N):

============== ===== ============== ================================================
port           dir   width          meaning
============== ===== ============== ================================================
i_res_valid    in    1              a kept frame's word this clock (clock F)
i_res_entry    in    4              its entry
i_rx_data      in    32             the word
i_shift        in    5              FORMAT.SHIFT
i_width_m1     in    4              FORMAT.WIDTH_M1
i_win          in    SEQ_N x 32     WINDOW[k]
i_seq_end      in    1              sequence end (clock Z)
i_len_m1       in    4              SEQ_CFG.LEN_M1
i_limit_clr    in    SEQ_N          W1C mask of a LIMIT_FLAGS write, request clock
o_busy         out   1              a result in the stages of clocks F+1 or F+2
o_result       out   SEQ_N x 16     the CPU-visible set
o_limit_flags  out   SEQ_N          LIMIT_FLAGS
o_limit        out   1              o_limit
============== ===== ============== ================================================

as_regs #(SEQ_N, CS_N): the request side of cm_wb_regif (i_req_valid, i_req_we,
i_req_adr, i_req_sel, i_req_dat, o_req_err, o_req_rdata, i_wr_valid), the
sequencer's i_busy, i_accept, i_overrun, i_seq_end, the result unit's
i_result and i_limit_flags, and every configuration output named above
(o_trig_sel, o_prescale, o_prescale_clr, o_sw_start, o_delay, o_len_m1,
o_pipe, o_div, o_frame_bits, o_cpol, o_cpha, o_setup, o_hold, o_quiet,
o_shift, o_width_m1, o_tab_cmd, o_tab_cs, o_win, o_limit_clr) and o_irq.

Verification
============

The block's reference model and tests are written from this document, not
from the RTL: unit benches for as_spi_master, as_seq, as_result and as_regs,
and a top-level bench with SPI ADC slave models (a plain one and a pipelined
one, per-channel values chosen by the command word, a MISO delay knob d in
clocks as defined above), an SPI timing monitor, a trigger driver (PWM-like
zero and peak pulses, software starts) and a clock-by-clock reference model
of the sequencer; directed and random on fixed seeds, with reset in
operation, at the default, narrowest and widest sets.

Properties to prove (each is also a concurrent assertion in the RTL, run in
every simulation):

1. One chip select active at a time: at most one bit of ``o_spi_cs_n`` is low
   in every clock.
2. A sequence never starts while one runs: a trigger is accepted only in
   IDLE; the delay count is loaded and frame 0 starts only in a sequence so
   accepted; no frame starts while the master is not ready.
3. The CPU-visible result set (RESULT[k], SEQ_COUNT) changes only in the
   clock after a sequence end.
4. Exactly one ACK or ERR per strobe, none without one: ACK and ERR never
   together, never in two clocks in a row, each in the clock after a request.

Further invariants, asserted in the modules: SCLK toggles only with a chip
select low and rests at CPOL otherwise; MOSI changes only at a launch edge,
a CS fall or a CS rise; every frame has exactly 2N SCLK edges; o_limit equals
the OR of the limit flags; limit flags, DONE and OVR are sticky; OVR_COUNT
never wraps; o_irq follows STATUS and IRQ_EN by one clock.

Targets (each printed as a TARGET line by ``make test``):

- Lock: the first CS edge exactly 3 + DELAY clocks after every trigger, over
  1,000 PWM periods, at three delays (for example 0, 37 and 1,000), from each
  source (i_trig_zero, i_trig_peak, START).
- SPI timing in all four modes at the smallest DIV for the bench's MISO delay
  (DIV 0 with d <= 1) and two other DIVs: SCLK period 2 x (DIV + 1), CS setup
  SETUP + 1, hold HOLD + 1 and quiet QUIET + 1 clocks as programmed; MOSI
  stable around every sampling edge of the slave; every result equal to the
  ADC model's value for the channel that entry commanded, plain and
  pipelined.
- Overrun: every trigger inside a running sequence counted, none lost
  outside one.

Test plan: cover points
-----------------------

================ =============================================================
group            bins
================ =============================================================
SPI mode         modes 0 to 3, each with DIV 0, a middle DIV and DIV 255
frame            FRAME_BITS 8, 16, 24 and 32; SETUP, HOLD, QUIET each 0 and
                 255
triggers         zero, peak, both selected, software; PRESCALE 0 and > 0; a
                 zero and a peak in one clock; a software start with a
                 hardware trigger in one clock
sequence         LEN 1 and SEQ_N; plain and pipelined; DELAY 0 and > 255;
                 each chip select used; back-to-back sequences (trigger in
                 clock Z)
overrun          a trigger in DELAY, in RUN, in clock Z; OVR_COUNT saturated
result           SHIFT + WIDTH beyond the frame; WIDTH 1 and 16
window           below, inside, above, LO > HI; a clear in the clock of a new
                 out-of-window result; o_limit rising and falling
registers        each ERR cause (unmapped, read-only, bad value, locked); a
                 locked write in the accept clock; partial-lane writes
interrupt        each cause raising o_irq; a cause masked
reset            reset in DELAY, in SHIFT, in HOLD, in QUIET
================ =============================================================

Release checks: ``make pnr PNR_BLOCK=as_adc_seq`` at the default and widest
sets, and later the gate-level checks as for the other blocks.
