===============
Instruction set
===============

The ISA is the instruction table of "PIC16FCORE Extended - a PIC16F
microcontroller core in VHDL" (instruction table), with the exact codes fixed
below. Instructions are 14 bits; every one takes 4 clocks.

Fields and classes
==================

::

   13 12 11 10  9  8  7  6  5  4  3  2  1  0
   +-----+-----------+--+--------------------+
   | 0 0 |  op[3:0]  | d|      f[6:0]        |   byte-oriented  (ClassByte)
   +-----+-----+-----+--+--------------------+
   | 0 1 |op   |  b[2:0] |      f[6:0]        |   bit-oriented   (ClassBit)
   +-----+--+--+--------+--------------------+
   | 1 0 |o |            k[10:0]             |   CALL o=0, GOTO o=1 (ClassJump)
   +-----+--+-----------+--------------------+
   | 1 1 |  op[3:0]  |        k[7:0]         |   literal        (ClassLiteral)
   +-----+-----------+-----------------------+

``d`` = insn[7]: 0 = the result goes to W, 1 = to f. ``f`` = insn[6:0],
decoded by the memory map (`Memory map`_). ``b`` = insn[9:7]. ``x`` bits
are don't-care: any value decodes the same instruction.

Instruction table
=================

"R" and "W" in the *f* column: the instruction reads f in Q3 and writes f in
Q4 (W only when d = 1 where d exists). "dest" is W (d = 0) or f (d = 1).

==========  =================  ===========  ==============================  ==============  ====
mnemonic    encoding           codes        operation                       flags           f
==========  =================  ===========  ==============================  ==============  ====
NOP         00 0000 0000 0000  0x0000       none                            \-              \-
RETURN      00 0000 0000 1000  0x0008       PC <= TOS; pop                  \-              \-
RETFIE      00 0000 0000 1001  0x0009       PC <= IntReg; INT_EN <= 1       \-              \-
MOVLB k     00 0000 010k kkkk  0x0040-005F  BANK <= k[4:0]                  \-              \-
MOVWF f     00 0000 1fff ffff  0x0080-00FF  f <= W                          \-              W
CLRW        00 0001 0xxx xxxx  0x0100-017F  W <= 0                          \-              \-
CLRF f      00 0001 1fff ffff  0x0180-01FF  f <= 0                          \-              W
SUBWF f,d   00 0010 dfff ffff  0x0200-02FF  dest <= f - W                   C DC Z N OV DE  R(W)
DECF f,d    00 0011 dfff ffff  0x0300-03FF  dest <= f - 1                   Z               R(W)
IORWF f,d   00 0100 dfff ffff  0x0400-04FF  dest <= W OR f                  Z               R(W)
ANDWF f,d   00 0101 dfff ffff  0x0500-05FF  dest <= W AND f                 Z               R(W)
XORWF f,d   00 0110 dfff ffff  0x0600-06FF  dest <= W XOR f                 Z               R(W)
ADDWF f,d   00 0111 dfff ffff  0x0700-07FF  dest <= W + f                   C DC Z N OV DE  R(W)
MOVF f,d    00 1000 dfff ffff  0x0800-08FF  dest <= f                       Z               R(W)
COMF f,d    00 1001 dfff ffff  0x0900-09FF  dest <= NOT f                   Z               R(W)
INCF f,d    00 1010 dfff ffff  0x0A00-0AFF  dest <= f + 1                   Z               R(W)
DECFSZ f,d  00 1011 dfff ffff  0x0B00-0BFF  dest <= f - 1; skip if 0        \-              R(W)
RRF f,d     00 1100 dfff ffff  0x0C00-0CFF  dest <= {C, f[7:1]}; C <= f[0]  C               R(W)
RLF f,d     00 1101 dfff ffff  0x0D00-0DFF  dest <= {f[6:0], C}; C <= f[7]  C               R(W)
SWAPF f,d   00 1110 dfff ffff  0x0E00-0EFF  dest <= {f[3:0], f[7:4]}        \-              R(W)
INCFSZ f,d  00 1111 dfff ffff  0x0F00-0FFF  dest <= f + 1; skip if 0        \-              R(W)
BCF f,b     01 00bb bfff ffff  0x1000-13FF  f[b] <= 0                       \-              RW
BSF f,b     01 01bb bfff ffff  0x1400-17FF  f[b] <= 1                       \-              RW
BTFSC f,b   01 10bb bfff ffff  0x1800-1BFF  skip if f[b] = 0                \-              R
BTFSS f,b   01 11bb bfff ffff  0x1C00-1FFF  skip if f[b] = 1                \-              R
CALL k      10 0kkk kkkk kkkk  0x2000-27FF  push PC+1; PC <= k[10:0]        \-              \-
GOTO k      10 1kkk kkkk kkkk  0x2800-2FFF  PC <= k[10:0]                   \-              \-
MOVLW k     11 00xx kkkk kkkk  0x3000-33FF  W <= k                          \-              \-
RETLW k     11 01xx kkkk kkkk  0x3400-37FF  W <= k; PC <= TOS; pop          \-              \-
IORLW k     11 1000 kkkk kkkk  0x3800-38FF  W <= W OR k                     Z               \-
ANDLW k     11 1001 kkkk kkkk  0x3900-39FF  W <= W AND k                    Z               \-
XORLW k     11 1010 kkkk kkkk  0x3A00-3AFF  W <= W XOR k                    Z               \-
(undef.)    11 1011 kkkk kkkk  0x3B00-3BFF  fault FAULT_UNDEFINED_OPCODE    \-              \-
SUBLW k     11 110x kkkk kkkk  0x3C00-3DFF  W <= k - W                      C DC Z N OV DE  \-
ADDLW k     11 111x kkkk kkkk  0x3E00-3FFF  W <= k + W                      C DC Z N OV DE  \-
==========  =================  ===========  ==============================  ==============  ====

