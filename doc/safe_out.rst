=============================
Safe-state output driver
=============================

``overseer_safe_out`` drives ``OUTPUTS`` digital outputs (relay or valve
drivers) from a commanded value written through the register port, reads
each output back, switches energized outputs off briefly in staggered test
pulses to prove that they can be switched off, and puts every output into
its safe value when anything goes wrong. Leaving the safe state takes a
two-byte unlock key, written while no cause is active. An asynchronous
safe-request pin also forces the safe values through one gate per output,
without a clock. Named constants are in the package ``safe_out_pkg``.

::

                      +--------------------------- overseer_safe_out ---------------------------+
   reg_* port ------->| safe_out_regs: COMMAND, configuration, unlock key, read mux             |
                      |     | command, configuration, unlock     ^ status, causes, fault masks  |
                      |     v                                    |                              |
   readback[] --2ff-->| safe_out_ctrl: safe state, causes, settle timer, readback compare,     |
   wdt_trip ----2ff-->|   test-pulse slots, command, out_q                                      |
   lockstep_error 2ff>|                      | out_q[]                                          |
   safe_req_n --2ff-->|                      v                                                  |
        |             | safe_out_gate: one AND or OR per output ------------------------------->|--> out_drive[]
        +------------>|   force_safe = NOT safe_req_n OR rst                                    |
                      +-------------------------------------------------------------------------+

   2ff = sync_2ff; rst = the block's reset from its reset_sync

Parameters
==========

================  ========  ============================================================
parameter         default   meaning
================  ========  ============================================================
``OUTPUTS``       8         number of outputs, 1..8; anything else is an elaboration error
``SAFE_VALUE``    all 0     ``OUTPUTS`` bits: the safe value of each output
================  ========  ============================================================

The safe value is a parameter, not a strap: it selects the kind of gate on
each output's asynchronous path (`Asynchronous safe path`_), which must be
fixed when the block is built. Nothing writes it at run time; it can be read
in SAFE_VALUE.

Ports
=====

===================  ===========  ========  ===================================================
port                 width        timing    meaning
===================  ===========  ========  ===================================================
``clk``              1            clk       register-port and block clock
``rst_n``            1            async     reset, active low, through a ``reset_sync``
``reg_addr``         5            clk       register port (`Register port`_)
``reg_wdata``        8            clk
``reg_write``        1            clk
``reg_read``         1            clk
``reg_rdata``        8            clk
``out_drive``        ``OUTPUTS``  gates     the outputs: ``out_q`` through the safe gates
``readback``         ``OUTPUTS``  async     the outputs as read back at the load, through a
                                            ``sync_2ff``
``wdt_trip``         1            async     watchdog trip (level), through a ``sync_2ff``
``lockstep_error``   1            async     lockstep comparator error (level), through a
                                            ``sync_2ff``
``safe_req_n``       1            async     safe request, active low: forces the safe values
                                            at once through the gates, and through a
                                            ``sync_2ff`` is latched as a cause
``safe_state``       1            clk       1 in the safe state (flop output)
===================  ===========  ========  ===================================================

``out_drive`` is the only output that is not a flop output: it is
``out_q``, a flop, after one gate per output (`Asynchronous safe path`_).
``reg_rdata`` is combinational, as the register port requires.

Registers
=========

Register port address width 5. Bits at or above ``OUTPUTS`` of the per-output
registers read 0 and ignore writes. Unlisted bits read 0; addresses 0x12 and
above read 0 and ignore writes. No read has a side effect.

======  ============  ======  ============  ===============================================
addr    name          access  reset         contents
======  ============  ======  ============  ===============================================
0x00    ID            R       0x53          block identity (``SafeOutId``)
0x01    STATUS        R       0x01          see below
0x02    CAUSE         R       0x20          sticky causes, see `Causes`_; cleared by the
                                            unlock only
0x03    ACTIVE        R       0x00          causes active in this clock, same layout as
                                            CAUSE (bit 5 reads 0)
