=============================
Safe-state output driver
=============================

``overseer_safe_out`` drives ``OUTPUTS`` digital outputs (relay or valve
drivers) from a commanded value written through the register port, reads
each output back, switches energized outputs off briefly in staggered test
pulses to prove that they can be switched off, and puts every output into
its safe value when anything goes wrong: a readback or test-pulse fault, a
watchdog trip, a lockstep error, the safe-request pin (latched however short
the pulse), a software request written through the register port, or one of
``FAULT_INPUTS`` external fault inputs. Leaving the safe state takes a
two-byte unlock key, written while no cause is active. The safe-request pin
also forces the safe values through one gate per output, without a clock.
The settle time and the test-pulse timing count ticks of a programmable
prescaler, from one clock up to 65,536 clocks a tick, so that relay and
contactor loads are reachable. Named constants are in the package
``safe_out_pkg``.

::

                      +--------------------------- overseer_safe_out ---------------------------+
   reg_* port ------->| safe_out_regs: COMMAND, configuration, unlock key, software request,   |
                      |   read mux        | command, configuration, unlock   ^ status, causes   |
                      |                   v                                  |                  |
   readback[] --2ff-->| safe_out_ctrl: safe state, causes, prescaled settle timer, readback    |
   wdt_trip ----2ff-->|   compare, test-pulse slots, command, out_q                             |
   lockstep_error 2ff>|                      | out_q[]                                          |
   fault_in[] --2ff-->|                      |                                                  |
   safe_req_n --catch>|                      v                                                  |
        |             | safe_out_gate: one AND or OR per output ------------------------------->|--> out_drive[]
        +------------>|   force_safe = NOT safe_req_n OR gate_rst                               |
                      +-------------------------------------------------------------------------+

   2ff = sync_2ff; catch = async_pulse_catch (a capture flop set by the pin, then a
   sync_2ff); rst = the block's reset from its reset_sync; gate_rst = the gates' reset from
   a second reset_sync of rst_n with ASSERT_AT_ONCE = 1

Parameters
==========

================  ========  ============================================================
parameter         default   meaning
================  ========  ============================================================
``OUTPUTS``       8         number of outputs, 1..8; anything else is an elaboration error
``SAFE_VALUE``    all 0     ``OUTPUTS`` bits: the safe value of each output
``FAULT_INPUTS``  2         number of external fault inputs, 1..8; anything else is an
                            elaboration error
================  ========  ============================================================

The safe value is a parameter, not a strap: it selects the kind of gate on
each output's asynchronous path (`Asynchronous safe path`_), which must be
fixed when the block is built. Nothing writes it at run time; it can be read
in SAFE_VALUE.

Ports
=====

===================  ================  ========  ===================================================
port                 width             timing    meaning
===================  ================  ========  ===================================================
``clk``              1                 clk       register-port and block clock
``rst_n``            1                 async     reset, active low, through two ``reset_sync`` instances
                                                 (one for the flops, one for the gates; see Reset)
``reg_addr``         5                 clk       register port (`Register port`_)
``reg_wdata``        8                 clk
``reg_write``        1                 clk
``reg_read``         1                 clk
``reg_rdata``        8                 clk
``out_drive``        ``OUTPUTS``       gates     the outputs: ``out_q`` through the safe gates
``readback``         ``OUTPUTS``       async     the outputs as read back at the load, through a
                                                 ``sync_2ff``
``wdt_trip``         1                 async     watchdog trip (level), through a ``sync_2ff``
``lockstep_error``   1                 async     lockstep comparator error (level), through a
                                                 ``sync_2ff``
``safe_req_n``       1                 async     safe request, active low: forces the safe values
                                                 at once through the gates, and through an
                                                 ``async_pulse_catch`` is latched as a cause,
                                                 however short the pulse
