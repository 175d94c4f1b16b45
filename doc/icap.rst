=======================
Debounced input capture
=======================

``overseer_icap`` watches up to eight asynchronous inputs, typically contacts
of a cabinet, and turns each accepted level change into a timestamped
capture and an interrupt output. It is meant for the sequencer's IRQ pins:
each interrupt output stays high from the capture until a program
acknowledges it, so the sequencer's rising-edge detector sees every event.
Every event also enters a sequence-of-events FIFO as {channel, new level,
32-bit timestamp}, so that a program can read back the order of the events
of all channels; a FIFO-not-empty interrupt sits beside the per-channel ones.
Everything runs on one clock, ``clk``, the register port's. Named constants
are in the package ``icap_pkg``.

::

   cap_in[n] --> sync_2ff --> s[n] --> icap_debounce --event--+--> icap_regs ------------> irq[n]
                                        level L, count K,     |    captures, FULL, OVERRUN,
                                        edge select           |    PENDING, MASK, latches,
                                             ^ tick           |    EVENT_MASK ------------> event_irq
                                             |                v        ^  |
                                        icap_timebase ---> icap_fifo --+  v
                                        prescaler,  TIME   ram_1rnw_flop, reg_* port
                                        32-bit TIME        COUNT, LOST
                                             |    ^
                                             |    +--- TIME_SET, TIME_LOAD from icap_regs
                                             +-------- TIME to icap_regs (TIME_*, CAP_n)

One shared prescaler makes a *tick* every P + 1 clocks. Each channel's
debouncer counts ticks while its synchronized input differs from the
accepted level and accepts the change after D ticks. An accepted change of
the selected kind (rising, falling, both) is an *event*: it captures the low
16 bits of the timestamp TIME and the new level in the channel's capture
register, and it pushes {channel, new level, TIME} into the event FIFO.

Parameters
==========

===============  =======  =======================================================
parameter        default  meaning
===============  =======  =======================================================
``CHANNELS``     4        number of input channels, 1..8; anything else is an
                          elaboration error
``EVENT_DEPTH``  16       entries of the event FIFO: a power of two, 2..64;
                          anything else is an elaboration error
===============  =======  =======================================================

Ports
=====

=================  ============  ==============================================================
port               width         meaning
=================  ============  ==============================================================
``clk``            1             the clock of the block and its register port
``rst_n``          1             reset, active low, asynchronous from outside, through a
                                 ``reset_sync``
``reg_addr``       6             register port (`Register port`_), ``ADDR_WIDTH`` = 6
``reg_wdata``      8
``reg_write``      1
``reg_read``       1
``reg_rdata``      8
``cap_in``         ``CHANNELS``  inputs, asynchronous; each through a ``sync_2ff``
``irq``            ``CHANNELS``  interrupt outputs, level, active high; to the sequencer's
                                 ``irq`` pins
``event_irq``      1             FIFO-not-empty interrupt, level, active high
                                 (`Event interrupt`_)
=================  ============  ==============================================================

``irq`` and ``event_irq`` are flop outputs; ``reg_rdata`` is combinational,
as the register port requires.

Registers
=========

Register port address width 6. Addresses not listed, and every register or
bit of a channel n >= ``CHANNELS``, read 0 and ignore writes. A "vector"
register holds bit n for channel n. Every reset value is 0 except ID,
CHANNELS and EVENT_DEPTH. The registers of release 1.0 keep their addresses
and behaviour; 0x0C, 0x0D and 0x30..0x3D are new.

==============  =============  =======  =====  ====================================================
addr            name           access   reset  contents
==============  =============  =======  =====  ====================================================
0x00            ID             R        0x49   block identity (``IcapId``)
0x01            CHANNELS       R        \-     the ``CHANNELS`` parameter
0x02            PRESCALE_LO    R/W      0x00   P[7:0]: a tick every P + 1 clocks
0x03            PRESCALE_HI    R/W      0x00   P[15:8]
0x04            TIME_LO        R        0x00   TIME[7:0]. **Read side effect:** latches
                                               TIME[31:8] of the same clock into TIME_HI,
                                               TIME_2 and TIME_3
