===========================
Program-memory CRC scrubber
===========================

``overseer_rom_scrub`` sits on the program-memory bus between the
sequencer's pins and the memory. It passes every sequencer access straight
through, and while the core runs it reads one word of its own in the two
clocks of each instruction slot that the fetch does not use (Q3 and Q4). It
folds the words of an address range into a CRC-32, compares each completed
pass with a reference, and latches an error that can drive the safe-state
driver. It adds no wait state and changes no fetch. Everything runs on one
clock, ``clk``, the sequencer's and the register port's. Named constants are
in the package ``rom_scrub_pkg``.

::

   sequencer side          overseer_rom_scrub                             memory side
                    +------------------------------------------------+
   rom_addr ------->|-------------------------------------->|\       |
                    |                                       | |------|--> mem_addr
                    |  scrub address (ADDR) --------------->|/       |
   rom_re --------->|-------------------------------------->|\       |
                    |  scrub read enable ------------------>| |------|--> mem_re
                    |                                       |/       |
   core_running --->|  rom_scrub_slot: tracker T, R, SELECT --^       |
                    |                                                |
   rom_we --------->|------------------------------------------------|--> mem_we
   rom_wdata ------>|------------------------------------------------|--> mem_wdata
   rom_data <-------|<-----------------------------------------+-----|--- mem_data
                    |  word register, WV <---------------------+     |
                    |       |                                        |
                    |  rom_scrub_pass: S, ADDR, LAST, GC, abort      |
                    |       | word enters                            |
                    |  rom_scrub_crc: C, self-test inversion         |
                    |       | END_STAGE, F                           |
                    |  rom_scrub_regs: CTRL, STATUS, ERROR, START,   |--> crc_error
                    |  END, GAP, REF, RESULT, PASS_COUNT             |--> pass_done
                    +------------------------------------------------+
                          ^ reg_* port

SELECT comes from ``rom_re``, ``rom_we``, ``core_running`` and the shim's
own flops (`Select rule`_). The two multiplexers it drives are the only
logic between the sequencer and the memory; no register sits on a
pass-through path.

Ports
=====

==================  =====  ==============================================================
port                width  meaning
==================  =====  ==============================================================
``clk``             1      the clock of the block, of its register port and of the
                           sequencer whose pins it serves
``rst_n``           1      reset, active low, asynchronous from outside, through a
                           ``reset_sync``
``reg_addr``        5      register port (`Register port`_), ``ADDR_WIDTH`` =
                           ``ScrubAddrWidth`` = 5
``reg_wdata``       8
``reg_write``       1
``reg_read``        1
``reg_rdata``       8
``rom_addr``        11     from the sequencer's ``rom_addr``
``rom_re``          1      from the sequencer's ``rom_re``
``rom_we``          1      from the sequencer's ``rom_we``
``rom_wdata``       14     from the sequencer's ``rom_wdata``
``rom_data``        14     to the sequencer's ``rom_data``: ``mem_data`` unchanged
``core_running``    1      from the sequencer's ``core_running``
``mem_addr``        11     to the memory: address
``mem_re``          1      to the memory: read enable
``mem_we``          1      to the memory: write strobe (``rom_we`` unchanged)
``mem_wdata``       14     to the memory: write data (``rom_wdata`` unchanged)
``mem_data``        14     from the memory: read data
``crc_error``       1      ERROR /= 0 (`Errors`_); a flop, meant for a fault input of the
                           safe-state driver
``pass_done``       1      1 for one clock at the end of each completed pass; a flop
==================  =====  ==============================================================

The sequencer-side ports keep the sequencer's pin names and are all
synchronous to ``clk``. ``rom_data``, ``mem_we`` and ``mem_wdata`` are wires
through the block; ``mem_addr`` and ``mem_re`` are one multiplexer each;
``reg_rdata`` is combinational, as the register port requires.

Bus shim
========

Pass-through
------------

=============  ====================================================================
pin            value in every clock
=============  ====================================================================
``mem_addr``   SELECT ? scrub address : ``rom_addr``
``mem_re``     SELECT ? scrub read enable : ``rom_re``
``mem_we``     ``rom_we``
``mem_wdata``  ``rom_wdata``
``rom_data``   ``mem_data``
=============  ====================================================================

SELECT is the shim's select (below). The shim never writes the memory: SELECT
is 0 in every clock with ``rom_we`` = 1, so the write strobe and data need no
multiplexer. No register sits on any of these paths.

Slot tracking
-------------

While the core runs, an instruction slot is four clocks, Q1..Q4, with
``rom_re`` = 1 in Q1 only (`Fetch and execute timing`_). The shim has no
phase input: it finds Q1 as a clock with ``rom_re`` = 1 and
``core_running`` = 1, and counts from there. Its tracker T names the phase
of the present clock:

