=================
Verification plan
=================

Approach
========

* cocotb 2.1.0 on Verilator 5.052. Every bench is built with assertions on
  (the bound checkers), random initial state of every flop and RAM word
  (``--x-initial unique --x-assign unique``, ``+verilator+rand+reset+2``) and
  a fixed seed per bench.
* Expected values come from models written from this specification, never
  from the RTL: a Python ISA model for the core, a frame model for the
  protocol, ``binascii.crc_hqx`` for the CRC, cocotbext-uart 0.1.4 for the
  line.
* Tests are self-checking, directed and random on fixed seeds, with bad input
  and reset in operation. A test that asserts nothing or cannot fail is a
  defect; a check that cannot run fails.
* Programs are short (tens of words), preloaded into the harness's program
  memory ``tb_overseer_seq.prog_mem[0..2047]`` or loaded with PROG_WRITE.
  The data RAM starts random and the initialization after the block reset
  clears it, which the benches check (all 9-bit words zero before the first
  instruction). A test that needs other RAM contents writes them (program
  prolog, REG_WRITE, or a deposit into ``u_data_ram.storage`` after the
  initialization, as 9-bit words {parity, byte} with parity = XOR of the
  byte) and gives the same image to the model. The models keep the set of
  RAM addresses stored with inverted parity; the benches compare it with
  bit 8 of every word.
* Benches are registered in ``tests/<area>/benches.py`` and run by
  ``tests/run.py``; a measured target is printed on a line containing
  ``FIGURE``.

Harness
=======

``tb_overseer_seq`` wraps ``overseer_seq_top`` (instance ``u_top``) with a
2048 x 14 program memory (``ROM_SYNC_READ`` = 0: asynchronous read, 1: one
clock of latency; both are run) and a glitch input XORed onto the receive
line. Clock period 27.126 ns (36.864 MHz); UART at 115200 baud with
``BAUD_DIV`` = 20 (bit = 320 clocks). Reachable inside the top: interfaces
``rx_bytes``, ``host_command``, ``response``, ``dbg``, ``core_fetch``,
``host_prog``, ``mmio_cpu``, ``mmio_host``, ``mmio_field``, and the units
``u_uart_rx``, ``u_frame_rx``, ``u_cmd_exec``, ``u_frame_tx``, ``u_uart_tx``,
``u_core``, ``u_mmio_regs``, ``u_prog_mem_port``, ``u_baud_gen``. Where an
interface signal is not reachable from cocotb, the matching port inside the
unit is used.

Observation points of seq_core
==============================

The verification interface of the core: signals inside ``seq_core``
(``u_top.u_core``), unused by the design and therefore removed by synthesis.

====================  =====  =================  ===================================================
signal                width  valid              meaning
====================  =====  =================  ===================================================
``obs_retire``        1      every clock        1 in the Q4 clock of every executed instruction that
                                                does not fault; 0 in squashed slots, faulting slots
                                                and while halted
``obs_retire_pc``     11     with obs_retire    address of that instruction
``obs_wr_valid``      1      with obs_retire    it writes a file register: RAM (direct or INDF), an
                                                SFR or an MMIO register
``obs_wr_is_ram``     1      with obs_wr_valid  the write goes to the data RAM
``obs_wr_addr``       11     with obs_wr_valid  RAM physical address, or the SFR number 16..31
``obs_wr_data``       8      with obs_wr_valid  byte the instruction writes (all 8 bits, also for
                                                PCH); for STATUS the final STATUS value
``obs_pc``            11     architectural      PC of the next instruction, after any interrupt entry
``obs_w``             8      architectural      W
``obs_status``        8      architectural      STATUS
``obs_bank``          5      architectural      BANK
``obs_fsr``           8      architectural      FSR
``obs_intcon``        8      architectural      INTCON
``obs_sp``            4      architectural      SP, 0..8
``obs_int_en``        1      architectural      INT_EN
``obs_intreg``        11     architectural      IntReg
====================  =====  =================  ===================================================

The four ``obs_wr_*`` signals are valid in the Q4 clock; the architectural
ones change at the edge ending Q4, except that ``obs_intcon`` also shows a
hardware IF set at the edge that makes it (also while halted). Lock-step comparison: at every clock with
``obs_retire`` = 1 the model executes one instruction; the retire PC and the
file write are compared in that clock, the architectural registers in the
next clock. Faults are compared through ``core_faulted``, ``fault_code`` and
``dbg.fault_pc``; the RAM through ``u_data_ram.storage``.

Benches
=======