0x04    COMMAND       R/W     SAFE_VALUE    commanded value; writes are ignored in the
                                            safe state
0x05    DRIVE         R       SAFE_VALUE    ``out_q``: the command with test pulses applied
0x06    READBACK      R       SAFE_VALUE    the synchronized readback
0x07    SAFE_VALUE    R       SAFE_VALUE    the ``SAFE_VALUE`` parameter
0x08    RB_FAULT      R       0x00          sticky: bits that failed the readback compare
0x09    TP_FAULT      R       0x00          sticky: bits that failed a test pulse
0x0A    TP_ENABLE     R/W*    0x00          per output: 1 = test pulses on this output
0x0B    KEY           W       \-            unlock key bytes; reads 0
0x0C    SETTLE_LO     R/W*    0x10          S[7:0], settle time in clocks
0x0D    SETTLE_HI     R/W*    0x00          S[15:8]
0x0E    WIDTH_LO      R/W*    0x20          W[7:0], test-pulse width in clocks
0x0F    WIDTH_HI      R/W*    0x00          W[15:8]
0x10    PERIOD_LO     R/W*    0x00          P[7:0], test-pulse slot length in clocks
0x11    PERIOD_HI     R/W*    0x04          P[15:8] (reset P = 1024)
======  ============  ======  ============  ===============================================

R/W* registers are the configuration: they take writes only in the safe
state (SAFE = 1), and ignore writes otherwise, so that the settle time and the
test pulses never change while outputs can be energized. A 16-bit value is
written one byte at a time; each byte takes effect at the edge that ends its
write clock.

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

Readback and settle time
========================

Each ``readback`` bit passes a ``sync_2ff`` (reset value ``SAFE_VALUE``). The
*settle timer* restarts at 0 at every edge at which ``out_q`` changes (any
bit) and otherwise counts clocks up to S. The readback is *settled* in a clock
in which the timer is at least S; so after a change of ``out_q`` at edge E,
clocks E+0 .. E+S-1 (numbered from the clock after E) are not compared and
clock S and every later clock, until the next change, are compared. The
timer is 0 after reset.

In every settled clock the synchronized readback is compared with ``out_q``.
The bits that differ are a *mismatch*. A mismatch in the bit of the output in
its test pulse is a test-pulse mismatch; every other mismatch bit is a
readback mismatch. The compare is switched off in clocks in which the
synchronized safe request is active and the block is not yet in the safe
state (the gates already force the outputs, and ``out_q`` follows at the next
edge).

A readback mismatch in a clock latches cause READBACK and ORs the mismatch
bits into RB_FAULT at the edge that ends that clock, which is also the edge
that enters the safe state. In the safe state the compare continues (against
``SAFE_VALUE``), so an output stuck on while it should be safe keeps the
cause active and blocks the unlock; more bits may be added to RB_FAULT.

Thresholds (a load whose readback pin follows ``out_drive`` d clocks after
the edge, d = 0 for an ideal load: the pin changes before the next edge):
the synchronized readback shows the change in clock d + 2. S >= d + 2 passes;
S <= d + 1 latches READBACK at the edge ending clock S. With the reset S = 16
an ideal load passes. S = 0 and 1 are accepted and make every change of an
ideal load a fault.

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

With W' = max(W, 1) clocks of width and P' = max(P, 1) clocks of slot length:

* A slot starts at an edge. If its output is eligible at that edge (judged on
  ``command`` before the edge), the pulse starts at the same edge: ``out_q[k]``
  is 0 from that edge.
* The pulse ends (``out_q[k]`` back to ``command[k]``) at the edge ending the
  first clock that is both at least W' - 1 clocks after the pulse start (clock
  numbers from 0) and settled. When nothing else changes ``out_q`` during the
  pulse, that gives a pulse of L = max(W', S + 1) clocks: the readback is
  compared in pulse clocks S .. L - 1.
* The next slot starts at the edge ending the first clock that is at least
  P' - 1 clocks after the slot start and has no pulse in progress. A slot
  without a pulse lasts P' clocks; a slot with a pulse lasts max(P', L + 1)
  clocks, so there is at least one clock between two pulses.