``fault_in``         ``FAULT_INPUTS``  async     external faults, active-high levels (for example
                                                 a CRC scrubber's ``crc_error``), each through a
                                                 ``sync_2ff`` and each its own cause
``safe_state``       1                 clk       1 in the safe state (flop output)
===================  ================  ========  ===================================================

``out_drive`` is the only output that is not a flop output: it is
``out_q``, a flop, after one gate per output (`Asynchronous safe path`_).
``reg_rdata`` is combinational, as the register port requires.

Registers
=========

Register port address width 5. Bits at or above ``OUTPUTS`` of the per-output
registers, and bits at or above ``FAULT_INPUTS`` of FAULT_CAUSE and
FAULT_ACTIVE, read 0 and ignore writes. Unlisted bits read 0; addresses 0x17
and above read 0 and ignore writes. No read has a side effect.

======  ============  ======  ============  ===============================================
addr    name          access  reset         contents
======  ============  ======  ============  ===============================================
0x00    ID            R       0x53          block identity (``SafeOutId``)
0x01    STATUS        R       0x01          see below
0x02    CAUSE         R       0x20          sticky causes, see `Causes`_; cleared by the
                                            unlock only
0x03    ACTIVE        R       0x00          causes active in this clock, same layout as
                                            CAUSE (bits 5 and 6 read 0)
0x04    COMMAND       R/W     SAFE_VALUE    commanded value; writes are ignored in the
                                            safe state
0x05    DRIVE         R       SAFE_VALUE    ``out_q``: the command with test pulses applied
0x06    READBACK      R       SAFE_VALUE    the synchronized readback
0x07    SAFE_VALUE    R       SAFE_VALUE    the ``SAFE_VALUE`` parameter
0x08    RB_FAULT      R       0x00          sticky: bits that failed the readback compare
0x09    TP_FAULT      R       0x00          sticky: bits that failed a test pulse
0x0A    TP_ENABLE     R/W*    0x00          per output: 1 = test pulses on this output
0x0B    KEY           W       \-            unlock key bytes; reads 0
0x0C    SETTLE_LO     R/W*    0x10          S[7:0], settle time in ticks
0x0D    SETTLE_HI     R/W*    0x00          S[15:8]
0x0E    WIDTH_LO      R/W*    0x20          W[7:0], test-pulse width in ticks
0x0F    WIDTH_HI      R/W*    0x00          W[15:8]
0x10    PERIOD_LO     R/W*    0x00          P[7:0], test-pulse slot length in ticks
0x11    PERIOD_HI     R/W*    0x04          P[15:8] (reset P = 1024)
0x12    PRESCALE_LO   R/W*    0x00          PRESCALE[7:0]: one tick every PRESCALE + 1
                                            clocks (`Timing prescaler`_)
0x13    PRESCALE_HI   R/W*    0x00          PRESCALE[15:8]
0x14    SAFE_REQUEST  W       \-            [0] REQUEST: a write with bit 0 = 1 enters the
                                            safe state, cause SOFTWARE (`Software safe
                                            request`_); other bits ignored; reads 0
0x15    FAULT_CAUSE   R       0x00          sticky: bit i = ``fault_in[i]`` was active;
                                            cleared by the unlock only
0x16    FAULT_ACTIVE  R       0x00          bit i = the synchronized ``fault_in[i]`` in this
                                            clock
======  ============  ======  ============  ===============================================

R/W* registers are the configuration: they take writes only in the safe
state (SAFE = 1), and ignore writes otherwise, so that the timebase, the
settle time and the test pulses never change while outputs can be
energized. A 16-bit value is written one byte at a time; each byte takes
effect at the edge that ends its write clock. With PRESCALE = 0 (its reset
value) a tick is one clock, and every timing below is the same as counted in
clocks.

STATUS
------

=====  ==========  ===============================================================
bit    name        meaning
=====  ==========  ===============================================================
0      SAFE        the safe state (same as the ``safe_state`` pin)
1      ARMED       the first unlock byte was accepted; the second is due
2      SETTLED     the settle timer has run out: readback is compared in this clock
3      PULSE       a test pulse is in progress
=====  ==========  ===============================================================

Bits 7..4 read 0.

Output register and command
===========================

``out_q`` (DRIVE) is the block's output register. At every edge it loads:

* ``SAFE_VALUE``, at reset, in the safe state, and at the edge that enters
  the safe state;
* otherwise the command with the test pulse applied: ``command`` with the bit
  of the output in its pulse forced to 0.

``command`` (COMMAND) is reset to ``SAFE_VALUE``, is loaded with
``SAFE_VALUE`` at the edge that enters the safe state, holds it in the safe
state, and is loaded from a COMMAND write outside the safe state. So the
unlock does not energize anything: after it the outputs stay at their safe
values until a program writes COMMAND.

A COMMAND write in clock c (outside the safe state, no cause active in c)
changes ``out_q``, DRIVE and ``out_drive`` at the edge that ends clock c. A
COMMAND write in a clock in which a cause is active is ignored (the block
enters the safe state at that edge).

Timing prescaler
================

PRESCALE sets the tick of all three timers (settle, pulse width, slot
length): one tick every N = PRESCALE + 1 clocks. Each timer has its own
prescale count beside its tick count, and both restart together with the
timer, so every time is an exact number of ticks from the timer's own
start: S ticks are S x N clocks, W ticks W x N clocks. No timer shares a
free-running prescaler, so no time is ever shorter than its setting.

Reachable times at 36.864 MHz (one clock 27.127 ns), for settle time, pulse
width and slot length alike (1 to 65,535 ticks; 0 is taken as described in
each section):

==========  ==============  ==============  ==============  ==================================
PRESCALE    tick (clocks)   1 tick          65,535 ticks    use
==========  ==============  ==============  ==============  ==================================
0           1               27.127 ns       1.778 ms        solid-state outputs (reset value)
35          36              0.977 us        64.0 ms         fast relays
36,863      36,864          1.000 ms        65.535 s        relays and contactors: times in ms
65,535      65,536          1.778 ms        116.5 s         the longest reachable
==========  ==============  ==============  ==============  ==================================

For example a contactor with a readback delay of up to 40 ms, a 60 ms test
pulse once a second per output, with 4 outputs: PRESCALE = 36,863 (1 ms
ticks), S = 50, W = 60, P = 250 (slot k + 1 starts 250 ms after slot k, each
output is pulsed every 4 x 250 ms = 1 s).

The settle timer is a tick count ``settle_ticks`` and a prescale count
``settle_prescale``, both 16 bits and 0 after reset. At every edge:

* if ``out_q`` changes at that edge (any bit): both are set to 0;
* else, if the clock before the edge was settled (``settle_ticks`` >= S):
  both hold;
* else, if ``settle_prescale`` >= PRESCALE: ``settle_prescale`` := 0 and
  ``settle_ticks`` := ``settle_ticks`` + 1;
* else ``settle_prescale`` := ``settle_prescale`` + 1.

A clock is *settled* when ``settle_ticks`` >= S. With PRESCALE and S
unchanged since the last change of ``out_q`` at edge E, clock E + k
(k = 0, 1, .. from the clock after E) is settled exactly when k >= S x N.
PRESCALE and S can change only in the safe state; after such a write the
rule above gives the exact result (a prescale count above a smaller new
PRESCALE wraps at the next edge; a larger S continues from the held count).

The pulse and slot timers count clocks from their own start in the same
way (a prescale count and a tick count, restarted at the start); they run
only outside the safe state, where PRESCALE, W and P cannot change, so they
are given below in clocks: a pulse of W ticks ends after W x N clocks, a
slot of P ticks after P x N clocks.

Readback and settle time
========================

Each ``readback`` bit passes a ``sync_2ff`` (reset value ``SAFE_VALUE``).
The settle timer (`Timing prescaler`_) restarts at every edge at which ``out_q``
changes. The readback is compared in every settled clock: after a change of
``out_q`` at edge E, clocks E+0 .. E+S x N-1 (numbered from the clock after
E) are not compared, and clock S x N and every later clock, until the next
change, are compared. The timer is 0 after reset.

In every settled clock the synchronized readback is compared with ``out_q``.
The bits that differ are a *mismatch*. A mismatch in the bit of the output in
its test pulse is a test-pulse mismatch; every other mismatch bit is a
readback mismatch. The compare is switched off in clocks in which the
synchronized safe request (SAFE_REQ active) is 1 and the block is not yet in
the safe state (the gates already force the outputs, and ``out_q`` follows
at the next edge).

A readback mismatch in a clock latches cause READBACK and ORs the mismatch
bits into RB_FAULT at the edge that ends that clock, which is also the edge
that enters the safe state. In the safe state the compare continues (against
``SAFE_VALUE``), so an output stuck on while it should be safe keeps the
cause active and blocks the unlock; more bits may be added to RB_FAULT.

Thresholds (a load whose readback pin follows ``out_drive`` d clocks after
the edge, d = 0 for an ideal load: the pin changes before the next edge):
the synchronized readback shows the change in clock d + 2. S x N >= d + 2
passes; S x N <= d + 1 latches READBACK at the edge ending clock S x N. With
the reset S = 16 and PRESCALE = 0 an ideal load passes. S = 0, and S = 1 with
PRESCALE = 0, are accepted and make every change of an ideal load a fault.

A short between outputs i and j (the readback of i follows output j): when
j changes, the settle timer restarts for every bit, and in the first settled
clock bit i mismatches: READBACK, RB_FAULT bit i.

Test pulses
===========

An output k is *eligible* for a pulse when TP_ENABLE[k] = 1 and
``command[k]`` = 1 (it is on). Outside the safe state the pulse scheduler
walks through ``OUTPUTS`` *slots*, slot k belonging to output k, in order
0, 1, .., ``OUTPUTS``-1, 0, ..; at most one pulse is in progress at any time,
so no two outputs ever pulse together.

With N = PRESCALE + 1, W' = max(W, 1) ticks of width and P' = max(P, 1)
ticks of slot length, clock numbers from 0 at the clock after the start
edge:

* A slot starts at an edge. If its output is eligible at that edge (judged on
  ``command`` before the edge), the pulse starts at the same edge: ``out_q[k]``
  is 0 from that edge.
* The pulse ends (``out_q[k]`` back to ``command[k]``) at the edge ending the
  first clock k of the pulse with k >= W' x N - 1 that is also settled. When
  nothing else changes ``out_q`` during the pulse, that gives a pulse of
  L = max(W' x N, S x N + 1) clocks: the readback is compared in pulse clocks
  S x N .. L - 1.
* The next slot starts at the edge ending the first clock k of the slot with
  k >= P' x N - 1 that has no pulse in progress. A slot without a pulse lasts
  P' x N clocks; a slot with a pulse lasts max(P' x N, L + 1) clocks, so there
  is at least one clock between two pulses.

So with P' x N > L, output k's pulses start every ``OUTPUTS`` x P' x N
clocks, and the pulse of slot k + 1 starts P' x N clocks after that of slot
k. A slot is walked even when its output is not eligible. (The block counts
the pulse and the slot in ticks with a prescale count each, restarted at the
pulse or slot start; the tick counts stop at 65,535, which no rule above can
reach unseen.)

In a settled clock of a pulse, a readback bit k that is not 0 is a
test-pulse mismatch: cause TEST_PULSE, TP_FAULT bit k, at the edge ending
that clock (the safe-state entry ends the pulse). A readback that does not
return to 1 after the pulse is a readback mismatch (READBACK) in the first
settled clock after the pulse.

Timing from the unlock (edge U, P' x N > L, S, W and PRESCALE as set): the
scheduler starts with slot ``OUTPUTS``-1 at U, without a pulse, so slot 0
starts at edge U + P' x N and slot k at edge U + (k + 1) x P' x N. In the
safe state the scheduler is held: no pulse, slot ``OUTPUTS``-1, slot and
pulse timers (prescale counts included) 0. A pulse stops at the edge that
enters the safe state.

A COMMAND write during a pulse changes ``out_q``'s other bits and restarts
the settle timer, which lengthens the pulse until it has been compared; a
write of 0 to the pulsed bit is applied when the pulse ends (the bit is 0
either way).

Causes
======

===  =============  ================================================================
bit  name           active in a clock when
===  =============  ================================================================
0    READBACK       a readback mismatch (settled clock)
1    TEST_PULSE     a test-pulse mismatch (settled clock of a pulse)
2    WDT_TRIP       the synchronized ``wdt_trip`` is 1
3    LOCKSTEP       the synchronized ``lockstep_error`` is 1
4    SAFE_REQ       the safe-request capture, synchronized (``caught`` of
                    `Latched safe request`_), is 1
5    RESET          never active; set in CAUSE by reset
6    SOFTWARE       a write to SAFE_REQUEST with bit 0 = 1 in this clock
7    FAULT          any bit of FAULT_ACTIVE is 1 (a synchronized ``fault_in`` is 1);
                    in CAUSE: any bit of FAULT_CAUSE is 1
===  =============  ================================================================

At every edge, CAUSE takes CAUSE OR ACTIVE (the causes active in the clock
that the edge ends), and FAULT_CAUSE takes FAULT_CAUSE OR FAULT_ACTIVE. If
ACTIVE is not 0, the block is in the safe state from that edge on: SAFE = 1,
``out_q`` = ``command`` = ``SAFE_VALUE``, the pulse and the scheduler stop.
CAUSE and FAULT_CAUSE are sticky: only the unlock clears them (and reset
sets CAUSE to 0x20 and FAULT_CAUSE to 0). So CAUSE bit 7 is 1 exactly when
FAULT_CAUSE is not 0. The pins other than ``safe_req_n`` are levels: the
watchdog's, the lockstep comparator's and the fault sources' outputs are
latched at their source (or must be held by the source until the unlock);
the safe request is latched here, first in its capture flop, then in CAUSE.

Latency from a pin (``wdt_trip``, ``lockstep_error``, ``fault_in[i]``, and
the fall of ``safe_req_n``) that changes between two edges: the 1st edge
after the change samples it into the first synchronizer stage, the cause is
active in the clock after the 2nd edge, and the 3rd edge enters the safe
state (4th when the first stage goes metastable and resolves late).
``safe_req_n`` also forces ``out_drive`` at once, without a clock. A
``safe_req_n`` pulse of any width from the minimum of
`Minimum pulse width`_ up is latched.

Software safe request
=====================

A program enters the safe state by writing SAFE_REQUEST with bit 0 = 1. The
write is accepted in every state, whatever the other bits and whatever
else is active: SOFTWARE is active in the write clock c, and the edge that
ends c enters the safe state and sets CAUSE bit 6 (it also clears ARMED, as
every active cause does). A write with bit 0 = 0 has no effect. SOFTWARE is
active only in the write clock, and the register port never reads in a
write clock, so ACTIVE bit 6 always reads 0; from clock c + 1 the request
itself blocks nothing, and the program leaves the safe state with the
unlock, as for every other cause.

Latched safe request
====================

``safe_req_n`` reaches the cause logic through the ``rtl/lib`` wrapper
``async_pulse_catch``: a capture flop set asynchronously by the pin,
followed by a ``sync_2ff``. The capture flop holds a request of any width
until the block has latched it, so a pulse shorter than a clock (which can
fall between two samples of a plain synchronizer) still ends in the latched
safe state with cause SAFE_REQ.

::

   safe_req_n ----+------------------------------------------------> safe_out_gate (no clock)
                  |
                  |  async_pulse_catch
                  |  +--------------------------------------------------------------+
                  +->| SET_B (asynchronous set, active low)                          |
                     | capture_q ---> sync_2ff: meta ---> caught ------------------- |--> caught = SAFE_REQ active
                     |   ^ loads at each edge: capture_q AND NOT (clear OR rst)      |
                     |   clear = held AND caught                                     |
                     +--------------------------------------------------------------+
                       held = SAFE AND CAUSE[4] (the safe state holds the request)

Rules (the clock before an edge decides what the edge loads):

* ``capture_q`` is 1 whenever ``safe_req_n`` is 0, at once and without a
  clock (the set dominates every load). At every edge with ``safe_req_n``
  = 1 it loads ``capture_q`` AND NOT (``clear`` OR ``rst``): it holds a
  request until the edge after a clock with ``clear`` = 1, and reset clears
  it.
* ``clear`` = ``held`` AND ``caught``, ``held`` = SAFE AND CAUSE[4]: the
  capture flop is cleared only once the safe state holds the request and the
  synchronizer has passed it on.
* The ``sync_2ff`` (``meta``, ``caught``; both 0 in reset) samples
  ``capture_q``: ``caught`` is ``capture_q`` two edges earlier. SAFE_REQ is
  active in a clock exactly when ``caught`` = 1.
* ``capture_q`` feeds nothing but the synchronizer's first stage.

Timing of a pulse shorter than a clock, inside clock 0, with the block
outside the safe state (no metastability; "Clock n" follows edge n):

::

   clock            0      1      2      3      4      5      6
   safe_req_n       1_0_1  1      1      1      1      1      1     (low pulse inside clock 0)
   out_drive        safe while the pin is low, then out_q; SAFE_VALUE from edge 3
   capture_q        0->1   1      1      1      0      0      0
   meta             0      1      1      1      1      0      0
   caught           0      0      1      1      1      1      0
   ACTIVE.SAFE_REQ  0      0      1      1      1      1      0
   SAFE, CAUSE[4]   0      0      0      1      1      1      1
   clear            0      0      0      1      1      1      0

The safe state is entered at edge 3, as for a long request; ACTIVE.SAFE_REQ
is 1 in clocks 2 to 5 and the second unlock byte can be accepted from clock
6. A request that stays low: ``capture_q`` stays 1 while the pin is low and
is cleared at the first edge, at or after edge 4, with the pin high before
it; ``caught`` falls two edges later. So a pin that rises in clock r >= 3
makes SAFE_REQ inactive from clock r + 3 (with a plain two-flop synchronizer
it would be r + 2: the capture flop adds one clock to the release, never to
the entry).

When the safe state already holds SAFE_REQ (CAUSE[4] = 1, not yet
unlocked) and a new pulse comes after ``caught`` has fallen, ``held`` = 1
already: ``caught`` rises in the clock after the 2nd edge, the next edge
clears the capture flop, and SAFE_REQ is active for three clocks; again the
unlock waits for it.

Minimum pulse width
-------------------

The capture flop maps to the sky130hd library's flop with an active-low
asynchronous set (``sky130_fd_sc_hd__dfstp_1``, ``_2`` or ``_4``); the
minimum low pulse on its SET_B pin, from that cell library's slow (ss,
100 C, 1.60 V) and fast (ff, -40 C, 1.95 V) characterizations:

===========================  =========  =========  =========
SET_B transition, corner     dfstp_1    dfstp_2    dfstp_4
===========================  =========  =========  =========
0.01 ns, slow                0.344 ns   0.379 ns   0.392 ns
2.5 ns, slow                 4.17 ns    4.17 ns    4.17 ns
5.0 ns, slow                 8.33 ns    8.33 ns    8.33 ns
0.01 ns, fast                0.110 ns   0.118 ns   0.126 ns
0.5 ns, fast                 0.833 ns   0.833 ns   0.833 ns
1.5 ns, fast                 2.50 ns    2.50 ns    2.50 ns
===========================  =========  =========  =========

The specification's minimum ``safe_req_n`` pulse at the pin is 5 ns low,
with transitions of at most 1 ns: about 1.9 ns is needed at the slow corner
at a 1 ns transition (between the table's rows), and the rest is margin for
the input path, which can narrow a pulse by the difference of its fall and
rise delays. A narrower pulse may set the flop, leave it metastable, or not
set it; it forces ``out_drive`` while it lasts in every case.

Reset and metastability
-----------------------

* The capture flop has no asynchronous reset: the block reset clears it
  synchronously, through the load above, so the release of the reset has no
  recovery or removal timing on it. Its asynchronous set is the only one in
  the design (`Clock-domain crossings`_ of the companion blocks).
* A pin that is low while reset is released keeps the flop set; the request
  is latched after the release like any other, and CAUSE reads 0x30 (RESET
  and SAFE_REQ). A pulse that ends during reset, before the last edge in
  reset, is cleared by reset: the block is in the safe state then anyway,
  and the gates force the outputs while the pulse lasts.
* The set itself has no clock relation: the pin's fall sets ``capture_q``
  at any time, and the synchronizer's first stage samples it like any
  asynchronous input (entry at the 3rd edge, or the 4th after a metastable
  first stage).
* The pin's rise ends the set. When it falls in the recovery or removal
  window of an edge (a fraction of a nanosecond in the cell library) at
  which the flop loads 0 (``clear`` or reset), the flop may go metastable.
  That happens only after the request has been latched (``clear`` needs
  ``held``) or in reset, and it resolves before or into the synchronizer's
  first stage: a 1 is cleared at the next edge (``clear`` or reset holds for
  at least that edge), and at worst ACTIVE.SAFE_REQ lasts one clock longer.
  After the last reset edge, such a late 1 latches SAFE_REQ once more (CAUSE
  0x30), on the safe side.
* A pulse narrower than the minimum width may leave the flop metastable; it
  resolves before the synchronizer's first stage samples it or within that
  stage, so the request is either caught (entry at the 3rd or 4th edge) or
  not, and nothing in between reaches the cause logic.

Fault inputs
============

Each ``fault_in[i]`` passes its own ``sync_2ff`` (reset value 0). A
synchronized 1 is active in FAULT_ACTIVE bit i and in ACTIVE bit 7 (FAULT),
and the edge that ends the clock sets FAULT_CAUSE bit i and CAUSE bit 7 and
enters the safe state, with the latency of `Causes`_ (3rd edge after the pin
rises). A fault input is a level: while it stays 1 it keeps FAULT active and
blocks the unlock; the source latches it (the CRC scrubber's ``crc_error``
is latched until its own reset). A pulse that does not span two rising
edges may fall between the synchronizer's samples and is then not seen; a
source that pulses uses ``safe_req_n`` instead.

Reset
=====

``rst_n`` reaches the block through two ``reset_sync`` instances:

* the block's reset ``rst`` (``ASSERT_AT_ONCE`` = 0) asserts at the 1st clock
  edge after ``rst_n`` falls (the 2nd if the setup and hold window of the 1st
  catches the fall), and every flop takes its reset at the next edge: the 2nd
  edge after the fall (the 3rd). Up to that edge the flops run on;
* the gates' reset ``gate_rst`` (``ASSERT_AT_ONCE`` = 1) asserts at once,
  without a clock, and forces ``out_drive`` to ``SAFE_VALUE`` through the
  gates (`Asynchronous safe path`_) before any clock edge.

Each is released at the 2nd clock edge after ``rst_n`` rises (the 3rd
after a metastable first stage), so the two may release one clock apart;
``out_q`` is ``SAFE_VALUE`` from the edge at which the flops take the reset
until a COMMAND write after the unlock, so the outputs are safe either way.
After
reset: the safe state, CAUSE = 0x20 (RESET), FAULT_CAUSE = 0, ``out_q`` =
``command`` = ``SAFE_VALUE``, ARMED = 0, RB_FAULT = TP_FAULT = 0,
configuration at its reset values (PRESCALE = 0), settle timer 0 with its
prescale count (SETTLED = 1 from clock S x N after the release edge, clocks
numbered from 0), slot and pulse timers 0, every synchronizer at its reset
value (``readback`` at ``SAFE_VALUE``, ``wdt_trip``, ``lockstep_error`` and
every ``fault_in`` at 0), the safe-request capture flop and its synchronizer
0 (unless the pin holds the flop set). A program configures, unlocks, then
writes COMMAND.

Unlock
======

The unlock is two KEY writes: ``UnlockFirst`` = 0xC3, then ``UnlockSecond``
= 0x3C. Other accesses may come between them; there is no time limit.

+------------------------------------------------------+-----------------------------------------+
| condition in the clock of a KEY write                | result at the edge that ends it         |
+======================================================+=========================================+
| not in the safe state                                | ignored                                 |
+------------------------------------------------------+-----------------------------------------+
| ACTIVE /= 0                                          | refused: ARMED := 0 (the cause is       |
|                                                      | latched as usual)                       |
+------------------------------------------------------+-----------------------------------------+
| ARMED = 0, byte = 0xC3                               | ARMED := 1                              |
+------------------------------------------------------+-----------------------------------------+
| ARMED = 0, other byte                                | wrong key: ARMED stays 0                |
+------------------------------------------------------+-----------------------------------------+
| ARMED = 1, byte = 0x3C, SETTLED = 1                  | unlock: SAFE := 0, CAUSE := 0,          |
|                                                      | FAULT_CAUSE := 0, RB_FAULT := 0,        |
|                                                      | TP_FAULT := 0, ARMED := 0               |
+------------------------------------------------------+-----------------------------------------+
| ARMED = 1, byte = 0x3C, SETTLED = 0                  | refused: ARMED := 0                     |
+------------------------------------------------------+-----------------------------------------+
| ARMED = 1, other byte (0xC3 included)                | wrong key: ARMED := 0                   |
+------------------------------------------------------+-----------------------------------------+

Besides, ARMED is cleared at every edge ending a clock with ACTIVE /= 0,
and it is 0 outside the safe state. A refused or wrong key keeps the safe
state; the program starts again with 0xC3. After the unlock ``out_q`` is
unchanged (``SAFE_VALUE``), the scheduler starts (`Test pulses`_), and
COMMAND takes writes from the next clock. SAFE_REQUEST and KEY are separate
writes, so a software request never meets a key byte in one clock; the
latched safe request blocks the unlock while ``caught`` = 1 (`Latched safe
request`_).

Asynchronous safe path
======================

Between ``out_q`` and each ``out_drive`` bit there is exactly one gate, of a
kind chosen by the output's safe value, with one input from ``out_q[i]`` and
one from the shared ``force_safe`` or ``drive_enable`` net:

::

   safe_req_n --------------+------\
                            | AND   )---+-------------------------------> drive_enable
   gate_rst ----------[>o]--+------/    |
                                        +--[>o]-------------------------> force_safe

   SAFE_VALUE[i] = 0:                      SAFE_VALUE[i] = 1:
   out_q[i] -------+------\                out_q[i] -------+------\
                   | AND   )--- out_drive[i]               | OR    )--- out_drive[i]
   drive_enable ---+------/                force_safe -----+------/