==============================  ============================  ====================================================
bench                           level and parameters          checks
==============================  ============================  ====================================================
``uart_rx``                     ``uart_rx`` + ``baud_gen``    all 256 byte values; host baud at -2 %, 0, +2 %;
                                                              glitches of 1..3 samples at every sample position
                                                              of every bit; false start; framing error; break
                                                              with glitches; re-arm limits; resume after a stop
                                                              or false start; restart; overrun; ``line_active``;
                                                              reset in a character
``uart_rx_glitch``              ``uart_rx`` + ``baud_gen``    2000 characters with isolated random glitches
``uart_tx``                     ``uart_tx`` + ``baud_gen``    every byte value against a cocotbext-uart
                                                              ``UartSink``; back-to-back bytes; idle high in reset
``uart_baud_div4``, 20, 1023    ``uart_tx`` + ``baud_gen``    tick period and bit time at ``BAUD_DIV`` 4, 20,
                                                              1023
``crc16``                       ``crc16``                     every length 0..64 against ``binascii.crc_hqx``;
                                                              check value 0x29B1; clear between frames
``mmio_regs``                   ``mmio_regs``                 priority for every combination and alignment of
                                                              CPU, host and field writes; ``write_lost``; lost
                                                              pulse; field address outside 22..31; events
``core_isa_banks1``, 2, 16      ``tb_overseer_seq``,          lock-step against the ISA model through ``obs_*``:
                                RAM_BANKS 1, 2, 16 (16 with   directed instruction, flag, undefined-code, stack,
                                synchronous ROM)              RAM-range, INDF and computed-jump programs
``core_random_banks2``, 16      ``tb_overseer_seq``           random streams, random IRQ edges, a closing fault
``core_irq_banks1``             ``tb_overseer_seq``           interrupts: IF timing, skip cases, RETFIE, INTCON
                                                              write window, clocks per instruction
``core_control_banks2``         ``tb_overseer_seq``           halt, run, step, core reset in each phase; halt
                                                              on a skip; PCL racing a halt; faults
``top_commands``                ``tb_overseer_seq``           every command and NAK cause with state read back;
                                BAUD_DIV 20                   retransmission; busy; reset in a frame; latency
``top_commands_banks16_sync``   RAM_BANKS 16, synchronous     random command sequences; every legal LEN; halt
                                ROM, BAUD_DIV 21              latency in all four phases
``top_races``                   BAUD_DIV 21                   MMIO CPU/host/field races over every alignment;
                                                              PCL and PCH writes racing a HALT frame
``top_glitch_a``, ``b``         BAUD_DIV 20, ROM async and    500 glitched frames each (glitch target)
                                synchronous
``release_init_banks1``, 2, 16  RAM_BANKS 1, 2 (synchronous   RAM and stack entries zero after the block reset
                                ROM), 16; BAUD_DIV 4          from random state (REG_READ of every byte and the
                                                              words directly); RESET_CORE keeps the RAM and
                                                              resets stack, breakpoints and arm; first fetch
                                                              (strap 0) in clock RAM_BANKS x 128
``release_parity``              RAM_BANKS 2, BAUD_DIV 5       a bad byte read by every reading instruction (byte
                                                              ops d = 0 and 1, bit ops, skips, INDF in banks 0
                                                              and 1), by STEP and RUN; MOVWF, CLRF overwrite;
                                                              squashed read; NakRamParity ranges, halted and
                                                              running; the arm and its clearing; random
                                                              streams over bad bytes
``release_breakpoints``         RAM_BANKS 2, BAUD_DIV 5       breakpoint in a loop; around a taken and an untaken
                                                              skip; on 0x008 with an IRQ (RUN and STEP); with a
                                                              HALT frame at one boundary; on a faulting
                                                              instruction; STEP onto and off; both on one
                                                              address; the halt cause of every kind
``release_atomic_reads``        RAM_BANKS 2, BAUD_DIV 5,      100 REG_READs of PCL/PCH while a loop crosses the
                                synchronous ROM               page boundary 0x0FF/0x100: never a torn pair
``release_payload``             RAM_BANKS 2, BAUD_DIV 4       PROG_WRITE frames back to back without waiting for
                                (``BaudDivMin``)              the responses, 16 words then another frame
                                                              elsewhere; every word read back; payload_hold
                                                              shorter than the next payload's earliest arrival
==============================  ============================  ====================================================

``tests/run.py --list`` prints the set.

Core tests against the ISA model
--------------------------------

Directed:

* every instruction, both values of d, every flag case: the check vectors of
  `Instruction set`_, carry and no carry, DC both ways, OV for both sign cases, DE
  for each nibble, Z; STATUS as destination for each class, bit 6 written 1;
* every undefined class: first and last code of each range and random codes
  inside; an undefined code in a squashed slot does not fault;
* stack: eight nested CALLs, the ninth faults; RETURN and RETLW at SP = 0;
  faulting PC and no effect;
