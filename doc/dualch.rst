=================================
Dual-channel safety input monitor
=================================

``overseer_dualch`` checks two-channel safety inputs the way a safety relay
does: emergency-stop buttons, guard-door switches and light curtains, each
wired to the cabinet as a *pair* of contacts. For each pair it filters both
channels, checks that they agree within a discrepancy time, requires a
demand on both channels before it arms again, supervises an optional manual
reset button, and drives a ``pair_release`` output that is high only while
the pair is armed and both channels say OK. It is release 1.2 of the
companion family. Everything runs on one clock, ``clk``, the register
port's. Named constants are in the package ``dualch_pkg``.

::

   ch_a[p] ----> sync_2ff --> debounce --> a[p] --+
   ch_b[p] ----> sync_2ff --> debounce --> b[p] --+--> pair FSM p --+--> pair_release[p]
   reset_btn[p] -> sync_2ff --> debounce --> r[p] -+    discrepancy  +--> pair_fault[p]
                                  ^                     timer, hold  +--> PENDING -> pair_irq[p]
                                  | tick                timer           ^
                         dualch_timebase: prescaler                     |
                                                       dualch_regs <---+---- reg_* port

One shared prescaler makes a *tick* every P + 1 clocks. Every filter and
every timer of the block counts ticks.

Parameters
==========

==============  =======  =======================================================
parameter       default  meaning
==============  =======  =======================================================
``PAIRS``       2        number of channel pairs, 1..4; anything else is an
                         elaboration error
==============  =======  =======================================================

Ports
=====

================  =========  ==============================================================
port              width      meaning
================  =========  ==============================================================
``clk``           1          the clock of the block and its register port
``rst_n``         1          reset, active low, asynchronous from outside, through a
                             ``reset_sync``
``reg_addr``      6          register port (`Register port`_), ``ADDR_WIDTH`` = 6
``reg_wdata``     8
``reg_write``     1
``reg_read``      1
``reg_rdata``     8
``ch_a``          ``PAIRS``  channel A of each pair, asynchronous; 1 = contact closed
``ch_b``          ``PAIRS``  channel B of each pair, asynchronous; 1 = contact closed
``reset_btn``     ``PAIRS``  manual reset button of each pair, asynchronous; 1 = pressed
``pair_release``  ``PAIRS``  1 while the pair is armed and OK (state RELEASED); a flop
``pair_fault``    ``PAIRS``  1 while the pair is in state FAULT; a flop
``pair_irq``      ``PAIRS``  interrupt, level, active high (`Interrupts <dualch-interrupts_>`_)
================  =========  ==============================================================

Each of the ``PAIRS`` x 3 inputs passes its own ``sync_2ff`` (reset value 0)
and its own debounce filter. ``reg_rdata`` is combinational, as the register
port requires; ``pair_release`` and ``pair_fault`` come from flops, and
``pair_irq`` from flops through one gate.

Channel states
==============

Per pair, from the filtered levels a (channel A) and b (channel B) and the
pair's MODE:

==========================  ==================  ===================  ==========================
MODE                        OK                  demand               discrepant
==========================  ==================  ===================  ==========================
0, equivalent               a = 1, b = 1        a = 0, b = 0         a /= b
1, antivalent               a = 1, b = 0        a = 0, b = 1         a = b
==========================  ==================  ===================  ==========================

In antivalent mode channel A is the normally closed contact and channel B
the normally open one. *Discrepant* means that one channel has left the
agreeing state and the other has not followed (yet).

Timebase and filters
====================

Prescaler: a 16-bit down-counter, 0 after reset. A clock in which it is 0 is
a *tick clock*. At the edge that ends a tick clock it loads P (PRESCALE in
that clock), otherwise it counts down. So the first clock after reset is a
tick clock and, with P unchanged, a tick comes every P + 1 clocks.

Debounce, per input, with s the synchronized input, L the filtered level
(reset 0), K a tick count (8 bits, reset 0, not visible) and D = DEBOUNCE of
the input's pair; at each edge, from the values in the clock that the edge
ends:

========================================================  =====================================
condition                                                 at the edge
========================================================  =====================================
ENABLE = 0                                                L := s, K := 0
ENABLE = 1, s = L                                         K := 0
ENABLE = 1, s /= L, and (D = 0, or a tick clock with      *accept*: L := s, K := 0
K + 1 >= D)
ENABLE = 1, s /= L, otherwise                             K := K + 1 in a tick clock, else held
========================================================  =====================================

A change is accepted at the edge that ends the D-th tick clock of an
unbroken run of clocks in which s differs from L; a bounce back to L starts
the count again. The stable time a change needs is between
(D - 1) x (P + 1) + 1 and D x (P + 1) clocks (D >= 1). The three inputs of a
pair share its D.

Pair state machine
==================

::

                   demand                 OK and start
   WAIT_DEMAND --------------> READY -------------------> RELEASED
     ^    ^                     |  ^                         |
     |    +---------------------+  |                         | not OK
     |     ENABLE = 0, or a        | successful clear        |
     |     configuration write     |                         |
     +-----------------------------|-------------------------+
                                   |
     fault condition          +-------+
     (any enabled state) ---> | FAULT |
                              +-------+

STATE is 2 bits: WAIT_DEMAND 0, READY 1, RELEASED 2, FAULT 3. Reset puts
every pair in WAIT_DEMAND: after a reset a pair releases only after both
channels have shown a demand (a start-up test).

Each edge, per pair, from the values in the clock that the edge ends, the
first row that holds decides:

=====  ============================================  ==============================================
row    condition                                     at the edge
=====  ============================================  ==============================================
1      STATE = FAULT, a successful clear (below)     STATE := READY; CAUSE := 0; DEMAND_SEEN := 0
2      STATE = FAULT                                 DEMAND_SEEN := 1 if demand; else unchanged
3      a fault condition (below)                     STATE := FAULT; the cause bit of each fault
                                                     condition that holds is set; DEMAND_SEEN := 0
4      ENABLE = 0, or a configuration write of       STATE := WAIT_DEMAND
       this pair's registers in this clock
5      STATE = WAIT_DEMAND, demand                   STATE := READY
6      STATE = READY, OK, start condition            STATE := RELEASED
7      STATE = RELEASED, not OK                      STATE := WAIT_DEMAND
=====  ============================================  ==============================================

``pair_release`` = (STATE = RELEASED) and ``pair_fault`` = (STATE = FAULT),
both from the flop, so either follows STATE with no further clock: when a
channel leaves OK, or a fault condition appears, in clock n, ``pair_release``
is 0 in clock n + 1.

Start condition: START = 0 (automatic): always true. START = 1 (manual): a
*valid press end* in this clock of a press whose every clock was in state
READY with OK (`Manual reset button`_).

Discrepancy time
----------------

A per-pair tick count C (16 bits, reset 0, not visible) and T = DISC_TIME:

* in a clock where the pair is not discrepant, or ENABLE = 0, or STATE =
  FAULT: C := 0 at the edge;
* in a tick clock where ENABLE = 1, STATE /= FAULT and the pair is
  discrepant: if C >= T the pair has a
  *discrepancy fault condition* in this clock; otherwise C := C + 1.

So a discrepancy is tolerated for T ticks and faults at the (T + 1)-th tick
clock of an unbroken discrepant run: after between T x (P + 1) + 1 and
(T + 1) x (P + 1) clocks; a T lowered below a running C faults at the next
tick clock. The cause bit is DISCREPANCY in equivalent mode and
ANTIVALENCE in antivalent mode. The check runs in every enabled state but
FAULT, so a channel that stays behind is found also while the pair waits for
a demand.

Manual reset button
-------------------

With r the filtered button level, a per-pair tick count H (16 bits, reset 0,
not visible), MIN = RST_MIN and MAX = RST_MAX; only when START = 1 and
ENABLE = 1 (otherwise H := 0 and the button is ignored):

