=================
Windowed watchdog
=================

``overseer_wdt`` is a windowed watchdog with its own clock. Its counter and
window logic run on ``wdt_clk``, asynchronous to the register port's
``clk``, so that a stopped or runaway bus clock is still caught. A program
services it with a two-byte key; a service too early, a wrong key or keys
out of order, or no service by the end of the window trips it. A clock
monitor in the register domain counts ``wdt_clk`` edges over a window of
``clk`` clocks and trips the ``clk`` copy of the trip with cause CLOCK when
the count leaves a programmable band, so that a watchdog whose own clock
stops, slows down or runs fast still trips. Named constants are in the
package ``wdt_pkg``.

::

        clk domain (register port)                      wdt_clk domain
   +-----------------------------------+          +-----------------------------------+
   | wdt_regs: registers, lock,        |  event   | wdt_core: enable, prescaler,      |
   |   key check, readback, COUNT hold |==(hs)===>|   window, trip, cause, warning,   |
   |                                   | bad key  |   reset-request pulse             |
   |                                   |--(2ff)-->|                                   |
   |   snapshot, TRIPPED, CAUSE        |<==(hs)===|   status snapshot                 |
   |                                   | toggle   |                                   |
   | wdt_clock_mon: window, count,     |<-(2ff)---|   clock toggle (every wdt_clk     |
   |   band check -> CAUSE.CLOCK       |          |   edge)                           |
   +-----------------------------------+ snapshot +-----------------------------------+
        ^ reg_* port        trip    ^ enable_strap   ^ enable_strap  ^ core_halted
                                      (2ff)            (2ff)           (2ff)
                                                 wdt_trip  wdt_reset_req  wdt_warn

   (hs) = cdc_handshake, (2ff) = sync_2ff

Ports
=====

===================  =====  ==========  ===============================================
port                 width  domain      meaning
===================  =====  ==========  ===============================================
``clk``              1      clk         register-port clock
``rst_n``            1      async       register-domain reset, active low
``reg_addr``         5      clk         register port (`Register port`_)
``reg_wdata``        8      clk
``reg_write``        1      clk
``reg_read``         1      clk
``reg_rdata``        8      clk
``trip``             1      clk         trip flag, clk copy (the watchdog domain's trip
                                        or the clock monitor's), latched until ``rst_n``
``wdt_clk``          1      wdt         watchdog clock
``wdt_rst_n``        1      async       watchdog-domain reset, active low
``enable_strap``     1      async       1: enable the watchdog and the clock monitor
                                        (sticky), through a ``sync_2ff`` in each domain
``core_halted``      1      async       the sequencer's ``core_halted``, through a
                                        ``sync_2ff``
``wdt_trip``         1      wdt         trip flag, latched until ``wdt_rst_n``
``wdt_reset_req``    1      wdt         reset request, ``ResetPulseCycles`` = 16 clocks
``wdt_warn``         1      wdt         early warning (interrupt), level
===================  =====  ==========  ===============================================

Every output except ``reg_rdata`` (combinational, as the register port requires) is a
flop output.

Registers
=========

Register port address width 5. Registers marked *lockable* ignore writes
while LOCKED = 1. Unlisted bits read 0 and ignore writes; addresses 0x18 and
above read 0.

======  ===========  ======  =========  =============================================
addr    name         access  reset      contents
======  ===========  ======  =========  =============================================
0x0     ID           R       0x57       block identity (``WdtId``)
0x1     CTRL         R/W1    0x00       [0] ENABLE: write 1 to enable; reads
                                        STATUS.ENABLED. [1] LOCK: write 1 to lock the
                                        configuration until ``rst_n``; reads LOCKED.
                                        Writing 0 has no effect on either bit.
0x2     CONFIG       R/W     0x00       [0] FREEZE: stop while ``core_halted`` = 1;
                                        lockable
0x3     PRESCALE     R/W     0xFF       P: one tick every P + 1 ``wdt_clk`` clocks;
                                        lockable
0x4     CLOSED_LO    R/W     0x00       C[7:0], closed window in ticks; lockable
0x5     CLOSED_HI    R/W     0x00       C[15:8]; lockable
0x6     OPEN_LO      R/W     0x00       O[7:0], open window in ticks; lockable
0x7     OPEN_HI      R/W     0x04       O[15:8] (reset O = 1024); lockable
0x8     WARN_LO      R/W     0x00       W[7:0], warning lead in ticks, 0 = off;
                                        lockable
0x9     WARN_HI      R/W     0x00       W[15:8]; lockable
0xA     KEY          W       \-         service key bytes; reads 0
0xB     STATUS       R       0x00       see below
0xC     CAUSE        R       0x00       [0] EARLY, [1] LATE, [2] BAD_KEY: clk copy of the
                                        watchdog domain's cause; [3] CLOCK: the clock
                                        monitor (`Clock monitor`_); latched with TRIPPED
                                        until ``rst_n``
0xD     COUNT_LO     R       0x00       COUNT[7:0] of the snapshot. **Read side
                                        effect:** latches COUNT[15:8] of the same
                                        snapshot into COUNT_HI
0xE     COUNT_HI     R       0x00       the byte latched by the last COUNT_LO read
0xF     MON_CTRL     R/W1    0x00       [0] ON: write 1 to switch the clock monitor
                                        on; reads whether it is on. Writing 0 has no
                                        effect; not lockable
0x10    MON_WIN_LO   R/W     0xFF       MW[7:0], monitor window in ``clk`` clocks;
                                        lockable
0x11    MON_WIN_HI   R/W     0xFF       MW[15:8] (reset MW = 65,535); lockable
0x12    MON_MIN_LO   R/W     0x01       MIN[7:0], lowest count in the band; lockable
0x13    MON_MIN_HI   R/W     0x00       MIN[15:8] (reset MIN = 1); lockable
0x14    MON_MAX_LO   R/W     0xFF       MAX[7:0], highest count in the band; lockable
0x15    MON_MAX_HI   R/W     0xFF       MAX[15:8] (reset MAX = 65,535); lockable
0x16    MON_CNT_LO   R       0x00       MON_COUNT[7:0], the count of the last completed
                                        monitor window. **Read side effect:** latches
                                        MON_COUNT[15:8] into MON_CNT_HI
0x17    MON_CNT_HI   R       0x00       the byte latched by the last MON_CNT_LO read
======  ===========  ======  =========  =============================================

The reset values of CONFIG, PRESCALE, CLOSED, OPEN and WARN are the
watchdog domain's defaults (``DefaultPrescale`` 0xFF, ``DefaultClosed`` 0,
``DefaultOpen`` 1024, ``DefaultWarn`` 0, FREEZE 0), used when the strap
enables it. A 16-bit value is written low byte and high byte in either order;
both bytes are taken at the next service, so a program writes both before it
services.