==============================================  ===============
in the clock                                    T at the edge
==============================================  ===============
``core_running`` = 0                            NONE
``core_running`` = 1, ``rom_re`` = 1 (Q1)       Q2
``core_running`` = 1, ``rom_re`` = 0, T = Q2    Q3
``core_running`` = 1, ``rom_re`` = 0, T = Q3    Q4
otherwise                                       NONE
==============================================  ===============

T is NONE after reset. So T = Q3 or Q4 only in the third or fourth clock of
a slot whose clocks so far all had ``core_running`` = 1, and T = NONE in
every Q1.

Select rule
-----------

In each clock, with R the value of ``rom_re`` in the previous clock (0 after
reset)::

   SELECT = WANT and core_running and not rom_re and not rom_we and not R

   WANT   = (T = Q3 and BUSY_RUN)          -- first clock of a stolen read
         or (T = Q4 and FIRST_OK)          -- second clock

BUSY_RUN is 1 while the pass state is RUN (`Passes`_). FIRST_OK is a flop
loaded at every edge with (T = Q3 and SELECT): it is 1 in the second clock
of a read whose first clock had SELECT = 1, and 0 in every other clock.
The block's reset is not a term: it clears T and FIRST_OK at the edge at
which every flop takes the reset, so WANT and SELECT are 0 from that edge
on, and the shim is transparent for the rest of its reset (see Reset below).
SELECT is so a function of flops and of the sequencer's outputs only, and a
fall of ``rst_n`` cannot change ``mem_addr`` or ``mem_re`` between two edges.

The sequencer always wins: SELECT falls in the same clock, combinationally,
when ``rom_re`` or ``rom_we`` is 1, in the clock after ``rom_re``, and
whenever ``core_running`` is 0. In Q1 and Q2 SELECT is 0 whatever the state,
so no fetch ever sees a scrubber address: the memory has the fetch address
in both clocks of every fetch, as the four-phase cycle requires for both
memory types.

The stolen read
---------------

