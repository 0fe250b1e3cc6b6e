======================================
hb_bridge: host-bus to Wishbone bridge
======================================

hb_bridge is the slave side of the motor-drive host bus that ribbon-trace
watches. Each host-bus cycle of the controller CPU becomes one Wishbone B4
classic access (32-bit master, single reads and writes, no bursts) to the PWM
and current-sense registers. Writes can be posted. A Wishbone error or a
target that never answers never hangs the host: every host cycle ends within
a stated number of clocks, and the fault is kept in a sticky error status with
an interrupt.

It is a block of its own: top module ``hb_bridge``, unit prefix ``hb_``,
package ``hb_pkg``, file list ``rtl/hb_bridge.f``. It uses nothing of
ribbon-trace's RTL. The bus is the one of the KS8695PX host-bus BFM (reference
document, state machine ``ibcsm``), as described in doc/spec.rst, sections
Pins and Bus phase model.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                   ┌──────────────────────────── hb_bridge ─────────────────────────────┐
   i_hb_cs_n  ───► │ hb_host                  hb_wbuf                 hb_wb_master       │
   i_hb_rd_n  ───► │ (pin registers,  request (request queue:  head   (CYC/STB FSM,      │ ──► o_wb_cyc/stb/we
   i_hb_wr_n  ───► │  cycle detect,  ───────► posted writes,  ──────► timeout counter)   │ ──► o_wb_adr/sel/dat
   i_hb_addr  ───► │  lane steering,  accept   the read or     pop    │                  │ ◄── i_wb_dat/ack/err
   i_hb_data  ───► │  rdy_n, read    ◄─────── non-posted     ◄──────  │                  │ ◄── i_wb_timeout
   o_hb_rdy_n ◄─── │  data, oe)               write waited on)        │ answer           │
   o_hb_data  ◄─── │      ▲ answer (read data, fail) ◄────────────────┤                  │
   o_hb_data_oe ◄─ │      │                                           ▼                  │
                   │      └── bad host cycle ──────────────────────► hb_err             │ ──► o_err_cause/addr
                   │                                        (sticky causes, first       │ ──► o_bad_cycles
                   │                                         address, count, irq)       │ ──► o_irq
                   └────────────────────────────────────────────────────────────────────┘ ◄── i_err_clr

Units
-----

============== =================================================================
unit           job
============== =================================================================
hb_pkg         types (request, FSM states), error-cause bit positions,
               parameter limits, the timeout's effective value
hb_host        host-side unit: one register stage on every host pin, cycle
               detect and classification (read, write, bad), byte address and
               lane steering, the request to the queue, rdy_n, the read-data
               register, the data output enable
hb_wbuf        posted-write buffer: the bridge's one request queue, in host
               order; holds each request until its Wishbone access ends
hb_wb_master   Wishbone B4 classic master FSM: one access per request, CYC and
               STB held until ACK, ERR or the no-answer timeout
hb_err         error unit: sticky cause bits, the first error's address, the
               bad-cycle count, o_irq, the clear
hb_bridge      top: parameter checks, wiring, and the block-level assertions
============== =================================================================

Parameters
==========

========== ================= ============= ===========================================
name       range             default       meaning
========== ================= ============= ===========================================
DATA_W     8, 16, 32         16            host data width
ADDR_W     1 to 16           4             host word-address width
WB_BASE    4-byte aligned    32'h0000_0000 Wishbone byte address of host byte 0
WBUF_DEPTH 0 to 8            2             posted writes the buffer holds; 0: writes
                                           are not posted
ERR_VALUE  any 32-bit value  32'hDEAD_BEEF read data returned for a failed read
========== ================= ============= ===========================================

Out-of-range values stop elaboration with ``$fatal`` and a message naming the
parameter (WB_BASE: bits 1:0 not zero).

Derived values:

=========== ==================================== ====================
name        value                                at the defaults
=========== ==================================== ====================
LANES       DATA_W / 8                           2
ENTRIES     WBUF_DEPTH, or 1 if WBUF_DEPTH is 0  2
T_eff       i_wb_timeout, or 256 if it is 0      256 (input at 0)
=========== ==================================== ====================