STATUS
------

=====  =========  ===============================================================
bit    name       meaning
=====  =========  ===============================================================
0      ENABLED    snapshot: the watchdog runs (strap or register)
1      TRIPPED    clk copy of the trip flag (same as the ``trip`` pin)
2      BUSY       a start or service is on its way to the watchdog domain
3      WARN       snapshot: ``wdt_warn``
4      OPEN       snapshot: the open window (0: closed window or not enabled)
5      FROZEN     snapshot: FREEZE is active and the core is halted
6      ARMED      the first key byte was accepted; the second is due
7      LOCKED     the configuration is locked
=====  =========  ===============================================================

"Snapshot" fields come from the last status snapshot (`Crossings and
latency`_); they lag the watchdog domain.

Enable and configuration
========================

* The watchdog domain is enabled by ``enable_strap`` = 1 (at any time,
  synchronized) or by a start event from a CTRL write with ENABLE = 1. Once
  enabled it stays enabled until ``wdt_rst_n``; nothing disables it.
* A CTRL write with ENABLE = 1 sends a start event only when STATUS.ENABLED
  = 0 and BUSY = 0; otherwise it has no effect on ENABLE. The start event
  carries the configuration registers as they are at the write.
* The watchdog domain holds the *active* configuration. It changes only at a
  window start: the start event loads the configuration it carries; a strap
  enable keeps the defaults; a valid service loads the configuration that the
  service event carries (the registers as they were when the second key byte
  was written). A start event reaching a watchdog that is already enabled is
  ignored, configuration included. A strap enable and a start event at the
  same edge load the start event's configuration.
* LOCK = 1 makes CONFIG, PRESCALE, CLOSED_*, OPEN_*, WARN_* and the clock
  monitor's MON_WIN_*, MON_MIN_* and MON_MAX_* read-only until ``rst_n``.
  LOCK does not affect ENABLE, MON_CTRL.ON, KEY or the active
  configuration.
* O = 0 is taken as O = 1. C = 0 means no closed window.

Service key
===========