A stolen read of the word at address A (the pass's present address) takes
the two clocks of a fetch:

* first clock (T = Q3): ``mem_addr`` = A, ``mem_re`` = 1;
* second clock (T = Q4): ``mem_addr`` = A, ``mem_re`` = 0; ``mem_data`` is
  sampled into the word register at the edge ending this clock.

The word is *clean* when SELECT is 1 in both clocks. Only a clean word is
sampled and used. A read whose first clock has SELECT = 0 does not start
(FIRST_OK = 0, so its second clock has SELECT = 0 too): the slot has no
read. A read whose first clock had SELECT = 1 and whose second has
SELECT = 0 is *cut*: nothing is sampled. In both cases the address does not
advance, and the same address is read in the next slot that allows it.

Slot timing, asynchronous memory
--------------------------------

One column per clock; the pass is in state RUN with address A. PC and PC'
are the fetch addresses of two slots; w(x) is the word at x::

   clock           0       1       2       3       4
   phase           Q1      Q2      Q3      Q4      Q1
   rom_addr        PC      PC      PC      PC      PC'
   rom_re          1       0       0       0       1
   core_running    1       1       1       1       1
   R               0       1       0       0       0
   T               NONE    Q2      Q3      Q4      NONE
   SELECT          0       0       1       1       0
   mem_addr        PC      PC      A       A       PC'
   mem_re          1       0       1       0       1
   mem_data        w(PC)   w(PC)   w(A)    w(A)    w(PC')
   sampled                 ^ IR            ^ word register (edge 4)

The memory's output follows its address; the sequencer samples w(PC) at the
end of clock 1 and the shim samples w(A) at the end of clock 3.

Slot timing, synchronous memory
-------------------------------

A synchronous memory takes the address at the end of a clock with
``mem_re`` = 1 and shows the word in the next clock (a memory that takes the
address in every clock works the same way, because each address is held for
a second clock)::

   clock           0       1       2       3       4       5
   phase           Q1      Q2      Q3      Q4      Q1      Q2
   mem_addr        PC      PC      A       A       PC'     PC'
   mem_re          1       0       1       0       1       0
   mem_data        old     w(PC)   w(PC)   w(A)    w(A)    w(PC')
   sampled                 ^ IR            ^ word register         ^ IR

The fetch takes PC at the end of clock 0 and samples w(PC) at the end of
clock 1; the shim's read takes A at the end of clock 2 and samples w(A) at
the end of clock 3.

When a word is cut
------------------

For a running sequencer, a read is cut or not started in these cases:

==========================================  ================================================
event on the sequencer side                 effect on the shim
==========================================  ================================================
RESET_CORE requested in Q1 or Q2            ``core_running`` = 0 from the next clock: T =
                                            NONE, no read in this slot
RESET_CORE requested in Q3                  ``core_running`` = 0 in Q4: the word is **cut**;
                                            ``mem_addr`` = ``rom_addr`` in that clock
RESET_CORE requested in Q4                  ``core_running`` = 1 through Q4: the word is
                                            clean and used
HALT, a completed STEP, a breakpoint, a     the core stops at the boundary (the edge ending
fault                                       Q4): the slot's word is clean and used; no read
                                            while halted (the pass pauses)
RUN or STEP after a halt                    the first running clock is a Q1 (``rom_re`` = 1):
                                            that slot reads in its Q3 and Q4 as usual
PROG_WRITE, PROG_READ (halted only)         ``core_running`` = 0: no read; a PROG_WRITE
                                            aborts the pass (`Program loads`_)
==========================================  ================================================

Each of these ends the run of stolen reads where ``core_running`` falls; a
word with one clock still to go is cut and read again, a word whose two
clocks are over is kept. After a cut, the tracker waits for the next Q1.
Since RESET_CORE leaves the core halted, the re-read of a cut word comes in
the first slot after the next RUN or STEP.

A cut stolen read has had the memory's read enable high for one clock at A
(a synchronous memory's output register then holds w(A)); the next read,
the host's or a fetch, reloads it, so a cut is invisible to the sequencer.

Timing budget
-------------

The four-phase cycle chapter gives the program memory its budget at
36.864 MHz (period P = 27.127 ns), measured from the edge that starts the
access (`External timing budget`_): address, read enable and write signals
valid at the memory's pins 0.75 P after the edge, ``rom_data`` needed at the
pins 1.25 P after it (a two-cycle path). With the shim in between, the
memory keeps exactly that budget, and the shim's own paths are:

=================================================  ==============================================
path                                               budget
=================================================  ==============================================
``rom_addr``, ``rom_re``, ``rom_we``,              combinational, at most 0.25 P (6.782 ns)
``rom_wdata``, ``core_running`` to ``mem_addr``,
``mem_re``, ``mem_we``, ``mem_wdata``
``mem_data`` to ``rom_data``                       a wire through the block, at most 0.125 P
                                                   (3.391 ns)
``clk`` to ``mem_addr``, ``mem_re`` (stolen        valid 0.75 P after the edge that starts the
read)                                              read (T = Q3), as for the sequencer
``mem_data`` to the word register                  arrives 1.25 P after the edge that starts the
                                                   read, sampled 2 P after it: a two-cycle path
register port                                      0.25 P outside the block, as every companion
                                                   block
=================================================  ==============================================

So the shim takes 0.25 P of the sequencer's program-memory budget towards the
memory and 0.125 P back: with the shim in front, the sequencer's
``rom_addr``, ``rom_re``, ``rom_we``, ``rom_wdata`` and ``core_running`` must
be valid at its pins 0.5 P after the edge (instead of 0.75 P), and
``rom_data`` reaches it 1.375 P after the edge (instead of 1.25 P), which
leaves 0.625 P to its capture at the end of the second clock. The select
path (``rom_re`` to the select of eleven address and one read-enable
multiplexers) is the reason for the larger share towards the memory. The
memory still has 0.5 P (13.6 ns) of access time if asynchronous and 0.25 P
(6.8 ns) of clock-to-output if synchronous, for the fetch, the host's read
and the stolen read alike. The sequencer drives all five signals from
registers behind at most one multiplexer.

Hold: the shim switches ``mem_addr`` to its own address right after the
edge that ends Q2, the edge at which the sequencer samples ``rom_data``.
The sequencer's hold at that edge is then covered by the shim's
clock-to-output and the memory's output hold time, not by a held address.
At the edge ending Q4 the fetch address replaces the shim's in the same way.

Signature
=========

CRC-32 as in IEEE 802.3: polynomial 0x04C11DB7 in reflected form
(0xEDB88320), initial value 0xFFFFFFFF, reflected input and output, final
XOR 0xFFFFFFFF. Each 14-bit word w is two bytes, low byte first::

   byte 0 = w[7:0]
   byte 1 = {2'b00, w[13:8]}

A pass over the words at START, START + 1, ..., END gives the CRC of the
byte image w(START) byte 0, w(START) byte 1, w(START + 1) byte 0, ... so
``binascii.crc32(image)`` in Python is the reference. In hardware the
running register C (0xFFFFFFFF at the start of a pass) takes a whole word
per step, the 16 bits of {2'b00, w} least significant bit first; the pass's
result is C XOR 0xFFFFFFFF.

Check values (``binascii.crc32`` of the image):

============================================  =======================  ============
words, in address order                       image (hex)              CRC-32
============================================  =======================  ============
0x0000                                        00 00                    0x41D912FF
0x0001                                        01 00                    0x58C223BE
0x3FFF                                        FF 3F                    0x649BC2B0
0x0000, 0x3FFF, 0x1234, 0x2A5C                00 00 FF 3F 34 12 5C 2A  0x0FC99894
0x0001, 0x3FFF, 0x1234, 0x2A5C (the previous  01 00 FF 3F 34 12 5C 2A  0xC363980A
with bit 0 of the first word inverted, as a
self-test)
2048 words 0x0000 (a memory of NOPs)          4,096 bytes 00           0xC71C0011
2048 words, word a = a (0x000 .. 0x7FF)       00 00 01 00 .. FF 07     0xD38CC80A
============================================  =======================  ============

(For the algorithm alone: ``binascii.crc32(b"123456789")`` = 0xCBF43926.)

Registers
=========

Register port address width 5. Addresses not listed read 0 and ignore
writes; unlisted bits read 0 and ignore writes. Registers marked
*lockable* ignore writes while LOCK = 1. A write lands at the edge ending
its strobe clock; "in the clock" below means the values before that edge.

==============  =============  ======  =====  ======================================================
addr            name           access  reset  contents
==============  =============  ======  =====  ======================================================
0x00            ID             R       0x52   block identity (``RomScrubId``, "R")
0x01            VERSION        R       0x11   release 1.1
0x02            CTRL           R/W     0x00   see below
0x03            STATUS         R/W1C   0x00   see below
0x04            ERROR          R/W1C   0x00   [0] MISMATCH, [1] WRITE_LOCKED (`Errors`_)
0x06            GAP_LO         R/W     0x00   G[7:0]: slots between continuous passes; lockable
0x07            GAP_HI         R/W     0x00   G[15:8]; lockable
0x08            START_LO       R/W     0x00   START[7:0], first word address of a pass; lockable
0x09            START_HI       R/W     0x00   [2:0] START[10:8]; lockable
0x0A            END_LO         R/W     0xFF   END[7:0], last word address of a pass; lockable
0x0B            END_HI         R/W     0x07   [2:0] END[10:8]; lockable
0x0C            REF_0          R/W     0x00   REF[7:0], the reference CRC; lockable
0x0D            REF_1          R/W     0x00   REF[15:8]; lockable
0x0E            REF_2          R/W     0x00   REF[23:16]; lockable
0x0F            REF_3          R/W     0x00   REF[31:24]; lockable
0x10            RESULT_0       R       0x00   RESULT[7:0], the last completed pass's CRC.
                                              **Read side effect:** latches RESULT[31:8] of
                                              the same clock into RESULT_1..3
0x11            RESULT_1       R       0x00   byte 1 latched by the last RESULT_0 read
0x12            RESULT_2       R       0x00   byte 2 latched by the last RESULT_0 read
0x13            RESULT_3       R       0x00   byte 3 latched by the last RESULT_0 read
0x14            COUNT_LO       R       0x00   PASS_COUNT[7:0]. **Read side effect:** latches
                                              PASS_COUNT[15:8] of the same clock into COUNT_HI
0x15            COUNT_HI       R       0x00   the byte latched by the last COUNT_LO read
==============  =============  ======  =====  ======================================================

So after reset a pass covers the whole memory, 0x000..0x7FF.

CTRL
----

=====  ========  ======  ===================================================================
bit    name      access  meaning
=====  ========  ======  ===================================================================
0      CONT      R/W     continuous passes (`Passes`_); lockable: a write while LOCK = 1
                         keeps the old value
1      SINGLE    W1      writing 1 starts one pass if S = IDLE and RANGE_ERR = 0; reads 0
2      LEARN     R/W1    writing 1 arms LEARN: the next pass to complete stores its result
                         in REF; reads 1 while armed. Ignored while LOCK = 1
3      SELFTEST  R/W1    writing 1 arms the self-test inversion (`Self-test inversion`_); reads 1
                         while armed
7      LOCK      R/W1    writing 1 sets LOCK until reset; reads LOCK
=====  ========  ======  ===================================================================

Writing 0 to SINGLE, LEARN, SELFTEST or LOCK has no effect. One CTRL write
may carry several bits; each acts as the table says.

STATUS
------

=====  ==========  ======  ==================================================================
bit    name        access  meaning
=====  ==========  ======  ==================================================================
0      BUSY        R       the pass state is RUN, or a completed pass's results land at the
                           next edge (END_STAGE = 1)
1      PAUSED      R       the pass state is RUN and ``core_running`` = 0 in this clock
2      GAP         R       the pass state is GAP (between two continuous passes)
3      DONE        R/W1C   set at each result edge (`CRC and the end stage`_); writing 1
                           clears it
4      MODIFIED    R/W1C   set by every clock with ``rom_we`` = 1; writing 1 clears it
5      RANGE_ERR   R       START > END in this clock (no pass can start)
=====  ==========  ======  ==================================================================

A W1C write clears the bits written as 1 at the end of its clock; a bit set
at that same edge stays set.

Reading 32- and 16-bit values
-----------------------------

RESULT is read RESULT_0 first, then RESULT_1..3 in any order; PASS_COUNT is
read COUNT_LO, then COUNT_HI. The first read returns the low byte of its
clock and latches the other bytes of that same clock, so the value is one
pass's even when a pass completes between the reads. A read of a latched
byte without a low-byte read before it returns the byte of the last
low-byte read (0 after reset). REF, GAP, START and END are plain registers,
read and written one byte at a time.

Passes
======

State
-----

The pass logic has a state S (IDLE, RUN or GAP), the present address ADDR
(11 bits), the pass's last address LAST (11 bits, END latched at the start),
a gap counter GC (16 bits), the running CRC register C (32 bits), the word
register with its valid flag WV, and END_STAGE (1 bit). After reset: S =
IDLE, ADDR = 0, LAST = 0, GC = 0, C = 0xFFFFFFFF, WV = 0, END_STAGE = 0.

At each edge, from the values in the clock that the edge ends, in this order
of priority:

=====  ======================================================  ====================================
row    condition                                               at the edge
=====  ======================================================  ====================================
1      S = RUN and ``rom_we`` = 1                              *abort* (`Program loads`_), then
                                                               *start* on the same edge
2      S = RUN and WV = 1, ADDR = LAST                         *pass end*: the word enters C; then
                                                               CONT = 1 and G = 0: *start*;
                                                               CONT = 1 and G > 0: S := GAP,
                                                               GC := G; CONT = 0: S := IDLE
3      S = RUN and WV = 1, ADDR /= LAST                        the word enters C; ADDR := ADDR + 1
4      S = GAP and CONT = 0                                    S := IDLE
5      S = GAP, a slot end, GC = 1                             *start*
6      S = GAP, a slot end, GC > 1                             GC := GC - 1
7      S = IDLE and (CONT = 1, or a CTRL write with            *start*
       SINGLE = 1 in this clock)
=====  ======================================================  ====================================

* *start*: if RANGE_ERR = 1, S := IDLE (no pass starts); otherwise S :=
  RUN, ADDR := START, LAST := END (the register values in this clock).
* A *slot end* is an edge ending a clock with T = Q4 and ``core_running`` =
  1: each instruction slot that the core completes while running.
* CONT and G are the register values in the clock; a CTRL write that sets
  CONT makes row 7 act at the edge after the write; a SINGLE write makes it
  act at the write's own edge. SINGLE in a clock with S = RUN or GAP, or with
  RANGE_ERR = 1, is ignored (not remembered).
* A write to START, END or GAP changes no pass in progress: START and END are
  taken at the next *start*, G at the next pass end.
* With S = RUN the stolen reads take the word at ADDR (`The stolen read`_);
  with S = IDLE or GAP there is no stolen read.

The word register
-----------------

At the edge ending a clean read's second clock: the word register := the
``mem_data`` of that clock, WV := 1. At every other edge WV := 0. So WV is
1 for exactly one clock, the clock after the sample (a Q1, or a halted clock
if the core stopped at that boundary), and rows 1..3 use it in that clock.
S stays RUN through both clocks of a read (rows 1 and 2 cannot act in them),
so WV = 1 only with S = RUN.
The stolen read's second clock is never the clock with WV = 1, and the next
read begins two clocks later, so ADDR is stable across both clocks of every
read.

CRC and the end stage
---------------------

The word *enters C* at rows 2 and 3: C := step(C, {2'b00, word} XOR M),
where step folds 16 bits, least significant first, into the reflected
register (`Signature`_), and M is 0x0001 if SELFTEST is armed in that clock
and 0 otherwise. At row 1 the word is dropped: it never enters C.

At a pass end (row 2) END_STAGE := 1, and C holds the completed register
for one clock. At the edge ending the clock with END_STAGE = 1 (the
*result edge*), with F = C XOR 0xFFFFFFFF:

* RESULT := F; PASS_COUNT := PASS_COUNT + 1 (16 bits, wrapping from 0xFFFF
  to 0); DONE := 1;
* if LEARN is armed in that clock: REF := F and LEARN := 0, with no compare
  (a REF byte write in that same clock is overridden: all of REF takes F);
  otherwise, if F /= REF (REF of that clock): MISMATCH := 1;
* C := 0xFFFFFFFF; END_STAGE := 0;
* ``pass_done`` = 1 in the clock after the result edge, and only then.

C is also set to 0xFFFFFFFF by an abort. Each pass therefore starts from
0xFFFFFFFF: the next pass's first word enters C at least four clocks after
the result edge.

Timing of the last word of a pass, from the edge *e* that samples it (the
end of the last slot's Q4):

===========  ===================================================================
edge         effect
===========  ===================================================================
e            word register := ``mem_data``, WV := 1
e + 1        the word enters C; END_STAGE := 1; S by row 2 (a gap-0 continuous
             pass starts here, and reads START in the next slot)
e + 2        RESULT, PASS_COUNT, DONE, REF (LEARN) or MISMATCH, ``crc_error``;
             C := 0xFFFFFFFF
clock e + 2  ``pass_done`` = 1; the register port reads the new values
===========  ===================================================================

BUSY is 1 from the clock after a *start* until the result edge, so a program
that waits for BUSY = 0 after a single pass reads the new RESULT.

Single and continuous passes
----------------------------

* Single: a CTRL write with SINGLE = 1, while S = IDLE and RANGE_ERR = 0,
  starts one pass at that write's edge. At its end S returns to IDLE.
* Continuous: with CONT = 1 a pass starts whenever S = IDLE and RANGE_ERR =
  0 (row 7), and each pass end starts the next one, after G slots.
* The gap G counts slot ends while S = GAP: G = 0 means the slot after the
  one that read END reads START; G = g means g slots without a stolen read
  between them. Slots in which the core is halted are not counted.
* Clearing CONT lets a running pass complete, then S goes to IDLE; in a gap
  it ends the gap at once (row 4).

Throughput: with the core running, one word per slot. A pass of N = END -
START + 1 words takes N slots, 4 N clocks; with CONT = 1 and a core that
runs without halting, ``pass_done`` pulses every 4 (N + G) clocks. A full
pass of 2,048 words with G = 0 takes 8,192 clocks.

LEARN and LOCK
--------------

* LEARN (CTRL write with bit 2 = 1, LOCK = 0) arms learning; the next pass to
  reach its result edge, whether it started before or after the write,
  stores its result in REF instead of being compared. An aborted pass does
  not complete: LEARN stays armed for the next one. A LEARN write in the
  clock with END_STAGE = 1 applies to the pass after.
* LOCK (CTRL write with bit 7 = 1) sets LOCK at the write's edge until
  reset. From the clock after that edge REF, START, END, GAP and CONT ignore
  writes, a LEARN write is ignored, a LEARN still armed is dropped at that
  same edge (a result edge at that edge still learns; a CTRL write with both
  LEARN and LOCK leaves LEARN disarmed), and ERROR can no longer be cleared.
  SINGLE and SELFTEST still act while locked.

Program loads
=============

Every clock with ``rom_we`` = 1 sets MODIFIED, whatever the state. With S =
RUN it also aborts the pass at the edge ending that clock:

* the word register's word, if WV = 1, is dropped; C := 0xFFFFFFFF; WV := 0;
* no result, no PASS_COUNT, no DONE, no compare, no ``pass_done``;
* then *start*: the pass begins again at START with LAST := END (or S :=
  IDLE if RANGE_ERR = 1 in that clock). This holds for a single pass too: a
  single pass restarts until one completes.

A pass that has reached its pass end (row 2) is not aborted: its result edge
follows. A ``rom_we`` in S = IDLE or GAP sets only MODIFIED. With LOCK = 1
each clock with ``rom_we`` = 1 also sets WRITE_LOCKED (`Errors`_).

The sequencer drives ``rom_we`` only while halted, so a pass is always
paused when a load aborts it; since SELECT is 0 in every clock with
``rom_we`` = 1, no stolen read ever overlaps a write.

Errors
======

=====  ============  ============================================================
bit    cause         set at the edge ending a clock with
=====  ============  ============================================================
0      MISMATCH      END_STAGE = 1, LEARN not armed and F /= REF
1      WRITE_LOCKED  ``rom_we`` = 1 and LOCK = 1
=====  ============  ============================================================

ERROR keeps every cause that was set. ``crc_error`` is a flop loaded with
(the next ERROR) /= 0, so it changes at the same edges as ERROR and equals
ERROR /= 0 in every clock.

Clearing: a write to ERROR with LOCK = 0 in its clock clears the causes
written as 1 (a cause set at that edge stays set). While LOCK = 1 ERROR
ignores writes: a locked scrubber's error is cleared only by reset, so a
program cannot hide it from the safe-state driver.

Self-test inversion
===================

A CTRL write with SELFTEST = 1 arms a one-shot inversion. The next word
that enters C (row 2 or 3) after the arming edge enters with bit 0
inverted, and the inversion disarms at that edge. A SELFTEST write in a
clock at whose edge a word enters applies to the next word. A word dropped by an
abort does not use the inversion. The pass that holds the inverted word
completes with a result that differs from the memory's CRC (any single-bit
change changes a CRC-32), so, compared with a REF that matches the memory,
it sets MISMATCH and ``crc_error``: the compare and the error path are
proved without touching the memory. RESULT shows the inverted pass's CRC
(for the check values above: 0xC363980A instead of 0x0FC99894), and the
next pass is clean again.

* In a learning pass the inverted result is stored in REF, and the following
  clean passes mismatch; arm SELFTEST after LEARN has completed.
* With LOCK = 1 the mismatch cannot be cleared before reset; a self-test in
  the field is therefore a test of the whole chain to the safe state. A
  program that wants to resume without a reset runs the self-test before LOCK
  and clears ERROR.

Range error
===========

RANGE_ERR = (START > END), from the registers in each clock. While it is 1
no pass starts: a *start* leaves S = IDLE, and a SINGLE write is ignored.
With CONT = 1 passes begin once the range is valid again (row 7). A pass in
progress keeps its START and LAST whatever is written meanwhile. START =
END is a one-word pass. Every 11-bit value is a word address of the
2048-word memory, so no other range check exists.

Reset
=====

``rst_n`` low asserts the internal reset at the 1st ``clk`` edge after the
fall (the 2nd if the setup and hold window of the 1st catches the fall), and
every flop takes its reset value at the next edge, so SELECT (the shim is
then a wire and a multiplexer set to the sequencer), ``crc_error`` and
``pass_done`` are 0 from the 2nd edge after ``rst_n`` falls (the 3rd). Up to
that edge the block runs on, and the memory pins follow the select rule in
every clock: a stolen read with a clock before that edge reads in that
clock, and a word that it samples is lost with the pass. The internal reset
is released at the second ``clk`` edge after ``rst_n`` rises.

Reset values: the register table above; CONT, LEARN, SELFTEST, LOCK,
DONE, MODIFIED and ERROR 0; RESULT and PASS_COUNT 0 with their latches; S =
IDLE, ADDR, LAST and GC 0, C = 0xFFFFFFFF, WV and END_STAGE 0; T = NONE, R
= 0, FIRST_OK = 0. A pass in progress at reset is lost. The first stolen
read after reset is in the third clock of the first slot whose Q1 the
tracker sees after the release, once a pass has been started.

A reset of the sequencer alone (its ``rst_n``, or RESET_CORE) is seen only as
``core_running`` = 0: the pass pauses, a word in its second clock is cut, and
the shim's registers are kept.

Checkers and formal
===================

``overseer_rom_scrub_checker`` (bound to ``overseer_rom_scrub``), the
checkers bound to ``rom_scrub_slot``, ``rom_scrub_pass``, ``rom_scrub_crc``
and ``rom_scrub_regs``, and the register port checker assert, among others:

* the select rule: SELECT = 0 in every clock with ``rom_re``, ``rom_we``
  or R = 1 or ``core_running`` = 0, and in every clock after an edge in
  reset; ``mem_addr`` = ``rom_addr`` and ``mem_re`` = ``rom_re`` in those
  clocks; ``mem_addr`` and ``mem_re`` do not change while ``rom_addr``,
  ``rom_re``, ``rom_we`` and ``core_running`` hold between two edges, a fall
  of ``rst_n`` included;
  ``mem_we`` = ``rom_we``, ``mem_wdata`` = ``rom_wdata`` and ``rom_data`` =
  ``mem_data`` in every clock;
* the stolen read: ``mem_re`` = 1 from the shim only with T = Q3; its second
  clock keeps its address;
* the cut-word rule: a word enters C only at the edge after a clean read,
  with the ``mem_data`` of that read's second clock (bit 0 inverted only by
  an armed self-test), and never at an abort;
* the pass state: ADDR <= LAST in S = RUN, WV = 1 only in S = RUN,
  C = 0xFFFFFFFF outside a pass (S /= RUN and END_STAGE = 0), END_STAGE and
  ``pass_done`` one clock each, GC >= 1 in S = GAP;
* the registers: ``crc_error`` = (ERROR /= 0); LOCK never falls; REF, START,
  END, GAP and CONT unchanged while locked except REF by a learn at the
  locking edge; ERROR never cleared while locked.

SymbiYosys proves on ``overseer_rom_scrub`` itself, with every input free
after an initial reset (``formal/rom_scrub``), that SELECT is never 1 in a
fetch clock (``rom_re`` = 1) or in the clock after it, that no memory pin
leaves the sequencer's value in such a clock, and that a cut word never
enters C (``rom_scrub_select.sby``, ``rom_scrub_cut.sby``); and that LOCK
never falls, freezes REF, START, END, GAP and CONT, and keeps ERROR, with
``crc_error`` = (ERROR /= 0) (``rom_scrub_lock.sby``). All three are
k-induction proofs. A multiclock proof with ``clk`` and ``rst_n`` free in
every step (``rom_scrub_edges.sby``) shows that ``mem_addr`` and ``mem_re``
change only at a ``clk`` edge or with a sequencer-side input. Each proven property is also a concurrent assertion in
the bound checkers.

Tests (from this chapter)
=========================

On a model written from this chapter, with an asynchronous and a
synchronous memory: passes compared with ``binascii.crc32`` of the image;
the pins checked clock by clock against the select rule; RESET_CORE in each
phase, HALT, STEP, a fault and RUN right after a halt, with the cut words
re-read; PROG_WRITE aborting a pass (MODIFIED, restart at START) and
WRITE_LOCKED; LEARN, LOCK, single and continuous passes with gaps 0, 1 and
more; the self-test; RANGE_ERR; atomic reads of RESULT and PASS_COUNT;
reset in operation, ``rst_n`` falling in the Q2 before a stolen read and
inside both its clocks, with the memory pins checked to move only at edges
and to follow the select rule up to the edge at which the reset is taken;
throughput, measured.

Known issues
============

* ``make pnr BLOCK=rom_scrub`` checks the shim's own paths against a
  tighter budget than this chapter's: 0.125 P each way
  (``flow/rom_scrub/constraint.sdc``); the layout meets it with 3.033 ns
  (slow corner) from the sequencer-side pins to the memory pins and 0.693 ns
  back. The sequencer's own layout still constrains its program-memory
  outputs at 0.75 P (a quarter period outside), not at the 0.5 P that this
  chapter's budget needs in front of the shim; they come from registers
  through one multiplexer, but no layout checks that figure.
* Hold at the edge that ends Q2 (and Q4) rests on the shim's clock-to-output
  and the memory's output hold time, since the shim changes ``mem_addr``
  right after the sequencer's sampling edge; no layout of the pair checks it.
* No word is read while the core is halted: a debugger session, a fault or a
  boot strap that keeps the core halted leaves the memory unchecked, and a
  pass progresses only with a running core (one word per completed slot).
* A word corrupted just after the pass read it is found only at the end of
  the next pass: up to 2 x 4 x (N + G) clocks of running core (16,384 clocks,
  0.44 ms, for the whole memory with G = 0), plus any halted time.
* The compare is made once per pass: neither the address of a bad word nor
  the pass that failed is recorded. Only START..END is checked.
* The check covers the memory and its pins up to the shim, not the
  ``rom_data`` path from the shim to the sequencer.
* REF is 0 after reset: a pass started before REF is written or learned
  mismatches and latches ERROR.
* PASS_COUNT wraps after 65,536 passes (14.6 s of continuous full passes with
  G = 0). GAP is at most 65,535 slots (7.1 ms at 9.216 MIPS); longer pauses
  need single passes started by a program.
* START, END, GAP and REF are written one byte at a time: a pass that starts
  between the two byte writes of START or END takes a mixed value, and a
  START > END between them refuses a SINGLE. Write the range with CONT = 0
  while S = IDLE.
* A self-test in a learning pass stores a wrong REF; a self-test while
  locked latches ERROR until reset (`Self-test inversion`_).
* The slot tracker relies on the sequencer's fetch pattern (``rom_re`` in Q1
  only, four clocks a slot, ``core_running`` registered on ``clk``); another
  master on these pins gets no stolen reads in clocks that do not fit it,
  but the select rule still holds.
* The proofs show the select rule, the cut-word rule and LOCK/ERROR on the
  block with every input free; the CRC value itself is checked by
  simulation only, against ``binascii.crc32``.
* In the unit benches' PASS_COUNT wrap run the harness plays the core and
  the model is not stepped: only PASS_COUNT, the ``pass_done`` count and the
  RESULT low byte are checked there.
* Simulation checks neither the timing budget nor the hold at the edges
  that end Q2 and Q4.
* The running CRC register is loaded on each change or in reset with the
  reset value in front of D, which maps it to enable flops: written as a
  reset over its loads it became plain flops on sky130hd, and one bit stayed
  X after reset in the gate-level simulation (``make gls``). The block's other
  flops still have their reset and hold in the next-state gates; a reset-only
  gate-level run with every input unknown found none of them unknown, but a
  later synthesis can map one differently, and only the flop probe of
  ``make gls`` would catch it.
* ``rom_we`` and ``rom_re`` at times the sequencer never drives them are
  reached only by the random bench's disturbed pins.
* In the system bench (``scrub_system_*``) the IRQ pins are tied low, so no
  interrupt entry meets a stolen read; only the program sets REF and LEARN;
  LOCK, SELFTEST, SINGLE, RANGE_ERR and WRITE_LOCKED run in the unit benches
  only; only ``RAM_BANKS`` 2 and ``BAUD_DIV`` 5 are run.
