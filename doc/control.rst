==========================================
Interrupts, stack, faults and run control
==========================================

Interrupts
==========

Four pins ``irq[3:0]``, one vector (``IrqVector`` = 0x008), one level: INT_EN
blocks nesting and software polls IF to find the source. From "PIC16FCORE
Extended - a PIC16F microcontroller core in VHDL" (block diagram: IntReg,
IRQ vector; SFR table: INTCON).

Edge to IF
----------

The pin passes the two-flop synchronizer in the top; an edge detector in the
core sets IFn at the clock edge after the synchronized level first reads 1::

   edge             e0      e1      e2      e3      e4
   clk           __/~~\____/~~\____/~~\____/~~\____/~~\__
   irq[n] pin    ____/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~    first sampled high at e1
   sync stage 1  __________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   sync output   __________________/~~~~~~~~~~~~~~~~~~~~~    high after e2
   IFn           __________________________/~~~~~~~~~~~~~    set at e3

* An IF set by hardware in the slot of an INTCON write is never lost to that
  write. The IF bits
  written at the edge ending Q4 are ORed with every hardware set of the slot:
  the sets at the edges from the boundary that starts the slot's Q1 up to and
  including the edge of the write. A set at a boundary is therefore kept
  against both the write at that edge and the write of the following slot.
  A flag may so stay set against a BCF or CLRF in the same slot; the ISR then
  sees it again (a real edge), which is safe, where losing it would not be.
  For a slot started by RUN or STEP, the edge that ends the request clock
  plays the boundary's part: a set there, or while halted, is kept. A
  REG_WRITE of INTCON replaces IF; only a set at the edge of the write is
  ORed in.
* Edges keep setting IF while the core is halted, stepping or faulted.
* The synchronizer resets to 0: a pin held high through a block reset sets
  its IF once after reset. A core reset (RESET_CORE) clears INTCON and does
  not re-arm the edge detector: a pin still high does not set IF again, and
  an edge in the clock of the core reset itself is lost.

When an interrupt is due
------------------------

An interrupt is due at a boundary when::

   GIE & INT_EN & |(IE & IF)

