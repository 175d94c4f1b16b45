==========
Memory map
==========

Data memory follows "PIC16FCORE Extended - a PIC16F microcontroller core in
VHDL" (data memory map, SFR table), with the RAM size set by ``RAM_BANKS``.

Decoding f
==========

BANK[4:0] is set by ``MOVLB k``. The 7-bit field f = insn[6:0] decodes as::

   BANK[4] = 0   data RAM      physical address {BANK[3:0], f[6:0]}   bank = BANK[3:0]
   BANK[4] = 1   SFR file      S_F = {1, f[3:0]}  (f[6:4] ignored)
                 S_F = 16      INDF -> RAM {BANK[3:1], FSR[7:0]}      bank = {BANK[3:1], FSR[7]}
                 S_F = 17..21  STATUS, INTCON, PCL, PCH, FSR
                 S_F = 22..31  MMIO register S_F (index S_F - 22)

   physical RAM address, 11 bits:  [10:7] bank   [6:0] row      (DEPTH = RAM_BANKS x 128)

==========  ===================================  ======================================
BANK        f reaches                            INDF reaches (with FSR[7:0])
==========  ===================================  ======================================
0..15       RAM bank BANK, rows 0..127           not reachable (f is RAM)
16, 17      SFR file 16..31                      RAM banks 0 and 1
18, 19      SFR file                             RAM banks 2 and 3
...         ...                                  ...
30, 31      SFR file                             RAM banks 14 and 15
==========  ===================================  ======================================

RAM range fault
---------------

A RAM access whose bank is at or above ``RAM_BANKS`` latches
``FAULT_RAM_RANGE`` and halts; nothing is written. This holds for direct and
indirect (INDF) accesses, reads and writes: every instruction with R or W in
the *f* column of the instruction table. MOVLB itself never faults; CLRW and
literal instructions make no access.

Example, ``RAM_BANKS`` = 2: after ``MOVLB 1`` f = 0x10 is RAM 0x090; after
``MOVLB 2`` any RAM access faults; after ``MOVLB 16`` with FSR = 0xFF, INDF is
RAM 0x0FF; after ``MOVLB 18`` any INDF access faults.

.. _ram-init:

Initialization after reset
==========================

After every block reset the hardware writes 0x00 with good parity to every
data RAM byte, one byte a clock, address 0 up to ``RAM_BANKS`` x 128 - 1:
``RAM_BANKS`` x 128 clocks (128 at ``RAM_BANKS`` = 1, 256 at 2, 2,048 at 16),
starting in the first clock after the reset is released inside the block.

::

   clock after reset release   0     1     2    ...   D-1    D
   RAM write (address)         0     1     2    ...   D-1    -       D = RAM_BANKS x 128
   core                        halted, whatever the strap         strap 0: Q1 at 0x000
   host RAM grant              0     0     0    ...   0      as in `RAM sharing by phase`_

* The core does not start before the last initialization write: not by the
  strap, not by RUN, not by STEP (``run_req`` and ``step_req`` are ignored
  up to and including the clock of the last write, D - 1; a request in
  clock D is taken). With the strap at 0 the first fetch (``rom_re`` = 1, Q1 at
  0x000) is in clock D; with the strap at 1 the core stays halted.
* Host RAM requests are not granted before clock D; they wait.
* No other writer touches the RAM during the initialization.
* No request frame can complete during it: the shortest frame is 6
  characters of 10 bits, 960 ticks, that is 3,840 clocks at the smallest
  ``BAUD_DIV`` (``BaudDivMin`` = 4), more than the longest initialization of
  2,048 clocks. So the host never sees it; a checker asserts both facts.
* A line-error NAK (a framing error or a break in the first character after
  the reset) needs at least 475 ticks: the character up to stop sample 11
  and the idle gap of 320 ticks. That is 1,900 clocks at ``BAUD_DIV`` = 4,
  so with ``BAUD_DIV`` = 4 and ``RAM_BANKS`` = 15 or 16 such a NAK may be
  answered before the initialization ends; at every other legal pair it
  cannot. It has no effect on the core or the RAM. The checker asserts that
  no descriptor at all completes during the initialization wherever 475
  ticks outlast it, and that no frame descriptor does at any legal pair.
* RESET_CORE does not re-initialize the RAM: a debugger that resets the core
  keeps its data.

The SFR file
============

====  ==========  ==========================================  =============================================
S_F   name        read                                        write
====  ==========  ==========================================  =============================================
16    INDF        RAM {BANK[3:1], FSR}                        RAM {BANK[3:1], FSR}
17    STATUS      {GIE, 0, DE, OV, N, Z, DC, C}               bits 7, 5..0 (``StatusWriteMask`` 0xBF);
                                                              wins over the instruction's flag update
18    INTCON      {IE3..IE0, IF3..IF0}                        IE <= value[7:4]; IF <= value[3:0] OR the
                                                              hardware sets of the slot (Interrupts)
19    PCL         (PC+1)[7:0]                                 next PC[7:0] <= value
20    PCH         {00000, (PC+1)[10:8]} (``PchReadMask``)     next PC[10:8] <= value[2:0]
21    FSR         FSR                                         FSR <= value
22    MMIO 22     register 22 (read strobe in Q3)             register 22 (write strobe in Q4)
...   ...         ...                                         ...
31    MMIO 31     register 31                                 register 31
====  ==========  ==========================================  =============================================

PC in the PCL/PCH rows is the address of the executing instruction. Package
names: ``SfrIndf`` .. ``SfrFsr``, ``SfrMmioFirst`` = 22, ``SfrMmioLast`` = 31.

