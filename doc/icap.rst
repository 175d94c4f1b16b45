=======================
Debounced input capture
=======================

``overseer_icap`` watches up to eight asynchronous inputs, typically contacts
of a cabinet, and turns each accepted level change into a timestamped
capture and an interrupt output. It is meant for the sequencer's IRQ pins:
each interrupt output stays high from the capture until a program
acknowledges it, so the sequencer's rising-edge detector sees every event.
Everything runs on one clock, ``clk``, the register port's. Named constants
are in the package ``icap_pkg``.

::

   cap_in[n] --> sync_2ff --> s[n] --> icap_debounce ----------> icap_regs --------> irq[n]
                                        level L, count K   edge   capture, FULL,
                                        edge select        event  OVERRUN, PENDING,
                                                 ^                MASK, read latches
                                                 | tick                ^   |
                                        icap_timebase: prescaler,      |   v
                                        16-bit TIME  -----TIME-------->+  reg_* port

One shared prescaler makes a *tick* every P + 1 clocks. Each channel's
debouncer counts ticks while its synchronized input differs from the
accepted level and accepts the change after D ticks. An accepted change of
the selected kind (rising, falling, both) captures the timestamp TIME and
the new level.

Parameters
==========

==============  =======  =======================================================
parameter       default  meaning
==============  =======  =======================================================
``CHANNELS``    4        number of input channels, 1..8; anything else is an
                         elaboration error
==============  =======  =======================================================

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
=================  ============  ==============================================================

``irq`` is a flop output; ``reg_rdata`` is combinational, as the register
port requires.

Registers
=========

Register port address width 6. Addresses not listed, and every register or
bit of a channel n >= ``CHANNELS``, read 0 and ignore writes. A "vector"
register holds bit n for channel n. Every reset value is 0 except ID and
CHANNELS.

==============  =============  =======  =====  ====================================================
addr            name           access   reset  contents
==============  =============  =======  =====  ====================================================
0x00            ID             R        0x49   block identity (``IcapId``)
0x01            CHANNELS       R        \-     the ``CHANNELS`` parameter
0x02            PRESCALE_LO    R/W      0x00   P[7:0]: a tick every P + 1 clocks
0x03            PRESCALE_HI    R/W      0x00   P[15:8]
0x04            TIME_LO        R        0x00   TIME[7:0]. **Read side effect:** latches TIME[15:8]
                                               of the same clock into TIME_HI
0x05            TIME_HI        R        0x00   the byte latched by the last TIME_LO read
0x06            PENDING        R/W1C    0x00   vector: a capture was loaded and not yet
                                               acknowledged; writing 1 clears a bit (acknowledge)
0x07            MASK           R/W      0x00   vector: 1 lets PENDING drive ``irq``
0x08            FULL           R        0x00   vector: the capture register holds an unread capture
0x09            OVERRUN        R/W1C    0x00   vector: an event came while FULL was 1; writing 1
                                               clears a bit
0x0A            CAP_LEVEL      R        0x00   vector: the new level stored with the held capture
0x0B            LEVEL          R        0x00   vector: the accepted (debounced) level L now
0x10 + n        CONFIG_n       R/W      0x00   [1:0] EDGE, [2] ENABLE; [7:3] read 0
0x18 + n        DEBOUNCE_n     R/W      0x00   D: ticks a change must last before it is accepted
0x20 + 2n       CAP_LO_n       R        0x00   CAP_n[7:0]. **Read side effect:** latches
                                               CAP_n[15:8] into CAP_HI_n and clears FULL[n]
0x21 + 2n       CAP_HI_n       R        0x00   the byte latched by the last CAP_LO_n read
==============  =============  =======  =====  ====================================================

EDGE selects which accepted changes capture:

=====  ========  ==================================
EDGE   name      captures
=====  ========  ==================================
00     OFF       nothing (LEVEL still follows)
01     RISING    changes to level 1
10     FALLING   changes to level 0
11     BOTH      every accepted change
=====  ========  ==================================

ENABLE = 0 stops the channel's debouncer (below); it does not clear the
channel's capture, FULL, PENDING or OVERRUN.

Reading 16-bit values
---------------------

TIME and each CAP_n are read low byte first. The low-byte read returns the
low byte of the clock of the read and latches the high byte of the same
clock, so the pair is one value even when TIME carries from bit 7 into bit 8
between the two reads, or a new capture loads between them. Each CAP_n has
its own high-byte latch and TIME has its own, so reads of different values
may interleave. A high-byte read without a low-byte read before it returns
the byte of the last low-byte read of that value (0 after reset).

Timebase
========

Prescaler: a 16-bit down-counter, 0 after reset. A clock in which it is 0 is
a *tick clock*. At the edge that ends a tick clock it loads P (the PRESCALE
value in that clock), otherwise it counts down. So the first clock after
reset is a tick clock, and with P unchanged a tick comes every P + 1 clocks.
A PRESCALE write takes effect at the next reload: the period running at the
write is not changed.

TIME: a 16-bit counter, 0 after reset, incremented at the edge that ends
each tick clock, wrapping from 0xFFFF to 0x0000. It cannot be written or
stopped.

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
direction (the new level s). After reset, and whenever ENABLE is 0, L follows
s, so enabling a channel never makes an event by itself.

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
run starts against the prescaler.

Capture and overrun
===================

At the edge that ends a clock with an event on channel n ("FULL" below is
FULL[n] in that clock, taken as 0 when CAP_LO_n is read in that same clock):