==============================================  ==============================================
clock                                           result
==============================================  ==============================================
r = 1, a tick clock, H >= MAX                   *stuck fault condition* (cause RESET_STUCK)
r = 1, a tick clock, H < MAX                    H := H + 1
r = 1, not a tick clock                         H held
r = 0 and r was 1 in the clock before,          *valid press end*; H := 0
H >= MIN (the falling edge of r)
r = 0 and r was 1 in the clock before,          *short press*: SHORT_COUNT := SHORT_COUNT + 1,
H < MIN                                         saturating at 255; H := 0
r = 0 otherwise                                 H := 0
==============================================  ==============================================

A press therefore counts when it lasted at least MIN ticks; a press that
lasts more than MAX ticks is a fault in any state but FAULT (the button may
be stuck or bridged: a later demand would otherwise be followed by an
unintended restart). A valid press end releases only when the whole press,
from the clock in which r rose to the clock before its end, and the end
itself came in state READY with the channels OK; otherwise it has no effect,
so a button pressed before the channels closed never restarts the pair. A short
press is ignored and counted; it is not a fault. The button is not supervised
in state FAULT: H is held at 0 there, and a falling edge of r in FAULT is
neither a valid press end nor a short press.

Clearing a fault
----------------

A fault is cleared only by a demand on both channels together with a clear
written through the register port:

* in state FAULT, DEMAND_SEEN is set at the first edge that ends a clock in
  which the pair is in the demand state;
* a CLEAR write with bit p = 1 is a *successful clear* of pair p when
  STATE = FAULT, DEMAND_SEEN = 1 and r = 0 in the clock of the write. Then
  STATE := READY and CAUSE and DEMAND_SEEN are cleared; from READY the
  pair needs OK and its start condition to release;
* a CLEAR write in state FAULT that is not successful has no effect;
* a CLEAR write with bit p = 1 in a state other than FAULT clears
  SHORT_COUNT of pair p and nothing else; a short press that ends in the
  clock of the write still counts (SHORT_COUNT := 1).

So a fault that one channel caused is never cleared without the other
channel being tested, and a stuck reset button keeps the pair in FAULT
until it is released.

.. _dualch-interrupts:

Interrupts
==========

PENDING[p] is set at every edge at which STATE of pair p changes, and at the
edge that ends a short press of pair p. ``pair_irq[p]`` in a clock =
PENDING[p] and MASK[p] in that clock, except that it is 0 in the clock after
a PENDING write with bit p = 1, even when a change set PENDING[p] again at
that write's edge; so every change after an acknowledge makes a new rising edge, for the
sequencer's IRQ pins or an input-capture channel. A PENDING write clears the
bits written as 1; a change at the same edge wins.

Registers
=========

Register port address width 6. Addresses not listed, and every register or
bit of a pair p >= ``PAIRS``, read 0 and ignore writes. Every reset value is
0 except ID, VERSION, PAIRS and STATE_p (0x10: both filtered levels are 0,
the demand term of MODE 0). The configuration registers (PRESCALE_LO/HI
and every register at 0x10..0x2F) ignore writes while LOCK = 1.

==============  =============  =======  =====  ====================================================
addr            name           access   reset  contents
==============  =============  =======  =====  ====================================================
0x00            ID             R        0x44   block identity (``DualchId``, "D")
0x01            VERSION        R        0x12   release 1.2
0x02            PAIRS          R        \-     the ``PAIRS`` parameter
0x03            LOCK           R/W1     0x00   [0]: writing 1 sets LOCK until reset; 0 is ignored
0x04            PRESCALE_LO    R/W      0x00   P[7:0]: a tick every P + 1 clocks
0x05            PRESCALE_HI    R/W      0x00   P[15:8]
0x06            PENDING        R/W1C    0x00   vector: a change since the last acknowledge
0x07            MASK           R/W      0x00   vector: 1 lets PENDING drive ``pair_irq``
0x08            RELEASE        R        0x00   vector: ``pair_release``
0x09            FAULT          R        0x00   vector: ``pair_fault``
0x0A            LEVEL_A        R        0x00   vector: filtered level a
0x0B            LEVEL_B        R        0x00   vector: filtered level b
0x0C            LEVEL_BTN      R        0x00   vector: filtered button level r
0x0D            CLEAR          W        \-     vector: clear request (`Clearing a fault`_); reads 0
0x10 + 8p       CONFIG_p       R/W      0x00   [0] ENABLE, [1] MODE (1 antivalent), [2] START
                                               (1 manual); [7:3] read 0