So with P > L, output k's pulses start every ``OUTPUTS`` x P clocks, and the
pulse of slot k + 1 starts P clocks after that of slot k. A slot is walked
even when its output is not eligible.

In a settled clock of a pulse, a readback bit k that is not 0 is a
test-pulse mismatch: cause TEST_PULSE, TP_FAULT bit k, at the edge ending
that clock (the safe-state entry ends the pulse). A readback that does not
return to 1 after the pulse is a readback mismatch (READBACK) in the first
settled clock after the pulse.

Timing from the unlock (edge U, P > L, S and W as set): the scheduler starts
with slot ``OUTPUTS``-1 at U, without a pulse, so slot 0 starts at edge
U + P and slot k at edge U + (k + 1) x P. In the safe state the scheduler is
held: no pulse, slot ``OUTPUTS``-1, slot timer 0. A pulse stops at the edge
that enters the safe state.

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
4    SAFE_REQ       the synchronized ``safe_req_n`` is 0
5    RESET          never active; set in CAUSE by reset
===  =============  ================================================================

At every edge, CAUSE takes CAUSE OR ACTIVE (the causes active in the clock
that the edge ends). If ACTIVE is not 0, the block is in the safe state from
that edge on: SAFE = 1, ``out_q`` = ``command`` = ``SAFE_VALUE``, the pulse
and the scheduler stop. CAUSE is sticky: only the unlock clears it (and reset
sets it to 0x20). The pins are levels: the watchdog's and the lockstep
comparator's outputs are latched at their source, and the synchronized
safe request is latched here in CAUSE.

Latency from a pin (wdt_trip, lockstep_error, safe_req_n) that changes
between two edges: the 1st edge after the change samples it into the first
synchronizer stage, the cause is active in the clock after the 2nd edge, and
the 3rd edge enters the safe state (4th when the first stage goes
metastable and resolves late). ``safe_req_n`` also forces ``out_drive`` at
once, without a clock. A request held low across at least two rising edges
is always latched.

Reset
=====

``rst_n`` low asserts the block's reset at once (``reset_sync``); the reset
also forces ``out_drive`` to ``SAFE_VALUE`` through the gates, before any
clock edge. Every flop takes its reset at the first clock edge in reset, and
the reset is released at the 2nd clock edge after ``rst_n`` rises. After
reset: the safe state, CAUSE = 0x20 (RESET), ``out_q`` = ``command`` =
``SAFE_VALUE``, ARMED = 0, RB_FAULT = TP_FAULT = 0, configuration at its reset
values, settle timer 0 (SETTLED = 1 from clock S after the release edge, clocks
numbered from 0), every synchronizer at its reset value. A program
configures, unlocks, then writes COMMAND.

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
|                                                      | RB_FAULT := 0, TP_FAULT := 0, ARMED := 0|
+------------------------------------------------------+-----------------------------------------+
| ARMED = 1, byte = 0x3C, SETTLED = 0                  | refused: ARMED := 0                     |
+------------------------------------------------------+-----------------------------------------+
| ARMED = 1, other byte (0xC3 included)                | wrong key: ARMED := 0                   |
+------------------------------------------------------+-----------------------------------------+

Besides, ARMED is cleared at every edge ending a clock with ACTIVE /= 0,
and it is 0 outside the safe state. A refused or wrong key keeps the safe
state; the program starts again with 0xC3. After the unlock ``out_q`` is
unchanged (``SAFE_VALUE``), the scheduler starts (`Test pulses`_), and
COMMAND takes writes from the next clock.

Asynchronous safe path
======================

Between ``out_q`` and each ``out_drive`` bit there is exactly one gate, of a
kind chosen by the output's safe value, with one input from ``out_q[i]`` and
one from the shared ``force_safe`` or ``drive_enable`` net:

::

   safe_req_n --------------+------\
                            | AND   )---+-------------------------------> drive_enable
   rst (reset_sync) --[>o]--+------/    |
                                        +--[>o]-------------------------> force_safe

   SAFE_VALUE[i] = 0:                      SAFE_VALUE[i] = 1:
   out_q[i] -------+------\                out_q[i] -------+------\
                   | AND   )--- out_drive[i]               | OR    )--- out_drive[i]
   drive_enable ---+------/                force_safe -----+------/

``drive_enable`` = ``safe_req_n`` AND NOT ``rst``; ``force_safe`` = NOT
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
it is low; when it rises again the outputs return to ``out_q``, because no
edge latched the request. With the clock running, the request is latched
(`Causes`_) and ``out_q`` is already safe by then.

Constraints for a layout
------------------------

The path from ``safe_req_n`` to ``out_drive`` has no launching or capturing
clock: it is a deliberate asynchronous path whose figure of merit is its
delay, the time from the pin to safe outputs. A layout constrains it as:

* ``set_max_delay 10.0 -from [get_ports safe_req_n] -to [get_ports {out_drive[*]}]``:
  the specification's budget for the combinational safe path inside the block
  (10 ns); ``safe_req_n`` gets no ``set_input_delay``, so no clocked check
  applies to this path, only the maximum delay;
* ``set_false_path -from [get_ports {safe_req_n wdt_trip lockstep_error readback[*] rst_n}] -to [all_registers -data_pins]``:
  each of these enters a register only at a ``sync_2ff`` or ``reset_sync``
  first stage, with no timing relation to ``clk``;
* ``out_drive`` keeps its ordinary ``set_output_delay``: the paths from
  ``out_q`` and from the ``reset_sync`` flop (``rst``) to ``out_drive`` are
  clocked paths and are timed as such.

Timing summary
==============

==================================================  ==============================================
event (in clock c, or a pin change between edges)   effect
==================================================  ==============================================
COMMAND write in clock c                            ``out_q``/``out_drive`` at the edge ending c;
                                                    settle timer restarts there
configuration write in clock c (safe state)         used from clock c + 1
readback mismatch in settled clock c                CAUSE, RB_FAULT or TP_FAULT, SAFE, ``out_q``
                                                    = ``SAFE_VALUE`` at the edge ending c
``wdt_trip``, ``lockstep_error`` rise               ACTIVE after the 2nd edge, SAFE at the 3rd
``safe_req_n`` falls                                ``out_drive`` = ``SAFE_VALUE`` after the gate
                                                    delay; ACTIVE after the 2nd edge, SAFE at the
                                                    3rd
``readback`` pin changes                            seen by the compare from the clock after the
                                                    2nd edge
second unlock byte in clock c (accepted)            SAFE = 0 from the edge ending c
``rst_n`` falls                                     ``out_drive`` = ``SAFE_VALUE`` at once; flops
                                                    reset at the next edge
``rst_n`` rises                                     reset released at the 2nd edge
==================================================  ==============================================

Checkers and formal
===================

``overseer_safe_out_checker`` (the pins and synchronizers),
``safe_out_ctrl_checker`` and ``safe_out_regs_checker``, bound from
``safe_out_binds``, and ``reg_port_checker`` on the register port, assert,
among others:

* in the safe state every output equals its safe value: SAFE = 1 implies
  ``out_q`` = ``command`` = ``SAFE_VALUE`` and ``out_drive`` =
  ``SAFE_VALUE``; ``force_safe`` = 1 implies ``out_drive`` = ``SAFE_VALUE``;
* no exit while a cause is active: SAFE goes from 1 to 0 only at the edge
  ending a clock with an accepted second unlock byte (ARMED, 0x3C, SETTLED,
  ACTIVE = 0), and never at an edge ending a clock with ACTIVE /= 0;
* CAUSE is sticky: a bit falls only at the unlock; every active cause is in
  CAUSE and SAFE at the next edge; RB_FAULT and TP_FAULT likewise;