STATUS
------

=====  =========  ====================================================  =====
bit    name       meaning                                               reset
=====  =========  ====================================================  =====
7      GIE        global interrupt enable                               0
6      \-         reads 0, writes ignored (``StatusZero``)              0
5      DE         decimal error: result not packed BCD                  0
4      OV         two's-complement overflow                             0
3      N          negative: result[7]                                   0
2      Z          zero: result = 0x00                                   0
1      DC         digit carry / not-borrow out of bit 3                 0
0      C          carry / not-borrow                                    0
=====  =========  ====================================================  =====

Package bit positions: ``StatusC`` .. ``StatusGie``.

INTCON
------

=====  ============  =================================================  =====
bit    name          meaning                                            reset
=====  ============  =================================================  =====
7..4   IE3..IE0      enable of IRQ pin 3..0                             0
3..0   IF3..IF0      flag of IRQ pin 3..0: set by a rising edge of the  0
                     synchronized pin; cleared only by software
=====  ============  =================================================  =====

``IntconIfLsb`` = 0, ``IntconIeLsb`` = 4. Software may also set an IF bit by
writing 1.

.. _pcl-pch:

PCL and PCH
-----------

* Read: PCL = (PC+1)[7:0], PCH = {00000, (PC+1)[10:8]}: the address of the
  next sequential instruction.
* Write: next PC = PC+1 with bits 7:0 (PCL) or bits 10:8 (PCH, value[2:0])
  replaced. An instruction writes at most one of them.
* A read-modify-write is a computed jump inside the 256-word page of PC+1:
  ``ADDWF PCL,f`` at 0x1F0 with W = 3 reads 0xF1 and jumps to 0x1F4; at 0x1FE
  with W = 3 it reads 0xFF and jumps to 0x102 (no carry into PCH); at 0x1FF
  (PC+1 = 0x200) with W = 3 it jumps to 0x203.

Internal registers
==================

Not in the data memory map; reachable from the host through the debug
address space (`Debug address map`_).

=========  =======  ==========================================================  =======
register   width    role                                                        reset
=========  =======  ==========================================================  =======
W          8        working register                                            0
BANK       5        MOVLB target: RAM bank 0..15 or SFR file (16..31)           0
FSR        8        INDF pointer (also SFR 21)                                  0
PC         11       address of the next instruction to execute; while a         0x000
                    squashed slot runs, the skipped word's address
SP         4        stack entries in use, 0..8                                  0
stack      8 x 11   return addresses; entry i is written by the push at SP = i  0x000
IntReg     11       return address of the interrupt in service                  0
INT_EN     1        1 = no interrupt in service; 0 blocks nesting               1
fault      3 + 11   latched fault code (``fault_e``) and faulting PC            0, 0
cause      3        halt cause (``halt_cause_e``, `Halt cause`_)                note 1
bp0, bp1   2 x 11   hardware breakpoint addresses (`Hardware breakpoints`_)     0x000
bp_en      2        breakpoint enables, bit i for breakpoint i                  0
inject     1        one-shot parity inversion armed (`Data RAM parity`_)        0
=========  =======  ==========================================================  =======

Note 1: ``HALT_CAUSE_BOOT`` after a block reset with the strap at 1,
``HALT_CAUSE_NONE`` with it at 0, ``HALT_CAUSE_RESET`` after a core reset.

STATUS and INTCON reset to 0. Every register in this table, the stack
entries included, takes its reset value at a block reset and at a core reset
(RESET_CORE), except the halt cause as noted. The data RAM is cleared by the
hardware initialization after a block reset only (`Initialization after
reset`_); a core reset leaves it as it is.

.. _ram-parity:

Data RAM parity
===============

Each data RAM byte is stored with one even-parity bit beside it in the RAM
wrapper (9-bit words, ``RamWordWidth``): the bit is the XOR of the 8 data
bits, so a good word has an even number of ones among its 9 bits. Every
writer generates it: the initialization, the core's Q4 write and the host's
REG_WRITE.

=====================================  =======================================================
read                                   on a parity error
=====================================  =======================================================
core operand read in Q3 (direct or     fault ``FAULT_RAM_PARITY``: the instruction is not
INDF) of an instruction that uses the  executed (all its writes suppressed), its PC is latched
byte                                   as the faulting PC, the core halts (`Faults`_)
host REG_READ of a RAM address         ``NakRamParity``; no data is returned and nothing
                                       changes; the byte keeps its bad parity
=====================================  =======================================================

The instructions that use the byte read are those with R in the *f* column
of the instruction table: every byte-oriented instruction with an f operand
except MOVWF and CLRF (ADDWF, ANDWF, COMF, DECF, DECFSZ, INCF, INCFSZ,
IORWF, MOVF, RLF, RRF, SUBWF, SWAPF, XORWF), and all four bit-oriented
instructions (BCF and BSF read, modify and write the byte). MOVWF and CLRF
write the byte without reading it, so they overwrite a bad byte with good
parity and no fault; so does a host REG_WRITE. Squashed slots read nothing.
An access that is a RAM range fault reads no RAM and reports
``FAULT_RAM_RANGE``.

Test access: the debug register ``DbgRegParityInject`` (REG_WRITE, so only
while halted) arms a one-shot inversion. While it is 1, the next RAM write
(a core write of an instruction that retires, or a host REG_WRITE of a RAM
address) stores the inverted parity bit, and the arm clears in the same
clock. A faulting instruction writes nothing and leaves the arm set. A core
reset and a block reset clear it. The initialization is never inverted.
