====================================
ud_port: UART debug port to Wishbone
====================================

ud_port lets a PC read and write any Wishbone register of the drive with no
CPU running. A UART (8N1, LSB first, no flow control) carries binary command
frames into the port; the port runs them as Wishbone B4 classic accesses
(32-bit master, one access at a time) and sends one response frame back for
every command. Write data is held in the port until the frame's CRC-8 checks:
a frame with a bad CRC, a framing error, a break, a gap or a lost byte writes
nothing.

It is a block of its own: top module ``ud_port``, unit prefix ``ud_``, package
``ud_pkg``, file list ``rtl/ud_port.f``. It uses the shared synchronizer
``cm_sync_2ff`` and nothing else outside its own files. The default divisor,
139 clocks a bit, is the UART forum post's 115200 baud from 16 MHz (section
"uart_rx": a bit of 139 clocks, the middle sample at 69).

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

              ┌──────────────────────────────── ud_port ──────────────────────────────────┐
              │                                                                            │
   i_rx ────► │ ud_rx            entries      ud_fifo (RX)     ud_cmd                      │
              │ (cm_sync_2ff,  ───────────►   RX_DEPTH x 11 ──► (parser, CRC check,        │
              │  bit timing,   byte, framing  (ud_flop_ram)     write buffer ud_flop_ram,   │
              │  glitch, break, error, gap,                      response builder)          │
              │  gap, overrun)  break, ovr                        │        ▲               │
              │                                                   │ req    │ end, data     │
              │                                                   ▼        │               │
              │                                             ud_wb_master                   │ ──► o_wb_cyc/stb/we
              │                                             (CYC/STB FSM, no-answer        │ ──► o_wb_adr/sel/dat
              │                                              timeout)                      │ ◄── i_wb_dat/ack/err
              │                                                   │                        │
   o_tx ◄──── │ ud_tx  ◄─────────────── ud_fifo (TX) ◄───────────┘ response bytes         │
              │ (8N1 shifter)            TX_DEPTH x 8                                     │
              └────────────────────────────────────────────────────────────────────────────┘

Units
-----

============ =================================================================
unit         job
============ =================================================================
ud_pkg       constants (opcodes, status codes, ID, entry kinds, parameter
             limits), the RX entry and FSM state types, the CRC-8 byte step
ud_rx        receiver: i_rx through cm_sync_2ff, start-edge bit timing, one
             sample a bit, glitch, framing error, break and gap detection,
             overrun marking; one entry per event to the RX FIFO
ud_fifo      synchronous FIFO (count, pointers) over ud_flop_ram; used twice,
             for RX entries and TX bytes
ud_flop_ram  flop storage, one write and one read port, data not reset; the
             FIFOs' storage and the command engine's write buffer
ud_cmd       command engine: parser, write buffer, CRC check, Wishbone burst
             sequencing, response builder and response CRC
ud_wb_master Wishbone B4 classic master: one access per request, CYC and STB
             held until ACK, ERR or the no-answer timeout
ud_tx        transmitter: 8N1, every bit CLK_DIV clocks, frames back to back
ud_port      top: parameter checks, wiring
============ =================================================================

Parameters
==========

========== ======================== ======= ===========================================
name       range                    default meaning
========== ======================== ======= ===========================================
CLK_DIV    16 to 65535              139     clocks per bit, receive and transmit
WR_WORDS   1 to 32                  16      largest write burst, words (write buffer)
RX_DEPTH   4 x WR_WORDS + 10 to 256 80      RX FIFO entries
TX_DEPTH   2 to 64                  32      TX FIFO bytes
WB_TIMEOUT 1 to 65535               256     clocks CYC is held with no answer before
                                            the access ends by timeout
GAP_BITS   2 to 65535               100     idle bit times after a byte that make a gap
========== ======================== ======= ===========================================

Derived values: ``H = floor(CLK_DIV / 2)`` (the sample clock in a bit; 69 at
139, 8 at 16, 8 at 17), ``W = WR_WORDS``, ``T = WB_TIMEOUT``, ``D = CLK_DIV``.

Elaboration stops with ``$fatal`` and a message naming the parameter when a
value is outside its range, or when a relation below fails. The relations are
what make the flow guarantees of section Flow hold; each is checked in
integers exactly as written:

==== ========================================== ==============================================
name check                                      why
==== ========================================== ==============================================
R1   RX_DEPTH >= 4 W + 10                       the RX FIFO holds one whole command of the
                                                largest size (4 W + 8 bytes) and two gap
                                                entries while the command before it is run
                                                and answered
R2   10 (T + 8) <= 388 D                        one word's Wishbone access at the full timeout
                                                plus the engine's clocks around it (at most
                                                T + 8) take less than the line time of the
                                                word's four bytes from a sender 3 % fast
                                                (4 x 10 bits x 0.97 x D): reads stream without
                                                a gap and writes are executed faster than they
                                                arrive
R3   4 W + 16 + W (T + 1) <= 10 D TX_DEPTH      the next command (at most 4 W + 10 entries,
                                                one a clock) is parsed and run (W accesses of
                                                at most T clocks and one request clock each)
                                                while a full TX FIFO drains, so that its
                                                response follows the previous one back to back
==== ========================================== ==============================================

At the defaults: R1 80 >= 74, R2 2640 <= 53932, R3 4192 <= 44480. The
defaults meet R1 to R3 at every CLK_DIV of the range (at 16: R2 2640 <= 6208,
R3 4192 <= 5120). WB_TIMEOUT 65535 needs CLK_DIV >= 1690 (R2).

Lint and elaboration sets (Makefile ``ud_port_min_G`` / ``ud_port_max_G``):

======= ==================================================================================
set     values
======= ==================================================================================
default all defaults
min     CLK_DIV 16, WR_WORDS 1, RX_DEPTH 14, TX_DEPTH 2, WB_TIMEOUT 1, GAP_BITS 2
max     CLK_DIV 65535, WR_WORDS 32, RX_DEPTH 256, TX_DEPTH 64, WB_TIMEOUT 65535,
        GAP_BITS 65535
======= ==================================================================================

Pins
====

=========== ===== ===== ==========================================================
port        dir   width meaning
=========== ===== ===== ==========================================================
i_clk       in    1     50 MHz clock
i_rst_n     in    1     synchronous reset, active low
i_rx        in    1     UART receive line, asynchronous, idle high
o_tx        out   1     UART transmit line, idle high; a flop
o_wb_cyc    out   1     Wishbone cycle; a flop
o_wb_stb    out   1     Wishbone strobe, equal to o_wb_cyc
o_wb_we     out   1     write enable; a flop
o_wb_adr    out   30    byte address bits 31:2; flops
o_wb_sel    out   4     byte selects; flops
o_wb_dat    out   32    write data; flops
i_wb_dat    in    32    read data
i_wb_ack    in    1     acknowledge
i_wb_err    in    1     error
=========== ===== ===== ==========================================================

Every output comes straight from a flop. o_wb_we, o_wb_adr, o_wb_sel and
o_wb_dat are loaded when an access starts and hold until the next one starts;
they are data registers (not reset) and are meaningful only while o_wb_cyc is
high. For a read, o_wb_dat is not defined.

Clock and reset
===============

One clock, ``i_clk``. Clock numbering: *sample n* of ``i_rx`` is its value at
clock edge n; a register "in clock n" holds the value loaded at edge n.

``i_rst_n`` is synchronous and active low and resets all control state: the
synchronizer flops (to 1, the idle line), the receiver FSM and counters, the
gap arming and overrun flags, both FIFOs' pointers and counts (empty), the
command engine FSM, its counters and flags, the master FSM and its wait
counter, the transmitter FSM, and o_tx (to 1). Not reset: FIFO and write
buffer storage, the receiver's shift register, the engine's command fields
(address, count, flags, opcode, word register) and the master's address,
SEL, WE and data registers; none of them reaches an output unless a reset
state or count qualifies it.

In the clock after a reset edge: o_tx high, o_wb_cyc and o_wb_stb low, both
FIFOs empty, the receiver idle with no gap armed, the engine idle owing no
response. A frame, response or Wishbone access in progress is dropped with no
response (a reset during a write burst may leave the burst partly written:
the words already acknowledged stay written). A byte being sent is cut short
(o_tx high from the clock after the reset edge). If i_rx is low when reset
ends, the receiver takes it as a start edge (see Receiver).

Line format
===========

8N1, LSB first: a start bit (0), data bits D0 to D7, a stop bit (1). A bit is
CLK_DIV clocks long on o_tx; a frame is 10 CLK_DIV clocks.