Package names: ``ByteOp*`` for insn[11:8] of the byte class, ``BitOp*`` for
insn[11:10] of the bit class, ``JumpOpCall``/``JumpOpGoto`` for insn[11],
``LitOp*`` for the literal class, ``InsnNop``, ``InsnReturn``, ``InsnRetfie``,
``InsnMovlbBase``/``Mask`` and ``InsnMovwfBase``/``Mask`` for the exact codes.

Flags
=====

Only the flags in the table change; every other STATUS bit keeps its value.
The add/subtract group sets all six from ``r`` = the 8-bit result; for
addition ``r = a + b``, for subtraction ``r = a - b`` (SUBWF: a = f, b = W;
SUBLW: a = k, b = W; ADDWF and ADDLW: a, b = the two operands).

====  =====================================  =========================================
flag  addition                               subtraction (C and DC are not-borrow)
====  =====================================  =========================================
C     carry out of bit 7: a + b > 0xFF       1 when no borrow: a >= b (unsigned)
DC    carry out of bit 3:                    1 when no borrow out of bit 3:
      a[3:0] + b[3:0] > 0xF                  a[3:0] >= b[3:0]
Z     r = 0x00                               r = 0x00
N     r[7]                                   r[7]
OV    a[7] = b[7] and r[7] /= a[7]           a[7] /= b[7] and r[7] /= a[7]
DE    r[7:4] > 9 or r[3:0] > 9               r[7:4] > 9 or r[3:0] > 9
====  =====================================  =========================================

Z-only group (ANDWF, IORWF, XORWF, MOVF, COMF, INCF, DECF, ANDLW, IORLW,
XORLW): Z = (r = 0). RRF and RLF: C only, rotate through C. No flag: CLRW,
CLRF, DECFSZ, INCFSZ, SWAPF, MOVWF, MOVLW, BCF, BSF, MOVLB and all control
flow. These follow the reference's instruction table, including its choices
that differ from other members of the family (CLRW and CLRF leave Z alone).