A service is two writes to KEY: ``KeyFirst`` = 0x5A, then ``KeySecond`` =
0xA5. Other register accesses may come between them; there is no time limit
between the two bytes. Each KEY write is judged in the clk domain:

+---------------------------------------------+---------------------------------------+
| condition at the KEY write                  | result                                |
+=============================================+=======================================+
| the snapshot shows the watchdog not enabled | ignored                               |
| or tripped, or a bad key is pending         |                                       |
+---------------------------------------------+---------------------------------------+
| BUSY = 1                                    | bad key                               |
+---------------------------------------------+---------------------------------------+
| ARMED = 0 and byte = 0x5A                   | ARMED := 1                            |
+---------------------------------------------+---------------------------------------+
| ARMED = 0 and byte /= 0x5A                  | bad key                               |
+---------------------------------------------+---------------------------------------+
| ARMED = 1 and byte = 0xA5                   | ARMED := 0; service event sent (BUSY) |
+---------------------------------------------+---------------------------------------+
| ARMED = 1 and byte /= 0xA5 (0x5A included)  | ARMED := 0; bad key                   |
+---------------------------------------------+---------------------------------------+

A bad key sets a flag in the clk domain that stays set until a reset of
either domain; it reaches the watchdog domain through a ``sync_2ff`` and trips
it there. A bad key is a trip even when the window would have accepted a
service.

Window and ticks
================

The window counts *ticks*. At a window start (enable, or a valid service) the
prescaler and the counter restart: the watchdog enters the closed window
(the open window if C = 0) with COUNT = 0. Tick k after a window start comes
at the ``wdt_clk`` edge E0 + k x (P + 1), where E0 is the window-start edge
and only unfrozen edges are counted. At each tick COUNT counts up; at the
tick that makes COUNT = C in the closed window the open window begins with
COUNT = 0.

Let n be the number of ticks at edges after E0 and before the edge at which
the watchdog domain acts on a service (a tick at that same edge is not
counted: the service sees the state before the edge).

======================  ====================  ======================================
n                       service is            result
======================  ====================  ======================================
n <= C - 1              in the closed window  trip, cause EARLY
C <= n <= C + O - 1     in the open window    valid: window start, new configuration
======================  ====================  ======================================

The tick n = C + O trips the watchdog with cause LATE, at edge
E0 + (C + O) x (P + 1). A valid service acted on at that same edge wins: no
trip. So the edges a test checks are: a service with n = C - 1 (early),
C, C + 1 (valid); n = C + O - 1 (valid) and the timeout tick C + O (late).

Trip causes
===========

At each ``wdt_clk`` edge, with the watchdog enabled and not yet tripped, and
using the state before the edge:

============  ==================================================================
cause         event at this edge
============  ==================================================================
EARLY (0)     a service event arrives in the closed window
LATE (1)      the tick that makes the open-window count reach O, without a valid
              service at the same edge
BAD_KEY (2)   the synchronized bad-key flag is 1
============  ==================================================================

If any of them occurs, ``wdt_trip`` rises at this edge and CAUSE (watchdog
domain) takes exactly the set of events of this edge (EARLY and LATE exclude
each other; BAD_KEY may come with either). Then the counter, prescaler,
window state, active configuration and warning hold, later events are
ignored, and the trip flag and cause stay until ``wdt_rst_n``. The watchdog
never trips without a cause, and the cause never changes while tripped.

Events while not enabled, or after the trip, are ignored. A service event
reaching a watchdog that is not enabled is ignored.

Outputs
-------

* ``wdt_trip``: 1 from the trip edge until ``wdt_rst_n``.
* ``wdt_reset_req``: 1 for exactly ``ResetPulseCycles`` = 16 ``wdt_clk``
  clocks, starting with the clock after the trip edge; once per trip.
* ``trip`` and CAUSE (clk copy): CAUSE[2:0] takes the watchdog domain's
  cause, and ``trip`` rises, in the clock after the first snapshot that
  shows the trip arrives (once: later snapshots change neither); CAUSE[3]
  (CLOCK) and ``trip`` are set by the clock monitor (`Clock monitor`_).
  ``trip`` = 1 exactly when the clk CAUSE /= 0; both are held until
  ``rst_n``. After ``rst_n`` they are set again from the next snapshot if
  the watchdog domain is still tripped.
* ``wdt_warn``: 1 while the watchdog is in the open window with at most W
  ticks left (O - COUNT <= W), W /= 0. It rises at the tick that leaves W
  ticks to the timeout (at the open-window start if W >= O) and falls at the
  next window start; it holds after a trip.