evaluated on the values after the instruction's own writes, with IF as it is
during Q4 (an IF set at the very edge ending Q4 counts at the next boundary).
So ``BSF STATUS,7`` with a flag pending enters at its own boundary, an
instruction that clears GIE or IE prevents entry at its boundary, and RETFIE
with a flag still pending and enabled re-enters at once (INT_EN is already 1
after RETFIE's writes). Squashed slots end in a boundary too.

Entry and return
----------------

* Entry (no clock of its own, no stack): IntReg <= next PC; INT_EN <= 0;
  PC <= 0x008. GIE and IF are not changed; software clears IF.
* RETFIE with INT_EN = 0: PC <= IntReg, INT_EN <= 1.
* RETFIE with INT_EN = 1 (no interrupt in service): ``FAULT_RETFIE_OUTSIDE``.

====================================  ============================================
case                                  result
====================================  ============================================
RETFIE in an ISR, nothing pending     plain return to IntReg, INT_EN = 1
RETFIE in an ISR, enabled flag set    return, then entry at the same boundary:
                                      IntReg = the RETFIE target, PC = 0x008
RETFIE outside an ISR (INT_EN = 1)    fault, halted at the RETFIE, nothing written
IF set at the edge starting Q4        due at this boundary
IF set at the edge ending Q4          due at the next boundary
same-clock INTCON write and edge      IF stays set (the hardware set wins)
====================================  ============================================

.. _skip-rules:

Interrupts and halts on a skip
==============================

An interrupt entry or a halt decided at the end of a skipping instruction is
taken at once: the squashed slot is dropped, and the saved (IntReg) or reported
(halt) PC is the address after the skipped one: PC+2, or next PC + 1 when the
skipping instruction also wrote PCL or PCH. The skipped word never executes.

Pin of an interrupt arriving during a taken skip, by the edge at which the pin
is first sampled high (IF follows two edges later):

==========================================  ==============================  ========
pin first sampled high at the edge          entry at the boundary of        IntReg
==========================================  ==============================  ========
starting Q1 or Q2 of the skipping insn      the skipping instruction        PC+2
starting Q3 or Q4 of the skipping insn      the squashed slot               PC+2
starting Q1 or Q2 of the squashed slot      the squashed slot               PC+2
==========================================  ==============================  ========

Halts work the same way: a halt request up to and including the Q4 clock of
the skipping instruction halts at its boundary with PC = PC+2; a request
during the squashed slot halts at the end of the slot, also with PC = PC+2. A
STEP of a skipping instruction halts with PC = PC+2.

Stack
=====

8 entries of 11 bits (``StackDepth``), used only by CALL, RETURN and RETLW; SP
(0..8) counts the entries in use. The entries are a small register file of
flops inside ``pc_stack`` (written only at a boundary, read by the core and
by the host's debug map), not a RAM behind the RAM wrapper. A push writes entry SP and increments SP; a
pop reads entry SP-1 and decrements SP. Interrupt entry does not use the
stack.

* Push at SP = 8 (a ninth level): ``FAULT_STACK_OVERFLOW``.
* Pop at SP = 0: ``FAULT_STACK_UNDERFLOW``.

Faults
======

==========================  =====  =====================================================
code (``fault_e``)          value  cause
==========================  =====  =====================================================
``FAULT_NONE``              0      no fault
``FAULT_UNDEFINED_OPCODE``  1      an undefined encoding (`Instruction set`_) reached IR
``FAULT_STACK_OVERFLOW``    2      CALL at SP = 8
``FAULT_STACK_UNDERFLOW``   3      RETURN or RETLW at SP = 0
``FAULT_RETFIE_OUTSIDE``    4      RETFIE with INT_EN = 1
``FAULT_RAM_RANGE``         5      RAM access to a bank >= ``RAM_BANKS``
``FAULT_RAM_PARITY``        6      the RAM byte read in Q3 has bad parity
                                   (`Data RAM parity`_)
==========================  =====  =====================================================

At the boundary of the faulting instruction (decision step 1):

* all its writes are suppressed (RAM, W, SFRs, MMIO write strobe, stack, SP);
* the code and the faulting PC (address of that instruction) are latched;
  only the first fault is latched;
* the core halts with PC = the faulting PC; ``core_faulted`` = 1,
  ``fault_code`` = the code; no interrupt entry, no breakpoint check; the
  halt cause is ``HALT_CAUSE_FAULT``;
* the slot still took 4 clocks; ``obs_retire`` is 0 in it.

A fault is cleared only by a core reset: RESET_CORE (``reset_req``) or the
block reset pin. RUN and STEP are refused while faulted (``NakCoreFaulted``);
peeks, pokes and program loads still work, since a faulted core is halted.

Run control
===========

::

                     block reset
                         |
                         v
     +----------+  strap 0 / run_req  +----------+
     |  HALTED  |-------------------->| RUNNING  |
     |          |<--------------------|          |
     +----------+  halt_req, taken    +----------+
        |    ^     at the boundary         |
   step_|    | boundary                    | fault at a boundary
   req  v    |                             v
     +----------+        fault        +----------+
     | STEPPING |-------------------->| FAULTED  |  halted, faulted
     +----------+                     +----------+
                                           |
        reset_req from any state  ---------+-----> HALTED (registers reset)

========  ================  ===============  ================
state     ``core_running``  ``core_halted``  ``core_faulted``
========  ================  ===============  ================
RUNNING   1                 0                0
STEPPING  1                 0                0
HALTED    0                 1                0
FAULTED   0                 1                1
========  ================  ===============  ================

``core_running`` and ``core_halted`` are registers; they change only at an
instruction boundary, at the resume clock after ``run_req``/``step_req``, and
at a core reset.

Requests
--------

All requests on ``dbg_if`` are one-clock pulses from ``cmd_exec``.

=============  ==========================  ==============================================
request        accepted when               effect
=============  ==========================  ==============================================
``halt_req``   any time (no effect when    latched; the core halts at the next boundary;
               halted)                     a pulse in the Q4 clock halts at that boundary;
                                           the latch clears when the core halts (a fault
                                           included) and at a core reset
``run_req``    halted, not faulted and     the next clock is Q1 of the instruction at PC
               the RAM initialized
               (ignored otherwise)
``step_req``   halted, not faulted and     run one instruction, plus an interrupt entry
               the RAM initialized         due at its end, then halt; ``core_halted`` = 0
               (ignored otherwise)
                                           from the next clock until the boundary
``reset_req``  any time                    at the end of the request clock: every
                                           architectural register to its reset value,
                                           fault cleared, core halted; an instruction in
                                           flight is abandoned without effect
=============  ==========================  ==============================================

A core reset does not touch the data RAM, the program memory, the MMIO
registers or the host port, and it ignores the boot strap. It resets the
stack entries, the breakpoints and the parity-inversion arm with the other
registers, and sets the halt cause to ``HALT_CAUSE_RESET``.

.. _breakpoints:

Hardware breakpoints
====================

Two PC breakpoints (``BreakpointCount`` = 2), each an 11-bit address and an
enable, in the debug address space (``DbgRegBp0L`` .. ``DbgRegBpEnable``,
`Debug address map`_): written by REG_WRITE (so only while halted), read by
REG_READ at any time. All reset to 0 (disabled) at a block or core reset.

* At every boundary that does not fault, the next instruction (decision
  step 4, `Boundary decision`_) is compared with each enabled breakpoint. On
  a match the core halts there, before that instruction executes, with
  PC = its address.
* A breakpoint on 0x008 halts at an interrupt entry (IntReg holds the return
  address). A breakpoint on a word skipped by a taken skip never matches; one
  on the word after it halts at the skipping instruction's boundary, the
  squashed slot dropped.
* There is no check before the first instruction of a RUN or STEP: the core
  resumes with Q1 at PC. So RUN or STEP from a breakpoint executes that
  instruction and does not halt on it again at once; a loop through the
  breakpoint halts on every pass.
* A fault wins: at a faulting boundary no breakpoint is checked and the cause
  is ``HALT_CAUSE_FAULT``. A breakpoint on an instruction that faults halts
  before it; RUN or STEP then executes it, it faults, and the cause is fault.
* A breakpoint, a HALT request and a completed step at the same boundary
  make one halt; the cause is the first in the order of the next section.
* Halt latency and the four-clock cycle are unchanged: the compare uses the
  next-PC value that the boundary already forms.

.. _halt-cause:

Halt cause
==========

A 3-bit register (``halt_cause_e``) records why the core last stopped. It is
set when the core halts and keeps its value while the core runs; REG_READ
``DbgRegHaltCause`` and byte 6 of the STATUS response read it at any time.

=====  =====================  =========================================================
value  name                   set when
=====  =====================  =========================================================
0      ``HALT_CAUSE_NONE``    block reset with the strap at 0 (the core has not
                              stopped since)
1      ``HALT_CAUSE_BOOT``    block reset with the strap at 1
2      ``HALT_CAUSE_HALT``    the core halts on a HALT request (``halt_req``)
3      ``HALT_CAUSE_STEP``    a STEP completes
4      ``HALT_CAUSE_BREAK0``  the next instruction is at enabled breakpoint 0
5      ``HALT_CAUSE_BREAK1``  the next instruction is at enabled breakpoint 1
6      ``HALT_CAUSE_FAULT``   a fault is latched
7      ``HALT_CAUSE_RESET``   a core reset (RESET_CORE)
=====  =====================  =========================================================

When several causes meet at one boundary the first applies, in this order:
fault, breakpoint 0, breakpoint 1, HALT request, step complete. (Both
breakpoints on one address: breakpoint 0.) A HALT while already halted does
not change the cause.

Halt latency
------------

* ``halt_req`` to ``core_halted`` = 1: at most 4 clocks (1 when the request
  falls in Q4). At most the one instruction in flight completes.
* Last byte of a HALT frame (the ``rx_bytes`` valid-and-ready beat of CRC_LO)
  to ``halt_req``: at most 2 clocks (``cmd_if.valid`` in the clock after the
  beat, ``halt_req`` in the clock after that).
* The beat is offered in the clock after the tick of stop sample 11 (the
  last sample of the frame's last stop bit), so ``halt_req`` rises at the
  second edge after the edge that takes that sample.
* Hence HALT frame end to halted: at most 6 clocks, within one instruction.

PCL write racing a halt
-----------------------

A halt request in any of Q1..Q4 of an instruction that writes PCL or PCH
halts at that instruction's boundary with PC = the computed target; the
write is never lost and the target has not executed. A request in the next
clock (Q1 at the target) halts after the target instruction.

Debug interface
===============

``dbg_if`` is the core's debug side, driven by ``cmd_exec`` (modport
``host``); directions are seen from the core.

======================  ====  ===========================================================
signal                  dir   meaning
======================  ====  ===========================================================
``halt_req``            in    run control pulse (Requests, above)
``run_req``             in    run control pulse
``step_req``            in    run control pulse
``reset_req``           in    run control pulse
``running``             out   to ``core_running``
``halted``              out   to ``core_halted`` and the program-memory owner select
``faulted``             out   to ``core_faulted``
``fault_code``          out   latched code, to ``fault_code``
``fault_pc``            out   latched faulting PC
``pc``                  out   PC of the next instruction to execute
``in_interrupt``        out   INT_EN = 0
``halt_cause``          out   the halt-cause register (`Halt cause`_)
``reg_view``            out   every debug register at once, ``DbgRegCount`` bytes indexed
                              by ``DbgReg*`` (`Debug address map`_); the value each one
                              reads as
``reg_index``           in    ``DbgReg*`` index of ``reg_write``
``reg_write``           in    pulse, only while halted: write at the end of the clock
``reg_wdata``           in    data of ``reg_write``
``ram_read``            in    RAM read request, held until ``ram_grant``
``ram_write``           in    RAM write request, held until ``ram_grant``
``ram_addr``            in    physical RAM address, held with the request
``ram_wdata``           in    write data, held with the request
``ram_grant``           out   request served in this clock; 0 during the RAM initialization
``ram_rdata``           out   read data, valid in the grant clock (combinational read)
``ram_parity_error``    out   with the grant of a read: the word read has bad parity
======================  ====  ===========================================================

Registers change only at the edge ending Q4, so ``reg_view`` sampled in any
clock is one state between two instructions. ``cmd_exec`` samples every byte
of a REG_READ of core registers from ``reg_view`` in one clock, so the bytes
of one read always belong together, whether the core runs or is halted. A
multi-byte RAM read while running takes one byte a free phase and may span
instructions; each byte is still a value between two instructions. ``cmd_exec`` checks values before a
``reg_write``; the core stores them as given (STATUS bit 6 forced 0, the IF
bits of an INTCON write ORed with a same-clock hardware set).

RAM sharing by phase
--------------------

The data RAM (``ram_1r1w_flop``, instance ``u_data_ram`` directly in
``seq_core``, ``RAM_BANKS`` x 128 words) has one read and one write port. The
core reads only in Q3 and writes only in Q4; no arbitration, no stall.

================  =====  ===================  =========================
core state        phase  read port            write port
================  =====  ===================  =========================
running/stepping  Q1     host                 \-
running/stepping  Q2     host                 \-
running/stepping  Q3     core                 \-
running/stepping  Q4     host                 core
halted/faulted    \-     host                 host
================  =====  ===================  =========================

Reads are granted in any clock where the core does not own the read port (not
Q3 while running, whether or not the instruction reads RAM; any clock while
halted), so a read waits at most one clock. Writes are granted only while
halted. A read while running sees the RAM between two instructions. During
the RAM initialization after a block reset the initialization owns the write
port and nothing is granted (`Initialization after reset`_).