* at most one pulse at a time, only on an eligible output, never in the safe
  state; ARMED only in the safe state.

The causes are restated once, from the table above, in ``safe_out_cause_ref``;
the checker and the proof compare ACTIVE with it. SymbiYosys proves on
``overseer_safe_out`` itself, synchronizers included, with every pin free
after an initial reset and ``SAFE_VALUE`` = 0xA5 (both gate kinds), by
k-induction (``formal/safe_out``, task ``prove``):

* SAFE = 1 implies ``out_q`` = ``command`` = ``SAFE_VALUE`` and
  ``out_drive`` = ``SAFE_VALUE``; ``force_safe`` = 1 implies ``out_drive`` =
  ``SAFE_VALUE``, in every state, with or without a clock edge;
* after a clock with an active cause (as restated) SAFE = 1; SAFE falls only
  after a clock with an unlock and no active cause; an unlock comes only from
  the second key byte written while ARMED, in the safe state, settled and with
  ACTIVE = 0; ARMED only in the safe state; ACTIVE equals the restated causes.

Its task ``cover`` reaches an unlock, a test pulse, a test-pulse mismatch, a
readback mismatch and a safe request outside the safe state, so that none of
these properties holds vacuously.

Tests (from this chapter)
=========================

On a model written from this chapter: readback stuck on and stuck off; a
short between two outputs (the readback of one follows the other); the
settle thresholds at S = d + 1, d + 2, d + 3; test-pulse timing (width,
slot length, the stretch to S + 1, the order of the slots, no two pulses at
once, outputs not enabled or off not pulsed); every cause, alone and
together; the asynchronous path with the clock stopped; the unlock rules
(each row of the table, a cause becoming active between the two bytes);
reset in operation; random command sequences on fixed seeds. System bench:
the sequencer drives the outputs through ``mmio_bridge``, and a watchdog trip
forces the safe state.

Known issues
============

* A safe request shorter than about one clock period may fall between the
  synchronizer's samples: the outputs are forced while it lasts, but it is
  not latched, and the outputs return to ``out_q`` afterwards.
* A ``safe_req_n`` or ``rst`` change at the same instant as an ``out_q``
  change can let the output show the old unsafe value for at most the skew
  between the two gate inputs; a change of one input at a time is
  glitch-free.
* The readback and safe-request synchronizers may resolve a metastable first
  stage one clock apart: a safe request can then also latch READBACK when the
  settle timer has run out.
* Settle time, width and slot length count clocks, 16 bits each: at most
  65,535 clocks (about 1.78 ms at 36.864 MHz). Loads slower than that need a
  prescaler, which the block does not have.
* ``OUTPUTS`` is at most 8 (one register byte per per-output register).
* A program cannot request the safe state by a register write; it can only
  command the safe values.
* A mismatch within S clocks of a change of ``out_q`` is never seen; so is a
  readback that fails only between test pulses shorter than the settle time
  (the pulse is stretched to S + 1 clocks for that reason).
* The proof runs at ``OUTPUTS`` = 8 and ``SAFE_VALUE`` = 0xA5 only; other
  parameter sets are covered by lint, elaboration and the bound checkers.
* The chapter gives the reset value of the readback synchronizer only; the
  model and the tests take the others at the inactive level (``wdt_trip`` and
  ``lockstep_error`` 0, ``safe_req_n`` 1), as the reset CAUSE of 0x20 requires.
* The unit benches drive every asynchronous pin at a falling edge of ``clk``:
  the late (4th-edge) entry after a metastable first stage is not simulated.
  The gate path's freedom from glitches is checked only as one change of
  ``out_drive`` per pin change in zero-delay simulation; the layout's
  constraints above are what keep it so in silicon.
* The unit benches run at 8 outputs with safe value 0, at 3 outputs with safe
  value 101b and (directed tests only) at 8 outputs with safe value 0xA5; the
  random sequences run at the first two.
* In the system bench the readback pins are an ideal load driven by the bench,
  and ``lockstep_error`` and ``safe_req_n`` are held idle.