Freeze while halted
===================

With FREEZE = 1 in the active configuration, the synchronized
``core_halted`` = 1 stops the prescaler and the counter: no tick, no
timeout, edges not counted. Services and bad keys are still judged against
the held state. FREEZE is 0 after reset, so a debugger halt does not stop the
watchdog unless a program asked for it.

Reading the counter
===================

COUNT is the tick count in the current window (closed or open, STATUS.OPEN
says which; the two bytes come from one snapshot): read COUNT_LO, then
COUNT_HI. The snapshot lags the watchdog domain (below).

Clock monitor
=============

``wdt_clock_mon`` in the register domain checks that ``wdt_clk`` runs at
the expected rate. The watchdog domain toggles a flop at every ``wdt_clk``
edge; the register domain synchronizes the toggle, counts its changes over a
window of MW' = max(MW, 1) ``clk`` clocks, and at the end of each window
compares the count with the band [MIN, MAX]. A stopped ``wdt_clk`` counts 0,
a slow one too few, a fast one too many: every one is a count outside the
band, which trips the ``clk`` copy with cause CLOCK.

::

   wdt_clk domain          clk domain
   toggle_q ---------> sync_2ff ---> toggle_sync --+--> edge = toggle_sync XOR toggle_prev
   (flips at every                                  +--> toggle_prev (loads toggle_sync)
    wdt_clk edge)        edge --> count, timer --> at the window's last clock:
                                                    n = count + edge; n < MIN or n > MAX -> CLOCK

State and rules, all in ``clk`` except the toggle; "the clock" is the one
before the edge:

=======================  ======  ==========================================================
flop                     reset   at every edge
=======================  ======  ==========================================================
``toggle_q`` (wdt_clk)   0       (at every ``wdt_clk`` edge) NOT ``toggle_q``; 0 while the
                                 watchdog domain is in reset
``toggle_sync``          0       ``toggle_q`` two ``clk`` edges earlier (``sync_2ff``)
``toggle_prev``          0       ``toggle_sync``
ON                       0       1 after a clock with a MON_CTRL write with bit 0 = 1, or
                                 with the strap synchronized into ``clk`` at 1; never 0
                                 again until ``rst_n``
``mon_timer``            0       0 while ON = 0 or in the window's last clock; otherwise
                                 ``mon_timer`` + 1
``mon_count``            0       0 while ON = 0 or in the window's last clock; otherwise
                                 ``mon_count`` + ``edge``
MON_COUNT                0       n, in the window's last clock; otherwise held
CAUSE[3] (CLOCK),        0       1 in the window's last clock when n < MIN or n > MAX;
``trip``                         otherwise held (until ``rst_n``)
=======================  ======  ==========================================================

* ``edge`` = ``toggle_sync`` XOR ``toggle_prev``: 1 in a clock for each
  change of the synchronized toggle, that is, for each ``wdt_clk`` edge.
* A clock with ON = 1 is the window's *last clock* when ``mon_timer`` >=
  MW' - 1 (MW' of that clock); n = ``mon_count`` + ``edge`` of that clock.
* So with the monitor switched on at edge E (the edge ending the MON_CTRL
  write clock) and MW unchanged, window j (j = 0, 1, ..) is clocks
  E + j x MW' .. E + (j + 1) x MW' - 1, and its count is the number of its
  clocks with ``edge`` = 1:

    n_j = sum of ``edge`` over the MW' clocks of window j;
    CLOCK is set at edge E + (j + 1) x MW' exactly when n_j < MIN or
    n_j > MAX.

* ``trip`` rises at that edge, and CAUSE.CLOCK reads 1 from the clock after
  it. The monitor keeps running after a trip (MON_COUNT keeps being
  updated); CLOCK stays set.
* MIN > MAX trips at the end of every window. MIN = 0 never trips on a low
  count (a stopped clock is then not detected); MAX >= MW' never trips on a
  high count, since n <= MW' (at most one counted edge a clock).
* The band and the window are used in each clock as the registers hold
  them: a write (possible until LOCK) takes effect from the next clock and
  applies to the window in progress; a MW write that makes MW' - 1 <=
  ``mon_timer`` makes the next clock the window's last.