``drive_enable`` = ``safe_req_n`` AND NOT ``gate_rst``; ``force_safe`` = NOT
``drive_enable``. While ``force_safe`` = 1 each output shows its safe value whatever ``out_q`` does:
0 is the controlling value of the AND, 1 that of the OR.

Why it is glitch-free: each output gate has two inputs from independent
sources (a flop output and the force net) and no path from one source
reaches the gate twice, so there is no reconvergent fan-out: a change of one
input makes at most one transition at the output, and while the controlling
value is applied a change of ``out_q`` cannot reach the output. A
multiplexer selected by the pin would not do: its select reaches the output
through two paths (the true and the inverted select) with different delays,
and a change of the select can glitch the output even when both data inputs
are equal. ``out_q`` itself is a flop output and makes at most one
transition per edge.

Because the gate kind depends on the safe value, the safe value is a
parameter. The gates are the unit ``safe_out_gate``, kept as its own
hierarchy (``keep_hierarchy``) so that synthesis does not merge a gate with
other logic; a layout must not restructure it (dont_touch on its cells).

With the clock stopped: ``safe_req_n`` low drives the safe values as long as
it is low; when it rises again the outputs return to ``out_q``, but the
capture flop stays set, so when the clock runs again the request is latched
(safe state at the 3rd edge). With the clock running, the request is
latched (`Causes`_) and ``out_q`` is already safe by the 3rd edge.