==========  ===================================================================
FULL        at the edge
==========  ===================================================================
0           CAP_n := TIME of that clock (before its increment), CAP_LEVEL[n] := s
            (the new level), FULL[n] := 1, PENDING[n] := 1
1           OVERRUN[n] := 1; the held capture, CAP_LEVEL[n], FULL[n] and PENDING[n]
            are unchanged
==========  ===================================================================

**Overrun keeps the old capture**: the first unread event's timestamp and
level are kept, a later one only sets OVERRUN (the present level is always
in LEVEL). With D >= 1 the event clock is a tick clock, so CAP_n is the TIME
value of the D-th tick clock, one less than TIME after that edge.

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
  ``irq[n]``; the register port reads them from that clock on.
* From a PENDING write in clock a: ``irq[n]`` is 0 in clock a + 1; a MASK
  write in clock a changes ``irq[n]`` in clock a + 1.

A pin change close to an edge may go metastable in the first stage and be
seen one clock later (latency + 1).

Reset
=====

``rst_n`` low asserts the internal reset at once; every flop takes its reset
value at the next ``clk`` edge, so ``irq`` is 0 from the first edge after
``rst_n`` falls. The internal reset is released at the second ``clk`` edge
after ``rst_n`` rises; the first clock after that edge is the first tick
clock, with TIME = 0.

Reset clears everything: PRESCALE, CONFIG_n, DEBOUNCE_n, MASK, PENDING,
FULL, OVERRUN, CAP_n, CAP_LEVEL, the TIME_HI and CAP_HI_n latches, TIME, the
prescaler, every K and L, and both synchronizer stages. An event in progress
is lost; ``irq`` stays 0 until a new capture after reset with MASK set.

Errors and odd use
==================

* Writes to read-only registers (ID, CHANNELS, TIME_*, FULL, CAP_LEVEL,
  LEVEL, CAP_*) and to unlisted addresses are ignored; reads of unlisted
  addresses return 0 and have no side effect.
* An event while FULL = 1 is an overrun (above); nothing else is lost.
* A pin that toggles faster than the clock can be seen with any pattern
  by the synchronizer; it is only ever accepted through the debouncer.
* CONFIG, DEBOUNCE and PRESCALE may be written at any time; the tables above
  say when each write takes effect.

Checkers and formal
===================

``overseer_icap_checker`` (bound to ``overseer_icap``), ``icap_regs_checker``
(bound to ``icap_regs``), ``icap_debounce_checker`` (bound to
``icap_debounce``) and the register port checker assert, among others:

* no interrupt without a capture: ``irq[n]`` implies PENDING[n] and MASK[n];
  PENDING[n] rises only at an edge that loads CAP_n, and FULL[n] is 1 then;
* a capture loads only from an event of the selected direction on an
  enabled channel, with TIME of that clock and the event's level;
* an overrun only from an event while FULL = 1, and the held capture is
  unchanged by it;
* the debouncer accepts a change only at a tick clock (D >= 1) with K + 1
  >= D, L changes only by an acceptance while enabled, K <= 254;
* TIME counts one per tick and the prescaler reloads at each tick;
* ``irq`` is 0 in the clock after an acknowledge of its bit;
* each ``cap_in`` reaches s through its two-flop synchronizer.

All of these except the timebase and synchronizer properties are also
proved by SymbiYosys on ``overseer_icap`` (``formal/icap``, k-induction,
``CHANNELS`` = 4), with every input pin free after an initial reset.

Tests (from this chapter)
=========================

On a model written from this chapter: bouncing inputs (random bursts
shorter than the debounce time, then a stable level, with no false event);
an edge at the debounce threshold, at D - 1, D and D + 1 tick clocks; every
edge select; overrun; an atomic read across a carry from the low byte into
the high byte (TIME and a capture); counter wrap; reset in operation; all
channels active at once; the latency above, measured. In the system bench
the block's ``irq`` outputs drive the sequencer's ``irq`` pins and the
sequencer's interrupt routine reads each capture through ``mmio_bridge`` and
stores it in RAM; the stored values are checked against the model.

Known issues
============

* An event whose capture loads while PENDING[n] is still 1 (a program that
  reads the capture before acknowledging) makes no new rising edge on
  ``irq[n]``; the acknowledge then clears it. Programs acknowledge first
  (`Interrupt outputs`_).
* Overrun keeps the first capture: the timestamps of later events before
  the read are lost; only OVERRUN and LEVEL show that they happened.
* TIME wraps every 65,536 ticks and the block has no wrap count: a capture
  read more than one wrap after its event cannot be told from a recent one.
* PRESCALE is written one byte at a time; a reload between the two writes
  runs one period with a mixed value.
* D = 1 accepts a change that lasts a single clock when that clock is a tick
  clock; rejecting glitches of a whole tick period needs D >= 2 (in general a
  glitch of more than (D - 1) x (P + 1) clocks may be accepted).
* OVERRUN is one register for all channels: a routine that clears it by
  writing back the whole value it read loses another channel's overrun set
  meanwhile. The recommended routine above writes only bit n (the system
  bench does the same).
* The proof covers ``CHANNELS`` = 4 only; 1 and 8 are checked by lint,
  elaboration and the unit benches (``icap_c1``, ``icap_c8``).
* The benches change the pins only at falling clock edges, so the
  metastable case (latency + 1 clock) is not simulated.