Latency. A ``wdt_clk`` edge in clock e changes ``toggle_sync`` at edge
e + 2 (e + 3 after a metastable first stage) and counts in clock e + 2
(e + 3): the window counts the ``wdt_clk`` edges of a time span of MW' clock
periods shifted two clocks back. For a ``wdt_clk`` of frequency f_wdt (up to
the countable limit below), x = MW' x f_wdt / f_clk gives n in
floor(x) - 1 .. ceil(x) + 1 (the window's phase gives floor or ceil, a
metastable sample at either end one more or one less). So for a
``wdt_clk`` known to lie between f_lo and f_hi, with ``clk`` between
fc_lo and fc_hi: MIN = floor(MW' x f_lo / fc_hi) - 1, MAX = ceil(MW' x f_hi /
fc_lo) + 1. A ``wdt_clk`` that stops trips CLOCK at the end of the first
window with n < MIN; with MIN >= 1 that is at most 2 x MW' + 3 ``clk``
clocks after its last edge.

Enable. ON follows the watchdog's own rule: a MON_CTRL write with bit 0 = 1,
or ``enable_strap`` = 1 (through its own ``sync_2ff`` in ``clk``: ON at the
3rd ``clk`` edge after the strap rises), switches it on, and nothing but
``rst_n`` switches it off. Its settings have the defaults MW = 65,535,
MIN = 1, MAX = 65,535: a strap-enabled monitor trips only when ``wdt_clk``
gives no edge in a window of 65,535 clocks (1.78 ms at 36.864 MHz, so below
about 0.6 kHz or stopped). With the strap tied to 1, ``rst_n`` must be held
until ``wdt_clk`` runs (an oscillator's start-up), or the first window
trips. The lock covers MW, MIN and MAX, not ON.

``wdt_clk`` frequency
---------------------

The highest ``wdt_clk`` frequency the block supports is 36.864 MHz, equal
to ``clk``'s (the layout constrains ``wdt_clk`` at 27.127 ns). The toggle
changes at every ``wdt_clk`` edge, so it runs at half the ``wdt_clk`` rate
and holds each level for one ``wdt_clk`` period. The ``sync_2ff`` in
``clk`` sees every level, and the count is exact to the +/-1 above, only
when each level lasts longer than one ``clk`` period plus the first stage's
sampling window (setup, hold, jitter; the specification allows 1 ns):

* *Countable limit*: T_wdt >= T_clk + 1 ns, with ``clk`` at 36.864 MHz:
  ``wdt_clk`` at most 35.55 MHz. The monitor is specified up to this limit.
* From the countable limit up to 36.864 MHz (both clocks at the block's
  maximum), a level of the toggle can lie between two samples, or a
  metastable sample resolve so that it is skipped: two edges are lost at a
  time, repeatedly while the two clocks' phases stay close. The count is
  then low by an even number that the specification does not bound, and a
  healthy ``wdt_clk`` can trip CLOCK. A monitored ``wdt_clk`` stays at or
  below the countable limit (for example a watchdog oscillator of
  32.768 kHz to 18.432 MHz).
* The count saturates at one a clock: n <= MW'. A ``wdt_clk`` above
  ``clk``'s frequency, outside the block's specification, aliases: n is about
  MW' times the distance of f_wdt / f_clk from the nearest even number (a
  ``wdt_clk`` at 2 x f_clk counts about 0, at 1.5 x f_clk about MW' / 2).
  Such a clock can count inside the band and is then not detected; it
  also breaks the watchdog domain's own timing.

Integrator wiring
-----------------

``wdt_trip`` and ``wdt_reset_req`` are ``wdt_clk`` flops: when ``wdt_clk``
stops (the failure the monitor is for) they never move. Only the ``clk``
copy carries a CLOCK trip, so an integrator wires from it:

* ``trip`` to the safe-state driver: to a ``fault_in`` input of
  ``overseer_safe_out`` (its own cause bit, no glue logic), beside
  ``wdt_trip`` on its ``wdt_trip`` input, so that either copy forces the
  safe state;
* ``trip`` to the system's reset controller as a level, as the reset
  request of a CLOCK trip (``wdt_reset_req`` does not pulse without
  ``wdt_clk``); ``trip`` stays 1 until ``rst_n``.

Crossings and latency
=====================

==================  ============  ===============  =================================================
what                direction     wrapper          latency
==================  ============  ===============  =================================================
start, service      clk -> wdt    cdc_handshake    acted on at the 4th ``wdt_clk`` edge after the clk
                                                   edge ending the CTRL or second KEY write clock
                                                   (5th with metastability); BUSY lasts at most
                                                   6 ``wdt_clk`` + 5 ``clk`` periods (8 + 7)
bad-key flag        clk -> wdt    sync_2ff         trip at the 3rd ``wdt_clk`` edge after the clk edge
                                                   ending the bad KEY write clock (4th)
``enable_strap``    pin -> wdt    sync_2ff         enabled at the 3rd ``wdt_clk`` edge after it rises
``core_halted``     pin -> wdt    sync_2ff         the 3rd ``wdt_clk`` edge after a change is the first
                                                   to use the new value
``enable_strap``    pin -> clk    sync_2ff         monitor ON at the 3rd ``clk`` edge after it rises
clock toggle        wdt -> clk    sync_2ff         a ``wdt_clk`` edge in clock e counts in clock e + 2
                                                   (e + 3); see `Clock monitor`_
status snapshot     wdt -> clk    cdc_handshake    free running: outside resets, refreshed at least
                                                   every 6 ``clk`` + 6 ``wdt_clk`` periods; what STATUS and COUNT
                                                   show is the watchdog state of an edge at most
                                                   10 ``clk`` + 6 ``wdt_clk`` periods earlier;
                                                   ``trip`` and CAUSE follow one ``clk`` later
resets              pins          reset_sync       asserted at the 1st edge of the domain's clock after
                                                   the pin falls (2nd), taken by every flop at the
                                                   next edge; the handshakes' copies also at once
                                                   (`Resets`_); released at the 2nd edge after the
                                                   pin rises (3rd)
==================  ============  ===============  =================================================

Start and service events carry the configuration registers. The snapshot
carries ENABLED, the trip flag, CAUSE, WARN, OPEN, FROZEN and COUNT, all
sampled at one ``wdt_clk`` edge. The figures without
metastability are those a simulation shows. What a domain takes from a
handshake changes only at that domain's clock edges (`cdc_handshake`_): the
crossing takes a start or service at the 3rd ``wdt_clk`` edge and hands it
to ``wdt_core`` from a flop, which acts on it at the next edge; a reset
asserts only at an edge of its domain's clock (`Resets`_), so no fall of a
reset pin between two ``wdt_clk`` edges can change what ``wdt_core`` takes
at the next one.

Resets
======

Each domain has its own reset pin. The crossings have a third reset,
asserted in both domains when either pin is low (each domain's copy through
its own ``reset_sync``), so a reset of either side flushes every crossing.

Each ``reset_sync`` of a domain's registers asserts its reset at the 1st edge
of its domain's clock after its pin term falls (the 2nd if the setup and
hold window of the 1st catches the fall); every flop of that reset takes it
at the next edge, all at one edge, and runs on up to it. It releases the
reset at the 2nd edge after the pin term rises (the 3rd after a metastable
first stage). The crossings' reset reaches two kinds of user:

* the two ``cdc_handshake`` instances and the bad-key flag's synchronizer
  take copies with ``ASSERT_AT_ONCE`` = 1, one per clock, asserted at once
  as the handshake's flush rules need (`cdc_handshake`_);
* the held snapshot in the clk domain takes the plain reset: the OR of the
  clk domain's reset and a plain copy of ``wdt_rst_n`` on ``clk``, so it is
  reset whole, at one edge, and at the same edge as the clk copies of
  TRIPPED and CAUSE when ``rst_n`` falls: the clk copy of TRIPPED and CAUSE
  takes it from before or after that edge, never partly reset, and a STATUS
  or CTRL read shows either state whole. BUSY (STATUS) comes from the start
  and service handshake, whose reset asserts at once: it reads 0 from the
  clock in which the pin term falls, the event in flight being dropped then.

The bad-key flag enters the watchdog domain through a ``sync_2ff`` whose
input is masked, like a handshake's, while the clk copy of the crossings'
reset asserted at once is 1: the flag (a clk flop, cleared at the edge at
which the clk domain takes the reset) is never seen by a watchdog domain
that has left a short reset first.

====================  ===========================================================
reset                 clears
====================  ===========================================================
``rst_n``             clk domain: configuration registers (to the defaults),
                      LOCK, the clk copies of TRIPPED and CAUSE, COUNT_HI; the
                      clock monitor (ON, its settings to the defaults,
                      ``mon_timer``, ``mon_count``, MON_COUNT, MON_CNT_HI,
                      ``toggle_sync``, ``toggle_prev``, the strap's ``clk``
                      synchronizer)