* RAM range: direct and INDF, read and write, first bad bank and last good
  bank, for ``RAM_BANKS`` = 1, 2 and 16;
* INDF across banks: every BANK 16..31 with FSR[7] = 0 and 1;
* computed jumps: PCL read = PC+1, PCL write, page wrap without carry, PCH
  write, PC wrap 0x7FF -> 0x000; MOVLB with all 32 values;
* both program-memory read timings (``ROM_SYNC_READ`` 0 and 1).

Random: streams of legal instructions on fixed seeds (weighted to file
registers in RAM, SFRs and MMIO, skips, calls and returns kept balanced,
computed jumps inside the program), compared instruction by instruction via
the observation points; a last block ends each stream in a fault of a random
kind.

Interrupts and run control (``core_control``):

* IRQ timing: IF set at the third edge after the pin is first sampled high;
  IF set at the edge starting Q4 (due now) and at the edge ending Q4 (due at
  the next boundary);
* interrupt on a skip in every phase of the skipping instruction and of the
  squashed slot, for DECFSZ, INCFSZ, BTFSC and BTFSS; IntReg = PC+2;
* RETFIE with nothing pending inside an ISR (plain return) and outside an ISR
  (fault); RETFIE with a flag still pending (re-entry);
* IRQ edge in the same clock as an INTCON write clearing IF, in every phase;
* GIE set and cleared by the instruction at the boundary;
* halt into an interrupt entry and step into an interrupt entry (halted at
  0x008); edges while halted and while faulted;
* halt request in each phase; halt and step on a skip (PC+2); run, step,
  core reset in each phase; boot strap 0 and 1; a fault cleared only by a
  core reset; run and step requests in the first, a middle and the last two
  clocks of the RAM initialization ignored, one in the clock after it taken;
* the halt cause on ``dbg`` compared with the model after every slot that
  halts, and the first fetch with the strap at 0 in clock
  ``RAM_BANKS`` x 128 after the block reset's release, in every core bench;
* a PCL write racing a halt: the request in each of the four phases; the
  halted PC is the computed target.

Top-level protocol tests
------------------------

Against a frame model (CRC by ``binascii.crc_hqx``, command rules of
`Host port`_, the ISA model for the core state):

* every command, with a full response check;
* every NAK cause with the block state read back unchanged: core registers
  (REG_READ and ``obs_*``), data RAM, program memory and MMIO registers;
  LEN > 34; inter-byte timeout on both sides of the limit (beat to beat 29
  and 31 bit times); the idle gap before a line-error NAK;
* retransmission of every state-changing command (executed once, stored
  response resent) and of a read;
* busy: a frame while a response is owed (NakBusy after the response), and a
  second one (dropped);
* random command sequences on fixed seeds against the model;
* block reset in the middle of a frame and in the middle of a character;
* MMIO CPU/host race: a program writes register i in every instruction; the
  host frame's start is swept by one clock over a full loop period, so the
  host strobe meets every clock alignment; ACK must leave the host value, a
  ``NakMmioLost`` must coincide with a CPU write in the strobe clock and leave
  the CPU value; both outcomes must occur. The same sweep for host/field and
  CPU/field, with ``field_wr_lost`` checked;
* a PCL write racing a HALT frame, the frame end swept over the four phases.

Release additions (``tests/release``)
-------------------------------------

Through the protocol only, against the frame model and the ISA model, with
the whole state read back after each case (RAM bytes and parity bits
directly, core registers through the observation points and REG_READ,
STATUS with its halt-cause byte):

* defined state after reset: from the simulator's random initial state
  (checked to be random) every RAM byte reads 0 through REG_READ and every
  9-bit word is 0, at ``RAM_BANKS`` 1, 2 and 16; the stack entries read 0
  after the block reset and after RESET_CORE; RESET_CORE, halted and while a
  program runs, keeps every RAM byte; a second block reset clears the RAM
  again; with the strap at 0 the core stays halted through the
  initialization and fetches 0x000 at the rising edge that starts clock
  ``RAM_BANKS`` x 128 after the block reset's release (the edge after the
  reset synchronizer's second one), and its first instruction sees the
  cleared RAM;