Receiver (ud_rx)
================

``i_rx`` goes through ``cm_sync_2ff`` (RESET_VAL 1). Its output ``rx_sync``
in clock n is sample n-1 of the pin; nothing else looks at the pin.

The receiver's FSM states: IDLE, START, DATA, STOP, STOP_LOW, BREAK. Its bit
clock counter ``cnt`` runs 0 to D-1 and its bit index ``b`` 0 to 10 (bit 0 is
the start bit, bits 1 to 8 are D0 to D7, bit 9 the stop bit, "bit 10" is the
break check).

Start edge and sample clocks
----------------------------

The *start edge* is the first clock i in which the receiver is in IDLE and
``rx_sync`` is low (the falling edge of the start bit as seen after the
synchronizer: pin sample i-1 is the first low one). Clock i is clock 0 of bit
0. Every later clock of the frame is clock ``c`` of bit ``b`` with
``i + b D + c``, c = 0 to D-1. Each bit is sampled once, in its clock H:

   bit b is ``rx_sync`` in clock ``i + b D + H``, that is **pin sample
   s + b D + H**, where s = i - 1 is the edge of the first low pin sample.

At CLK_DIV 139: the pin samples s + 69, s + 208, s + 347, ..., s + 9 x 139 + 69
= s + 1320 (the stop bit). A pin value that is right only at those edges and
wrong at every other edge of the bit is received right; the same values one
clock early or late are received wrong. The receiver looks at no pin sample
of a bit other than its sample clock, except where stated below (STOP_LOW and
BREAK look at every clock; IDLE looks at every clock for the next start).

::

   edge / clock        s     s+1   ...   s+H   s+H+1 ...  s+D+H  s+D+H+1 ...
   i_rx (sample n)     0     x           S0    x          D0     x
   meta_r (clock n)    0     x           S0    x          D0     x
   rx_sync (clock n)   1     0 (i)       x     S0 (i+H)   x      D0 (i+D+H)
   receiver state      IDLE  IDLE        START START      DATA   DATA
   cnt (clock n)       -     0           H-1   H          H-1    H
                                               sample b=0        sample b=1

Per bit, in its sample clock:

===== ================================= ===========================================
bit   rx_sync in the sample clock t     action
===== ================================= ===========================================
0     high                              *glitch*: IDLE from clock t+1, nothing
                                        received, no entry
0     low                               go on
1-8   the value                         data bit D(b-1), shifted in
9     high                              good byte: entry BYTE in clock t+1; IDLE
                                        from clock t+1
9     low                               STOP_LOW from clock t+1 (counting goes on)
===== ================================= ===========================================

STOP_LOW, in every clock u: ``rx_sync`` high: *framing error*, entry FE (the
data bits as sampled) in clock u+1, IDLE from u+1. Else, if u is the sample
clock of bit 10 (``i + 10 D + H``, pin sample s + 10 D + H, 10.5 bit times
after the start edge): *break*, entry BREAK in clock u+1, BREAK from u+1, and
the data are dropped. So a line low from the start edge through pin sample
s + 10 D + H, longer than a frame, is a break and gives no FE entry.

BREAK: the first clock v with ``rx_sync`` high: IDLE from v+1 (reception
restarts; the next low is a start edge). One break gives one BREAK entry,
however long the line stays low.

From the stop sample of a good byte on, the receiver is in IDLE: a low in any
later clock is the next start edge (frames back to back: the next start edge
comes about half a bit after the stop sample).

Bit timing is restarted by every start edge, so frame after frame a sender
whose bit time is off by up to 3 % either way is sampled inside each bit: at
bit 9 the sample is 9.5 bit times after the start edge, and a bit of 0.97 D
or 1.03 D spans 8.73 D to 9.70 D or 9.27 D to 10.30 D (plus the one clock of
edge uncertainty). A sender 3 % fast starts its next frame 9.7 D after the
start edge, after the stop sample at 9.5 D.

Gap
---

A *gap* is GAP_BITS x D clocks of IDLE with ``rx_sync`` high after a byte.
Arming: a BYTE or FE entry arms the gap (also when the entry is lost to an
overrun); the GAP entry and a break disarm it; reset disarms it. The count
starts in the first IDLE clock j after the entry's decision (j = t + 1 for a
byte, u + 1 for FE) and restarts in the first IDLE clock after a glitch. If the
gap is armed and ``rx_sync`` is high in clocks j to j + GAP_BITS D - 1 (all in
IDLE), the receiver makes a GAP entry in clock j + GAP_BITS D and disarms. A
start edge in those clocks stops the count (no entry). So there is at most one
GAP entry per idle period, only after bytes, and none after reset or a break.