``wdt_rst_n``         watchdog domain: enabled, window state, prescaler, active
                      configuration (to the defaults), trip flag, CAUSE, warning,
                      reset request; strap and ``core_halted`` synchronizers; the
                      clock toggle (held at 0 while in reset)
either (crossings)    ARMED, the bad-key flag and its synchronizer, the snapshot
                      (STATUS snapshot fields and COUNT read 0 until the next
                      one), both sides of both handshakes (BUSY = 0; their
                      word registers have no reset, `cdc_handshake`_)
====================  ===========================================================

* ``rst_n`` alone, in operation: the watchdog domain keeps counting with its
  active configuration and keeps its trip. A start or service in flight is
  delivered whole or dropped; a pending bad key that has not reached the
  watchdog domain is dropped. The register defaults come back and are sent
  with the next service. ``trip`` and CAUSE return from the next snapshot if
  the watchdog domain is tripped.
* ``wdt_rst_n`` alone, in operation: the watchdog domain restarts disabled
  (or enabled with the defaults if the strap is 1), not tripped. The
  register domain keeps its configuration and LOCK, and its ``trip`` and
  CAUSE stay latched until ``rst_n``. The key sequence restarts (ARMED = 0).
  A program enables it again with CTRL.ENABLE once STATUS.ENABLED reads 0.
  The clock toggle stands still while the watchdog domain is in reset: the
  monitor's window counts that time as a stopped ``wdt_clk``, so a
  watchdog-domain reset that lasts long enough for a window to fall below
  MIN trips CLOCK (a watchdog held in reset does not watch).
* ``rst_n`` alone also switches the clock monitor off (unless the strap is
  1) and clears CAUSE.CLOCK with the rest of the clk copy.

Checkers and formal
===================

``overseer_wdt_checker`` (bound to ``overseer_wdt``) and the checkers bound
to ``wdt_core``, ``wdt_regs`` and ``cdc_handshake`` assert, among others:

* no trip without a cause: ``wdt_trip`` = 1 exactly when CAUSE /= 0, in the
  watchdog domain, and ``trip`` = 1 exactly when the clk CAUSE /= 0;