0x05            TIME_HI        R        0x00   TIME[15:8] as latched by the last TIME_LO read
0x06            PENDING        R/W1C    0x00   vector: a capture was loaded and not yet
                                               acknowledged; writing 1 clears a bit (acknowledge)
0x07            MASK           R/W      0x00   vector: 1 lets PENDING drive ``irq``
0x08            FULL           R        0x00   vector: the capture register holds an unread capture
0x09            OVERRUN        R/W1C    0x00   vector: an event came while FULL was 1; writing 1
                                               clears a bit
0x0A            CAP_LEVEL      R        0x00   vector: the new level stored with the held capture
0x0B            LEVEL          R        0x00   vector: the accepted (debounced) level L now
0x0C            TIME_2         R        0x00   TIME[23:16] as latched by the last TIME_LO read
0x0D            TIME_3         R        0x00   TIME[31:24] as latched by the last TIME_LO read
0x10 + n        CONFIG_n       R/W      0x00   [1:0] EDGE, [2] ENABLE; [7:3] read 0
0x18 + n        DEBOUNCE_n     R/W      0x00   D: ticks a change must last before it is accepted
0x20 + 2n       CAP_LO_n       R        0x00   CAP_n[7:0]. **Read side effect:** latches
                                               CAP_n[15:8] into CAP_HI_n and clears FULL[n]
0x21 + 2n       CAP_HI_n       R        0x00   the byte latched by the last CAP_LO_n read
0x30            EVENT_0        R        0x00   the oldest FIFO entry: [7] VALID, [6:4] 0,
                                               [3] LEVEL, [2:0] CHANNEL; 0x00 when the FIFO is
                                               empty. **Read side effect:** pops the entry and
                                               latches its timestamp into EVENT_1..EVENT_4
0x31            EVENT_1        R        0x00   timestamp[7:0] latched by the last EVENT_0 read
0x32            EVENT_2        R        0x00   timestamp[15:8], likewise
0x33            EVENT_3        R        0x00   timestamp[23:16], likewise
0x34            EVENT_4        R        0x00   timestamp[31:24], likewise
0x35            EVENT_COUNT    R        0x00   entries in the FIFO, 0..``EVENT_DEPTH``
0x36            EVENT_LOST     R        0x00   events dropped because the FIFO was full,
                                               saturating at 255 (``LostMax``)
0x37            EVENT_DEPTH    R        \-     the ``EVENT_DEPTH`` parameter
0x38            EVENT_MASK     R/W      0x00   [0]: 1 lets FIFO-not-empty drive ``event_irq``;
                                               [7:1] read 0
0x39            COMMAND        W        0x00   [0] FIFO_CLEAR, [1] LOST_CLEAR, [2] TIME_LOAD:
                                               writing 1 to a bit does it once; [7:3] ignored;
                                               reads 0
0x3A + i        TIME_SET_i     R/W      0x00   TIME_SET[8i+7:8i], i = 0..3: the value that
                                               TIME_LOAD loads into TIME
==============  =============  =======  =====  ====================================================

EDGE selects which accepted changes are events:

=====  ========  ==================================
EDGE   name      events
=====  ========  ==================================
00     OFF       none (LEVEL still follows)
01     RISING    changes to level 1
10     FALLING   changes to level 0
11     BOTH      every accepted change
=====  ========  ==================================

ENABLE = 0 stops the channel's debouncer (below); it does not clear the
channel's capture, FULL, PENDING or OVERRUN, nor its entries in the FIFO.

Reading multi-byte values
-------------------------

TIME and each CAP_n are read low byte first. The low-byte read returns the
low byte of the clock of the read and latches the other bytes of the same
clock, so the bytes are one value even when TIME carries out of bit 7, 15 or
23 between the reads, or a new capture loads between them. TIME_HI, TIME_2
and TIME_3 then read in any order and as often as wanted; a program that
needs only 16 bits reads TIME_LO and TIME_HI as in release 1.0. Each CAP_n
has its own high-byte latch and TIME has its own, so reads of different
values may interleave. A high-byte read without a low-byte read before it
returns the byte of the last low-byte read of that value (0 after reset).
FIFO entries are read the same way, from EVENT_0 (`Reading the FIFO`_).