Pins
====

=============== ===== ======== ===========================================================
port            dir   width    meaning
=============== ===== ======== ===========================================================
i_clk           in    1        50 MHz clock, host bus and Wishbone
i_rst_n         in    1        synchronous reset, active low
i_hb_cs_n       in    1        chip select, active low
i_hb_rd_n       in    1        read strobe, active low
i_hb_wr_n       in    LANES    write strobe per byte lane, active low (wr_n[i]: lane i,
                               host data bits 8i+7:8i)
i_hb_addr       in    ADDR_W   host word address
i_hb_data       in    DATA_W   host write data
o_hb_rdy_n      out   1        ready, active low; high is a wait state; registered
o_hb_data       out   DATA_W   read data; registered
o_hb_data_oe    out   1        read-data output enable for the pad (no tristate inside)
o_wb_cyc        out   1        Wishbone cycle; registered
o_wb_stb        out   1        Wishbone strobe, equal to o_wb_cyc
o_wb_we         out   1        Wishbone write enable
o_wb_adr        out   30       Wishbone byte address bits 31:2
o_wb_sel        out   4        Wishbone byte selects
o_wb_dat        out   32       Wishbone write data
i_wb_dat        in    32       Wishbone read data
i_wb_ack        in    1        Wishbone acknowledge
i_wb_err        in    1        Wishbone error
i_wb_timeout    in    8        wait clocks an access is given for ACK or ERR; 0 means 256
o_err_cause     out   4        sticky causes: [0] write ERR, [1] read ERR, [2] no answer
                               (timeout), [3] bad host cycle; registered
o_err_addr      out   32       Wishbone byte address of the first error since the last
                               clear; registered
o_bad_cycles    out   16       bad host cycles since the last clear, saturating at 65535;
                               registered
o_irq           out   1        interrupt, level: any cause bit set; registered
i_err_clr       in    1        one-clock pulse: clears causes, address and count
=============== ===== ======== ===========================================================

No port is added to this list. o_wb_we, o_wb_adr, o_wb_sel and o_wb_dat show
the queue's head entry (entry flops through the head multiplexer, no logic
from inputs): they are meaningful only while o_wb_cyc is high, and may be
unknown after reset until the first request.

Clock and reset
===============

One clock, ``i_clk``, 50 MHz, for the host bus and Wishbone. The host pins are
synchronous to it and are registered once, with no synchronizer.

``i_rst_n`` is synchronous and active low. It resets the control state: the
chip-select and strobe pin registers (to inactive), the host-unit and master
FSMs, the queue's pointers and count, the timeout counter, rdy_n (high), the
error causes, address, count and o_irq. Data registers are not reset: the
address and data pin registers, the queue entries, the read-data register
(o_hb_data). In the clock after reset is released the bridge is idle: no
access, o_wb_cyc low, o_hb_rdy_n high, status clear.

Clock numbering below: *sample n* is the value of the pins at clock edge n,
held in the pin registers during *clock n* (the period after edge n).
Registered outputs "in clock n" are the values loaded at edge n. The host
sees an output of clock n at edge n+1.

A strobe already active when reset is released is decoded as a cycle whose
first strobe sample is the first sample after reset (the pin registers hold
inactive values during reset).

The units' combinational outputs are not gated by reset: in a clock with
``i_rst_n`` low, a request offered or a bad-cycle pulse of the host unit
reaches the queue and the error unit, which reset at the same edge, so it is
dropped.

Host side
=========

Pin registers
-------------

Every host input pin is registered once. Active-low pins are inverted after
the register: ``cs``, ``rd``, ``wr[LANES-1:0]``, and ``strobe`` = ``rd`` or
any ``wr``. Chip select and strobes reset to inactive; address and data are
not reset.

Host cycle
----------

A *strobe* is a run of consecutive samples with ``strobe`` active; a *host
cycle* is one strobe. The bridge decodes a host cycle from its *first strobe
sample*, sample k, seen in clock k:

=============================================== ==========================================
first strobe sample                             the cycle is
=============================================== ==========================================
``cs`` inactive                                 bad (strobe without chip select)
``rd`` and any ``wr`` active                    bad (read and write together)
``cs``, ``rd``, no ``wr``                       read
``cs``, one or more ``wr``, no ``rd``           write, lanes = the ``wr`` lanes active
=============================================== ==========================================

Address, write data and write lanes are taken from the first strobe sample;
later samples of the same strobe are looked at only for the strobe's end.
Chip select without a strobe is not a cycle and does nothing.

What the bridge needs from the host (the bus's own rules):

- address, write data and all write lanes valid at the first strobe sample
  and held to the end of the strobe (the BFM drives them from address setup);
- at least one sample with no strobe between two strobes (strobe, gap, strobe
  is the fastest rate; it is served without loss);
- the host holds its strobe until it has seen ready (rdy_n low) for as many
  strobe clocks as it needs; such a host samples valid read data. A host with
  a fixed strobe length, like the BFM's state machine ``ibcsm`` (each strobe
  exactly three clocks, stall_1 to stall_3, read data taken on entering
  stall_3, before the bridge's earliest ready; it never reads rdy_n),
  abandons every read and gets stale data.

A strobe that ends before rdy_n is released (a host that does not honour
rdy_n) *abandons* its cycle: the request already made still runs on Wishbone
and its errors are recorded; read data is loaded into o_hb_data but the host
never sees a ready for it; a write that had not been accepted is still
accepted (and performed) when the queue has room. The host unit takes no new
cycle until the abandoned request is done (read, non-posted write) or
accepted (posted write); a strobe that begins meanwhile is decoded from its
sample of the first clock the host unit is back in IDLE (its class, lanes,
address and data all from that sample), and a strobe that begins and ends
meanwhile is not taken at all: no access, no bad-cycle count, no ready.

Host-unit FSM
-------------

::

            strobe & bad                            !strobe
     ┌──────────────────────────────────────────► READY ─────────┐
     │                            accepted & posted ▲  ▲ answer  │
   IDLE ── strobe & good ──► (offer request) ───────┘  │         │
     ▲       │ not accepted          │ accepted, read or          │
     │       ▼                       │ non-posted write           │
     │     ISSUE ── accepted ───────►└──────► WAIT ───────────────┘
     │                                          │
     └──── answer / accept, strobe already gone ┘        (READY ──► IDLE on !strobe)

=========== ======================================================================
state       per clock
=========== ======================================================================
IDLE        ``strobe``: first strobe sample. Bad: pulse *bad* to the error unit,
            go READY. Good: offer the request to the queue in this clock; if
            accepted, go READY (posted write) or WAIT (read, non-posted write),
            else go ISSUE. The request is also kept in a command register.
ISSUE       offer the kept request; on accept as in IDLE.
WAIT        on the answer for this request: load the read-data register (read),
            go READY.
READY       rdy_n released while the strobe lasts; ``!strobe``: go IDLE.
=========== ======================================================================

In ISSUE and WAIT a sample with ``strobe`` inactive marks the cycle abandoned:
on accept (posted) or answer the unit then goes to IDLE, not READY.

rdy_n
-----

``o_hb_rdy_n`` is a register. It is low in clock n if and only if the host
unit is in READY in clock n and sample n has the strobe active. Its next value
is taken from the host-unit FSM's next state and the strobe *pins* (not their
registers): so rdy_n is back at wait in the clock after the last strobe
sample, and a strobe that follows after a one-sample gap sees a wait state
at its first sample.

Consequences:

- rdy_n rests high between cycles and after reset;
- rdy_n is high at the first strobe sample of every cycle and stays high until
  the request is accepted (posted write), answered (read, non-posted write)
  or found bad;
- once low it stays low until the strobe ends; the host sees it low at the
  sample that first shows the strobe inactive and high from the next one.

Read data and output enable
---------------------------