Entries and overrun
-------------------

Each event gives one RX entry, held one clock in the receiver's output
register (clock t+1 for a decision in clock t) and written into the RX FIFO at
the end of that clock if the FIFO has room (count < RX_DEPTH). An entry is 11
bits: ``{ovr, kind[1:0], data[7:0]}``.

===== ====== ================================================================
kind  name   meaning
===== ====== ================================================================
2'b00 BYTE   a byte with a good stop bit; data = D7..D0
2'b01 FE     framing error (stop bit low, line high again before a break);
             data as sampled
2'b10 GAP    a gap after a byte; data 0
2'b11 BREAK  a break; data 0
===== ====== ================================================================

*Overrun*: an entry offered with the RX FIFO full is lost and the receiver's
overrun flag is set. The next entry written into the FIFO carries ``ovr`` = 1
(one or more entries were lost just before it), and the flag clears when it
is written. An entry that is itself lost keeps the flag set.

Transmitter (ud_tx)
===================

States IDLE and SEND; ``o_tx`` is a flop, high in IDLE and after reset.

- IDLE, TX FIFO not empty in clock p: the transmitter takes (pops) the head
  byte in clock p; o_tx is the start bit in clocks p+1 to p+D, D0 in p+1+D to
  p+2D, ..., D7, and the stop bit in clocks p+1+9D to p+10D.
- In the last clock of the stop bit (p+10D), if the FIFO is not empty, it pops
  the next byte and that byte's start bit begins in clock p+10D+1: frames are
  back to back with no idle bit while bytes are waiting. Otherwise it goes
  IDLE (o_tx stays high).

So every bit on o_tx is exactly CLK_DIV clocks. A byte pushed in clock q into
an empty TX FIFO with the transmitter idle has its start bit from clock q+2.

FIFOs (ud_fifo, ud_flop_ram)
============================

Synchronous FIFO of DEPTH entries (any DEPTH in range, not only powers of
two), storage in ud_flop_ram. ``o_ready`` = count < DEPTH (from the count
register), ``o_valid`` = count > 0; the head entry ``o_data`` is the storage
read at the read pointer (combinational from flops). A push (i_push and
o_ready) in clock n writes at the end of clock n and is visible at the head
from clock n+1 if the FIFO was empty; a pop in clock n removes the head at the
end of clock n; a push and a pop may be in the same clock. An entry freed by a
pop in clock n is free from clock n+1. A push with o_ready low is not taken
(the RX side loses the entry, the engine waits); a pop with o_valid low does
nothing (the engine never does it).

Command frames
==============

All multi-byte fields are little endian (least significant byte first).
Addresses are Wishbone byte addresses.

=========== ======= =================== ===================================================
frame       bytes   layout              fields
=========== ======= =================== ===================================================
read        8       52 F C A0 A1 A2 A3  F flags, C count, A address (A0 = bits 7:0),
                    K                   K CRC-8
write       8 + 4N  57 F C A0 A1 A2 A3  then N words of data, each D0 D1 D2 D3 (D0 = bits
                    data... K           7:0), words in burst order, then K
ping        2       50 K
=========== ======= =================== ===================================================

- Opcode (byte 0): ``0x52`` read, ``0x57`` write, ``0x50`` ping. Any other
  value is a bad command (see Parser).
- Flags F (byte 1): bits 3:0 SEL, the byte selects of every access of the
  burst (o_wb_sel); bit 4 FIXED: 1 = every access at address A (a FIFO
  register), 0 = auto-increment, word k at A + 4k (modulo 2^32); bits 7:5
  reserved, must be 0.
- Count C (byte 2): N - 1, so 0x00 is 1 word and 0xFF is 256 words. A write
  must have N <= WR_WORDS.
- Address A (bytes 3 to 6): bits 1:0 must be 0.
- Write data: 4N bytes; byte j is bits 8(j mod 4)+7 : 8(j mod 4) of word
  floor(j / 4).
- K: CRC-8 over every byte of the frame before it (opcode to the last data
  byte).