Constraints for a layout
------------------------

The path from ``safe_req_n`` to ``out_drive`` has no launching or capturing
clock: it is a deliberate asynchronous path whose figure of merit is its
delay, the time from the pin to safe outputs. A layout constrains it as:

* the path is timed on a virtual clock of its own (``safe_req``): launched
  at ``safe_req_n`` with no input delay and captured at ``out_drive`` with no
  output delay, its crossings with ``clk`` cut, and
  ``set_max_delay 10.0 -from [get_ports safe_req_n] -to [get_ports {out_drive[*]}]``
  bounds it at the specification's budget for the combinational safe path
  inside the block (10 ns). A maximum delay against ``clk``'s output delay on
  ``out_drive`` would be tightened by that delay, and a pin without an input
  delay would break the rule that every port has one
  (``flow/safe_out/constraint.sdc``);
* ``set_false_path -from [get_ports {safe_req_n wdt_trip lockstep_error fault_in[*] readback[*] rst_n}] -to [all_registers -data_pins]``:
  each of these enters a register only at a ``sync_2ff`` or ``reset_sync``
  first stage, with no timing relation to ``clk``;
* ``safe_req_n`` also reaches the capture flop's asynchronous set, which has
  no timing relation to ``clk`` (cut by a false path to the asynchronous
  pins, so no recovery or removal check from the pin); the flop must not be replaced by one without an
  asynchronous set, and the input path should keep the pulse width above
  `Minimum pulse width`_;