``o_hb_data`` is the read-data register. It is loaded only with a read's
answer, in the clock rdy_n is released, and is therefore held from the release
of rdy_n until the strobe ends (and after, until the next read's answer). It
is a data register and is not reset: a reset in the answer's clock keeps rdy_n
high but still loads the answer.

- ACK: the addressed lanes of ``i_wb_dat`` (lane steering below);
- ERR or no answer: ``ERR_VALUE[DATA_W-1:0]``.

``o_hb_data_oe`` = chip select and read strobe active and every write strobe
inactive, *at the pins*, combinational: it follows the pins with no clock of
delay, so the bridge never drives the data pins in a clock where the host may
drive them. It is the block's only path from an input to an output. During
the wait states of a read o_hb_data is stale; the host ignores it.

Request queue (hb_wbuf)
=======================

The posted-write buffer is the bridge's one request queue: a FIFO of ENTRIES
entries, each holding WE, the 32-bit Wishbone byte address, SEL and the write
data. Every good host cycle pushes one request; the Wishbone master executes
the head; the head is popped in the clock its access ends (ACK, ERR or
timeout). So the queue holds every request from its accept to the end of its
access, and its count is the number of requests not yet finished.

A request offered in clock n is accepted in clock n if the count is below
ENTRIES. An entry freed by an access that ends in clock t is free from clock
t+1 (so the Wishbone answer never reaches the entries' write enables).

- WBUF_DEPTH 1 to 8: writes are posted. A write is accepted as above and the
  host is released in the next clock, whether or not its access has started.
  At most WBUF_DEPTH posted writes are unfinished at any time. A read takes an
  entry too: with the queue full of posted writes it waits for one to end.
- WBUF_DEPTH 0: nothing is posted. The queue has one entry; a write is handled
  like a read (the host waits for the answer).

Order: requests run on Wishbone in the order they were accepted, one at a
time, with no reordering, merging or dropping. A read therefore waits until
every posted write accepted before it has ended. At most one request the host
waits on (a read or a non-posted write) is in the queue, and it is the last
entry.

Wishbone master (hb_wb_master)
==============================

States IDLE (o_wb_cyc low) and ACCESS (o_wb_cyc and o_wb_stb high).

- IDLE, with the queue not empty or a request accepted in this clock: go
  ACCESS. The access shows the head entry (which is the request just accepted
  when the queue was empty). Latch ``i_wb_timeout`` of this clock (the clock
  before o_wb_cyc rises); clear the wait counter.
- ACCESS, per clock: ERR (with or without ACK): the access ends with ERR.
  ACK alone: it ends with ACK (read data is ``i_wb_dat`` of this clock).
  Neither, and the wait counter equals the latched T_eff: it ends by timeout.
  Neither, otherwise: wait counter + 1.
- An access that ends goes IDLE: o_wb_cyc is low for at least one clock
  between two accesses. An ACK or ERR while o_wb_cyc is low is ignored.

So an access has o_wb_cyc high for 1 to T_eff + 1 clocks: the target may
answer in any of them; a target that answers in the first access clock has
zero wait states. ``i_wb_timeout`` is taken in the clock before o_wb_cyc
rises; 0 means 256 wait clocks, the longest (never "no timeout"). o_wb_we, o_wb_adr,
o_wb_sel and o_wb_dat are stable while o_wb_cyc is high.

The answer goes to the host unit when the ended request is the one it waits
on (a read, or a write with WBUF_DEPTH 0): *fail* = ERR or timeout, and the
read data. Every ended access goes to the error unit.

Address and lane steering
=========================

Host byte address ``hba`` = ``i_hb_addr`` x LANES. Wishbone byte address
``badr`` = WB_BASE + hba (modulo 2^32); ``o_wb_adr`` = badr[31:2]. Since
WB_BASE is 4-byte aligned, the lane offset ``off`` = badr[1:0] = hba[1:0].

====== ========================= ============================ =============== ===========================
DATA_W off = badr[1:0]            o_wb_sel, write              o_wb_sel, read  read data to the host
====== ========================= ============================ =============== ===========================
32     0                         {wr[3], wr[2], wr[1], wr[0]} 4'b1111         i_wb_dat[31:0]
16     0 (addr[0] = 0)           {2'b00, wr[1], wr[0]}        4'b0011         i_wb_dat[15:0]
16     2 (addr[0] = 1)           {wr[1], wr[0], 2'b00}        4'b1100         i_wb_dat[31:16]
8      addr[1:0] (0 to 3)        4'b0001 << off               4'b0001 << off  i_wb_dat[8 off + 7 : 8 off]
====== ========================= ============================ =============== ===========================

(``wr`` is the active-high lane set of the first strobe sample; at DATA_W 8
and ADDR_W 1, off is 0 or 1.) ``o_wb_dat`` is the host write data repeated
across the word: {4 copies} at DATA_W 8, {2 copies} at 16, as is at 32. For a
read o_wb_dat is don't-care (the queue entry's data field is not defined) and
o_wb_we is low.

Errors and interrupt (hb_err)
=============================

Events, each in the clock it happens:

========= ================================================================== ============
cause bit event                                                              address
========= ================================================================== ============
[0]       a write access ended with ERR (posted or not)                      its badr
[1]       a read access ended with ERR                                       its badr
[2]       an access (read or write) ended by timeout                         its badr
[3]       a bad host cycle (first strobe sample)                             WB_BASE +
                                                                             hba of that
                                                                             sample
========= ================================================================== ============

In the clock after an event (registers loaded at the next edge):

- its cause bit is set and stays set until a clear;
- if no cause bit was set (status clear, or cleared in the same clock), its
  address is loaded into o_err_addr; later errors leave o_err_addr alone. If
  an access event and a bad cycle happen in the same clock, the access's
  address is taken (its host cycle is the older one);
- a bad cycle adds 1 to o_bad_cycles, which stops at 65535;
- o_irq is high when any cause bit is set, in the same clocks as the causes.

``i_err_clr`` high in clock n clears causes, address (to 0) and count in clock
n+1; events of clock n are recorded after the clear, so none is lost. After
reset the status is clear.

A failed posted write is reported only in the status; its host cycle ended
normally. A failed read also returns ERR_VALUE's low DATA_W bits to the host.

Unit interfaces
===============

The units' ports, for the unit benches. ``hb_req_t`` (hb_pkg) is a packed
struct, most significant first: ``we`` (1), ``badr`` (32, Wishbone byte
address), ``sel`` (4), ``dat`` (32). All units have ``i_clk`` and ``i_rst_n``.

hb_host #(DATA_W, ADDR_W, WB_BASE, POSTED, ERR_VALUE); POSTED = (WBUF_DEPTH
!= 0):

============== ===== ========= ==================================================
port           dir   width     meaning
============== ===== ========= ==================================================
i_hb_*, o_hb_* -     -         the host pins of the top, as above
o_req_valid    out   1         a request is offered (IDLE at a good first strobe
                               sample, or ISSUE)
o_req          out   hb_req_t  the request: steered SEL and data, byte address
i_req_ready    in    1         the queue accepts the offered request this clock
i_end          in    1         an access ends this clock
i_end_we       in    1         the ending access is a write
i_end_fail     in    1         it ended with ERR or by timeout
i_end_dat      in    32        i_wb_dat of this clock
o_bad          out   1         bad host cycle: one clock, at its first strobe sample
o_bad_badr     out   32        WB_BASE + hba of that sample
============== ===== ========= ==================================================

The host unit takes ``i_end`` as its answer in WAIT when ``i_end_we`` is low
or POSTED is 0 (the only request it can wait on).

hb_wbuf #(ENTRIES):

============== ===== ========= ==================================================
port           dir   width     meaning
============== ===== ========= ==================================================
i_in_valid     in    1         request offered
i_in_req       in    hb_req_t  the request
o_in_ready     out   1         count < ENTRIES (push on valid and ready)
o_head         out   hb_req_t  the oldest entry (undefined when empty)
o_count        out   4         entries held, 0 to ENTRIES
o_next_valid   out   1         the queue holds a request in the next clock (count
                               after this clock's push and pop is not 0)
i_pop          in    1         the head's access ends this clock
============== ===== ========= ==================================================

hb_wb_master:

============== ===== ========= ==================================================
port           dir   width     meaning
============== ===== ========= ==================================================
i_start        in    1         o_next_valid of the queue
i_head         in    hb_req_t  the queue head
o_wb_*, i_wb_* -     -         the Wishbone pins and i_wb_timeout of the top
o_end          out   1         the access ends this clock (ACK, ERR or timeout)
o_end_err      out   1         it ends with ERR (i_wb_err, with or without ACK)
o_end_tmo      out   1         it ends by timeout
============== ===== ========= ==================================================

o_wb_we, o_wb_adr (= badr[31:2]), o_wb_sel and o_wb_dat are the head's fields.
In IDLE the master goes ACCESS when i_start is high.

hb_err:

============== ===== ========= ==================================================
port           dir   width     meaning
============== ===== ========= ==================================================
i_end          in    1         an access ends this clock
i_end_we       in    1         it is a write
i_end_err      in    1         it ended with ERR
i_end_tmo      in    1         it ended by timeout
i_end_badr     in    32        its byte address
i_bad          in    1         bad host cycle this clock
i_bad_badr     in    32        its byte address
i_clr          in    1         i_err_clr
o_cause        out   4         o_err_cause
o_addr         out   32        o_err_addr
o_bad_cycles   out   16        o_bad_cycles
o_irq          out   1         o_irq
============== ===== ========= ==================================================

The top wires: queue push from the host's request, queue pop = o_end, master
i_start = o_next_valid and i_head = o_head; the host's and the error unit's
end inputs from the master's o_end, o_end_err, o_end_tmo and the head's we and
badr (fail = err or tmo); the error unit's bad inputs from the host.

Timing
======

Columns are clocks. Pin rows are the samples (sample n in column n); output
rows are the values in clock n; ``seen`` is rdy_n as the host samples it at
edge n (the value of clock n-1), on strobe samples: ``w`` wait, ``r`` ready.
The host holds its strobe until it has seen ready for 3 strobe clocks; the
bridge is idle at the start.

Read, target with zero wait states (ACK in the first access clock)
------------------------------------------------------------------

::

   clock          k-1   k     k+1   k+2   k+3   k+4   k+5   k+6   k+7
   cs_n  (pin)     0    0     0     0     0     0     0     1     1
   rd_n  (pin)     1    0     0     0     0     0     0     1     1
   host unit      IDLE  IDLE  WAIT  READY READY READY READY READY IDLE
   o_wb_cyc/stb    0    0     1     0     0     0     0     0     0
   o_wb_adr/sel    -    -     A/S   -
   i_wb_ack        0    0     1     0
   i_wb_dat        -    -     D     -
   o_hb_rdy_n      1    1     1     0     0     0     0     1     1
   o_hb_data       -    -     -     d     d     d     d     d     d
   seen                 w     w     w     r     r     r     -     -

The strobe is seen in clock k; the access runs in clock k+1; rdy_n is low
from clock k+2; samples k to k+2 are wait states (3); the host takes the data
at sample k+5. With a target that has w wait states, the ACK is in clock
k+1+w and the host sees 3 + w wait states.

Posted write (WBUF_DEPTH >= 1, queue not full), target with one wait state
--------------------------------------------------------------------------

::

   clock          k-1   k     k+1   k+2   k+3   k+4   k+5   k+6
   cs_n  (pin)     0    0     0     0     0     0     0     1
   wr_n  (pin)     1    0     0     0     0     0     1     1
   host unit      IDLE  IDLE  READY READY READY READY READY IDLE
   o_hb_rdy_n      1    1     0     0     0     0     1     1
   seen                 w     w     r     r     r     -     -
   o_wb_cyc/stb    0    0     1     1     0     0     0     0
   o_wb_we         -    -     1     1     -
   i_wb_ack        0    0     0     1     0

The write is accepted in clock k (pushed at edge k+1) and the access starts in
clock k+1, in the same clock as rdy_n is released; 2 wait states whatever the
target does. With the queue full, the accept waits for the clock after the
head's access ends.

Non-posted write (WBUF_DEPTH = 0), target with one wait state
--------------------------------------------------------------

::

   clock          k-1   k     k+1   k+2   k+3   k+4   k+5   k+6   k+7   k+8
   cs_n  (pin)     0    0     0     0     0     0     0     0     1     1
   wr_n  (pin)     1    0     0     0     0     0     0     0     1     1
   host unit      IDLE  IDLE  WAIT  WAIT  READY READY READY READY READY IDLE
   o_wb_cyc/stb    0    0     1     1     0     0     0     0     0     0
   o_wb_we         -    -     1     1     -
   i_wb_ack        0    0     0     1     0
   o_hb_rdy_n      1    1     1     1     0     0     0     0     1     1
   seen                 w     w     w     w     r     r     r     -     -

4 wait states (3 + w, w = 1).

Timeout (read, no answer)
-------------------------

o_wb_cyc is high in clocks k+1 to k+1+T_eff; the access ends by timeout in
clock k+1+T_eff; o_wb_cyc is low from k+2+T_eff; rdy_n is low from k+2+T_eff
with o_hb_data = ERR_VALUE[DATA_W-1:0]; o_err_cause[2] and o_irq are set in
clock k+2+T_eff. The host sees 3 + T_eff wait states.

Latencies
=========

In clocks, for a bridge that is idle with an empty queue unless stated; w is
the target's wait states (ACK or ERR in access clock w + 1).

================================================= ====================================
from                                              to
================================================= ====================================
first strobe sample at edge k                     seen in clock k
strobe seen in clock k (queue has room)           request accepted in clock k
request accepted in clock k, master idle          o_wb_cyc high in clock k+1
posted write or bad cycle seen in clock k         rdy_n low in clock k+1: 2 wait states
read or non-posted write seen in clock k          ACK/ERR in k+1+w, rdy_n low in
                                                  k+2+w: 3 + w wait states
access ends (ACK, ERR, timeout) in clock t        o_wb_cyc low in t+1; next access
                                                  at t+2 at the earliest
no answer: access start in clock s                timeout in clock s + T_eff
event (access end or bad cycle) in clock t        cause, address, count, o_irq in t+1
i_err_clr in clock n                              status clear in n+1
last strobe sample at edge m                      rdy_n high in clock m+1; host unit
                                                  IDLE in m+2
pins                                              o_hb_data_oe: combinational, 0 clocks
================================================= ====================================

Bound on a host cycle
=====================

Let N be the number of requests in the queue (unfinished accesses) in the
clock the cycle's first strobe sample is seen, and T_eff the effective timeout
(with i_wb_timeout constant; if it changes, its largest effective value since
reset). Every host cycle has at most

   W_max = (N + 1) x (T_eff + 2) + 1

strobe samples with rdy_n high (wait states), after which rdy_n is low until
the strobe ends. Each access ahead takes at most T_eff + 1 clocks of CYC and
one clock of CYC low; the cycle's own request then takes the same, and rdy_n
follows one clock after its end. The bound is reached by a read behind N
writes whose targets all time out, or (N = 0) by a single read or non-posted
write that times out: 3 + T_eff.

For a host that holds each strobe until ready, N <= WBUF_DEPTH (posted
writes), and the worst case is (WBUF_DEPTH + 1) x (T_eff + 2) + 1: at the
defaults with i_wb_timeout 0, 3 x 258 + 1 = 775 wait states. A posted write or
a bad cycle with room in the queue has exactly 2.

After an abandoned cycle (a strobe that ended before ready), N also counts the
abandoned request while it is unfinished: in the queue, or still held by the
host unit (ISSUE) because the queue was full. Then N <= ENTRIES + 1.

Verification
============

The block's tests and reference model are written from this document, not
from the RTL: unit benches for hb_host, hb_wbuf, hb_wb_master and hb_err, and
a top-level bench with a host model after the KS8695PX host-bus BFM (counting
only ready strobe clocks), a Wishbone target model with programmable wait
states, ERR and no-answer, and a reference model predicting every Wishbone
access (order, WE, address, SEL, data), every host wait-state count and read
datum, and the error status, count and o_irq after every clock.

Properties to prove (each is also a concurrent assertion in its module, run
in every simulation):

1. One Wishbone access per host cycle and none outside one: every good host
   cycle's request is accepted exactly once and gives exactly one access
   (one rise of o_wb_cyc); a bad cycle gives none; no access starts without
   an accepted request (accepted - started = queue count - o_wb_cyc, always).
2. rdy_n is never released before a read's answer (or a non-posted write's):
   o_hb_rdy_n low implies the host unit is in READY with the strobe sampled
   active, and READY is entered from WAIT only in a clock with the answer.
3. Every host cycle ends within the bound: the wait states of a strobe are at
   most W_max, with N taken at its first strobe sample as in Bound on a host
   cycle.
4. o_wb_cyc and o_wb_stb are equal, and are held until ACK, ERR or the
   timeout; they drop in the clock after the access ends; the access's WE,
   address, SEL and data are stable while they are high; an access never
   lasts more than T_eff + 1 clocks.

Further invariants, asserted in the modules:

- the queue count is at most ENTRIES, never pushed when full,
  never popped when empty; at most one non-posted request in it, the last;
- rdy_n high in every clock the strobe is not sampled active; o_hb_data
  stable while the host unit stays in READY; o_hb_data_oe exactly the pin
  expression;
- the host unit offers a request only at a good first strobe sample (IDLE)
  or in ISSUE, and holds it unchanged until accepted;
- cause bits only set by an event or cleared by i_err_clr; o_irq = any cause
  bit; o_bad_cycles never wraps; o_err_addr changes only when loading the
  first error or clearing.

Lint and elaboration sets: default; narrowest DATA_W 8, ADDR_W 1,
WBUF_DEPTH 0; widest DATA_W 32, ADDR_W 16, WBUF_DEPTH 8.

The proofs run at four sets (DATA_W, ADDR_W, WBUF_DEPTH): the default
(16, 4, 2), the widest (32, 16, 8), DATA_W 8 posted (8, 2, 2) and the
narrowest with writes not posted (8, 1, 0), with i_wb_timeout free (any value,
changing in any clock) and a host that holds each strobe until it sees ready.
They are k-inductions: invariants tie the wrapper's observers to the units'
state and are proven with the properties. They run again with any host (a
strobe may end at any clock): property 1 over the cycles the bridge takes,
an abandoned cycle's request performed once before the next cycle is taken,
and N counting a request still held in ISSUE. A cover run at the same sets shows
that the environment reaches a read released, a timeout, a full queue, a
timeout input that changes during an access and a host cycle of exactly
W_max wait states.

Mutants: 30 one-line faults of the block's own, drawn once with shuf across
its units, 15 in control and 15 in datapath, each with the test that must
catch it (``make mutants``, with ribbon-trace's).

Release checks: ``make pnr PNR_BLOCK=hb_bridge`` at the default and widest
sets, and ``make gls GLS_BLOCK=hb_bridge``: a random round of the top-level
bench on the synthesized netlist, and the netlist started from unknown
values in Icarus, known on every reset or control output from the last reset
clock on.

Test plan: cover points
-----------------------

Cover points of the top-level bench, bound into every hb_bridge there and
counted by ``make coverage`` over all hb_bridge tests:

================ =============================================================
group            bins
================ =============================================================
host cycle       read; write of one lane; write of all lanes; strobe without
                 chip select; read and write strobes together
lane offset      each byte offset of the host address in the word (0 to 3 at
                 DATA_W 8, 0 and 2 at DATA_W 16, 0 at DATA_W 32)
host-unit FSM    each state; IDLE to ISSUE, WAIT and READY (good posted write,
                 and bad cycle); ISSUE to WAIT, READY and IDLE; WAIT to READY
                 and IDLE; READY to IDLE
queue            each count from 0 to ENTRIES; full with a posted write offered;
                 a read offered behind posted writes
access end       ACK with no wait clock; ACK after wait clocks; ERR on a read;
                 ERR on a write; ACK and ERR together; timeout on a read;
                 timeout on a write; timeout with i_wb_timeout 0 (256 clocks)
error status     each cause bit set; first address from an access; first
                 address from a bad cycle; an access error and a bad cycle in
                 one clock; a clear in the clock of an event; o_irq rising and
                 falling; o_bad_cycles saturated
ready            a read released with zero and with more than two wait states;
                 an abandoned cycle (strobe ended before ready)
reset            reset while the host unit is in WAIT; reset while CYC is high
================ =============================================================
