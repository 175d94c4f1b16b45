=================
Windowed watchdog
=================

``overseer_wdt`` is a windowed watchdog with its own clock. Its counter and
window logic run on ``wdt_clk``, asynchronous to the register port's
``clk``, so that a stopped or runaway bus clock is still caught. A program
services it with a two-byte key; a service too early, a wrong key or keys
out of order, or no service by the end of the window trips it. Named
constants are in the package ``wdt_pkg``.

::

        clk domain (register port)                      wdt_clk domain
   +-----------------------------------+          +-----------------------------------+
   | wdt_regs: registers, lock,        |  event   | wdt_core: enable, prescaler,      |
   |   key check, readback, COUNT hold |==(hs)===>|   window, trip, cause, warning,   |
   |                                   | bad key  |   reset-request pulse             |
   |                                   |--(2ff)-->|                                   |
   |   snapshot, TRIPPED, CAUSE        |<==(hs)===|   status snapshot                 |
   +-----------------------------------+ snapshot +-----------------------------------+
        ^ reg_* port        trip                     ^ enable_strap  ^ core_halted
                                                     (2ff)           (2ff)
                                                 wdt_trip  wdt_reset_req  wdt_warn

   (hs) = cdc_handshake, (2ff) = sync_2ff

Ports
=====

===================  =====  ==========  ===============================================
port                 width  domain      meaning
===================  =====  ==========  ===============================================
``clk``              1      clk         register-port clock
``rst_n``            1      async       register-domain reset, active low
``reg_addr``         4      clk         register port (`Register port`_)
``reg_wdata``        8      clk
``reg_write``        1      clk
``reg_read``         1      clk
``reg_rdata``        8      clk
``trip``             1      clk         trip flag, clk copy, latched until ``rst_n``
``wdt_clk``          1      wdt         watchdog clock
``wdt_rst_n``        1      async       watchdog-domain reset, active low
``enable_strap``     1      async       1: enable (sticky), through a ``sync_2ff``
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

Register port address width 4. Registers marked *lockable* ignore writes
while LOCKED = 1. Unlisted bits read 0 and ignore writes; addresses 0xF and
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
0xC     CAUSE        R       0x00       [0] EARLY, [1] LATE, [2] BAD_KEY; clk copy,
                                        latched with TRIPPED until ``rst_n``
0xD     COUNT_LO     R       0x00       COUNT[7:0] of the snapshot. **Read side
                                        effect:** latches COUNT[15:8] of the same
                                        snapshot into COUNT_HI
0xE     COUNT_HI     R       0x00       the byte latched by the last COUNT_LO read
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
* LOCK = 1 makes CONFIG, PRESCALE, CLOSED_*, OPEN_* and WARN_* read-only
  until ``rst_n``. LOCK does not affect ENABLE, KEY or the active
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
* ``trip`` and CAUSE (clk copy): set together in the clock after the first
  snapshot that shows the trip arrives, and held until ``rst_n``. After ``rst_n`` they are set
  again from the next snapshot if the watchdog domain is still tripped.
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

Crossings and latency
=====================

==================  ============  ===============  =================================================
what                direction     wrapper          latency
==================  ============  ===============  =================================================
start, service      clk -> wdt    cdc_handshake    acted on at the 3rd ``wdt_clk`` edge after the clk
                                                   edge ending the CTRL or second KEY write clock
                                                   (4th with metastability); BUSY lasts at most
                                                   6 ``wdt_clk`` + 5 ``clk`` periods (8 + 7)
bad-key flag        clk -> wdt    sync_2ff         trip at the 3rd ``wdt_clk`` edge after the clk edge
                                                   ending the bad KEY write clock (4th)
``enable_strap``    pin -> wdt    sync_2ff         enabled at the 3rd ``wdt_clk`` edge after it rises
``core_halted``     pin -> wdt    sync_2ff         the 3rd ``wdt_clk`` edge after a change is the first
                                                   to use the new value