* ``out_drive`` keeps its ordinary ``set_output_delay``: the paths from
  ``out_q`` and from the gates' ``reset_sync`` output flop to ``out_drive``
  are clocked paths and are timed as such. ``rst_n`` also reaches
  ``out_drive`` without a clock, through the asynchronous clear of that
  ``reset_sync``'s release flop and the OR that makes ``gate_rst``.

Timing summary
==============

N = PRESCALE + 1.

==================================================  ==============================================
event (in clock c, or a pin change between edges)   effect
==================================================  ==============================================
COMMAND write in clock c                            ``out_q``/``out_drive`` at the edge ending c;
                                                    settle timer restarts there
configuration write in clock c (safe state)         used from clock c + 1
SAFE_REQUEST write (bit 0 = 1) in clock c           CAUSE bit 6, SAFE, ``out_q`` = ``SAFE_VALUE``
                                                    at the edge ending c
readback mismatch in settled clock c                CAUSE, RB_FAULT or TP_FAULT, SAFE, ``out_q``
                                                    = ``SAFE_VALUE`` at the edge ending c
``wdt_trip``, ``lockstep_error``, ``fault_in[i]``   ACTIVE after the 2nd edge, SAFE at the 3rd
rise
``safe_req_n`` falls (any width from 5 ns)          ``out_drive`` = ``SAFE_VALUE`` after the gate
                                                    delay; ACTIVE after the 2nd edge, SAFE at the
                                                    3rd
