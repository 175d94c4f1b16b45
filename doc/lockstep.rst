===================
Lockstep comparator
===================

Two blocks. ``lockstep_cmp`` is a generic comparator with time diversity: it
delays the master side's outputs by ``DELAY`` clocks more than the shadow
side's, compares the two in groups, latches a mismatch with a syndrome per group,
and tests itself on command. ``overseer_seq_lockstep`` pairs two
``overseer_seq_top`` instances with one ``lockstep_cmp``: the shadow runs
``DELAY`` clocks behind the master on the same inputs, only the master drives
the pins, and every output of both is compared. Named constants are in the
package ``lockstep_pkg`` (the comparator) and ``seq_lockstep_pkg`` (the
pair's groups).

lockstep_cmp
============

::

                 master_rst_n  shadow_rst_n       rst_n
                      |             |               |
                 reset_sync    reset_sync       reset_sync
                      |        (at once)            |
                      +------> enable <-------------+
                                  |
   master_data --> delay line --> master_q --+--> force 0 --\
                   (DELAY clocks)            |               XOR --> OR per group --> mismatch[g]
   shadow_data ------------------------------+--> force 1 --/            |       (gated by enable)
                                             ^                           |
                            inject mask -----+   self-test <-------------+--> ERROR, SYNDROME
                                                 (group g, bit b)               lockstep_error
                                                   ST_* registers, selftest_error

Parameters
----------

=================  =============  ===========================================================
parameter          default        meaning
=================  =============  ===========================================================
``GROUPS``         4              number of compare groups, 1..8 (``GroupsMax``)
``GROUP_WIDTHS``   8, 8, 8, 8     packed list, type ``group_widths_t`` (``logic [7:0][7:0]``):
                                  entry g (bits [8g+7:8g]) is the width of group g,
                                  1..255; entries at and above ``GROUPS`` must be 0
``DELAY``          2              clocks by which the master side is delayed more than the
                                  shadow side, 1..15
=================  =============  ===========================================================

The compared word has ``TOTAL_WIDTH`` = the sum of the group widths, at most
1,024 bits. Group g occupies ``[OFFSET(g) +: WIDTH(g)]`` of ``master_data`` and
``shadow_data``, with ``OFFSET(0)`` = 0 and ``OFFSET(g+1)`` = ``OFFSET(g)`` +
``WIDTH(g)``: group 0 is at the least significant end. A parameter outside its
range stops elaboration with an error. The package functions
``total_width`` and ``group_offset`` compute both.

Ports
-----

==================  ===============  ==========  ============================================
port                width            domain      meaning
==================  ===============  ==========  ============================================
``clk``             1                clk         clock of both sides and of the register port
``rst_n``           1                async       comparator reset, active low
``reg_addr``        4                clk         register port (`Register port`_)
``reg_wdata``       8                clk
``reg_write``       1                clk
``reg_read``        1                clk
``reg_rdata``       8                clk
``master_rst_n``    1                async       the master side's reset, active low
``shadow_rst_n``    1                async       the shadow side's reset, active low
``master_data``     ``TOTAL_WIDTH``  clk         the master side's outputs, by group
``shadow_data``     ``TOTAL_WIDTH``  clk         the shadow side's outputs, by group
``lockstep_error``  1                clk         a mismatch was seen; latched until ``rst_n``
``selftest_error``  1                clk         a self-test failed; latched until ``rst_n``
==================  ===============  ==========  ============================================

``lockstep_error`` and ``selftest_error`` are flop outputs. ``master_data`` and
``shadow_data`` are synchronous to ``clk``: ``master_data`` passes the delay
line (``DELAY`` clocks), and ``shadow_data`` is compared in its own clock.
Each of the three resets passes its own ``reset_sync``. The comparator's and
the master's are plain ones (`Reset conditioning`_ in Companion blocks), so
the comparator's view of the master's reset is the master's own conditioned
reset when the master conditions the same pin with the same wrapper, as
``overseer_seq_top`` does. The copy of the shadow's reset asserts at once
(``ASSERT_AT_ONCE`` = 1) and releases with the shadow's own. A side's outputs
must change only at ``clk`` edges, and a side's reset must reach its flops no
earlier than a plain ``reset_sync`` of its pin does (at the 2nd edge after the
fall at the earliest), as the sequencer's do.

Registers
---------

Register port address width 4. Unlisted bits read 0 and ignore writes;
addresses 0x6 and above read 0. No read has a side effect.

======  ============  ======  ======  ===================================================
addr    name          access  reset   contents
======  ============  ======  ======  ===================================================
0x0     ID            R       0x4C    block identity (``LockstepId``)
0x1     CTRL          W       \-      [0] ST_START: 1 starts a self-test (below); reads 0
0x2     STATUS        R       0x00    see below
0x3     SYNDROME      R       0x00    bit g: group g differed in the first mismatch clock;
                                      set with ERROR, held until ``rst_n``
0x4     ST_SYNDROME   R       0x00    bit g: an injection into group g was not detected,
                                      by any self-test since ``rst_n``
0x5     CONFIG        R       param   [3:0] ``GROUPS``, [7:4] ``DELAY``
======  ============  ======  ======  ===================================================

STATUS:

=====  =============  =====================================================================
bit    name           meaning
=====  =============  =====================================================================
0      COMPARING      the comparison is enabled in this clock (`Enable`_)
1      ERROR          ``lockstep_error``
2      ST_BUSY        a self-test is running
3      ST_DONE        the last self-test ran to its end; cleared by an accepted ST_START
4      ST_LAST_FAIL   the last self-test had an undetected injection; cleared by an
                      accepted ST_START
5      ST_ABORT       the last self-test was abandoned because COMPARING fell; cleared by
                      an accepted ST_START
6      ST_ERROR       ``selftest_error``: a self-test has failed since ``rst_n``
7      \-             0
=====  =============  =====================================================================

After a passing self-test STATUS reads ST_DONE = 1 with ST_LAST_FAIL = 0 and
ST_ABORT = 0; software that starts a self-test and does not see ST_DONE
within 2 x ``TOTAL_WIDTH`` + 1 clocks treats it as a failure.

Enable
------

The comparison is enabled in clock c (COMPARING = 1) exactly when

* the comparator's conditioned reset and the master's conditioned reset were
  both 0 at each of the edges that end the clocks c - ``DELAY`` .. c - 1,
  and
* the copy of the shadow's reset was 0 at the edge that ends clock c - 1.

COMPARING is a function of two flops, with no reset term after them: a
saturating counter of the edges since the master's (and the comparator's)
reset, and a flag of the shadow's. So it changes only at ``clk`` edges, and a
side's reset cannot change the next state of ERROR, SYNDROME or the
self-test, which that reset does not reach, between two edges. The first
compared clock after the master's reset is the first clock in which the delay
line holds only master outputs from after that reset; after the shadow's
reset it is the first clock after the shadow's first edge out of reset.