A frame whose CRC checks but which breaks a field rule (reserved flag bits
not 0, SEL 0, address bits 1:0 not 0, a write with N > WR_WORDS) is a bad
command; its length is still taken from its header.

CRC-8
-----

CRC-8/ROHC: polynomial x^8 + x^2 + x + 1 (0x07), processed LSB first
(reflected, the line's bit order: right-shift register with 0xE0), init 0xFF,
no final XOR; its check value over the ASCII bytes "123456789" is 0xD0. Per
byte: ``crc ^= byte``, then 8 times ``crc = crc[0] ? (crc >> 1) ^ 0xE0 :
crc >> 1``. The same CRC, over every response byte before it, ends each
response.

Response frames
===============

Every response is ``head, data..., status, index, K``:

================== ============================== ======= ===========================
case               head                           data    index
================== ============================== ======= ===========================
read run           0x52                           4N      the last word accessed
write run          0x57                           none    the last word accessed
ping               0x50                           8       0x00
rejected / aborted 0x45                           none    0x00
================== ============================== ======= ===========================

- Read data: N words, each as four bytes D0 D1 D2 D3 (D0 = i_wb_dat[7:0] of the
  ACK clock), in burst order. When the burst stops at word k (ERR or timeout),
  words k to N-1 are sent as four 0x00 bytes each; no access is made for
  words after k. The host always gets 4N data bytes for a read run.
- Ping data: the ID word ``0x5544_0100`` ("UD", version 1.0: bytes 00 01 44
  55), then WR_WORDS as a 32-bit word (16: bytes 10 00 00 00).
- Index: for a read or write run, the 0-based index of the last word accessed:
  N-1 when all succeeded, else the word that ended with ERR or timeout (words
  before it succeeded). 0x00 otherwise.
- K: CRC-8 over head to index.

Status codes (ud_pkg):

====== ========= ====================================================================
code   name      meaning
====== ========= ====================================================================
0x00   OK        run in full (read, write) or ping
0x01   WB_ERR    the access of word *index* ended with ERR (with or without ACK)
0x02   TIMEOUT   the access of word *index* had no answer within WB_TIMEOUT clocks
0x03   BAD_CRC   the frame's CRC byte did not match; nothing run
0x04   BAD_CMD   unknown opcode, or a field rule broken in a frame whose CRC checks
0x05   FRAMING   a byte of the frame had a framing error
0x06   OVERRUN   one or more bytes of the frame were lost (RX FIFO full)
0x07   BREAK     a break on the line (aborting the frame in progress, if any)
0x08   GAP       a gap inside the frame
====== ========= ====================================================================

Examples (bytes in line order, hex):

========================================================= ========================================
frame                                                     bytes
========================================================= ========================================
ping                                                      50 A3
its response (WR_WORDS 16)                                50 00 01 44 55 10 00 00 00 00 00 72
read 2 words from 0x0000_1000, SEL 1111, auto-increment   52 0F 01 00 10 00 00 D5
its response, data 0x4433_2211, 0x8877_6655, OK           52 11 22 33 44 55 66 77 88 00 01 71
write 0x1234_5678 to 0x0000_2004, SEL 1111                57 0F 00 04 20 00 00 78 56 34 12 1D
its response, OK                                          57 00 00 46
response to a frame with a bad CRC                        45 03 00 1A
response to a break                                       45 07 00 6F
========================================================= ========================================

Command engine (ud_cmd)
=======================

The engine is one FSM. It takes RX entries only in its receive states (IDLE,
HDR, WDATA, CRC, DRAIN): one entry per clock, in every clock the RX FIFO is
not empty (the pop is in the clock the entry is looked at). It never takes an
entry while it runs a command or builds a response: entries that arrive then
(bytes of the next command, gap and break entries) wait in the RX FIFO in
line order and are taken when the engine is back in IDLE. It pushes at most
one response byte a clock, in a response state whose TX FIFO push finds room
(else it waits in that state).

States
------

::

     IDLE ─opcode R/W─► HDR (6 bytes) ─R─► CRC ─good─► WB_REQ ◄────────────┐
      │ │                   └─W─► WDATA (4N) ─┘          │                  │
      │ └─opcode P──────────────────────────► CRC        ▼                  │
      │                                          WB_WAIT ─end─► RSP_HEAD/RSP_DATA (read)
      │                                                   └─end, more words (write)
      │  bad entry in a receive state, bad CRC, bad command
      └───────────────► RSP_HEAD ─► [RSP_DATA] ─► RSP_STATUS ─► RSP_INDEX ─► RSP_CRC ─► IDLE / DRAIN
     DRAIN: drop entries until GAP (─► IDLE) or BREAK (─► BREAK response ─► IDLE)

Entries in receive states
-------------------------

A *good byte* is a BYTE entry with ovr = 0. Any other entry, in a state other
than DRAIN, *aborts*: the engine answers with head 0x45 and the abort status,
then goes to IDLE if the entry is GAP or BREAK, else to DRAIN. The abort
status of an entry is, first match: BREAK if kind is BREAK; OVERRUN if ovr is
1; FRAMING if kind is FE; GAP if kind is GAP.

======== ====================== ===============================================
state    entry taken            action
======== ====================== ===============================================
IDLE     GAP, ovr 0             nothing (stay IDLE)
IDLE     good byte 0x52 / 0x57  frame starts: opcode kept, CRC started; HDR
IDLE     good byte 0x50         frame starts; CRC
IDLE     other good byte        frame starts; BAD_CMD response, then DRAIN
IDLE     any other entry        a one-entry frame: abort
HDR      good byte              flags, count, A0, A1, A2, A3 in turn; after
                                A3: read to CRC, write to WDATA
WDATA    good byte              data byte j (j = 0 to 4N-1); word j/4 is
                                written into the write buffer with its last
                                byte when j/4 < WR_WORDS; after byte 4N-1: CRC
CRC      good byte              the CRC byte: see below
HDR,     any other entry        abort
WDATA,
CRC
DRAIN    GAP (any ovr)          IDLE, no response
DRAIN    BREAK (any ovr)        a one-entry frame: BREAK response, then IDLE
DRAIN    BYTE, FE               dropped
======== ====================== ===============================================

In HDR, WDATA and CRC every good byte except the CRC byte itself goes into
the frame's CRC. DRAIN is the port's way back into step after a frame whose
length it cannot trust (unknown opcode, framing error, lost bytes): the host
sees the response, waits for a gap (or sends a break) and sends again.

CRC byte
--------

Taken in clock c:

1. not equal to the frame's CRC: BAD_CRC response (RSP_HEAD in clock c+1),
   then IDLE (the next byte is a new frame; the length came from the header);
2. equal, a field rule broken: BAD_CMD response, then IDLE;
3. equal and valid: the frame is *checked*. Read and write: WB_REQ in clock
   c+1. Ping: RSP_HEAD in clock c+1.

**No write reaches Wishbone before its frame's CRC has checked**: the write
data of a frame is only in the write buffer until then, the engine requests a
write access only from a checked write frame, and a frame that is aborted,
has a bad CRC or is a bad command requests no access at all. Reads are held
back the same way (a read may have side effects on a FIFO register).

Runs
----

Word k = 0 to N-1 is accessed at address A + 4k (modulo 2^32) with FIXED = 0
and at A with FIXED = 1, with SEL from the flags, WE 1 for a write and 0 for a
read.

- WB_REQ (one clock): requests the access of word k from the master (write:
  data = write buffer word k). WB_WAIT from the next clock.
- WB_WAIT: in the clock the master reports the end:

  - read, ACK: the word register takes i_wb_dat; read, ERR or timeout: status
    WB_ERR / TIMEOUT, index k, the burst is stopped, the word register is 0;
    then RSP_HEAD if k = 0, else RSP_DATA;
  - write, ACK and k < N-1: k + 1, WB_REQ; write, ACK and k = N-1: status OK,
    index N-1, RSP_HEAD; write, ERR or timeout: status, index k, RSP_HEAD.

- RSP_DATA (read): the four bytes of the word register, D0 first, one per push.
  After the fourth: k = N-1: RSP_STATUS (status OK and index N-1 if not
  stopped). Else k + 1 and, if stopped, the next word is 0 and RSP_DATA goes
  on; if not, WB_REQ.
- Ping: RSP_HEAD, then RSP_DATA for the ID word and the WR_WORDS word, then
  status OK, index 0.

So a read response starts with the first word already read, and a write's
response is pushed after its last access. Between two accesses of a write
burst o_wb_cyc is low for exactly one clock (WB_REQ); in a read burst for the
WB_REQ clock and the clocks of the four pushes (five with room in the TX
FIFO).

Every response state (RSP_HEAD, RSP_DATA, RSP_STATUS, RSP_INDEX, RSP_CRC)
pushes one byte in the first clock the TX FIFO has room and goes on in the
next clock. After RSP_CRC: IDLE, or DRAIN for an abort that asks for it.

Exactly one response per frame
------------------------------

A *frame* starts when the engine takes, in IDLE, any entry other than a GAP
with ovr 0, or takes a BREAK in DRAIN. Every frame ends with exactly one
response (the push of its K byte), and no response is sent without a frame:
a frame is either complete (its CRC byte taken) or aborted by the first bad
entry, never both. A break aborts the frame in progress and is the reason of
its single response; a break with no frame in progress is a frame of its own,
so every break is reported exactly once.

Bound after a break or a gap
----------------------------

When the engine takes a GAP or BREAK entry in clock m:

- no frame in progress (IDLE, DRAIN) and GAP: IDLE in clock m+1;
- otherwise: the 4-byte response (0x45, status, 0x00, K) is pushed in the
  next four clocks in which the TX FIFO has room, and the engine is in IDLE in
  the clock after the fourth push: clock m+5 with room, and at the latest
  clock m + 1 + 4 (10 D + 1), since the transmitter frees a place at least
  every 10 D clocks.

The entry reaches the engine after the entries ahead of it in the RX FIFO (in
line order); with the engine in a receive state and the RX FIFO otherwise
empty, an entry made in clock t+1 is taken in clock t+2.

Wishbone master (ud_wb_master)
==============================

States IDLE (o_wb_cyc low) and ACCESS (o_wb_cyc and o_wb_stb high).

- IDLE, request in clock r (engine in WB_REQ): ACCESS from clock r+1, with WE,
  address, SEL and data loaded at the end of clock r; wait counter 0.
- ACCESS, per clock: ERR (with or without ACK): the access ends with ERR. ACK
  alone: it ends with ACK (read data is i_wb_dat of this clock). Neither, with
  the wait counter at T-1: it ends by timeout. Neither, otherwise: wait
  counter + 1.
- An access that ends in clock e goes IDLE: o_wb_cyc low in clock e+1. ACK or
  ERR while o_wb_cyc is low is ignored.

So o_wb_cyc is high for 1 to T clocks per access, one access at a time, never
two back to back; a target that answers in the first CYC clock has zero wait
states; a target that never answers sees CYC high for exactly T clocks.

Flow
====

There is no flow control on the line. Bytes that arrive while the port runs a
command or sends a response are received into the RX FIFO and parsed in line
order when the engine has pushed the last byte of that response into the TX
FIFO. With R1 to R3 met:

1. A host may send a command back to back with the one before, at any time,
   and must have received the response to command k before it starts command
   k+2 (at most one command ahead of the one being answered). Then no entry
   is ever lost, whatever the Wishbone wait states up to the timeout: while
   command k runs and is answered the RX FIFO holds at most command k+1 and
   two GAP entries (R1).
2. Write commands may follow each other back to back without waiting for
   responses: each write runs in less than its own line time (R2), so the RX
   FIFO never holds more than one write and two GAP entries.
3. Within a response, bytes are back to back on o_tx (R2).
4. If command k+1 is complete in the RX FIFO when the engine pushes the last
   byte of response k and the TX FIFO is full then (a response longer than
   the TX FIFO, such as a long read, fills it), response k+1 follows response
   k on o_tx with no idle bit (R3).

A host that breaks rule 1 (many reads ahead) loses entries once the RX FIFO
is full: the frame that lost bytes is answered OVERRUN and the port drains to
the next gap.

Latencies
=========

In clocks, engine in a receive state, FIFOs with room, unless stated.

======================================================== =========================================
from                                                     to
======================================================== =========================================
first low pin sample at edge s                           start edge in clock s+1 (receiver idle)
bit b's sample                                           pin sample s + b D + H, rx_sync in clock
                                                         s + 1 + b D + H
decision in clock t (stop sample, FE, break, gap)        entry in clock t+1, at the RX FIFO head
                                                         in t+2, taken by the engine in t+2
CRC byte of a checked read or write taken in clock c     WB_REQ in c+1, o_wb_cyc high from c+2
                                                         (pin sample of its stop bit + 5)
access ends in clock e, write burst not done             WB_REQ e+1, o_wb_cyc high again at e+2
access of read word 0 ends in clock e                    head pushed in e+1, data bytes e+2 to e+5
last write access ends in clock e                        pushes in e+1 (head) to e+4 (K)
CRC byte bad (or bad command) taken in clock c           pushes in c+1 to c+4, IDLE in c+5
bad entry taken in clock m                               pushes in m+1 to m+4, IDLE/DRAIN in m+5
byte pushed in clock q, transmitter idle, FIFO empty     start bit on o_tx in clock q+2
no answer, access starting in clock r+1                  timeout in clock r+T, o_wb_cyc low r+T+1
======================================================== =========================================

Verification
============

The block's reference model and tests are written from this document, not
from the RTL: unit benches for ud_rx, ud_tx, ud_fifo, ud_cmd and
ud_wb_master, and a top-level bench with a UART line model (bit-time error,
glitch, framing-error and break knobs), a Wishbone memory model (random wait
states, ERR, no answer) and a reference model of the command engine that
predicts every Wishbone access (order, WE, address, SEL, data) and every
response byte. A system test drives ribbon_trace's Wishbone slave from the
port: it arms a capture of host-bus cycles from the host model and reads the
buffer back over the UART, and the records must match the reference.

Properties to prove (each is also a concurrent assertion in its module, run
in every simulation):

1. One Wishbone access at a time: o_wb_cyc equals o_wb_stb; CYC and STB are
   held until ACK, ERR or the timeout and dropped in the clock after the
   access ends; WE, address, SEL and data are stable while CYC is high; CYC is
   never high for more than T clocks; an access starts only on a request.
2. A frame that fails its CRC starts no write: a write access is requested
   only by a checked write frame (CRC byte equal to the frame's CRC); a frame
   aborted, with a bad CRC or a bad command requests no access.
3. Exactly one response per frame: no frame starts while a response is owed,
   every response's K byte is pushed only while one is owed, and in IDLE and
   DRAIN none is owed.
4. The parser is back in IDLE within the bound after a break or a gap: after
   taking a GAP or BREAK entry it is in IDLE after at most four response
   pushes and one clock (clock m+5 with TX room in every clock).

Further invariants, asserted in the modules: FIFO count at most DEPTH, never
pushed when full, never popped when empty; the receiver's counters in range
and its sample taken only in clock H of a bit; at most one entry a clock;
o_tx high in transmitter IDLE; every bit on o_tx CLK_DIV clocks; the engine
pops only in receive states and pushes only in response states.

Targets (each printed as a TARGET line by the top-level bench):

- at CLK_DIV 139 every bit on o_tx is 139 clocks (measured on every bit of
  every frame);
- the receiver takes bit b at pin sample s + 139 b + 69: bits right only at
  that sample are received, and the same bits one clock early or late are
  received wrong;
- received without error at bit times of 139 x 0.97 and 139 x 1.03 clocks,
  frames back to back, in both byte directions of a burst;
- a 256-word read burst and a WR_WORDS write burst, frames back to back, with
  Wishbone wait states up to the timeout: no byte lost, responses back to back;
- the same at CLK_DIV 16, an even and an odd divisor, and 65535.

Test plan: cover points
-----------------------

============== ====================================================================
group          bins
============== ====================================================================
receiver       good byte; glitch; framing error; break; gap; overrun (entry lost,
               ovr carried); start edge right after a stop sample (back to back)
opcode         read; write; ping; unknown
count          1 word; 256 words (read); WR_WORDS words (write); N > WR_WORDS
address mode   auto-increment; fixed; address wrap at 2^32
SEL            0001; 1111; a non-contiguous pattern; 0000 (bad command)
status         each of the nine codes in a response
abort point    in HDR, WDATA and CRC; in IDLE; BREAK in DRAIN; GAP in DRAIN
access end     ACK with no wait clock; ACK after wait clocks; ERR on a read and a
               write; ACK and ERR together; timeout on a read and a write; stop at
               word 0 and at the last word
engine FSM     each state; RSP_* waiting for TX room
FIFOs          RX full; TX full; both empty and full at once
reset          during a frame (HDR, WDATA), during an access (CYC high), during a
               response, while the transmitter sends
============== ====================================================================