``safe_req_n`` rises in clock r, request held       ACTIVE.SAFE_REQ 0 from clock max(r, 3) + 3
(fall in clock 0)
``readback`` pin changes                            seen by the compare from the clock after the
                                                    2nd edge
settle time                                         S x N clocks after a change of ``out_q``
second unlock byte in clock c (accepted)            SAFE = 0 from the edge ending c
``rst_n`` falls                                     ``out_drive`` = ``SAFE_VALUE`` at once (through
                                                    ``gate_rst``); flops reset at the 2nd edge (3rd)
``rst_n`` rises                                     reset released at the 2nd edge
==================================================  ==============================================

Checkers and formal
===================

``overseer_safe_out_checker`` (the pins and synchronizers),
``safe_out_ctrl_checker``, ``safe_out_regs_checker`` and
``async_pulse_catch_checker``, bound from ``safe_out_binds`` and
``async_pulse_catch_binds``, and ``reg_port_checker`` on the register port,
assert, among others:

* in the safe state every output equals its safe value: SAFE = 1 implies
  ``out_q`` = ``command`` = ``SAFE_VALUE`` and ``out_drive`` =
  ``SAFE_VALUE``; ``force_safe`` = 1 implies ``out_drive`` = ``SAFE_VALUE``;
* no exit while a cause is active: SAFE goes from 1 to 0 only at the edge
  ending a clock with an accepted second unlock byte (ARMED, 0x3C, SETTLED,
  ACTIVE = 0), and never at an edge ending a clock with ACTIVE /= 0;