Timebase
========

Prescaler: a 16-bit down-counter, 0 after reset. A clock in which it is 0 is
a *tick clock*. At the edge that ends a tick clock it loads P (the PRESCALE
value in that clock), otherwise it counts down. So the first clock after
reset is a tick clock, and with P unchanged a tick comes every P + 1 clocks.
A PRESCALE write takes effect at the next reload: the period running at the
write is not changed.

TIME: a 32-bit counter, 0 after reset, incremented at the edge that ends
each tick clock, wrapping from 0xFFFF_FFFF to 0x0000_0000. It cannot be
stopped. The capture registers CAP_n take TIME[15:0]; the FIFO takes all 32
bits.

Loading TIME (debug)
--------------------

TIME_LOAD is a test and debug access, meant for instance to reach the wrap at
2\ :sup:`32` in a short simulation. A COMMAND write with bit 2 = 1 in clock c
sets TIME to TIME_SET (the four TIME_SET bytes as they are in clock c) at the
edge that ends clock c; the load wins over that edge's increment, so TIME is
TIME_SET in clock c + 1 even when clock c is a tick clock, and counts on from
there at the following ticks. The prescaler is not touched. An event in
clock c takes the TIME of clock c (before the load). TIME_SET is an ordinary
R/W register; writing it alone changes nothing.

::

   clock          0             1             2             3             4
   write          COMMAND=0x04  -             -             -             -
   TIME_SET       0xFFFF_FFFE   0xFFFF_FFFE   ...
   TIME (P = 0)   0x0000_1234   0xFFFF_FFFE   0xFFFF_FFFF   0x0000_0000   0x0000_0001

A program that loads TIME moves every later timestamp against the earlier
ones: it is not for use in operation.

Debounce and edge select
========================

Per channel n, with s the synchronized input, L the accepted level (LEVEL),
K a tick count (8 bits, not visible), D = DEBOUNCE_n; at each edge, from the
values in the clock that the edge ends:

========================================================  =====================================
condition                                                 at the edge
========================================================  =====================================
ENABLE = 0                                                L := s, K := 0; no change is accepted
ENABLE = 1, s = L                                         K := 0
ENABLE = 1, s /= L, and (D = 0, or a tick clock with      *accept*: L := s, K := 0
K + 1 >= D)
ENABLE = 1, s /= L, otherwise                             K := K + 1 in a tick clock, else held
========================================================  =====================================

In words: a change is accepted at the edge that ends the D-th tick clock of
an unbroken run of clocks in which s differs from L; a bounce back to L
starts the count again. With D = 0 it is accepted at the end of the first
clock of the run. An accepted change is an *event* when EDGE selects its
direction (the new level s); the clock that the accepting edge ends is the
*event clock*. After reset, and whenever ENABLE is 0, L follows s, so
enabling a channel never makes an event by itself.

A DEBOUNCE write takes effect at once: a run already at K + 1 >= D (new D)
is accepted at its next tick clock.