When a side enters reset, COMPARING falls at the edge at which the copy of
that side's reset is first 1: for the shadow the 1st edge after its pin
falls (the 2nd if that edge's setup and hold window catches the fall), for
the master the 2nd (3rd). The clocks before it are still compared, with both
operands from before the reset. The shadow's first outputs in reset come in
the clock after the 2nd edge after the fall at the earliest, and the
master's reach ``master_q`` ``DELAY`` clocks after they appear, so a side's
reset reaches the compare only once COMPARING is 0, even where two
``reset_sync``\ s of one pin take a fall one edge apart: a reset is never
compared as a mismatch. The shadow's flag takes the copy's reset as an
asynchronous input and has a clock to resolve before ERROR, SYNDROME and the
self-test read it.

A reset that reaches one side only is not a mismatch while that side is in
reset; once comparison resumes, the sides' different states are.

Compare and error latch
-----------------------

In each clock the comparator forms, from ``master_q`` (``master_data`` of
``DELAY`` clocks earlier) and ``shadow_data`` of the same clock:

* ``mismatch[g]`` = COMPARING and (``master_q`` /= ``shadow_data`` on any bit
  of group g, after the self-test's injection below);
* the *real* mismatch: ``mismatch`` without the group being injected into by
  a self-test in this clock (all groups when no self-test runs).

At the edge ending clock c, if ERROR = 0 and the real mismatch is not 0,
ERROR := 1 and SYNDROME := the real mismatch of clock c. ERROR and SYNDROME
then hold until ``rst_n``; later mismatches change nothing, so the syndrome
names the groups where the divergence first became visible, not those it
spread to afterwards.

Latency, in clocks, from a difference on a side's output to ``lockstep_error``:

===========================================  ===================================
difference                                   ``lockstep_error`` = 1 from
===========================================  ===================================
``shadow_data`` differs in clock c           clock c + 1
``master_data`` differs in clock c           clock c + ``DELAY`` + 1
===========================================  ===================================

(with COMPARING = 1 in the compared clock, c or c + ``DELAY``). A
difference lasting one clock is enough.

Self-test
---------

A CTRL write with ST_START = 1 in clock s is *accepted* when COMPARING = 1 and
ST_BUSY = 0 in clock s; otherwise it is ignored. An accepted start clears
ST_DONE, ST_LAST_FAIL and ST_ABORT and sets ST_BUSY at the edge ending clock s.

The self-test then walks a single injected difference over every bit of the
compared word, group 0 first, LSB first within a group. Injection clocks
alternate with clean clocks: in clock s + 1 + 2k it injects into bit k of the
word (bit b of group g, k = ``OFFSET(g)`` + b), and clock s + 2 + 2k injects
nothing. The injection forces the master operand of that bit to 0 and the
shadow operand to 1, so the difference exists whatever the sides output. The
expected group is taken from the self-test's own group counter, not from the
injection mask.

::

   clock      s        s+1      s+2      s+3      s+4   ...  s+2T-1   s+2T     s+2T+1
   CTRL       START
   inject     -        bit 0    -        bit 1    -          bit T-1  -        -
   ST_BUSY    0        1        1        1        1          1        1        0
   ST_DONE    (old)    0        0        0        0          0        0        1

   (T = TOTAL_WIDTH)

At the edge ending each clock with ST_BUSY = 1:

* if COMPARING = 0 in that clock: the self-test is abandoned, ST_BUSY := 0,
  ST_ABORT := 1, and that clock is not judged;
* else, in an injection clock, if ``mismatch[g]`` = 0 for the expected group
  g: ST_SYNDROME[g] := 1, ST_LAST_FAIL := 1, ST_ERROR := 1
  (``selftest_error`` from the next clock);
* after the clean clock of the last bit (clock s + 2 x ``TOTAL_WIDTH``):
  ST_BUSY := 0, ST_DONE := 1.

So ST_BUSY = 1 in clocks s + 1 .. s + 2 x ``TOTAL_WIDTH`` and ST_DONE = 1
from clock s + 2 x ``TOTAL_WIDTH`` + 1. Real mismatches are latched as ERROR
during the self-test as at any other time, except in the injected group in
an injection clock: in the clean clock that follows, every group is compared
for real, so a self-test delays the detection of a lasting difference by one
clock at most.

What the self-test covers, and what it cannot catch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

It covers, for every bit, the path from the operands' XOR through the group's
OR tree and the enable gate to the group's mismatch signal: a stuck-at-0 on any
of them (a bit or a group that could never report a difference) fails it, as
does a stuck-at-0 of COMPARING during the self-test (seen as ST_ABORT, or a
start that is never accepted). It cannot catch:

* faults in ERROR, SYNDROME and the ``lockstep_error`` output (the self-test
  records into its own registers, so as not to raise the error it tests);
* faults in the self-test's own verdict that report a pass (its registers,
  ST_* outputs, ``selftest_error`` stuck at 0);
* a mismatch signal stuck at 1: it passes the self-test, and raises ERROR as
  soon as COMPARING = 1;
* faults in the delay line and the wiring of either side up to the
  comparator's operands: they show as real mismatches when the data moves,
  not in the self-test; a delay-line bit stuck at the value the shadow also
  shows is never seen;
* common-cause faults that make both sides wrong in the same way (clock,
  reset, a shared input stage, as in the pair below), and anything after the
  master's outputs (pins, pads);
* a real difference in the injected group during an injection clock: that
  group's real mismatch is not seen in that clock. A difference that lasts is
  latched in the clean clock after it (one clock later than without a
  self-test); a difference of that group lasting exactly one clock, in an
  injection clock, is missed.

Reset
-----

``rst_n`` clears ERROR, SYNDROME, the self-test (ST_BUSY = 0) and every ST_*
register, and the enable counter. The delay line is a data pipeline and is
not reset; the enable rule never compares its contents from before a reset.
``master_rst_n`` and ``shadow_rst_n`` affect only COMPARING, from the edge at
which their copies are first 1 (`Enable`_); a side reset during a self-test
abandons it (ST_ABORT).

overseer_seq_lockstep
=====================

::

   rst_n --> reset_sync --+--------------------------------------> pair_rst_n (master)
                          +--> release delay (DELAY), AND -------> shadow rst_n
   uart_rxd, irq,
   boot_halt --> sync_2ff (shared) --+---------------------------> master
                                     +--> delay (DELAY) ---------> shadow
   field_wr_*, rom_data -------------+---------------------------> master
                                     +--> delay (DELAY) ---------> shadow

        +-----------------------+                     +-----------------------+
        | u_master              |                     | u_shadow              |
        | overseer_seq_top      |                     | overseer_seq_top      |
        +-----------------------+                     +-----------------------+
          | all outputs --> pins                        | all outputs
          +--> master_data --> lockstep_cmp <-- shadow_data
                               (pair_rst_n, master: pair_rst_n, shadow: shadow rst_n)
                                 --> reg_*, lockstep_error, selftest_error

Parameters
----------

=============  ========  =======================================================
parameter      default   meaning
=============  ========  =======================================================
``RAM_BANKS``  2         passed to both copies (the sequencer's parameters)
``BAUD_DIV``   20        passed to both copies
``DELAY``      2         shadow lag and comparator delay, 1..15
=============  ========  =======================================================

Ports
-----

Every port of ``overseer_seq_top``, with the same name, width and meaning
(the sequencer's port table), plus:

==================  =====  ===================================================
port                width  meaning
==================  =====  ===================================================
``reg_addr``        4      the comparator's register port, on ``clk``
``reg_wdata``       8
``reg_write``       1
``reg_read``        1
``reg_rdata``       8
``lockstep_error``  1      ``lockstep_cmp``'s ``lockstep_error``
``selftest_error``  1      ``lockstep_cmp``'s ``selftest_error``
==================  =====  ===================================================

Only ``u_master`` drives the sequencer's output pins. ``u_shadow``'s outputs
go only to the comparator.

Inputs to the two copies
------------------------

The shadow must see, ``DELAY`` clocks later, exactly the sequence of values
the master sees, reset included. A delay register cannot sample an
asynchronous pin (it could go metastable and resolve differently from the
master's own synchronizer), so each asynchronous input is synchronized once,
in the pair, and both copies take the synchronized value:

=======================  ==================================  ==========================================
input                    master gets                         shadow gets
=======================  ==================================  ==========================================
``rst_n``                ``pair_rst_n`` = the pair's         low with ``pair_rst_n``; high once
                         ``reset_sync`` output (a flop:      ``pair_rst_n`` has been high for ``DELAY``
                         asserted at the 1st edge after      clocks (below)
                         the fall, released at the 2nd
                         after the rise)
``uart_rxd``,            the pair's ``sync_2ff`` output       the same, through ``DELAY`` delay registers
``irq``, ``boot_halt``   (reset values 1, 0, 1, reset by
                         ``pair_rst_n``)
``field_wr_addr``,       the pin                              the pin through ``DELAY`` delay registers
``field_wr_data``,
``field_wr_strobe``
``rom_data``             the pin                              the pin through ``DELAY`` delay registers
=======================  ==================================  ==========================================

* Each copy still has its own synchronizers inside; on an already synchronous
  input they are plain delays, the same in both copies.
* ``rom_data``: the memory is addressed only by the master. The shadow's
  ``rom_addr`` in clock c equals the master's in clock c - ``DELAY``, so the
  word the memory returned in clock c - ``DELAY`` is what the shadow's own
  address would read, for the asynchronous and the one-clock synchronous
  memory alike. A word written by the master (``rom_we``) is seen by the
  shadow ``DELAY`` clocks later, as by the master.
* Reset: the shadow's reset input is ``pair_rst_n`` AND the last stage of a
  ``DELAY``-stage shift register that shifts in 1 and is cleared by the
  pair's reset. So it asserts together with the master's (at the edge at
  which the pair's ``reset_sync`` asserts), and releases exactly ``DELAY`` clocks after the master's: in
  clock c it is high exactly when ``pair_rst_n`` is high in clock c and was
  high in each of the clocks c - ``DELAY`` .. c - 1. The release is what
  must be delayed: the copies' states are constant in reset, so a shadow
  that enters reset with the master and leaves it ``DELAY`` clocks later
  goes through the master's sequence of states ``DELAY`` clocks later, from
  the first clock the comparator compares. Delaying the assertion as well
  would let the shadow run ``DELAY`` clocks from an unknown state at
  power-up; the comparator is in reset during those clocks either way.
* The input delay registers are a data pipeline and are not reset (a reset
  would cut clocks out of the shadow's sequence); they are flushed within
  ``DELAY`` clocks of any pin change, and the shadow is in reset for longer
  than that after every pair reset.

The comparator gets ``rst_n`` = ``pair_rst_n``, ``master_rst_n`` =
``pair_rst_n`` and ``shadow_rst_n`` = the shadow's reset input. Its own and
its master copy so equal the comparator's and the master's internal resets
clock for clock; its copy of the shadow's reset asserts one edge before the
shadow's internal reset (just after the edge at which the shadow's reset
input falls) and releases with it.

Timing after the pin reset, counting the first rising edge of ``clk`` after
``rst_n`` rises as edge 1 (no metastability):

=========================================================  =====================
event                                                      edge
=========================================================  =====================
``pair_rst_n`` rises                                       2
master's internal reset and the comparator's reset fall    4
shadow's internal reset falls                              4 + ``DELAY``
COMPARING = 1 from the clock after edge                    5 + ``DELAY``
=========================================================  =====================

The master therefore sees every asynchronous input two clocks later than a
bare ``overseer_seq_top`` (the pair's synchronizer plus its own), and leaves
reset two clocks later; the field port and ``rom_data`` have no extra
latency. The register port works from the clock after edge 4.

Compare groups
--------------

``GROUPS`` = 5, ``DELAY`` as the pair's. Bit 0 of each group is the least
significant bit of its first signal.

=====  ===================  =====  ========================================================
group  name                 width  signals, LSB first
=====  ===================  =====  ========================================================
0      ``GroupRomBus``      27     ``rom_addr[10:0]``, ``rom_re``, ``rom_we``,
                                   ``rom_wdata[13:0]``
1      ``GroupUart``        1      ``uart_txd``
2      ``GroupMmioValue``   80     ``mmio_value[79:0]``
3      ``GroupMmioEvent``   21     ``mmio_write_event[9:0]``, ``mmio_read_event[9:0]``,
                                   ``field_wr_lost``
4      ``GroupStatus``      6      ``core_running``, ``core_halted``, ``core_faulted``,
                                   ``fault_code[2:0]``
=====  ===================  =====  ========================================================

``TOTAL_WIDTH`` = 135, so a self-test takes 270 clocks. CONFIG reads
``{DELAY, 4'd5}`` (0x25 at the default).

Synthesis
---------

Both copies keep their hierarchy (``keep_hierarchy`` on ``u_master`` and
``u_shadow``), so that synthesis cannot merge logic across them and the
layout holds two separate copies. ``make elab`` synthesizes the pair with
the hierarchy kept, prints the cell count of each copy, and fails unless both
copies are present as separate instances with the same, non-zero count.

What the pair does not cover
----------------------------

* The shared stage: the pair's ``reset_sync`` and ``sync_2ff`` feed both
  copies, so a fault there is common to both and not detected; so are the
  clock and faults on the input pins.
* The output pins come from the master only; a fault between the master's
  outputs and the pins is not seen.
* A fault in the shadow's input delay registers makes the shadow diverge and
  is reported as a mismatch, like a fault in the shadow itself.

Checkers and formal
===================

``lockstep_cmp_checker`` (bound to ``lockstep_cmp``) and
``reg_port_checker`` assert, among others:

* the operands of the compare: ``master_q`` is ``master_data`` of ``DELAY``
  clocks earlier, and the shadow operand is ``shadow_data`` of the same
  clock (with the next bullet: ``lockstep_error`` from clock c + 1 after a
  shadow difference in clock c, from c + ``DELAY`` + 1 after a master
  difference);
* ERROR rises exactly when the real mismatch of the previous clock is not 0,
  SYNDROME takes it then, and neither changes afterwards until ``rst_n``;
* COMPARING follows the enable rule above;
* in simulation, COMPARING, ERROR, SYNDROME, ST_BUSY, ST_ABORT and ST_ERROR
  change only in the time step of a rising edge of ``clk`` (a check against
  the time of the last edge; it has no clocked form and is not proved);
* ST_BUSY lasts 2 x ``TOTAL_WIDTH`` clocks unless abandoned; the injection
  mask has exactly one bit set in each injection clock and none in any other
  clock, and that bit lies in the expected group;
* ST_ERROR is set exactly when an injection clock with COMPARING = 1 saw no
  mismatch in the expected group, and never falls.

``overseer_seq_lockstep_checker`` asserts that, ``DELAY`` clocks after each
clock, the shadow's inputs equal the master's inputs of that clock, and that
the shadow's reset input follows the rule above.

SymbiYosys proves on ``lockstep_cmp`` with its delay line
(``formal/lockstep``, k-induction, complete), for two configurations (groups
of 3, 1 and 4 bits with ``DELAY`` = 5; the pair's five groups with ``DELAY``
= 2), each in two tasks. The harness asserts every reset in the first clock,
leaves the register port, ``rst_n``, ``master_rst_n`` and ``master_data``
free afterwards, and checks from the third clock (a plain ``reset_sync``
reaches the flops at the 2nd edge); it drives ``shadow_rst_n`` with
``master_rst_n`` delayed by ``DELAY`` and with a free reset of the shadow
alone, and writes each reset's conditioning from `Reset conditioning`_ in
Companion blocks (plain for the comparator and the master, asserted at once
for the copy of the shadow's). Task ``equal`` constrains ``shadow_data`` to
equal ``master_data`` of ``DELAY`` clocks earlier whenever the master's
plain conditioned reset was 0 in that clock and a plain conditioned reset of
the shadow's pin is 0 in this one (free otherwise: from the clock after the
fall, one clock before a shadow whose reset reaches its flops as early as a
plain ``reset_sync`` allows can show its reset values; a fall in an edge's
window that the copy takes one edge later is the pin falling just after that
edge, within the same rule). Proved: ``lockstep_error`` and
``selftest_error`` never rise; STATUS.COMPARING, read through the register
port, follows the enable rule (written in the harness from this chapter); in
each injection clock exactly one bit is injected, inside the expected group,
none in any other clock, and the self-test counters stay in range. Task
``differences`` leaves ``shadow_data`` free and starts no self-test:
``lockstep_error`` and SYNDROME (the register, and as read) follow the error
latch of `Compare and error latch`_, written in the harness with
``shadow_data`` of clock c against ``master_data`` of clock c - ``DELAY``, so
the latencies c + 1 and c + ``DELAY`` + 1 are proved exactly. The same
properties are concurrent assertions in the checker. Both configurations,
both tasks each, were also run on copies with one planted fault each (master
delay one clock short, master delay one clock long, the shadow registered on
entry, the copy of the shadow's reset a plain ``reset_sync``, the injected
group not excluded from the real mismatch, no forced difference, a missing
injection of the first bit and of the last bit, a verdict that ignores the
detection, injection in the clean clocks, the enable one clock early, the
enable ignoring the shadow's flag, the shadow's flag ignoring its reset, the
enable with terms of the resets, the counter ignoring the master's or the
comparator's reset). Each failed with a counterexample in both configurations,
except the missing injection of the last bit, which k-induction leaves
undecided at both depths (not proved, no counterexample): the delay, shadow
register, reset and enable faults in both tasks, the self-test faults and the
injected group in ``equal`` only (``differences`` starts no self-test).

Tests (from this chapter)
=========================

The sequencer's top-level command tests (every test of ``test_commands``,
the HALT latency test included) run unchanged on the pair
(``lockstep_pair_commands``, ``BAUD_DIV`` 4, ``DELAY`` 2) in the pair's
environment: a rise of ``lockstep_error`` fails the test in the clock it
happens, and each state read-back also finds the comparator comparing and the
shadow's RAM and architectural registers equal to the master's. Program words
and RAM bytes that a test changes directly are written in the middle of a
clock, in the master first and in the shadow ``DELAY`` clocks later.
Interrupt-driven programs (``lockstep_pair_irq``): an ISR counting the flags
it sees per pin, and random instruction streams with an interrupt prolog,
with IRQ pulses on random pins at random clocks while they run; the ISA model
takes each edge two clocks later than at a bare ``overseer_seq_top`` (the
pair's input stage). Every fetch and MMIO event of the run is compared in its
clock, and the final state, stack entries included, is read back; the
random-program test reads the stack entries back too.

On models written from this chapter: the pair runs a command flow through
the sequencer's top-level environment and frame model (every command, a
field-port write, a program run, a bad-CRC NAK) and a random program without
a false mismatch, from random initial state; a single-flop fault forced on
an output flop of the shadow and of the master, in each group, is detected
within the latencies above with the group's syndrome (``DELAY`` = 3; the
latencies are printed as figures and checked against ``DELAY`` + 1, as are
those of one-clock differences on the comparator's ports at ``DELAY`` = 1, 2,
3 and 15); a stuck output; the self-test's pass path (timing of ST_BUSY and
ST_DONE) and its fail path (a forced stuck mismatch signal) and abandon path;
reset in operation (in the pair, COMPARING still 1 in the clock of the
``rst_n`` fall and the next, 0 from the clock after); ``master_rst_n``, ``shadow_rst_n`` or
``rst_n`` falling inside a clock, with a difference present and during a
self-test, with COMPARING checked to change only at ``clk`` edges and the
clocks before the edge at which the copy is first 1 still compared; a side's
outputs changing to its reset values just after the 2nd edge after its pin
falls, the earliest a plain ``reset_sync`` allows (the pin at the comparator
falling at five points inside the clock, or just after the 1st edge: a fall
in that edge's window that the copy takes one edge later), outside and
during a self-test, with no ERROR and no self-test failure; the enable
timing at ``DELAY`` - 1, ``DELAY`` and ``DELAY`` + 1 clocks around the
shadow's release, each first compared clock as the enable rule gives it;
``lockstep_cmp`` alone with other ``GROUPS`` and ``DELAY`` values. A fault
forced on a copy's output port also trips that copy's own bound checkers; the
pair's ``master_out`` and ``shadow_out`` structures carry each copy's outputs
to the comparator and can be forced without touching the copy.

Known issues
============

* The self-test's blind spots are listed in `What the self-test covers, and
  what it cannot catch`_; the pair's in `What the pair does not cover`_.
* The pair adds two clocks of latency on every asynchronous input and on the
  reset release of the master, compared with a bare ``overseer_seq_top``.
* ``GROUP_WIDTHS`` is a packed list with a fixed maximum of 8 groups of at
  most 255 bits each.
* During a self-test the injected group cannot report a real difference in
  its injection clocks: detection of a lasting difference there is one clock
  later, and a one-clock difference in such a clock is missed.
* With random initial state, in simulation as at power-up, a
  ``reset_sync``'s output is a flop with no reset: it is 1 from the first
  rising edge of ``clk`` with its pin low, and its domain's flops take the
  reset at the second; until then they hold their initial values. The
  copies' reset pins come from the pair's ``reset_sync``, so their flops are
  reset from the third edge. Every checker therefore starts checking only
  once it has seen its reset at a clock edge (the ``lockstep_cmp`` proofs
  from the third clock), the ``lockstep_cmp`` benches start their model after
  a rising edge with every reset pin low, and ``lockstep_pair`` runs with all
  checkers on.
* The pair runs the whole ``top_commands`` module
  (``lockstep_pair_commands``) but no other top-level bench:
  ``top_commands_banks16_sync``, ``top_races``, the glitch and halt-figure
  benches and the release benches run on a bare ``overseer_seq_top`` only.
  Each parameter set needs its own pair build, and every clock costs two
  sequencers.
* The pair's fault benches build without the copies' bound checkers: a
  planted fault in a copy breaks that copy's own invariants (PC changed
  outside a commit, line not high when idle and others), which those checkers
  report and which would stop the simulation.
* ``lockstep_pair_irq`` checks each run on the pins (every fetch and MMIO
  event, in the model's clock) and in the final state, not instruction by
  instruction through the observation points; the shadow is checked through
  the comparator only, plus its RAM and registers at each state read-back.
* The frame model predicts where a HALT lands only in a program that settles:
  in the random IRQ streams a pulse set under which the stream does not
  settle within its slot limit is drawn again (the count is logged; it is 0
  on the bench's seed).