* parity: a byte planted with inverted parity, by a host REG_WRITE or a core
  MOVWF after ``DbgRegParityInject``, read by each of the 14 byte
  operations (d alternating), the four bit operations, and MOVF, INCFSZ,
  BSF, BTFSS and ADDWF through INDF (banks 0 and 1): ``FAULT_RAM_PARITY``,
  the faulting PC, W, STATUS, RAM and the bad bit unchanged, cause fault;
  one reached by RUN; MOVWF and CLRF over a bad byte (no fault, good parity,
  reads work again); a bad byte in a squashed slot (no fault); REG_READ
  ranges containing the bad byte answer ``NakRamParity`` with LEN 0, halted
  and running, ranges beside it read; the arm reads back, is cleared by
  RESET_CORE and by writing 0, is kept by a faulting instruction, is not
  taken by an SFR write, is refused while running; 16 random instruction
  streams (the core benches' generator) run after a block reset over RAM
  with eight bytes rewritten with bad parity through the protocol: the model
  predicts where a parity fault stops them and which bad bytes the core
  repairs; some streams fault and some run to their end;
* breakpoints against the model: see the cover points BRK-1 .. BRK-7; the
  breakpoint and the HALT frame at one boundary are shown by three runs of a
  NOP sled with identical frame timing (aligned to a baud tick): without a
  breakpoint the core halts at PC P, P instructions of 4 clocks after RUN and
  within 4 clocks of the request; with breakpoint 0, then breakpoint 1, on P
  the request and the halt fall in the same clocks and the cause is the
  breakpoint;
* atomic reads: a NOP loop 0x0FC .. 0x104 crosses the page boundary twice a
  pass; 100 REG_READs of PCL/PCH (alone and inside W .. the parity arm),
  started at random clocks over every alignment of frame and loop, each
  show an address of the loop; every address of the loop is seen;
* payload ownership: 16 PROG_WRITEs of 16 words back to back (each followed
  at once by one elsewhere), then 16-word frames each followed by a shorter
  one, without waiting for responses at ``BAUD_DIV`` 4; every response in
  order, every word read back by PROG_READ and directly; every
  ``payload_hold`` pulse shorter than four characters. A payload byte
  arriving while the buffer is held (``NakBusy``) cannot be provoked at a
  legal ``BAUD_DIV``; only the bound assertion covers it.

Targets and figures
===================

Each figure is measured by a test of ``make test`` and printed on a
``FIGURE`` line (name, measured value, limit). The numbers are not part of
this document.

.. list-table::
   :header-rows: 1
   :widths: 22 20 34 12 12

   * - target
     - limit
     - how it is measured
     - measured by
     - measured
   * - clocks per instruction, per class (byte, bit, literal, jump, return,
       skip, squashed slot, interrupt entry)
     - exactly 4
     - clocks between Q1 starts for each class; 8 from a taken skip to the
       next retired instruction
     - make test
     - printed by make test
   * - instruction rate
     - 9.216 MIPS at 36.864 MHz
     - 4 clocks per instruction at 27.127 ns
     - make test
     - printed by make test
   * - halt latency, request to halted
     - <= 4 clocks
     - ``dbg.halt_req`` to ``core_halted``, request in each phase; maximum
     - make test
     - printed by make test
   * - command latency, frame end to halt request
     - <= 2 clocks
     - ``rx_bytes`` valid-and-ready beat of CRC_LO to ``dbg.halt_req``
     - make test
     - printed by make test
   * - glitch target
     - >= 99 % of >= 1000 frames received correctly; 0 corrupted frames
       executed
     - fraction of glitched frames answered with the model's ACK; count of
       frames executed wrongly
     - make test
     - printed by make test
   * - baud tolerance
     - +/-2 %
     - every byte value at -2 % and +2 %
     - make test
     - printed by make test
   * - clock on sky130hd, slow and fast corner
     - 36.864 MHz, no negative slack
     - stock OpenROAD flow
     - make pnr
     - global route only (known issues)

Glitch target: at ``BAUD_DIV`` = 20 and 115200 baud, at least 1000 frames on
fixed seeds, each carrying isolated glitches (the line inverted for 1/16 to
3/16 bit, at least one bit time apart, at random positions, including start
and stop bits and the gaps). The frames write random values (MMIO_WRITE,
REG_WRITE to RAM) whose effect is checked directly on ``mmio_value`` and
``u_data_ram.storage``, not through another frame. A frame counts as received
when its response is the model's ACK and the effect is right; any other
outcome must be a NAK or no response, with the state unchanged.

Cover points
============

==========  ==============================================================================
id          cover point
==========  ==============================================================================
UART-1      every byte value received, at -2 %, 0, +2 %
UART-2      glitch of 1, 2 and 3 samples at each vote-window position
UART-3      false start; framing error; break; re-arm after each
UART-4      overrun beat; reset during a character
UART-5      resume as if high after a stop or false start, a glitch running into the next
            start; restart after a glitch on the idle line, none after a shorter high run
CRC-1       frames of every legal LEN; LEN > 34
FRM-1       each NAK code sent
FRM-2       inter-byte timeout; idle gap restarted by line activity
FRM-3       retransmission hit for each state-changing command
FRM-4       busy NAK owed; second frame dropped while one is owed
FRM-5       A5 inside a payload; non-SOF bytes between frames
CMD-1       each command ACKed while running and while halted where legal
CMD-2       each REG_WRITE range limit, at and beyond
CMD-3       PROG_WRITE of 1 and 16 words; at address 2048 - N
ISA-1       every instruction with d = 0 and d = 1; every flag set and cleared
ISA-2       every undefined range; undefined code in a squashed slot
ISA-3       STATUS as destination for each class
ISA-4       INDF in every bank pair; RAM range fault direct and indirect, read and write
ISA-5       PCL and PCH writes; page wrap; PC wrap
IRQ-1       each pin; each IE/IF combination with GIE 0 and 1
IRQ-2       interrupt on a skip, pin edge at each of the 8 phases
IRQ-3       RETFIE inside with nothing pending, inside with a flag pending, outside
IRQ-4       IRQ edge against an INTCON write: the set swept clock by clock from before the
            boundary that starts the writing slot to after its write edge (both limits)
RUN-1       halt request in each phase; halt on a skip; halt with interrupt entry
RUN-2       step of each class; step into an interrupt entry; step that faults
RUN-3       core reset in each phase; boot strap 0 and 1; run and step requests during the
            RAM initialization
RUN-4       each fault code
MMIO-1      each writer pair and all three on one register, every clock alignment
MMIO-2      read and write events for CPU and host, each register
INIT-1      every RAM byte and word zero after the block reset from random state, at
            ``RAM_BANKS`` 1, 2 and 16; again after a second block reset
INIT-2      strap 0: halted during the initialization, first fetch in clock RAM_BANKS x 128
INIT-3      RESET_CORE keeps the RAM, halted and running; stack entries 0 after both resets
PAR-1       a bad byte read by each byte operation, each bit operation and INDF (banks 0 and
            1): fault 6, PC latched, nothing executed; by STEP and by RUN
PAR-2       bad byte planted by a host write and by a core write
PAR-3       MOVWF and CLRF over a bad byte; a bad byte in a squashed slot
PAR-4       REG_READ range with a bad byte: NakRamParity, no data, halted and running
PAR-5       the arm: read back, cleared by RESET_CORE and by 0, kept by a fault, not taken by
            an SFR write, refused while running
PAR-6       random streams over bad bytes: streams stopped by a parity fault and streams that
            end (bytes repaired by core writes counted)
BRK-1       a breakpoint in a loop, hit on every pass with RUN
BRK-2       breakpoint on the word after a taken skip (hit) and on the skipped word (not hit);
            after an untaken skip (hit)
BRK-3       breakpoint on 0x008 with an IRQ, by RUN and by STEP
BRK-4       breakpoint and HALT frame at one boundary, for breakpoint 0 and 1
BRK-5       breakpoint on a faulting instruction, by RUN and by STEP: fault wins next
BRK-6       STEP onto and off a breakpoint
BRK-7       both breakpoints on one address; only breakpoint 1 enabled
HC-1        halt cause none, boot, HALT, STEP, breakpoint 0, breakpoint 1, fault and reset,
            read by STATUS and REG_READ; kept while running; kept by HALT while halted
ATOM-1      REG_READ of PCL/PCH while the PC crosses a page, every frame alignment
OWN-1       PROG_WRITEs back to back at ``BaudDivMin``, 16 words followed by another frame
==========  ==============================================================================

Make targets
============

==============  ===================================================================================
target          checks
==============  ===================================================================================
``lint``        Verilator ``--lint-only -Wall`` on ``overseer_seq_top`` with the waiver file
                (every waiver with its reason), with the checkers at default parameters and
                without them at ``RAM_BANKS`` = 16; ``slang -Werror`` with the checkers and at
                ``RAM_BANKS`` = 1; Verible format check (``--verify``) of every ``.sv`` file
``test``        ``tests/run.py``: builds and runs every registered bench on fixed seeds, echoes
                the ``FIGURE`` lines; fails on a failing test not listed in
                ``tests/known_failures.txt``, a crashed or timed-out bench, or a bench with no test
``elab``        Yosys ``read_slang`` of the synthesis file list (no checkers) at ``RAM_BANKS`` = 2
                and 16: ``hierarchy -check``, ``proc``, ``flatten``, ``check -assert`` (no undriven,
                multiply driven net or combinational loop), no latch cell, no memory cell (the RAM
                stays in flops)
``mutants``     ``scripts/mutants.py``: the 30 deliberate faults below, each in its own copy of the
                tree, run against its bench (``MUTANT_JOBS`` at a time, default 4); writes
                ``doc/mutants.rst``; fails on a survivor that is neither proved equivalent nor
                waived, on more than two waivers, and on a run that could not be judged
``pnr-report``  ``scripts/pnr_corners.tcl`` in the flow (worst setup and hold slack of each corner
                with the extracted parasitics, routed signal nets) and ``scripts/pnr_report.py``
                (cells, area, slack, nets, router DRC and antenna counts); fails on a missing
                report, a section it cannot parse, negative slack, an unrouted net, a DRC or an
                antenna violation; the last step of ``make pnr``
``gls``         ``tests/gls/gls.py``: the flow's synthesized netlist (``GLS_NETLIST``, default
                ``build/pnr/results/sky130hd/overseer_seq/base/1_2_yosys.v``) in Icarus with the
                kit's cell models, running ``tests/gls/test_gls.py``; fails when the netlist or
                the cell models are missing
