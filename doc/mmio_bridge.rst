===========
MMIO bridge
===========

``mmio_bridge`` lets a sequencer program reach the register ports of up to
four companion blocks. It sits beside ``overseer_seq_top`` on the same
``clk``: it watches four of the sequencer's MMIO registers through the
``mmio_value`` and ``mmio_write_event`` pins, drives one register-port
access, and writes the read data and a status byte back into MMIO registers
through the sequencer's field write port. Named constants are in the package
``mmio_bridge_pkg``.

::

   overseer_seq_top                       mmio_bridge                       companion blocks
   mmio_value[28], [29], [30] ------->  latch ADDR, WDATA, CMD
   mmio_write_event[8] (CMD) -------->  start           tgt_addr, tgt_wdata ----> reg_addr, reg_wdata
                                        sequence  ----> tgt_write[k], tgt_read[k] ---> reg_write, reg_read
   field_wr_addr/data/strobe <-------   field write <-- tgt_rdata[8k +: 8] <------ reg_rdata
   field_wr_lost ------------------->   retry

Parameters
==========

================  =======  ========================================================
parameter         default  meaning
================  =======  ========================================================
``ADDR_INDEX``    6        MMIO index (register 22 + index) of ADDR: register 28
``WDATA_INDEX``   7        MMIO index of WDATA: register 29
``CMD_INDEX``     8        MMIO index of CMD, also the status: register 30
``RDATA_INDEX``   9        MMIO index of RDATA: register 31
``TARGETS``       4        number of target ports, 1..4
``RETRY_LIMIT``   3        retries of a lost field write, 0..15
================  =======  ========================================================

The four indices are 0..9 and distinct; anything else, or ``TARGETS`` or
``RETRY_LIMIT`` out of range, is an elaboration error.

Ports
=====

=====================  ===============  ====================================================
port                   width            meaning
=====================  ===============  ====================================================
``clk``, ``rst_n``     1, 1             the sequencer's clock; reset, active low, asynchronous
                                        from outside, through a ``reset_sync``
``mmio_value``         80               the sequencer's ``mmio_value``
``mmio_write_event``   10               the sequencer's ``mmio_write_event``
``field_wr_addr``      5                to the sequencer: 22 + index of the register written
``field_wr_data``      8                to the sequencer
``field_wr_strobe``    1                to the sequencer
``field_wr_lost``      1                from the sequencer: the strobe of the previous clock lost
``tgt_addr``           6                to every target: ADDR[5:0]
``tgt_wdata``          8                to every target
``tgt_write``          ``TARGETS``      write strobe of target k
``tgt_read``           ``TARGETS``      read strobe of target k
``tgt_rdata``          8 x ``TARGETS``  read data of target k at [8k +: 8]
``bridge_busy``        1                a command is in progress (state not IDLE)
``status_lost``        1                one clock: a status write lost ``RETRY_LIMIT`` + 1 times
=====================  ===============  ====================================================

The bridge must be the only user of the sequencer's field write port, so
that every ``field_wr_lost`` pulse belongs to one of its strobes. A target
with a register port narrower than 6 bits takes the low bits of
``tgt_addr``; the bridge does not check the bits above (see the known
issues).

Registers
=========

All four are ordinary sequencer MMIO registers (reset 0, read and written
by the CPU and the host); the bridge reads them from ``mmio_value`` and
writes them only through the field port.

=========  ============  ===============================================================
register   default       use
=========  ============  ===============================================================
ADDR       28            [7:6] target k, [5:0] register address on target k's port
WDATA      29            data of a write command
CMD        30            written by the program: the command; written by the bridge at the
                         end: the status byte
RDATA      31            written by the bridge: the byte a read command returned
=========  ============  ===============================================================

Commands
--------

A command starts in the clock in which ``mmio_write_event[CMD_INDEX]`` is 1
(the clock after a CPU or host write of CMD, the first clock that shows the
new value). In that clock the bridge latches CMD, ADDR and WDATA from
``mmio_value``; later changes of ADDR and WDATA do not affect the command.