* the clock monitor's trip rule: CLOCK is set at an edge exactly when the
  clock before it is the last clock of a window (ON, ``mon_timer`` >=
  MW' - 1) and n < MIN or n > MAX; a window lasts MW' clocks; its count is
  the number of its clocks with ``edge``; ON, CLOCK and ``trip`` never fall
  before ``rst_n``; MW, MIN and MAX hold while locked; the toggle's
  synchronizer output is the toggle two ``clk`` edges earlier;
* the cause matches the event: at the edge where the trip flag rises, CAUSE
  equals the set of events of that edge; CAUSE never changes while tripped;
* the reset request is 16 clocks long and comes once per trip; the warning
  matches its definition; the window state and counter stay in range;
* each handshake: data stable while BUSY, no ``src_valid`` while BUSY,
  ``dst_valid`` one clock, ``dst_valid`` and ``dst_data`` changing only at
  destination clock edges, request and acknowledge in four-phase order; the
  bad-key flag, once set, stays until a reset.

The trip causes are restated once, from the table above, in
``wdt_cause_ref``; the checker and the proof compare the cause register with
it. The first two properties, with "a trip at every event", are also proved
on ``wdt_core`` by SymbiYosys (``formal/wdt``, k-induction, every input free
after reset). The monitor's window and count are restated in
``wdt_clock_mon_ref`` (its own window timer and edge count, from the rules
above); the proof ``formal/wdt/wdt_clock_mon.sby`` (k-induction, on
``wdt_regs`` with ``wdt_clock_mon``, every input free after reset, the
synchronized toggle included, so any ``wdt_clk`` behaviour) shows that
CLOCK is set exactly by the restated rule, that CLOCK, ``trip`` and ON are
sticky and that the band and window hold while locked; the bound checker
asserts the same properties as concurrent SVA.

Tests (from this chapter)
=========================

On a model written from this chapter: every trip cause; each window edge at
n - 1, n and n + 1 ticks (closed end, open end, warning point); the lock and
the freeze; reset of either domain in operation; random configurations on
fixed seeds; clock ratios ``clk`` : ``wdt_clk`` from 1:7 to 7:1 with random
phase; ``rst_n`` alone falling at several points inside the ``wdt_clk``
clock in which a start or a service is handed to ``wdt_core``, at several
clock ratios; the register port protocol; the crossings checked by the bound
assertions. Clock monitor: a stopped ``wdt_clk`` (and one stopped by a long
``wdt_rst_n``), a slow one and a fast one (within the countable limit) each
trip CLOCK at the end of the window the rule names; counts at MIN - 1, MIN,
MAX and MAX + 1; MIN > MAX; MW = 0 and 1; ON by MON_CTRL and by the strap,
and that nothing switches it off; the lock on MW, MIN and MAX; MON_COUNT
and its atomic read; CLOCK together with a watchdog-domain trip in CAUSE. A test places a service in the middle of a tick so that the
crossing latency above cannot move it across a tick edge. ``wdt_rst_n``
alone falling in the hold window of the ``clk`` edge that loads the first
held snapshot showing a trip, with the window modelled (each flop with an
untimed path from the pin takes the fall at that edge or the next, bit by
bit): the clk copy takes TRIPPED and CAUSE from one snapshot or not at all.
A ``wdt_rst_n`` pulse of one to five ``clk`` periods after a bad-key trip,
with ``wdt_clk`` faster than ``clk``: the watchdog does not trip again, and
a new bad key still trips it.

Known issues
============

* LOCK lasts until ``rst_n``: after a register-domain reset the
  configuration can be written again (the active configuration in the
  watchdog domain is kept until the next service).
* A bad key followed by a reset of either domain within about three
  ``wdt_clk`` periods may be dropped (the crossing is flushed by the reset).
* STATUS.OPEN and COUNT may come from different snapshots when they are read
  in two accesses; COUNT_LO and COUNT_HI always come from one.
* The clock monitor counts exactly only up to the countable limit (35.55 MHz
  with ``clk`` at 36.864 MHz); between it and the block's maximum of
  36.864 MHz it can lose edges in pairs and trip CLOCK on a healthy clock,
  and a ``wdt_clk`` above ``clk``'s frequency can alias into the band
  undetected (`wdt_clk frequency`_).
* ``wdt_trip`` and ``wdt_reset_req`` cannot act without ``wdt_clk``; a CLOCK
  trip reaches the system only through ``trip`` as wired in `Integrator
  wiring`_.
* The register-port address widened from 4 to 5 bits for the monitor's
  registers: a master that drives only 4 address bits reaches none of them.
* ``wdt_reset`` and ``wdt_handover`` pulse ``rst_n`` alone (``wdt_reset``
  also both pins together), never ``wdt_rst_n`` alone; where a start or
  service is in flight at the reset they accept the event delivered or
  dropped, as `Resets`_ allows (the crossing's own bench holds it to the
  stricter rule of `cdc_handshake`_).
* ``wdt_handover`` runs without delays: it shows that an ``rst_n`` fall
  between two ``wdt_clk`` edges neither changes the watchdog domain's event
  input nor splits the event, not what a fall within a flop's setup and
  hold window does; 60 rounds (six ratios, five points, start and
  service).
* The benches (``wdt_directed``, ``wdt_sweep``, ``wdt_clock_monitor``,
  ``wdt_reset``, ``wdt_handover``, ``wdt_bad_key_reset``, ``system_wdt``)
  place every
  ``clk`` edge on an even and every ``wdt_clk`` edge on an odd picosecond, so
  the two clocks never share an edge, and a simulation has no metastability:
  only the 4th-edge start and service latency is exercised, never the 5th.
* Reads of snapshot fields (STATUS, CTRL.ENABLED, COUNT) and of the ``clk``
  copies of the trip and CAUSE are checked against every value that the lag
  bounds of `Crossings and latency`_ allow at the read, not against one
  value; KEY and CTRL writes are placed where the bounds decide their
  outcome (the model refuses any other placement), so the outcome of a
  key byte written while the snapshot is still changing is not tested.
* The clock-ratio sweep runs nine ratios from 1:7 to 7:1 with one random
  phase each on the bench's seed; the random sweep runs 20 configurations
  with C up to 12 and O up to 6 ticks. A strap enable and a start event at
  the same edge, and ``enable_strap`` or ``core_halted`` changing within two
  ``wdt_clk`` clocks of a reset, are not tested.
* The clock monitor is tested up to its countable limit (a ``wdt_clk``
  period of 28.128 ns), not between that limit and 36.864 MHz nor above
  ``clk``'s frequency; ``wdt_clk`` changes period or stops only at its
  falling edges, never as a runt pulse; the random sweep does not program the
  monitor.
