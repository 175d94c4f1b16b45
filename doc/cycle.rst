==================
Four-phase cycle
==================

Phases
======

The phase generator is a one-hot ring Q1..Q4 (``phase_e``: ``PHASE_Q1`` ..
``PHASE_Q4``), one clock per phase, after the Q1..Q4 ring of "PICCPU - a VHDL
model of the PIC16C5X" (clock phases) and the cycle generator of "PIC16FCORE
Extended - a PIC16F microcontroller core in VHDL" (block diagram). No
architectural state changes before the edge that ends Q4.

=====  =========  ==================================================================
phase  name       what happens
=====  =========  ==================================================================
Q1     FETCH      ``rom_addr`` = PC (registered, loaded at the edge that starts Q1);
                  ``rom_re`` = 1 for this clock only
Q2     DECODE     ``rom_data`` captured into IR at the edge ending Q2 (0x0000 = NOP
                  if the previous slot's skip was taken); decode; undefined opcode
                  detected
Q3     EXECUTE    operand read (RAM address registered at the end of Q2 from the
                  incoming word, BANK and FSR): RAM read port, SFR, or MMIO
                  (``read_strobe``), captured at the end of Q3; RAM range check
Q4     WRITEBACK  ALU on the captured operand; parity check of a captured RAM
                  operand; RAM write port, W, SFRs, MMIO ``write_strobe``, stack,
                  flags; at the edge ending Q4: the boundary decision
=====  =========  ==================================================================

Fetch and execute timing
========================

::

   edge               e0        e1        e2        e3        e4        e5
   clk              ___/~~~~\____/~~~~\____/~~~~\____/~~~~\____/~~~~\____/~~~~\____
   phase            Q4 |   Q1    |   Q2    |   Q3    |   Q4    |   Q1    |   Q2
   rom_addr         ===X PC, loaded at e0, held to e4          X next PC
   rom_re           ___/~~~~~~~~~\_____________________________/~~~~~~~~~\____
   rom_data async          X=======================================X
   rom_data 1-clk                  X=======================================X (address taken at e1)
   IR                                      ^ IR <= rom_data (NOP if squashed)
   read (Q3)                               /~~~~~~~~~\ RAM read port, SFR, MMIO read_strobe
   write (Q4)                                        /~~~~~~~~~\ RAM write port, MMIO write_strobe
   state                                                       ^ W, SFRs, PC, stack and RAM word change;
                                                                 boundary decision

``rom_data`` is sampled at the end of Q2, so the program memory may be
asynchronous or synchronous with one clock of read latency (it captures the
address at the end of Q1 with ``rom_re`` high). ``rom_addr`` does not change
between the edge that starts Q1 and the edge that starts the next Q1.

Skips
=====

A taken skip (DECFSZ or INCFSZ result zero, BTFSC bit clear, BTFSS bit set)
squashes the next instruction slot: the word at the next PC is fetched but IR
is loaded with NOP. The squashed slot takes 4 clocks and ends in a boundary
like any other slot; the word is not decoded, so an undefined code there does
not fault.

::

   slot        BTFSS f,b (bit set)  squashed slot        following slot
   phase       Q1  Q2  Q3  Q4       Q1  Q2  Q3  Q4       Q1 ...
   rom_addr    PC                   PC+1                 PC+2
   IR              BTFSS                0x0000 (NOP)         word at PC+2
   obs_retire              1                    0

An interrupt entry or a halt decided at the end of the skipping instruction
is taken at once: the squashed slot is dropped, and the saved or reported PC
is the address after the skipped one (PC+2, or the next PC + 1 when the
skipping instruction wrote PCL or PCH). See `Interrupts and halts on a skip`_.

Boundary decision
=================

At the edge ending Q4 (the boundary) the core decides, in this order:

=====  ===========================  ==================================================
order  condition                    effect
=====  ===========================  ==================================================
1      the instruction faults       its writes (RAM, W, SFR, MMIO, stack) are
                                    suppressed; code and faulting PC latched; core
                                    halts with PC = faulting PC; steps 2..4 skipped
2      always                       next PC: PC+1 (wraps 0x7FF -> 0x000), or the
                                    jump/call/return target, or PC+1 with bits
                                    replaced by a PCL/PCH write
3      interrupt due                IntReg <= next PC; INT_EN <= 0; PC <= 0x008
4      halt requested, a step has   core halts; PC = the value after steps 2 and 3;
       completed, or the next       the halt cause is recorded (`Halt cause`_)
       instruction is at an
       enabled breakpoint
=====  ===========================  ==================================================

"The next instruction" in step 4 is the one that would execute next: the
value of PC after steps 2 and 3, or, at the boundary of a taken skip, the
address after the skipped one (the squashed slot is dropped when the core
halts there, `Interrupts and halts on a skip`_). So a breakpoint on 0x008
halts at an interrupt entry, and a breakpoint on a skipped word never
matches (`Hardware breakpoints`_).

Consequences:

* A halt and an interrupt at the same boundary both happen: the entry is made
  and the core halts at 0x008. An interrupt is never delayed by a halt.
* A fault at a boundary takes no interrupt entry, ignores the halt request
  and checks no breakpoint (the core halts anyway, with cause fault).
* Interrupt entry and halt take no clock of their own: the next instruction
  (at 0x008 for an entry) starts Q1 in the clock after the boundary, or the
  core is halted in that clock.

.. _parity-timing:

Where the parity check sits
===========================

The RAM wrapper stores 9-bit words {parity, byte}. The core's operand read
uses the read port in Q3 and the 9 bits are captured at the edge ending Q3,
with the byte, into the operand register it already had. In Q4 a 9-input XOR
of that register gives the parity error, which joins the fault inputs of the
boundary decision at the edge ending Q4. The XOR sits on a register output
and feeds the same fault logic as the RAM range check, so the check adds
neither a clock nor a phase: its path is one XOR tree (four levels) plus the
fault multiplexer within a 27.127 ns clock, which ``make pnr`` times at both
corners. A host read is checked in its grant clock on the word the read port
returns (`Data RAM parity`_).

Program-memory bus
==================

Two masters drive ``prog_mem_if`` from their own registers: the core
(``core_fetch``) and ``cmd_exec`` (``host_prog``). ``prog_mem_port`` is a
multiplexer selected by ``core_halted``: the core owns the pins while it is not
halted, ``cmd_exec`` while it is halted. ``core_halted`` changes only at an
instruction boundary (or at a core reset), so the owner never changes inside
an instruction. ``rom_we`` comes only from the host side; both masters see
``rom_data``.

External timing budget
----------------------

At 36.864 MHz (27.127 ns) the block gives the program memory, measured from
the edge that starts Q1 (or the first clock of a host read):

=================================  ===========================================
signal                             budget (``flow/seq/constraint.sdc``)
=================================  ===========================================
``rom_addr``, ``rom_re``,          valid at the pins 0.75 period after the edge
``rom_we``, ``rom_wdata``          (a quarter period is left outside)
``rom_data``                       needed at the pins 1.25 periods after the
                                   edge; it is captured at the end of the
                                   second clock, a two-cycle path
=================================  ===========================================

So an asynchronous memory has half a period (13.6 ns) of access time, and a
synchronous one, which takes the address at the end of Q1, a quarter period
(6.8 ns) of clock-to-output. ``make pnr`` checks the block's side of both at
the slow and the fast corner.

Host load (PROG_WRITE)
----------------------

Address and write data are registered; the strobe is high for exactly one
clock per word, and words may follow in consecutive clocks. The memory writes
at the rising edge that ends the strobe clock. ``rom_re`` is 0.

::

   clk        _/~~\__/~~\__/~~\__/~~\__/~~\__
   rom_addr   ==X  A0  X A0+1 X A0+2 X=======
   rom_wdata  ==X  D0  X  D1  X  D2  X=======
   rom_we     __/~~~~~~~~~~~~~~~~~~~~\_______
                       ^      ^      ^  word written at each of these edges

Host read (PROG_READ)
---------------------

The same timing as a fetch: address registered with ``rom_re`` high for one
clock, address held for a second clock, ``rom_data`` sampled at the end of the
second clock. Two clocks per word; works with both memory types.

::

   clk        _/~~\__/~~\__/~~\__/~~\__/~~\__
   rom_addr   ==X     A0      X     A1      X==
   rom_re     __/~~~~~\_______/~~~~~\_________
   rom_data          X= D0 ===X       X= D1 ==X
                             ^ sampled        ^ sampled

Halt, run and step timing
=========================

Requests on ``dbg_if`` are one-clock pulses from ``cmd_exec``. Tables give one
column per clock.

HALT, request in Q1 (worst case, 4 clocks) and in Q4 (1 clock)::

   clock         0    1    2    3    4          0    1
   phase         Q1   Q2   Q3   Q4   -          Q4   -
   halt_req      1    0    0    0    0          1    0
   core_halted   0    0    0    0    1          0    1
   core_running  1    1    1    1    0          1    0

RUN (only when halted and not faulted), then the instruction at PC::

   clock         0     1     2     3     4     5
   run_req       1     0     0     0     0     0
   phase         -     Q1    Q2    Q3    Q4    Q1
   core_halted   1     0     0     0     0     0
   rom_addr      host  PC    PC    PC    PC    next PC
   rom_re        0     1     0     0     0     1

STEP (only when halted and not faulted): one instruction, plus an interrupt
entry due at its end, then halted::

   clock         0    1    2    3    4    5
   step_req      1    0    0    0    0    0
   phase         -    Q1   Q2   Q3   Q4   -
   core_halted   1    0    0    0    0    1
   core_running  0    1    1    1    1    0

While halted the phase generator is stopped and no phase has an effect; the
core drives ``rom_re`` = 0 and ``core_running`` = 0. During the RAM
initialization after a block reset (`Initialization after reset`_) the core
is halted in this sense whatever the strap says. ``core_running`` is always
the complement of ``core_halted``, during a step too.