==============  ======  ======================================================
command         CMD     action
==============  ======  ======================================================
WRITE           0x01    one write strobe: WDATA to register ADDR[5:0] of target ADDR[7:6]
READ            0x02    one read strobe of register ADDR[5:0] of target ADDR[7:6];
                        the byte goes to RDATA
any other       \-      BAD_CMD: no strobe, no RDATA write
==============  ======  ======================================================

A WRITE or READ to a target ADDR[7:6] >= ``TARGETS`` is BAD_CMD as well.

Status byte
-----------

At the end of every command the bridge writes the status byte into CMD.
Every command value has bit 7 = 0, so a program polls CMD until bit 7 is 1.

=====  ===========  ========================================================
bit    name         meaning
=====  ===========  ========================================================
7      DONE         always 1 in the status byte
6      LOST         READ: the RDATA write lost ``RETRY_LIMIT`` + 1 times; RDATA is stale
5      BAD_CMD      unknown command or target out of range; nothing was accessed
4      OVERRUN      a CMD write event came while this command was in progress, up to
                    and including the clock of this status strobe; it was dropped
3..0   \-           0
=====  ===========  ========================================================

Lost field writes: retried
==========================

A field write loses when the CPU or the host writes the same MMIO register
in the same clock (the sequencer's write priority). The sequencer then
raises ``field_wr_lost`` in the next clock. The bridge checks
``field_wr_lost`` in the clock after each of its strobes (the WAIT clock)
and, if it is 1, strobes the same write again in the clock after that: a
retry comes two clocks after the strobe it repeats. Each field write
(RDATA, then status) is tried at most ``RETRY_LIMIT`` + 1 times; the retry
count starts again for each write.

* RDATA write lost on its last try: the status byte carries LOST.
* Status write lost on its last try: the command ends without a status;
  ``status_lost`` is 1 for one clock (the first IDLE clock) and CMD keeps
  whatever the CPU or host wrote into it. A polling program does not see
  DONE and must time out.

A CPU write to one register comes at most once every four clocks (Q4), so a
retry two clocks after a loss to the CPU meets Q2 and cannot lose to the
CPU again; only a host write can take the next one.

Busy and overrun
================

``bridge_busy`` is 1 from the clock after the start clock to the last WAIT
clock. A ``mmio_write_event[CMD_INDEX]`` while busy does not start a
command; it sets OVERRUN in the status of the command in progress. The
status write then overwrites the CMD value that was dropped.

Timing
======

Clock 0 is the CPU's Q4 clock that writes CMD. READ, no loss::

   clock                   0      1      2        3        4       5        6      7
   cpu write CMD           1      0      0        0        0       0        0      0
   mmio_write_event[CMD]   0      1      0        0        0       0        0      0
   state                   IDLE   IDLE   ISSUE    D_STRB   D_WAIT  S_STRB   S_WAIT IDLE
   tgt_read[k]             0      0      1        0        0       0        0      0
   tgt_rdata[k]            x      x      byte     x        x       x        x      x
   field_wr_strobe         0      0      0        1        0       1        0      0
   field_wr_addr           x      x      x        RDATA    x       CMD      x      x
   field_wr_lost           0      0      0        0        0       0        0      0
   bridge_busy             0      0      1        1        1       1        1      0
   RDATA / CMD visible                            -        byte    -        status

WRITE: ISSUE in clock 2 with ``tgt_write[k]`` = 1, S_STRB in clock 3,
S_WAIT in clock 4, IDLE in clock 5; the status is visible from clock 4.
BAD_CMD: ISSUE in clock 2 without a strobe, then as WRITE.

With a loss, the WAIT clock shows ``field_wr_lost`` = 1 and the strobe
repeats in the next clock::

   clock             n        n+1      n+2      n+3
   state             D_STRB   D_WAIT   D_STRB   D_WAIT
   field_wr_strobe   1        0        1        0
   field_wr_lost     0        1        0        0

So a command takes 4 clocks (WRITE, BAD_CMD) or 6 clocks (READ) from the
start clock to IDLE, plus 2 clocks per retry.

Reset
=====

``rst_n`` returns the bridge to IDLE with no strobe and clears OVERRUN. The
reset asserts at the 1st ``clk`` edge after ``rst_n`` falls (the 2nd if the
setup and hold window of the 1st catches the fall), and every flop takes it
at the next edge, all at one edge; up to that edge the bridge runs on. The
command, address and data registers are so reset together with the state:
a target access or field write goes out with a command's whole address and
data, never a partly reset one, also to a target that is not reset with the
bridge. A command in progress is abandoned: its target access may or may not
have happened, and no status is written. The reset is released at the 2nd
``clk`` edge after ``rst_n`` rises.

Use from a sequencer program
============================

With the default indices; register numbers are SFR numbers, reached with
BANK[4] = 1::

   movlb  0x10        ; the SFR/MMIO file
   movlw  0x0A        ; target 0, register 0x0A
   movwf  28          ; ADDR
   movlw  0x5A
   movwf  29          ; WDATA
   movlw  0x01
   movwf  30          ; CMD = WRITE
   wait:
   btfss  30, 7       ; DONE?
   goto   wait

A READ is the same with CMD = 0x02; the byte is in register 31 once DONE is
1.

Checker
=======

``mmio_bridge_checker`` (bound to ``mmio_bridge``) asserts: at most one
target strobe per clock, never a write and a read together, strobes only in
ISSUE; field strobes only in the two STROBE states, each followed by a WAIT
clock; a retry only after a lost pulse and never more than ``RETRY_LIMIT``
of them per write; ``bridge_busy`` lasts at most 1 + 4 x (``RETRY_LIMIT`` + 1)
clocks; the status byte has DONE set and
matches the command's outcome. ``mmio_bridge_checker`` (bound to the top)
asserts at most one target strobe in a clock. The busy bound, the strobe
rules, the retry rule and the status byte are also proved on ``bridge_seq``
by SymbiYosys (``formal/mmio_bridge``, PDR, every input free after reset).

Tests (from this chapter)
=========================

A model written from this chapter; cover points: each command to each
target, BAD_CMD by value and by target, a read returning 0x00 and 0xFF,
OVERRUN, an RDATA and a status write losing once and ``RETRY_LIMIT`` + 1
times (LOST, ``status_lost``), reset in the middle of a command, the
register port protocol on every target port. The system bench runs the
sequencer, the bridge and the watchdog together.

The reset-window benches (``mmio_bridge_reset_window_t4``, ``_t3``) put the
bridge on a ``rst_n`` of its own, beside the MMIO registers and the bench's
target models on another reset. In each of 1,500 trials the CPU writes a
command (WRITE, READ, BAD_CMD by value and by target) and ``rst_n`` falls
1 ps after one edge of it, from the Idle->Issue edge that latches CMD, ADDR
and WDATA to the edge that returns to IDLE. A zero-delay simulation has no
setup and hold window, so the bench models it. A flop is a window flop when
the fall, at a time that is no clock edge, changed its D: a register of
``bridge_seq`` when the conditioned reset it reads changed at the fall, a
flop of ``reset_sync`` when its own D did (``rst_q``: D = not
``release_meta``). Each bit of each window flop takes the new value at that
edge or only at the next, a seeded free choice. Every access that a
consumer outside the bridge's reset takes must be whole: a target write
carries the command's target, register and data; a target read the
command's target and register; a field write goes to RDATA with the byte
that read returned or to CMD with the command's status byte; each at most
once.

Known issues
============

* Address bits above a target's register-port width are not checked; a
  program that sets them reaches an alias of a register.
* A status write that loses ``RETRY_LIMIT`` + 1 times leaves no DONE in CMD;
  the program finds out only by a time-out (``status_lost`` is a pin, not a
  register).
* The unit benches (``mmio_bridge_t4``, ``mmio_bridge_t3``) drive the target
  read data from the bench in every clock, not from a register-port slave;
  the system bench ``system_wdt`` checks the watchdog's port accesses
  against the watchdog model but does not run the bridge model; the
  scrubber's system bench (``scrub_system_*``) runs the bridge model in every
  clock, with the scrubber and the safe-state driver as targets.
* OVERRUN from a CMD write event in the last S_WAIT clock is not reachable
  from the sequencer: the CPU or host write that makes that event falls in
  the S_STRB clock and takes the status strobe's register, so the status is
  retried and carries OVERRUN. The benches test the retry case.