Check vectors (computed from the definitions above):

=============  ========  ======  ==  ==  =  =  ==  ==
instruction    a, b      r       C   DC  Z  N  OV  DE
=============  ========  ======  ==  ==  =  =  ==  ==
ADD            7F, 01    80      0   1   0  1  1   0
ADD            FF, 01    00      1   1   1  0  0   0
ADD            45, 38    7D      0   0   0  0  0   1
SUB            10, 01    0F      1   0   0  0  0   1
SUB            00, 01    FF      0   0   0  1  0   1
SUB            80, 01    7F      1   0   0  0  1   1
SUB            42, 42    00      1   1   1  0  0   0
=============  ========  ======  ==  ==  =  =  ==  ==

STATUS as destination
---------------------

When an instruction writes STATUS (f decodes to SFR 17, d = 1, or MOVWF,
CLRF, BCF, BSF), the written value wins over the instruction's own flag
update; bit 6 stays 0. Example: ``DECF STATUS,f`` with STATUS = 0x01 leaves
STATUS = 0x00 (the Z update to 1 loses). With d = 0 the flags update normally
and STATUS is only read.

Control flow
============

* Next PC is PC+1, wrapping 0x7FF -> 0x000, unless replaced as below.
* GOTO k: PC <= k[10:0]. CALL k: push PC+1, PC <= k[10:0].
* RETURN: PC <= TOS, pop. RETLW k: W <= k, PC <= TOS, pop.
* RETFIE: PC <= IntReg, INT_EN <= 1; with INT_EN = 1 it faults instead.
* A write to PCL replaces bits 7:0 of the next PC, a write to PCH replaces
  bits 10:8 with value[2:0] (`PCL and PCH`_).
* Stack faults (push at SP = 8, pop at SP = 0) and RETFIE outside an
  interrupt are in `Interrupts, stack, faults and run control`_.

Skip behaviour
--------------

DECFSZ and INCFSZ skip when their result is 0x00 (whatever d); BTFSC skips
when f[b] = 0, BTFSS when f[b] = 1. A taken skip squashes the next slot into a
4-clock NOP (`Four-phase cycle`_), so both paths take the same time: from the
skipping instruction to the word after the skipped one is 8 clocks, whether or
not the skip is taken.

Undefined encodings
===================

Exactly these codes are undefined; each latches ``FAULT_UNDEFINED_OPCODE``
and halts with no effect (349 codes):

=============  =====  ==============================================
codes          count  why
=============  =====  ==============================================
0x0001-0x0007  7      byte class, op 0000, d = 0, not NOP/RETURN/RETFIE
0x000A-0x003F  54     as above
0x0060-0x007F  32     as above, above the MOVLB range
0x3B00-0x3BFF  256    literal class op 1011, not in the reference table
=============  =====  ==============================================

Every other code decodes to the instruction of the table, don't-care bits
included (e.g. 0x3300 is MOVLW 0x00, 0x3D55 is SUBLW 0x55).

.. _isa-deviations:

Departures from the reference
=============================

The reference here is "PIC16FCORE Extended - a PIC16F microcontroller core
in VHDL" (instruction table, data memory map, MMIO example, title).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - this specification
     - reference
   * - NOP is exactly 0x0000
     - NOP is 00 0000 0xxx xxxx
   * - 0x0001-0x007F other than RETURN, RETFIE and MOVLB: undefined, fault
     - not assigned
   * - 0x3B00-0x3BFF: undefined, fault
     - not assigned
   * - data RAM ``RAM_BANKS`` x 128 bytes (1..16); a bank beyond it faults
     - 2 KB in 16 banks
   * - 9.216 MIPS at 36.864 MHz
     - 25 MIPS
   * - three MMIO write ports, CPU > host > field; read and write events
     - CPU write over one peripheral write port, no read strobe