==============  ===================================================================================

CI (``.ci/run``) installs the pinned Python packages and runs ``make lint test
elab``, aiming at ten minutes.

Mutation faults
===============

``make mutants`` (``scripts/mutants.py``, which also generates the table
below) plants 30 one-line faults in the RTL, one at a time, each in
a copy of the tree under ``build/mutants/<n>/``; the product is never
modified.

* Candidates: the statements of the design files of ``rtl/overseer_seq.f``
  (a companion block adds its file list); not the package, the interfaces,
  the checkers, declarations, comments, generate-time parameter checks,
  observation points (``obs_*``) and lint sinks (``unused_*``). Assignments in
  a reset branch are left out too: a wrong reset value of a register that is
  written before it is read cannot be seen at the pins, and proving that
  needs a sequential equivalence check per fault.
* Classes: control (the decoder, run control, phase ring, interrupt control
  and reset synchronizer; elsewhere conditions and assignments to
  enables, strobes, states, counters and checks) and datapath (the ALU, the
  CRC, the RAM and synchronizer wrappers; elsewhere data, addresses and
  results). 15 lines are drawn from each by ``shuf`` with a keystream seeded
  by 2026, so that after a change of the RTL the draw is made again the same
  way.
* One fault per line, picked from the operators that apply to it, seeded by
  the line's own text: invert a condition, swap an operator (``==``/``!=``,
  ``&&``/``||``, ``&``/``|``, ``+``/``-``, ``<``/``<=``, ...), change a
  constant by one, drop a negation, stick the right-hand side at all-0 or
  all-1, drop a term of a multi-line expression.