Thresholds (D >= 1), for a pulse of the pin that leaves the level L and
returns (the run of s is the pin's pulse two clocks later):

=================================  ===================================================
run of s covers                    result
=================================  ===================================================
D - 1 tick clocks                  rejected: no change of L, no event
D tick clocks                      accepted at the end of the D-th tick clock
D + 1 tick clocks                  accepted at the end of the D-th tick clock
=================================  ===================================================

The stable time in clocks that a change needs is therefore between
(D - 1) x (P + 1) + 1 and D x (P + 1) clocks (D >= 1), depending on where the
run starts against the prescaler. With D = 0, or D = 1 and P = 0, a channel
can make an event in every clock.

Capture and overrun
===================

At the edge that ends a clock with an event on channel n ("FULL" below is
FULL[n] in that clock, taken as 0 when CAP_LO_n is read in that same clock):

==========  ===================================================================
FULL        at the edge
==========  ===================================================================
0           CAP_n := TIME[15:0] of that clock (before its increment),
            CAP_LEVEL[n] := s (the new level), FULL[n] := 1, PENDING[n] := 1
1           OVERRUN[n] := 1; the held capture, CAP_LEVEL[n], FULL[n] and PENDING[n]
            are unchanged
==========  ===================================================================

**Overrun keeps the old capture**: the first unread event's timestamp and
level are kept, a later one only sets OVERRUN (the present level is always
in LEVEL, and the event is in the FIFO if it had room). With D >= 1 the
event clock is a tick clock, so CAP_n is TIME[15:0] of the D-th tick clock,
one less than TIME[15:0] after that edge.

A CAP_LO_n read returns the held capture and clears FULL[n] at the end of
its clock; a capture of that same clock then loads (FULL stays 1, no
overrun). A PENDING or OVERRUN write clears the bits written as 1 at the end
of its clock; a capture or overrun setting a bit at that same edge wins.

Interrupt outputs
=================

``irq[n]`` in a clock = PENDING[n] and MASK[n] in that clock, except that
``irq[n]`` is 0 in the clock after a PENDING write with bit n = 1, even when
a capture set PENDING[n] again at that write's edge. So every capture after
an acknowledge makes a new rising edge on ``irq[n]``, at least one clock
after its falling edge. PENDING is set whatever MASK is, so a program may
also poll it.

A program acknowledges, then reads the capture: PENDING is cleared before
the capture is released (FULL cleared by the CAP_LO read), so any event
after the release gives a new PENDING and a new rising edge. The recommended
order in an interrupt routine, for each channel n with PENDING[n] = 1:
write 1 << n to PENDING; read CAP_LEVEL, then CAP_LO_n, then CAP_HI_n; read
OVERRUN and, if bit n is set, clear it by writing 1 << n (only bit n, so
that another channel's overrun set meanwhile is kept for its own record).
CAP_LEVEL is read before CAP_LO_n because the held capture cannot change
while FULL[n] = 1.

Latency
-------

Clock 0 is the clock in which the pin ``cap_in[n]`` changes (set up before
edge 1, no metastability). s changes in clock 2. ENABLE = 1, EDGE selects the
change, FULL[n] = 0, MASK[n] = 1:

::

   clock                          0      1      2      3
   cap_in[n]                      new    new    new    new
   synchronizer stage 1           old    new    new    new
   s (stage 2)                    old    old    new    new
   L, CAP_n, FULL, PENDING, irq   old    old    old    new     (D = 0)

* D = 0: ``irq[n]`` rises at edge 3 (is 1 in clock 3): a latency of
  **3 clocks**.
* D >= 1: ``irq[n]`` rises at the edge that ends the D-th tick clock among
  clocks 2, 3, ...; if that is clock c, the latency is c + 1 clocks. With
  P = 0 (a tick every clock) that is **D + 2 clocks** (D = 1: 3 clocks).
* L, CAP_n, CAP_LEVEL[n], FULL[n] and PENDING[n] change at the same edge as
  ``irq[n]``; the register port reads them from that clock on. The FIFO
  entry of the event is pushed at that same edge (`Pushing events`_).
* From a PENDING write in clock a: ``irq[n]`` is 0 in clock a + 1; a MASK
  write in clock a changes ``irq[n]`` in clock a + 1.

A pin change close to an edge may go metastable in the first stage and be
seen one clock later (latency + 1).

Event FIFO
==========

The FIFO holds up to ``EVENT_DEPTH`` entries, oldest first, in flops behind
the ``rtl/lib`` wrapper ``ram_1rnw_flop`` (one combinational read port,
``CHANNELS`` write ports; the sequencer's ``ram_1r1w_flop`` is unchanged).
An entry is 36 bits:

=========  =====  ===============================================================
field      bits   contents
=========  =====  ===============================================================
CHANNEL    3      the channel n of the event
LEVEL      1      the new level s of the event (1: a change to 1)
TIMESTAMP  32     TIME of the event clock, before that clock's increment or load
=========  =====  ===============================================================

An entry in the FIFO is never overwritten and never changes; it leaves the
FIFO only by a pop (an EVENT_0 read) or by FIFO_CLEAR.

Pushing events
--------------

Every event pushes an entry, whether it loads CAP_n or overruns it. In one
clock any number k of channels (0..``CHANNELS``) may have an event; all of
them are pushed at the edge that ends that clock, in a single step (no
staging, no later clock), at consecutive FIFO positions in increasing channel
order, all with the same TIMESTAMP. At that edge, from the values of the
clock it ends:

* pop = 1 when EVENT_0 is read in that clock and EVENT_COUNT is not 0;
* clear = 1 when COMMAND is written with bit 0 = 1 in that clock;
* room = ``EVENT_DEPTH`` when clear = 1, else ``EVENT_DEPTH`` - EVENT_COUNT +
  pop (an entry popped in a clock frees its place for that clock's events);
* the events of the lowest min(k, room) channel numbers are pushed, behind
  every entry that stays; the remaining k - min(k, room) events, those of
  the highest channel numbers, are *dropped*;
* EVENT_COUNT := (0 if clear, else EVENT_COUNT - pop) + min(k, room);
* EVENT_LOST := min(255, (0 if COMMAND is written with bit 1 = 1 in that
  clock, else EVENT_LOST) + k - min(k, room)).

So no event is lost while there is room: an event is dropped only when the
FIFO, after that clock's pop, holds ``EVENT_DEPTH`` entries, counting the
lower channels' entries of the same clock. Nothing already in the FIFO is
ever displaced by a push. A dropped event still loads or overruns CAP_n as
above.

Example, ``EVENT_DEPTH`` = 16, EVENT_COUNT = 14, events on channels 1, 2, 5
and 6 in clock c, no read: channels 1 and 2 are pushed (positions 15 and 16,
channel 1 first), 5 and 6 are dropped; EVENT_COUNT is 16 and EVENT_LOST has
grown by 2 in clock c + 1. With an EVENT_0 read in clock c instead, channel 5
is pushed too and only channel 6 is dropped.

Timing of a push, ``cap_in[0]`` and ``cap_in[2]`` changing to 1 in clock 0,
D = 0, EDGE = RISING, the FIFO empty, EVENT_MASK[0] = 1, TIME = t in clock 2:

::

   clock                     0      1      2      3                4
   s[0], s[2]                0      0      1      1                1
   event clock                             x
   EVENT_COUNT               0      0      0      2                2
   event_irq                 0      0      0      1                1
   EVENT_0 read would give   0x00   0x00   0x00   0x88 (ch 0, L 1) 0x88
   entries, oldest first     -      -      -      {0,1,t} {2,1,t}  same

Sustained rate
--------------

A clock's events are stored whenever they fit the room, at up to
``CHANNELS`` events in one clock, so a burst of up to ``EVENT_DEPTH``
events into an empty FIFO is always stored, at any rate. Over a long run the
FIFO stores every event only if entries are popped as fast as events come:

=============================================  =================================
reader                                         sustained rate without loss
=============================================  =================================
EVENT_0 read in every clock (no timestamps)    1 event per clock
each entry read whole: EVENT_0, then EVENT_1   1 event per 5 clocks
to EVENT_4, back to back, no other access      (7.3728 M events/s at 36.864 MHz)
=============================================  =================================

With the five-read loop, events every 5 clocks are all stored with
EVENT_COUNT at most 1 and EVENT_LOST 0; events every 4 clocks fill the
FIFO, by one entry per 20 clocks, until it drops events. The tests measure
and print the highest event rate at which none is dropped under the
five-read loop. A program on the sequencer, through ``mmio_bridge``, reads
far slower; the FIFO then bridges bursts of up to ``EVENT_DEPTH`` events.

Reading the FIFO
----------------

An EVENT_0 read in clock c returns the oldest entry's CHANNEL and LEVEL with
VALID = 1, combinationally in clock c, and at the edge that ends clock c:
the entry leaves the FIFO (pop, EVENT_COUNT - 1 + that clock's pushes) and
its TIMESTAMP is latched into EVENT_1..EVENT_4. The four timestamp bytes then
come from that same entry, in any order and as often as wanted, whatever the
FIFO does meanwhile, until the next EVENT_0 read. An EVENT_0 read while
EVENT_COUNT = 0 returns 0x00 (VALID = 0), pops nothing and latches 0, so
EVENT_1..EVENT_4 read 0 after it. An entry pushed at the edge that ends
clock c is readable from clock c + 1. The read sequence:

=====  ===========  ===========================================  ==================================
step   read         returns                                      effect at the end of the clock
=====  ===========  ===========================================  ==================================
1      EVENT_0      0x80 \| LEVEL << 3 \| CHANNEL of the oldest  pop; TIMESTAMP latched;
                    entry; 0x00 if the FIFO is empty             EVENT_COUNT - 1 (if not empty)
2      EVENT_1      TIMESTAMP[7:0] of that entry                 none
3      EVENT_2      TIMESTAMP[15:8]                              none
4      EVENT_3      TIMESTAMP[23:16]                             none
5      EVENT_4      TIMESTAMP[31:24]                             none
=====  ===========  ===========================================  ==================================

Steps 2..5 may be left out, reordered or repeated. Timing, two entries A and
B in the FIFO (EVENT_COUNT = 2 in clock 0), an event E in clock 3:

::

   clock          0          1          2          3          4          5          6
   addr           EVENT_0    EVENT_1    EVENT_4    EVENT_0    EVENT_2    EVENT_0    EVENT_0
   read           1          1          1          1          1          1          1
   rdata          A0         A.T[7:0]   A.T[31:24] B0         B.T[15:8]  E0         0x00
   event                                           E
   EVENT_COUNT    2          1          1          1          1          1          0
   latch          old        A.T        A.T        A.T        B.T        B.T        E.T

X0 is 0x80 \| LEVEL << 3 \| CHANNEL of entry X, X.T its TIMESTAMP. E's event
clock is clock 3, the clock of B's pop: at edge 4 B leaves and E enters, so
EVENT_COUNT stays 1. The read in clock 6 finds the FIFO empty and latches 0
at edge 7.

EVENT_COUNT and EVENT_LOST read the values of the clock of the read.
EVENT_LOST counts events, up to 255, and stays at 255 until cleared.

Clearing
--------

A COMMAND write in clock c, at the edge that ends clock c:

* bit 0, FIFO_CLEAR: every entry is discarded and EVENT_COUNT is 0, before
  the events of clock c are pushed (room = ``EVENT_DEPTH``), so these are
  kept; the entry latch (EVENT_1..EVENT_4) is not changed;
* bit 1, LOST_CLEAR: EVENT_LOST := the events dropped in clock c (normally
  0);
* bit 2, TIME_LOAD: TIME := TIME_SET (`Loading TIME (debug)`_).

Bits may be combined in one write. FIFO_CLEAR does not change the capture
registers, FULL, PENDING or OVERRUN, nor EVENT_LOST.

Event interrupt
---------------

``event_irq`` in a clock = (EVENT_COUNT of that clock is not 0) and
EVENT_MASK[0] of that clock. It is a level: with EVENT_MASK[0] = 1 it is 1
from the clock after the edge that pushes into an empty FIFO, and 0 from the
clock after the edge that empties the FIFO (the last pop, or FIFO_CLEAR
without events in that clock). An EVENT_MASK write in clock a changes it in
clock a + 1. It is a flop output; PENDING, MASK and ``irq`` do not affect
it, nor it them.

The sequencer's interrupt flag is set by a rising edge, so a routine that
serves ``event_irq`` first clears its interrupt flag, then reads EVENT_0
until it returns VALID = 0, reading the timestamp of each valid entry. The
read that finds the FIFO empty is a clock with EVENT_COUNT = 0, so
``event_irq`` is 0 in that clock, and an event pushed after it makes a new
rising edge; one pushed before it is read by the loop. A routine that
leaves entries in the FIFO leaves ``event_irq`` high with no new edge.

With ``CHANNELS`` = 4 the ``irq`` outputs fill the sequencer's four IRQ
pins; a system that uses ``event_irq`` wires it to one of them instead of a
channel's ``irq`` (that channel's events are then read from the FIFO, or
its capture polled).

Reset
=====

``rst_n`` low asserts the internal reset at the 1st ``clk`` edge after the
fall (the 2nd if the setup and hold window of the 1st catches the fall);
every flop takes its reset value at the next edge, so ``irq`` and
``event_irq`` are 0 from the 2nd edge after ``rst_n`` falls (the 3rd). Up to
that edge the block runs on. The internal reset is released at the
second ``clk`` edge after ``rst_n`` rises; the first clock after that edge
is the first tick clock, with TIME = 0.

Reset clears everything: PRESCALE, CONFIG_n, DEBOUNCE_n, MASK, PENDING,
FULL, OVERRUN, CAP_n, CAP_LEVEL, the TIME and CAP_n high-byte latches, TIME,
the prescaler, every K and L, both synchronizer stages, the FIFO (EVENT_COUNT
0, its read and write positions), EVENT_LOST, the entry latch, EVENT_MASK and
TIME_SET. The FIFO's storage is not reset; an empty FIFO never shows it. An
event in progress is lost; ``irq`` and ``event_irq`` stay 0 until a new
event after reset with MASK or EVENT_MASK set.

Errors and odd use
==================

* Writes to read-only registers (ID, CHANNELS, TIME_*, FULL, CAP_LEVEL,
  LEVEL, CAP_*, EVENT_0..EVENT_4, EVENT_COUNT, EVENT_LOST, EVENT_DEPTH) and
  to unlisted addresses are ignored; reads of unlisted addresses, and of
  COMMAND, return 0 and have no side effect.
* An event while FULL = 1 is an overrun (above); an event that does not fit
  the FIFO's room is dropped and counted in EVENT_LOST; nothing else is lost.
* An EVENT_0 read on an empty FIFO returns 0x00 and latches 0; it is not an
  error.
* A COMMAND write with bits [2:0] = 0 does nothing.
* A pin that toggles faster than the clock can be seen with any pattern
  by the synchronizer; it is only ever accepted through the debouncer.
* CONFIG, DEBOUNCE, PRESCALE, EVENT_MASK and TIME_SET may be written at any
  time; the sections above say when each write takes effect.

Checkers and formal
===================

``overseer_icap_checker`` (bound to ``overseer_icap``), ``icap_regs_checker``
(bound to ``icap_regs``), ``icap_debounce_checker`` (bound to
``icap_debounce``), ``icap_fifo_checker`` and ``ram_1rnw_flop_checker``
(both bound to ``icap_fifo``, the latter on its use of the RAM wrapper, which
has no reset of its own) and the register port checker assert, among
others:

* no interrupt without a capture: ``irq[n]`` implies PENDING[n] and MASK[n];
  PENDING[n] rises only at an edge that loads CAP_n, and FULL[n] is 1 then;
* a capture loads only from an event of the selected direction on an
  enabled channel, with TIME[15:0] of that clock and the event's level;
* an overrun only from an event while FULL = 1, and the held capture is
  unchanged by it;
* the debouncer accepts a change only at a tick clock (D >= 1) with K + 1
  >= D, L changes only by an acceptance while enabled, K <= 254;
* TIME counts one per tick and the prescaler reloads at each tick; TIME
  takes TIME_SET at a TIME_LOAD;
* ``irq`` is 0 in the clock after an acknowledge of its bit;
* each ``cap_in`` reaches s through its two-flop synchronizer;
* FIFO: EVENT_COUNT <= ``EVENT_DEPTH``; EVENT_COUNT equals the pushes minus
  the pops since reset or the last FIFO_CLEAR, and the distance between the
  write and read positions; no write to a place that holds an entry which
  stays (no overwrite, no write to a full FIFO); the entries of one clock go
  to consecutive places in channel order, and only the highest channels'
  events are dropped; pushed plus dropped is the number of events; EVENT_LOST
  counts the dropped events and saturates; a pop only from a non-empty FIFO,
  and it latches the popped entry's timestamp;
* FIFO order and content (simulation only): a scoreboard in the checker
  holds every pushed entry and asserts that each pop returns the oldest
  entry still held, unchanged;
* ``event_irq`` = (EVENT_COUNT /= 0) and EVENT_MASK[0] in every clock;
* ``ram_1rnw_flop``: the enabled write ports of one clock address distinct
  words (its ``DEPTH`` is a power of two, so every address is a word).

All of these except the timebase, synchronizer, scoreboard and RAM-wrapper
properties are also proved by SymbiYosys on ``overseer_icap``
(``formal/icap``, k-induction, ``CHANNELS`` = 4, ``EVENT_DEPTH`` = 16), with
every input pin free after an initial reset; the proof also shows that the
FIFO never writes two ports to one word.

Tests (from this chapter)
=========================

On a model written from this chapter: bouncing inputs (random bursts
shorter than the debounce time, then a stable level, with no false event);
an edge at the debounce threshold, at D - 1, D and D + 1 tick clocks; every
edge select; overrun; an atomic read across a carry from the low byte into
the high byte (TIME and a capture) and across carries into TIME bits 16 and
24; the 32-bit wrap of TIME through TIME_LOAD; counter wrap; reset in
operation; all channels active at once. FIFO: events of several channels in
one clock (entries in channel order, one timestamp), a push into a full
FIFO and one in the clock of a pop, EVENT_LOST up to its saturation,
FIFO_CLEAR and LOST_CLEAR with events in the same clock, the pop-and-latch
sequence with a push between the reads, EVENT_0 on an empty FIFO,
``event_irq`` and EVENT_MASK, and at a small ``EVENT_DEPTH`` as well as the
default. The latency above and the sustained event rate without loss are
measured. In the system bench the block's ``irq`` outputs drive the
sequencer's ``irq`` pins and the sequencer's interrupt routine reads each
capture through ``mmio_bridge`` and stores it in RAM; the stored values are
checked against the model.

Known issues
============

* An event whose capture loads while PENDING[n] is still 1 (a program that
  reads the capture before acknowledging) makes no new rising edge on
  ``irq[n]``; the acknowledge then clears it. Programs acknowledge first
  (`Interrupt outputs`_).
* Overrun keeps the first capture: the timestamps of later events before
  the read are lost from CAP_n; only OVERRUN and LEVEL show that they
  happened there (the FIFO has them if it had room).
* CAP_n keeps only TIME[15:0], which wraps every 65,536 ticks: a capture
  read more than one such wrap after its event cannot be told from a recent
  one. The event's FIFO entry has all 32 bits.
* TIME and the FIFO timestamps wrap every 2\ :sup:`32` ticks (116.5 s at
  P = 0 and 36.864 MHz, 49.7 days with a tick every millisecond) and the
  block has no wrap count.
* EVENT_LOST says how many events were dropped, not where: the entries
  around the gap look like consecutive events.
* ``event_irq`` is a level: a routine that stops reading before the FIFO is
  empty gets no new rising edge for the entries it leaves (`Event
  interrupt`_).
* PRESCALE is written one byte at a time; a reload between the two writes
  runs one period with a mixed value.
* D = 1 accepts a change that lasts a single clock when that clock is a tick
  clock; rejecting glitches of a whole tick period needs D >= 2 (in general a
  glitch of more than (D - 1) x (P + 1) clocks may be accepted).
* OVERRUN is one register for all channels: a routine that clears it by
  writing back the whole value it read loses another channel's overrun set
  meanwhile. The recommended routine above writes only bit n (the system
  bench does the same).
* The proof covers ``CHANNELS`` = 4 and ``EVENT_DEPTH`` = 16 only; other
  values are checked by lint, elaboration and the unit benches.
* The benches change the pins only at falling clock edges, so the
  metastable case (latency + 1 clock) is not simulated.
