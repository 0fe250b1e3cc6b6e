=============================================
ot_trip: overcurrent trip latch with blanking
=============================================

ot_trip takes the drive's comparator outputs and shuts the PWM off. Each
comparator pin is synchronized, turned active-high by its polarity, and
qualified by a digital filter of F consecutive clocks. Leading-edge blanking
windows, opened by the PWM's turn-on edges, hold the filters of the channels
they blank in reset, so that switching noise does not trip. A qualified
channel outside blanking, the digital fault input ``i_ext`` or a software
force sets the trip; ``o_trip`` (a flop) goes to the PWM's ``i_kill``. Per
source the trip is latched (held until software clears it) or
cycle-by-cycle (cleared at the next PWM period start once the cause is gone).
Status keeps a sticky cause per source, the first cause, a saturating trip
count and the open windows; an interrupt level has an enable per cause. The
block is a 32-bit Wishbone B4 classic register slave.

It is a block of its own: top module ``ot_trip``, unit prefix ``ot_``,
package ``ot_pkg``, file list ``rtl/ot_trip.f``. It uses the shared
two-flop synchronizer ``cm_sync_2ff`` and the Wishbone register front end
``cm_wb_regif``, and no other block's RTL.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                ┌─────────────────────────────── ot_trip ───────────────────────────────┐
   i_cmp[c] ──► │ ot_channel x N_CH                                                     │
                │ (cm_sync_2ff, enable,  qual[c]   ot_latch                              │
                │  polarity, filter of ──────────► (latched and cycle-by-cycle flags,   │ ──► o_trip
                │  F clocks)                        the clear, sticky causes, first     │
                │      ▲ held (window & mask)       cause, trip count, interrupt)       │ ──► o_irq
   i_blank[w] ─►│ ot_blank                 ▲ i_ext ◄────────────────────────────────────│ ◄── i_ext
                │ (one window counter      │ i_cycle ◄──────────────────────────────────│ ◄── i_cycle
                │  per i_blank input) ─────┘ hold[w]                                     │
                │                          ▲ force, clear, count clear, configuration   │
   Wishbone ◄──►│ ot_regs (cm_wb_regif front end, registers, ERR decode, read mux) ─────┘
                └───────────────────────────────────────────────────────────────────────┘

Units
-----

============== =================================================================
unit           job
============== =================================================================
ot_pkg         register offsets, field positions, cause bit positions and
               first-cause codes, field widths, parameter limits
ot_channel     one comparator channel: cm_sync_2ff on the pin, enable and
               polarity, blanking hold from the window mask, the filter
               (run counter and qualified register), the qualified output
ot_blank       the BLANK_N blanking windows: one remaining-clocks counter per
               i_blank input and the hold flop the filters see
ot_latch       the trip: latched and cycle-by-cycle flags, o_trip, the clear
               and its refusal, sticky causes, first cause, trip count, o_irq
ot_regs        the register file behind cm_wb_regif: configuration, commands,
               status read-back, ERR decode
ot_trip        top: parameter checks, wiring and the block-level assertions
============== =================================================================

Parameters
==========

======== ======= ======= ==================================================
name     range   default meaning
======== ======= ======= ==================================================
N_CH     1 to 8  4       comparator channels (three phase currents and the
                         DC link at the default)
BLANK_N  1 to 8  3       blanking inputs and windows (one per PWM phase's
                         turn-on pulse at the default)
======== ======= ======= ==================================================

Out-of-range values stop elaboration with ``$fatal`` and a message naming
the parameter. Fixed widths: filter length F and window length 8 bits each
(0 to 255 clocks), trip count 16 bits.

Lint and elaboration sets: default (4, 3); narrowest N_CH 1, BLANK_N 1;
widest N_CH 8, BLANK_N 8.

Pins
====