status snapshot     wdt -> clk    cdc_handshake    free running: outside resets, refreshed at least
                                                   every 6 ``clk`` + 6 ``wdt_clk`` periods; what STATUS and COUNT
                                                   show is the watchdog state of an edge at most
                                                   9 ``clk`` + 6 ``wdt_clk`` periods earlier;
                                                   ``trip`` and CAUSE follow one ``clk`` later
resets              pins          reset_sync       asserted at once, released at the 2nd edge of the
                                                   domain's clock after the pin rises
==================  ============  ===============  =================================================

Start and service events carry the configuration registers. The snapshot
carries ENABLED, the trip flag, CAUSE, WARN, OPEN, FROZEN and COUNT, all
sampled at one ``wdt_clk`` edge. The figures without
metastability are those a simulation shows.

Resets
======

Each domain has its own reset pin. The crossings have a third reset,
asserted in both domains when either pin is low (each domain's copy through
its own ``reset_sync``), so a reset of either side flushes every crossing.

====================  ===========================================================
reset                 clears
====================  ===========================================================
``rst_n``             clk domain: configuration registers (to the defaults),
                      LOCK, the clk copies of TRIPPED and CAUSE, COUNT_HI
``wdt_rst_n``         watchdog domain: enabled, window state, prescaler, active
                      configuration (to the defaults), trip flag, CAUSE, warning,
                      reset request; strap and ``core_halted`` synchronizers
either (crossings)    ARMED, the bad-key flag and its synchronizer, the snapshot
                      (STATUS snapshot fields and COUNT read 0 until the next
                      one), both sides of both handshakes (BUSY = 0)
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

Checkers and formal
===================

``overseer_wdt_checker`` (bound to ``overseer_wdt``) and the checkers bound
to ``wdt_core``, ``wdt_regs`` and ``cdc_handshake`` assert, among others:

* no trip without a cause: ``wdt_trip`` = 1 exactly when CAUSE /= 0, in the
  watchdog domain, and ``trip`` = 1 exactly when the clk CAUSE /= 0;
* the cause matches the event: at the edge where the trip flag rises, CAUSE
  equals the set of events of that edge; CAUSE never changes while tripped;
* the reset request is 16 clocks long and comes once per trip; the warning
  matches its definition; the window state and counter stay in range;
* each handshake: data stable while BUSY, no ``src_valid`` while BUSY,
  ``dst_valid`` one clock, request and acknowledge in four-phase order; the
  bad-key flag, once set, stays until a reset.

The trip causes are restated once, from the table above, in
``wdt_cause_ref``; the checker and the proof compare the cause register with
it. The first two properties, with "a trip at every event", are also proved
on ``wdt_core`` by SymbiYosys (``formal/wdt``, k-induction, every input free
after reset).

Tests (from this chapter)
=========================

On a model written from this chapter: every trip cause; each window edge at
n - 1, n and n + 1 ticks (closed end, open end, warning point); the lock and
the freeze; reset of either domain in operation; random configurations on
fixed seeds; clock ratios ``clk`` : ``wdt_clk`` from 1:7 to 7:1 with random
phase; the register port protocol; the crossings checked by the bound
assertions. A test places a service in the middle of a tick so that the
crossing latency above cannot move it across a tick edge.

Known issues
============

* LOCK lasts until ``rst_n``: after a register-domain reset the
  configuration can be written again (the active configuration in the
  watchdog domain is kept until the next service).
* A bad key followed by a reset of either domain within about three
  ``wdt_clk`` periods may be dropped (the crossing is flushed by the reset).
* STATUS.OPEN and COUNT may come from different snapshots when they are read
  in two accesses; COUNT_LO and COUNT_HI always come from one.
* The benches (``wdt_directed``, ``wdt_sweep``, ``system_wdt``) place every
  ``clk`` edge on an even and every ``wdt_clk`` edge on an odd picosecond, so
  the two clocks never share an edge, and a simulation has no metastability:
  only the 3rd-edge crossing latency is exercised, never the 4th.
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