* CAUSE and FAULT_CAUSE are sticky: a bit falls only at the unlock; every
  active cause is in CAUSE and SAFE at the next edge; CAUSE bit 7 equals
  FAULT_CAUSE /= 0; RB_FAULT and TP_FAULT likewise sticky;
* the capture flop is 1 whenever ``safe_req_n`` is 0, falls only at an edge
  after a clock with ``clear`` (or reset), and ``caught`` is it two edges
  earlier; each ``fault_in`` synchronizer output is its pin two edges
  earlier;
* at most one pulse at a time, only on an eligible output, never in the safe
  state; ARMED only in the safe state; the prescale counts never exceed
  PRESCALE outside the safe state.

The causes are restated once, from the table above, in ``safe_out_cause_ref``;
the checker and the proof compare ACTIVE with it. SymbiYosys proves on
``overseer_safe_out`` itself, synchronizers and the capture wrapper
included, with every pin free after an initial reset, ``SAFE_VALUE`` = 0xA5
(both gate kinds) and ``FAULT_INPUTS`` = 2, by k-induction
(``formal/safe_out``, task ``prove``):

* SAFE = 1 implies ``out_q`` = ``command`` = ``SAFE_VALUE`` and
  ``out_drive`` = ``SAFE_VALUE``; ``force_safe`` = 1 implies ``out_drive`` =
  ``SAFE_VALUE``, in every state, with or without a clock edge;