========== ===== ======== ============================================================
port       dir   width    meaning
========== ===== ======== ============================================================
i_clk      in    1        50 MHz clock
i_rst_n    in    1        synchronous reset, active low
i_cmp      in    N_CH     comparator pins, asynchronous; each through cm_sync_2ff
i_blank    in    BLANK_N  one-clock pulses; i_blank[w] (re)opens window w (the PWM's
                          o_edge[w])
i_cycle    in    1        one-clock pulse, PWM period start (the PWM's o_sync_zero)
i_ext      in    1        level, synchronous digital fault (the ADC sequencer's o_limit)
o_trip     out   1        trip, level, straight from a flop (to the PWM's i_kill)
o_irq      out   1        interrupt, level, straight from a flop
i_wb_cyc   in    1        Wishbone cycle
i_wb_stb   in    1        Wishbone strobe
i_wb_we    in    1        Wishbone write enable
i_wb_adr   in    10       byte address bits 11:2 (a 4 KiB window)
i_wb_sel   in    4        byte selects
i_wb_dat   in    32       write data
o_wb_dat   out   32       read data (valid with ACK)
o_wb_ack   out   1        acknowledge, registered
o_wb_err   out   1        error, registered
========== ===== ======== ============================================================

Clock, reset and clock numbering
================================

One clock, ``i_clk``, 50 MHz. ``i_blank``, ``i_cycle``, ``i_ext`` and the
Wishbone inputs are synchronous to it; only ``i_cmp`` is asynchronous.

*Clock n* is the period that begins at clock edge n. A register loaded at
edge n holds its value in clock n. An input "in clock n" is its value during
clock n, sampled at edge n+1; so an input in clock n can change a register
in clock n+1 at the earliest. A bench that drives the pins after each edge
drives "pin clock n" as the value in clock n.

``i_rst_n`` is synchronous and active low. A *reset clock* is a clock with
``i_rst_n`` low; in the clock after it all state has its reset value: both
synchronizer flops of every channel (0), run counters and qualified flops (0),
window counters and holds (0), the latched and cycle-by-cycle flags and
o_trip (0), sticky causes, first cause, trip count, the refused-clear bit and
o_irq (0), every configuration register (reset values in the register map:
all channels and i_ext disabled, no blanking, all interrupts disabled), and
the Wishbone front end (no ACK or ERR). The read-data register of the front
end is data and is not reset; it is shown only with ACK.

Comparator channel (ot_channel)
===============================

Per channel c, in each clock k (all configuration values are those of clock
k; a register write in request clock k takes effect from clock k+1):

::

   sync   = i_cmp[c] of clock k-2           (cm_sync_2ff, RESET_VAL 0)
   act    = EN and (sync xor POL)           (POL 1: the comparator is active low)
   held   = OR over w of (hold[w] and MASK[w])   (hold: ot_blank, below)
   run_r  : consecutive clocks with act and not held, up to clock k-1,
            saturating at 255:  run_nxt = (act and not held) ? min(run_r + 1, 255) : 0
   qual_r : qual_nxt = act and not held and (run_r + 1 >= F)
   Q      = (F == 0) ? (act and not held) : qual_r

Q is the channel's *qualified cause* in clock k. In the two clocks after a
reset clock the synchronizer output is its reset value 0, not the pin. The filter is the pair run_r,
qual_r; inside blanking (held) and while the channel is disabled or inactive
both are forced to 0 at the next edge.

- **F = 0**: no filter. The synchronized sample itself qualifies in its own
  clock (combinational from the synchronizer flop); a pin active for a single
  clock trips; pin-to-o_trip latency 3.
- **F = 1**: one synchronized active clock qualifies, through the filter's
  qualified flop: a single-clock pin pulse also trips, one clock later than
  with F = 0; latency 4.
- **F >= 2**: F consecutive synchronized active clocks outside blanking
  qualify. A pin pulse of F - 1 clocks never trips; a pulse of F clocks
  outside blanking always does. With the pin held active, Q stays set for
  every clock after the F-th (the run counter saturates at 255, F is at most
  255).

In pin terms: for F >= 1, Q is set in clock k exactly when pin clocks
k-F-2 .. k-3 are all active (level after polarity, channel enabled) and none
of them is blanked; for F = 0, Q in clock k exactly when pin clock k-2 is
active and not blanked. ("Blanked" and the enable are taken in the clock the
sample reaches the filter, pin clock + 2.)

Pin-to-o_trip latency
---------------------

Outside blanking, a pin that becomes active in pin clock n and stays active
for at least max(F, 1) clocks makes ``o_trip`` high in clock **n + 2 + F + 1**
(if it was low): 2 clocks of synchronizer, F of filter, 1 of the trip flop.

Example F = 2, channel 0 enabled, POL 0, not blanked, pulse of exactly F = 2
clocks::

   clock           n-1   n     n+1   n+2   n+3   n+4   n+5   n+6
   i_cmp[0] (pin)   0    1     1     0     0     0     0     0
   sync meta flop   0    0     1     1     0     0     0     0
   sync output      0    0     0     1     1     0     0     0
   act              0    0     0     1     1     0     0     0
   run_r            0    0     0     0     1     2     0     0
   qual_r = Q       0    0     0     0     0     1     0     0
   o_trip           0    0     0     0     0     0     1     1     (latched mode)

Pin clock n, synchronizer output from n+2, qualified in n+2+F = n+4, o_trip
in n+2+F+1 = n+5.

With F = 0 the same pin gives Q in clocks n+2 and n+3 (the synchronizer
output) and o_trip in clock n+3; with F = 1, qual_r in n+3 and n+4 and o_trip
in n+4; with F = 255, a pulse of 255 clocks gives Q in clock n+257 and o_trip
in n+258.

Other latencies
---------------

====================================================== ===============================
from (in clock k)                                      to
====================================================== ===============================
any qualified cause (a channel's Q, i_ext, force)      o_trip high in k+1
i_ext high and EXT_EN                                  o_trip high in k+1
force write (CMD.FORCE, Wishbone request clock k)      o_trip high in k+1 (with ACK)
accepted clear (request clock k), no cause in k        o_trip low in k+1 (unless another
                                                       cause sets it in k+1)
i_cycle, cycle-by-cycle flag set, no cycle-by-cycle    cycle-by-cycle flag low in k+1
cause and no latched flag                              (o_trip low in k+1)
a cause                                                sticky cause, first cause, trip
                                                       count, o_irq in k+1
i_blank[w] (window length L_w != 0)                    pin clocks k .. k+L_w-1 blanked;
                                                       hold[w] and STATUS.OPEN[w] high in
                                                       k+2 .. k+L_w+1
comparator pin in pin clock n                          o_trip in n+2+F+1 (above)
====================================================== ===============================

Leading-edge blanking (ot_blank)
================================

Window w has a length L_w = BLANK_LEN[w] (0 to 255 clocks) and a remaining
count rem_r[w]. Per clock k:

::

   dec      = (rem_r == 0) ? 0 : rem_r - 1
   rem_nxt  = (i_blank[w] and L_w > dec) ? L_w : dec
   hold_nxt = (rem_r != 0)

L_w is the BLANK_LEN value in the pulse's clock. So an i_blank[w] pulse in
clock t with L_w = L blanks **pin clocks t .. t+L-1**: their samples reach the
filter in clocks t+2 .. t+L+1, where hold[w] is high. **The first pin clock
after the window is t+L**; a pulse starting there is not blanked at all.

A pulse that comes while the window is open restarts it, and the window never
gets shorter by a restart: pin clock p is blanked by window w exactly when
there is an i_blank[w] pulse in some clock t <= p with p <= t + L_t - 1 (L_t
the length in clock t). A pulse with L_w = 0 opens nothing and leaves an open
window as it is.

Example, L = 3, F = 1 on a channel with MASK[w] = 1::

   clock          t-1   t     t+1   t+2   t+3   t+4   t+5   t+6   t+7
   i_blank[w]      0    1     0     0     0     0     0     0     0
   rem_r[w]        0    0     3     2     1     0     0     0     0
   hold[w]         0    0     0     1     1     1     0     0     0
   pin blanked          yes   yes   yes   no (first pin clock after the window)
   i_cmp (pin)     0    1     1     1     1     0     0     0     0
   sync            0    0     0     1     1     1     1     0     0
   act and !held   0    0     0     0     0     0     1     0     0
   qual_r          0    0     0     0     0     0     0     1     0
   o_trip          0    0     0     0     0     0     0     0     1

The pin is active in clocks t to t+3; only pin clock t+3 is outside the
window, and with F = 1 it trips (o_trip in (t+3) + 2 + 1 + 1 = t+7). With
F = 2 the same pin would not trip.

Which windows blank which channel: CH_CFG[c].MASK bit w set means window w
blanks channel c; a channel with MASK = 0 has blanking disabled. Any number
of channels may share a window. Blanking holds only the comparator filters;
i_ext and the force are never blanked.

Trip (ot_latch)
===============

Causes in clock k:

- channel c: Q[c] (enabled, qualified, outside blanking), in the channel's
  MODE;
- external: ``i_ext`` high and CTRL.EXT_EN, in mode CTRL.EXT_MODE;
- force: a CMD write with FORCE set, in its request clock; always latched.

``any_cause`` is the OR of all of them; ``lat_cause`` the OR of those in
latched mode (and the force), ``cbc_cause`` the OR of those in
cycle-by-cycle mode. Two flags and o_trip, per clock:

::

   clr_ok    = clear and not any_cause
   lat_nxt   = lat_cause or (lat_r and not clr_ok)
   cbc_nxt   = cbc_cause or (cbc_r and not i_cycle and not clr_ok)
   trip_nxt  = lat_nxt or cbc_nxt            (o_trip is the flop trip_r)

- **Latched** (MODE 0): the trip holds until an accepted clear.
- **Cycle-by-cycle** (MODE 1): the trip holds until an i_cycle pulse in a clock
  without any cycle-by-cycle cause; it falls in the next clock. An i_cycle
  while the cause is still there (Q still set) changes nothing: the trip
  waits for the next i_cycle. An accepted clear also ends it.
- o_trip never falls while a cause holds: a cause in clock k sets a flag for
  clock k+1, and each flag is cleared only in a clock where its kind of cause
  (for the clear, any cause) is absent.

Clear
-----

A CMD write with CLEAR set, in its request clock k, is **accepted** when
``any_cause`` is low in clock k, and **refused** otherwise. "A qualified
cause still active" is exactly ``any_cause`` of the request clock: some
enabled channel with Q set (its filter qualified outside blanking; a pin
active for fewer than F clocks, or held by a window, does not refuse), i_ext
high with EXT_EN, or FORCE in the same write.

- Accepted: in clock k+1 both flags, o_trip, every sticky cause bit, the first
  cause and STATUS.CLR_REFUSED are 0 (o_irq with them). The trip count is
  kept.
- Refused: STATUS.CLR_REFUSED is 1 in clock k+1, and nothing else differs
  from what the same clock would give without the clear: the flags, o_trip,
  sticky causes, first cause and count take the values they would have had.
  The write itself is answered with ACK.

STATUS.ACTIVE shows ``any_cause`` minus the force (a read is never a force),
so software can poll for the moment a clear will be accepted.

Sticky causes, first cause, count, interrupt
--------------------------------------------

Cause vector bits (register bit positions): channel c at bit c (0 to 7;
bits N_CH..7 are 0), i_ext at bit 8, force at bit 9.

- **Sticky causes** (CAUSE): a bit is set in clock k+1 for a cause in clock k,
  whatever the mode and whether or not o_trip is already high; cleared only by
  an accepted clear (and reset). A cycle-by-cycle trip that ends at i_cycle
  leaves its cause bit set.
- **First cause** (FIRST, 4 bits): 0 when none since the last accepted clear
  or reset. In a clock k with FIRST = 0 and any cause, FIRST(k+1) is the code
  of the lowest-numbered cause of clock k: channel c gives c + 1 (1 to 8),
  i_ext 9, force 10. It is kept until an accepted clear.
- **Trip count** (TRIP_CNT, 16 bits): plus one for every clock with trip_nxt
  high and trip_r low (a rise of o_trip), saturating at 65535 (never wraps).
  CMD.CNT_CLR in clock k sets it to 0 in k+1, or to 1 if o_trip rises in the
  same clock. An accepted clear does not change it.
- **Interrupt**: ``o_irq`` = OR of (CAUSE and IRQ_EN), from a flop: it follows
  the sticky causes and IRQ_EN of the same clock (a cause in clock k, or an
  IRQ_EN write in request clock k, shows in o_irq in k+1). The interrupt
  causes are the ten cause bits: one per channel, i_ext and the force.

Register map
============

Byte offsets in the 4 KiB window (``i_wb_adr`` = offset[11:2]). Access: RO
read only (a write is ERR); RW read/write, a write updating the selected byte
lanes (``i_wb_sel``) only; RWT as RW, but a write in a request clock with
o_trip high is ERR and has no effect ("ERR while tripped"); WO write only,
a read returns 0. Bits not listed read 0 and are ignored on write. Every
other offset, and CH_CFG[c] / BLANK_LEN[w] at c >= N_CH / w >= BLANK_N, is
unmapped: a read or a write is ERR.

============ ============ ====== ======================================== ===========
offset       name         access fields                                   reset
============ ============ ====== ======================================== ===========
0x000        ID           RO     [31:0] 0x4F54_0100 ("OT", version 1.0)   0x4F54_0100
0x004        CTRL         RWT    [0] EXT_EN: i_ext is a cause; [1]        0
                                 EXT_MODE: 0 latched, 1 cycle-by-cycle
0x008        IRQ_EN       RW     [7:0] channel c at bit c (c < N_CH;      0
                                 bits N_CH to 7 read 0 and are ignored
                                 on write), [8] i_ext, [9] force
0x00C        CMD          WO     [0] CLEAR, [1] FORCE, [2] CNT_CLR:       \-
                                 write one, lane 0 selected; any
                                 combination in one write
0x010        STATUS       RO     [0] TRIP (o_trip), [1] LATCHED (lat_r),  0
                                 [2] CBC (cbc_r), [3] ACTIVE (a cause
                                 other than the force now), [4]
                                 CLR_REFUSED (the last clear was refused;
                                 0 after an accepted one), [23:16] OPEN
                                 (hold[w] at bit 16 + w)
0x014        CAUSE        RO     sticky causes: [7:0] channel c at bit    0
                                 c, [8] i_ext, [9] force
0x018        LIVE         RO     causes now: [7:0] Q of channel c at bit  0
                                 c, [8] i_ext high and EXT_EN
0x01C        FIRST        RO     [3:0] first-cause code: 0 none, 1 + c    0
                                 channel c, 9 i_ext, 10 force
0x020        TRIP_CNT     RO     [15:0] rises of o_trip, saturating at    0
                                 65535
0x040 + 4c   CH_CFG[c]    RWT    [0] EN, [1] POL (1: active low), [2]     0
                                 MODE (0 latched, 1 cycle-by-cycle),
                                 [15:8] FILT (F, 0 to 255),
                                 [16+BLANK_N-1:16] MASK (bit 16 + w:
                                 window w blanks this channel)
0x080 + 4w   BLANK_LEN[w] RWT    [7:0] window length L_w in clocks        0
============ ============ ====== ======================================== ===========

Reads return the values of the request clock (live bits as in that clock).
A write takes effect from the clock after its request clock; a command
(CMD) acts in its request clock. ACK or ERR comes in the clock after the
request, exactly one per strobe (cm_wb_regif). A master that keeps CYC and
STB high after the answer starts its next request in the clock after the
answer. ACK and ERR are ANDed with CYC and STB. A write or command takes
effect in its request clock, even if the master drops STB before the answer.
A write with no byte lane selected is ACK and changes nothing (except the ERR
cases, which do not look at the lanes).

The configuration writes answered with ERR while o_trip is high are those to
CTRL, CH_CFG[c] and BLANK_LEN[w]: a trip cannot be ended, shortened or
re-qualified by reconfiguring the sources; the causes must go and the trip
must be cleared (or end at i_cycle) first. IRQ_EN and CMD writes are always
allowed. A stuck comparator can only be taken out by reset.

Unit ports
==========

Units use the package's widths: OT_F_W = 8 (filter and window lengths),
OT_CNT_W = 16 (trip count), OT_FIRST_W = 4, causes N_CH + 2 bits wide inside
the block (channels [N_CH-1:0], i_ext at N_CH, force at N_CH + 1); ot_regs maps
them to register bits 0-7, 8 and 9.

ot_channel #(BLANK_N):

========== ===== ========= =================================================
port       dir   width     meaning
========== ===== ========= =================================================
i_cmp      in    1         the pin
i_en       in    1         CH_CFG.EN
i_pol      in    1         CH_CFG.POL
i_filt     in    8         CH_CFG.FILT (F)
i_mask     in    BLANK_N   CH_CFG.MASK
i_hold     in    BLANK_N   hold[w] of ot_blank
o_qual     out   1         Q, the qualified cause of this clock
========== ===== ========= =================================================

ot_blank #(BLANK_N):

========== ===== ============= =============================================
port       dir   width         meaning
========== ===== ============= =============================================
i_blank    in    BLANK_N       the i_blank pulses
i_len      in    BLANK_N x 8   BLANK_LEN[w] (packed, [w][7:0])
o_hold     out   BLANK_N       hold[w] (flops)
========== ===== ============= =============================================

ot_latch #(N_CH):

=============== ===== ========= ============================================
port            dir   width     meaning
=============== ===== ========= ============================================
i_qual          in    N_CH      Q of each channel
i_mode          in    N_CH      CH_CFG.MODE of each channel
i_ext           in    1         the pin i_ext
i_ext_en        in    1         CTRL.EXT_EN
i_ext_mode      in    1         CTRL.EXT_MODE
i_force         in    1         CMD.FORCE written this clock
i_clear         in    1         CMD.CLEAR written this clock
i_cnt_clr       in    1         CMD.CNT_CLR written this clock
i_cycle         in    1         the pin i_cycle
i_irq_en        in    N_CH + 2  IRQ_EN of the next clock (ot_regs' next
                                value), internal cause order
o_trip          out   1         o_trip (trip_r)
o_lat           out   1         lat_r
o_cbc           out   1         cbc_r
o_live          out   N_CH + 1  causes now without the force: Q, ext cause
o_clr_refused   out   1         STATUS.CLR_REFUSED
o_cause         out   N_CH + 2  sticky causes
o_first         out   4         first-cause code
o_count         out   16        trip count
o_irq           out   1         o_irq (flop)
=============== ===== ========= ============================================

ot_regs #(N_CH, BLANK_N): the Wishbone slave pins of the top; inputs
``i_trip``, ``i_lat``, ``i_cbc``, ``i_live``, ``i_clr_refused``, ``i_cause``,
``i_first``, ``i_count``, ``i_hold`` from ot_latch and ot_blank; outputs the
configuration (``o_ch_en``, ``o_ch_pol``, ``o_ch_mode`` N_CH each,
``o_ch_filt`` N_CH x 8, ``o_ch_mask`` N_CH x BLANK_N, ``o_blank_len``
BLANK_N x 8, ``o_ext_en``, ``o_ext_mode``, ``o_irq_en`` N_CH + 2: the
IRQ_EN register's next value, so that o_irq matches CAUSE and IRQ_EN in
every clock) and the command pulses ``o_clear``, ``o_force``, ``o_cnt_clr``
(high in the request clock of a CMD write with the bit set and lane 0
selected). The other configuration outputs are the registers' values of the
clock.

Verification
============

The block's tests and reference model are written from this document, not
from the RTL: unit benches for ot_channel, ot_blank, ot_latch and ot_regs; a
top-level bench with a clock-exact reference model of this document, a
comparator-pin driver (pulses of any length at any phase of the blanking
windows, changing at any clock), a blanking / i_cycle / i_ext driver and a
Wishbone master; directed and random rounds on fixed seeds, with bad
accesses and reset in operation; and the drive-loop test with pw_pwm (o_edge
to i_blank, o_sync_zero to i_cycle, o_trip to i_kill).

Targets, measured at F = 0, 1, 2 and 255 on every channel:

1. Latency: o_trip rises exactly 2 + F + 1 clocks after the pin goes active
   (pin clock n to o_trip in clock n + F + 3), outside blanking.
2. A pulse of F - 1 clocks never trips; a pulse of F clocks (one clock for
   F = 0) outside blanking always does.
3. Inside a window no pulse trips a blanked channel; a pulse of F clocks that
   starts in the first pin clock after the window (pin clock t + L_w) trips
   it, with the latency of target 1.
4. o_trip never falls while a cause holds; a clear while a cause holds is
   refused.

Properties to prove (each is also a concurrent assertion in the RTL, run in
every simulation):

1. Latency: a cause in clock k gives o_trip high in clock k+1; and, from the
   pin, F consecutive synchronized samples (one for F = 0) active and outside
   blanking on an enabled channel, with its configuration unchanged, give
   o_trip high within 2 + F + 1 clocks of the first pin clock.
2. o_trip never rises without a cause: o_trip low in clock k and high in
   k+1 only if any_cause in clock k.
3. o_trip never falls while a cause holds: any_cause in clock k gives o_trip
   high in clock k+1.
4. A clear while a cause holds changes nothing: a refused clear leaves the
   latched flag set if it was set, the cycle-by-cycle flag set unless i_cycle
   came, the sticky causes, the first cause (if set) and the count as they
   were, and o_trip high.
5. Exactly one ACK or ERR per strobe: ACK and ERR never together, none
   without a request in the clock before, never two clocks in a row, and every
   request answered in the next clock unless the master drops the strobe.

Further invariants, asserted in the modules: o_trip = LATCHED or CBC;
o_irq = OR of (CAUSE and IRQ_EN); a sticky cause bit falls only on an
accepted clear; FIRST changes only from 0 or on an accepted clear; the count
never wraps; the filter's run counter never exceeds 255 and is 0 while held;
hold[w] is high exactly when rem_r[w] was non-zero in the clock before.

Test plan: cover points
-----------------------

================ =============================================================
group            bins
================ =============================================================
filter           a trip on each channel at F = 0, 1, 2 and 255; a pulse of
                 F - 1 clocks at F = 2 and 255 (no trip)
blanking         each window opened; a window restarted while open; a pulse
                 inside a window on a blanked channel; a pulse starting in
                 the first pin clock after a window; a channel not blanked
                 while a window it does not mask is open
mode             latched trip; cycle-by-cycle trip; cycle-by-cycle ended at
                 i_cycle; i_cycle while the cause holds; i_ext in each mode;
                 force
clear            accepted; refused by a channel, by i_ext, by a force in the
                 same write; accepted while the cycle-by-cycle flag is set
status           each sticky cause bit; each first-cause code; trip count
                 saturated; count clear with a rise in the same clock; o_irq
                 rising and falling for each cause
bus              ERR: unmapped offset, RO write, CTRL / CH_CFG / BLANK_LEN
                 write while tripped; a partial-lane write
reset            reset while tripped; reset with a window open
================ =============================================================