0x11 + 8p       DEBOUNCE_p     R/W      0x00   D, ticks
0x12 + 8p       DISC_LO_p      R/W      0x00   T[7:0], ticks
0x13 + 8p       DISC_HI_p      R/W      0x00   T[15:8]
0x14 + 8p       RST_MIN_LO_p   R/W      0x00   MIN[7:0], ticks
0x15 + 8p       RST_MIN_HI_p   R/W      0x00   MIN[15:8]
0x16 + 8p       RST_MAX_LO_p   R/W      0x00   MAX[7:0], ticks
0x17 + 8p       RST_MAX_HI_p   R/W      0x00   MAX[15:8]
0x30 + 4p       STATE_p        R        0x10   [1:0] STATE, [2] DEMAND_SEEN, [3] OK, [4] demand,
                                               [5] discrepant; [7:6] read 0
0x31 + 4p       CAUSE_p        R        0x00   [0] DISCREPANCY, [1] ANTIVALENCE, [2] RESET_STUCK;
                                               [7:3] read 0
0x32 + 4p       SHORT_COUNT_p  R        0x00   short presses, saturating at 255
==============  =============  =======  =====  ====================================================

A write to any of a pair's configuration registers (0x10 + 8p .. 0x17 + 8p)
that LOCK lets through returns that pair to WAIT_DEMAND (row 4 of the state
table) unless it is in FAULT, so a changed mode or time never meets a
half-armed pair. PRESCALE takes effect at the next reload of the prescaler.
OK, demand and discrepant in STATE_p are the combinational terms of the
clock of the read.

Ranges at 36.864 MHz
--------------------

One tick is (P + 1) / 36.864 MHz: 27.1 ns at P = 0, 1.778 ms at P = 65,535.
With a 1 ms tick (P = 36,863): debounce up to 255 ms, discrepancy time and
button limits up to 65.5 s.

Reset
=====

``rst_n`` (through ``reset_sync``) clears every register and counter to the
reset values above: every pair disabled in WAIT_DEMAND, every output 0, LOCK
0. A reset in operation drops every ``pair_release`` at the 2nd rising edge
of ``clk`` after ``rst_n`` falls (the 3rd if the setup and hold window of the
1st catches the fall): the ``reset_sync`` output rises at the 1st edge (the
2nd), and every flop takes its synchronous reset at the next edge. Up to that
edge the block runs on. The reset is released at the 2nd rising edge after
``rst_n`` rises.

Known issues
============

* After a reset every pair needs a demand on both channels before its first
  release (a start-up test); an automatic-start pair whose channels are OK at
  power-up stays in WAIT_DEMAND until they are opened once.
* A discrepancy, a button press and the filters all count ticks of the one
  prescaler: a short debounce and a long discrepancy time must fit one tick
  length (8-bit debounce, 16-bit times).
* The unit benches change the pins only at falling clock edges, so the
  metastable case of the synchronizers (one clock more) is not simulated.
* The system bench runs at ``PAIRS`` = 2 with automatic start only; its
  program does not clear a fault; the driver's readback is an ideal load and
  its other safe-state causes are held idle.
* The random sequences keep the settings small (P <= 3, D <= 3, T below 24
  ticks, MAX below 18 ticks); the 16-bit values run in directed tests only.
* The proofs run at ``PAIRS`` = 2 only; 1 and 4 are checked by lint,
  elaboration and the unit benches.
* The 16-bit times and PRESCALE are written a byte at a time: between the two
  writes the pair runs with a mixed value (each write also returns it to
  WAIT_DEMAND). Configure a pair while it is disabled, then set LOCK.
* RST_MIN above RST_MAX is not refused: every press is then short or stuck,
  and a manual-start pair never releases.
* Everything, ``pair_release`` included, is clocked by ``clk``: a stopped
  clock holds every output, a release included, at its last value. A clock
  monitor outside the block (the watchdog's) must catch a stopped ``clk``.