* after a clock with an active cause (as restated) SAFE = 1; SAFE falls only
  after a clock with an unlock and no active cause; an unlock comes only from
  the second key byte written while ARMED, in the safe state, settled and with
  ACTIVE = 0; ARMED only in the safe state; ACTIVE equals the restated causes;
* the safe-request capture flop is 1 in every step with ``safe_req_n`` = 0
  and falls only after a clock in which the safe state held SAFE_REQ and
  ``caught`` was 1, so a request is never dropped before it is in CAUSE;
  CAUSE bit 7 equals FAULT_CAUSE /= 0.

Its task ``cover`` reaches an unlock, a test pulse, a test-pulse mismatch, a
readback mismatch, a safe request outside the safe state, a software request
and a fault input outside the safe state, so that none of these properties
holds vacuously.

Tests (from this chapter)
=========================

On a model written from this chapter: readback stuck on and stuck off; a
short between two outputs (the readback of one follows the other); the
settle thresholds at S x N = d + 1, d + 2, d + 3, at PRESCALE 0 and at a
PRESCALE above 0; test-pulse timing (width, slot length, the stretch to
S x N + 1, the order of the slots, no two pulses at once, outputs not
enabled or off not pulsed) at PRESCALE 0 and above; a PRESCALE write in the
safe state while the settle timer counts; every cause, alone and together,
each fault input, the software request in and outside the safe state;
``safe_req_n`` pulses shorter than a clock at several phases, a pulse while
the safe state already holds SAFE_REQ, the unlock in the first clock it can
be accepted after a pulse and one clock before; the asynchronous path with
the clock stopped, and a pulse with the clock stopped latched when it runs
again; the unlock rules (each row of the table, a cause becoming active
between the two bytes); reset in operation, and a request held across the
release of reset; random command sequences on fixed seeds. System bench:
the sequencer drives the outputs through ``mmio_bridge``, and a watchdog
trip forces the safe state.

Known issues
============

* A ``safe_req_n`` or ``gate_rst`` change at the same instant as an ``out_q``
  change can let the output show the old unsafe value for at most the skew
  between the two gate inputs; a change of one input at a time is
  glitch-free.
* The readback and safe-request synchronizers may resolve a metastable first
  stage one clock apart: a safe request can then also latch READBACK when the
  settle timer has run out.
* A second ``safe_req_n`` pulse that comes while the capture flop is being
  cleared (the clocks with ``clear`` = 1, when the safe state already holds
  SAFE_REQ) can be cleared at the next edge; it lengthens ACTIVE.SAFE_REQ
  only when the synchronizer's first stage sampled it. The safe state and
  CAUSE are not affected (both hold the request already), but an unlock may
  then be accepted up to three clocks sooner after that pulse than after a
  first one.
* A ``safe_req_n`` pulse below the minimum width of `Minimum pulse width`_
  may be missed (the outputs are still forced while it lasts). The figure
  holds at the capture flop's pin; the layout's input path is not yet
  checked against it.
* The capture flop adds one clock to the release of SAFE_REQ after the pin
  rises (clock r + 3 instead of r + 2).
* A ``fault_in`` pulse that does not span two rising edges may fall between
  its synchronizer's samples (`Fault inputs`_).
* ``OUTPUTS`` and ``FAULT_INPUTS`` are at most 8 (one register byte per
  per-output or per-input register).
* A mismatch within S x N clocks of a change of ``out_q`` is never seen; so
  is a readback that fails only between test pulses shorter than the settle
  time (the pulse is stretched to S x N + 1 clocks for that reason).
* The proof runs at ``OUTPUTS`` = 8, ``SAFE_VALUE`` = 0xA5 and
  ``FAULT_INPUTS`` = 2 only; other parameter sets are covered by lint,
  elaboration and the bound checkers. In the proof the pins change only
  between clock steps, so a pulse shorter than a clock is a one-step pulse
  there; sub-clock pulses are left to the simulation.
* The chapter gives the reset value of the readback synchronizer only; the
  model and the tests take the others at the inactive level (``wdt_trip``,
  ``lockstep_error`` and ``fault_in`` 0, the safe-request capture 0), as the
  reset CAUSE of 0x20 requires.
* The unit benches drive every asynchronous pin at a falling edge of ``clk``
  or, for sub-clock pulses, well inside a clock: the late (4th-edge) entry
  after a metastable first stage and a pin edge in the capture flop's
  recovery window are not simulated. The gate path's freedom from glitches is
  checked only as one change of ``out_drive`` per pin change in zero-delay
  simulation; the layout's constraints above are what keep it so in
  silicon.
* The unit benches run at 8 outputs, safe value 0 and 2 fault inputs; at 3
  outputs, safe value 101b and 1 fault input; and (directed tests only) at 8
  outputs, safe value 0xA5 and 8 fault inputs; the random sequences run at
  the first two.
* Sub-clock ``safe_req_n`` pulses are simulated with zero delay: the 5 ns
  minimum width at the pin is a figure of this chapter, not a simulated one.
  A second pulse while the capture flop is being cleared is not tested; only
  a pulse after the capture has fallen is.
* The prescaler's extremes are simulated as PRESCALE 65,535 with counts of 1
  and 2 and as PRESCALE 0 with counts of 65,535; the top of the range
  (116.5 s) is computed by the model only.
* In the system bench the readback pins are an ideal load driven by the bench,
  and ``lockstep_error`` and ``safe_req_n`` are held idle.