* Each fault runs the shortest bench of its unit (unit benches for the UART,
  CRC and MMIO units, core benches for the core, chosen tests of
  ``top_commands`` for the host units and the top), after the same tests
  passed on an unmodified copy. A fault is killed only when a test fails; an
  assertion of a bound checker that stops the simulation counts. A build
  error, a crash or a run past four times the clean run's time (plus one
  minute) is not a kill and fails the target.
* A survivor gets a sharper test or a bench that reaches it
  (``BENCH_OVERRIDE``), or is listed as equivalent with its reason
  (``EQUIVALENT``); a listed one is proved again by ``eqy`` on the whole top,
  the clean copy against the faulty one, each time it survives. At most two
  may be waived (``WAIVED``), each with its reason.

.. include:: mutants.rst

Gate-level simulation
=====================

``make gls`` runs ``test_gate_level_session`` on the flow's synthesized
netlist in Icarus, with the kit's ``primitives.v`` and cell models
(``-DFUNCTIONAL -DUNIT_DELAY=#1``), inside the same harness
``tb_overseer_seq`` at its defaults (the netlist is built at ``RAM_BANKS`` 2
and ``BAUD_DIV`` 20; the runner adds these two parameters to the copy it
compiles, since the harness passes them). Every flop and the program memory
start at X; nothing is initialized. The test uses only pins:

* in each of the 8 clocks after the reset pin rises, ``core_running``,
  ``core_halted``, ``core_faulted``, ``fault_code``, ``uart_txd``, ``rom_re``,
  ``rom_we``, ``field_wr_lost``, ``mmio_write_event``, ``mmio_read_event`` and
  ``mmio_value`` must be 0 or 1 (no X or Z);
* INFO, PROG_WRITE of ``tests/cases/gls_mmio.asm``, RUN, HALT and STATUS,
  each response compared with the frame model; the two MMIO writes of the
  program are checked on ``mmio_value`` and as one-clock pulses on
  ``mmio_write_event``, and the status pins against the model.

The RAM, cleared by the initialization after reset, is known to the model;
the netlist's RAM is not read directly.

Known issues
============

Each failing test listed in ``tests/known_failures.txt`` also appears here;
today that file lists one, the boot-strap probe of the ``review_probes``
bench (the first of the review rows at the end of the list).

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - issue
     - reason
   * - coverage target (90 % of lines and branches, the cover points above)
       not measured; the cover points are named but not collected
     - not built yet; ``cmd_exec`` has three branches that no top-level
       stimulus can reach (unknown command in its execute state, a STEP the
       core refuses, the state-case default), which will need exclusions
   * - formal target (SymbiYosys proofs of the key control properties)
     - not built yet
   * - ``make mutants`` fails on the release RTL (after ``git merge main``):
       24 of 30 faults killed, 6 survived (table above, 30 min at
       ``MUTANT_JOBS`` = 4 under a load of 25 to 50). Fault 15 (default arm
       of the full class case) was proved equivalent by ``eqy`` run by hand;
       fault 29 sticks ``StatusAck`` at 0, its own value; fault 17 (resume PC
       after a skip ended by an interrupt) is killed by ``core_irq_banks1``
       run by hand. ``scripts/mutants.py`` now lists 15 and 29 as equivalent
       (proved again by ``eqy`` when they survive) and runs 17 on
       ``core_irq_banks1``; the draw has not been re-run with these changes.
       Open: fault 6 (a REG_READ of RAM not recorded as the last frame), 19
       (the host's RAM write data not held), 23 (``frame_tx`` default arm;
       ``eqy`` failed to prove it)
     - fault 6 needs a test that resends a state-changing frame after a RAM
       read; 19 and 23 need a sharper test or a sequential proof. On the RTL
       before the additions the same harness gave 29 killed and 1 waived
   * - the mutation draw covers the sequencer's design files only; the
       companion blocks' file lists are not in it yet
     - each block's list and its unit benches are added to
       ``scripts/mutants.py`` (``FILE_LISTS``, ``BENCH_OF``) before its
       release
   * - the control/datapath split of the mutation candidates comes from file
       and signal-name rules, not from a review of each line; a status bit
       or a mux select can land in either class
     - the rules are in ``scripts/mutants.py`` so that the draw can be made
       again without a hand-made list
   * - layout: ``make pnr`` has not finished. Measured on the RTL of this
       release's first integration (before the interrupt-window,
       receiver-resume and ``cmd_exec`` clean-up changes): 11,970 cells;
       after global route, worst setup slack +10.57 ns at the slow corner
       (27.127 ns clock) and no setup or hold violation at either corner;
       detailed route reached 0 violations, then the run was stopped by its
       time limit in the antenna-repair re-route. A second run, on the RTL
       before the release 1.0 additions, was stopped by its time limit in
       detailed route (eighth stubborn-tiles iteration, 3 violations left);
       ``make pnr-report`` has no finished layout to read and fails on the
       missing finish metrics
     - the flow takes over an hour here; no finished route, final timing or
       router DRC report yet
   * - ``make gls`` fails on the synthesized netlist of the release RTL
       (with the additions): the control outputs are known after reset, but
       the first INFO gets no response. In that netlist
       ``u_uart_rx.vote_count_q[2]`` is still X 2,000 clocks after reset (its
       D input X), although the RTL resets it and clears it on every tick in
       idle. On the RTL before the additions (12,200 cells) the same test
       passed (7.6 ms of block time in 464 s). Not run on a routed netlist
       (``6_final.v``)
     - X pessimism of the gate-level simulation, as read from the netlist:
       synthesis folded the synchronous reset of that flop into its
       next-state gates (``nor2``, ``a21oi``, ``o21ai``) so that in reset D is
       0 for Q = 0 and for Q = 1, but only through reconvergent paths from Q
       itself; the gate models then keep Q at X. Silicon is not affected.
       The receiver RTL did not change with the additions; the synthesis of
       the larger design mapped it differently. Not fixed yet (a netlist in
       which every reset reaches D through a gate that the reset alone
       decides, or a flow setting that keeps it so)
   * - ``.ci/run`` on a clean clone took 14 min 13 s on this 8-core machine
       (``make test`` is most of it), against the aim of ten minutes
     - the top-level benches simulate about 1 ms of block time per second;
       the two glitch benches (500 frames each) and ``top_commands`` take
       10 to 12 minutes each
   * - at most one busy NAK can be owed; a further frame completing while one
       is owed is dropped without a response
     - documented limitation of ``cmd_exec``: it stores one busy SEQ
   * - through HALT frames, the halt request meets every core phase only at a
       ``BAUD_DIV`` that is not a multiple of 4; at 20 every frame meets Q2
     - UART beats and core phases are both locked to the clock; the
       four-phase figure comes from ``top_commands_banks16_sync`` (BAUD_DIV
       21) and from ``core_control_banks2`` (requests on ``dbg``)
   * - checkers ignore the clock edge at simulation time 0
     - with random initial state Verilator can evaluate an edge at time 0
       before the reset reaches the flops; every checker has
       ``disable iff (... || $time == 0)``
   * - checkers use ``$past`` only on whole vectors declared outside a
       generate loop
     - Verilator 5.052 evaluates ``$past`` of a net declared inside a
       ``for (genvar ...)`` block on the first iteration's net
   * - ``seq_core`` reads members of its own interface instances for the
       flat-port RAM wrapper ``u_data_ram`` and for the ``obs_*`` taps,
       not through a modport
     - a module cannot use a modport of an interface it instantiates without
       a submodule; the RAM wrapper has flat ports by the library's rule and
       the taps are named by this plan
   * - a checker assertion due in the clocks after a failing test's last
       check is not evaluated
     - a failing test ends at its first mismatch and the next test starts
       with a reset
   * - glitches combined with a +/-2 % baud error are not measured, and the
       receiver unit tests place edges half a tick before a tick only
     - this specification gives no target for the combination; other edge
       phases come only from the random glitch benches
   * - ``frame_rx``'s answer ``NakBusy`` to a frame whose payload byte came
       while ``cmd_exec`` held the payload buffer is reached by no test
     - at every legal ``BAUD_DIV`` the next payload byte comes thousands of
       clocks after the hold ends; only the bound assertions watch the path
   * - at ``BAUD_DIV`` = 4 with ``RAM_BANKS`` = 15 or 16 a line-error NAK can
       be answered before the RAM initialization ends
     - a framing error or break in the first character after reset reaches its
       NAK in 475 ticks; it has no effect on the core or the RAM, and the
       checker's no-descriptor assertion is left out for those two pairs
   * - the breakpoint compare and the RAM parity check lengthen the boundary
       paths (next PC, its increment, an 11-bit compare, the halt decision,
       then PC and the run state; and the 9-input XOR of the operand
       register into the fault decision and every write enable); they have
       not been timed yet
     - ``make pnr`` has not run on the design with these additions
   * - the specification's overview still says that the data RAM words and
       the stack entries are not reset, that with the strap at 0 the core is
       in Q1 at 0x000 no later than the fourth clock after ``rst`` falls, and
       that ``core_halted`` is 1 "until the strap is taken"
     - these predate the RAM initialization; the tests follow
       `Initialization after reset`_ and `Internal registers`_ (RAM cleared,
       stack entries reset, first fetch in clock ``RAM_BANKS`` x 128)
   * - ``run_req`` and ``step_req`` during the RAM initialization are tested
       only in a core bench, forced on ``dbg_if``; whether a request in the
       clock of the last initialization write is ignored is read from
       "ignored meanwhile", and the bench expects it ignored
     - no frame completes during the initialization; the specification does
       not name that clock, where a request would start Q1 in the same clock
       as the strap does
   * - a breakpoint and a HALT frame at one boundary: the halted PC of the
       runs without a breakpoint comes from the HALT answer and is checked
       against the count of 4-clock NOP slots since RUN, not predicted by the
       frame model
     - the frame model follows a running program only to a jump to itself, a
       breakpoint or a fault; where a HALT lands depends on the timing
   * - atomic reads are tested on the PCL/PCH pair only, not on W and FSR
     - no instruction sets both; the PC pair changes at every boundary and
       across a page on two boundaries of each pass of the loop
   * - host RAM requests waiting for the end of the RAM initialization, and a
       frame completing during it, are not reached by a top-level test
     - no request frame can complete within the initialization at a legal
       ``BAUD_DIV``; only the bound assertions watch these paths
   * - a multi-byte RAM read while the core runs, spanning instructions, is
       not checked against the model byte by byte
     - the specification allows each byte to come from a different state;
       only reads of RAM that the running program does not write are made
   * - three checker assertions restate the gate they check:
       ``a_init_no_other_writer`` (host half) and ``a_init_no_grant`` take
       ``host_ram_write`` and ``host_grant`` after their
       ``!ram_init_busy`` term, and ``a_payload_held_in_use`` binds "in use"
       to the same state set as ``cmd_exec``'s ``payload_hold``
     - they fail only if that one line changes; the sole-writer assertion and
       the unchanged-payload assertion carry the properties
   * - no bound assertion that a REG_READ of core registers returns the bytes
       of ``reg_view`` from one clock
     - only the atomic-read test (PCL/PCH) watches it
   * - a host RAM read's parity error is formed from the RAM read mux in the
       grant clock and enters ``cmd_exec``'s response decision in that clock
     - this host-side path is not named in the boundary timing row above and
       has not been timed either
   * - the core benches deposit only good-parity RAM images; bad parity is
       planted only through the protocol (``DbgRegParityInject``)
     - the core checkers follow each word's parity through the RAM write port
       and assert that a word reads back as written; a deposit with bad
       parity would trip them
