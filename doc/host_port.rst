=========
Host port
=========

The UART maintenance port carries a framed, CRC-checked request/response
protocol. A request is executed only after the whole frame is buffered and
every check has passed, so a bad frame has no effect at all.

::

   uart_rxd -> uart_rx -> frame_rx -> cmd_exec -> frame_tx -> uart_tx -> uart_txd
               (bytes,    (frames,    (rules,     (CRC)       (8N1)
                errors)    CRC, NAK)   execution)
                  ^            ^                                ^
                  +------------+------- baud_gen tick ----------+

Baud generator
==============

``baud_gen`` raises ``tick`` for one clock every ``BAUD_DIV`` clocks, free
running from reset: ``tick`` is high in clocks k x ``BAUD_DIV`` after ``rst``
falls (k >= 1). Receiver, transmitter and the timers of ``frame_rx`` share
it. One bit time is 16 ticks (``OversampleRate``). At ``BAUD_DIV`` = 20 and
36.864 MHz: tick every 542.5 ns, bit 8.68 us, 115200 baud.

Receiver (uart_rx)
==================

8N1: start bit, 8 data bits LSB first, stop bit. The pin passes a ``sync_2ff``
(reset value 1, idle) inside ``uart_rx``; the line is then sampled at every
tick. A short pre-filter is allowed only if it shifts the sampling point by
no more than 1/16 bit.

Sampling and vote
-----------------

::

   line      ~~~~~~~\_______________ start bit _______________/~~~~ data bit 0 ~~~~
   tick         |   |   |   |   |   |   |   |   |   |   |   |   |   |   |   |   |
   sample           0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15   0
   vote                                 [=========== 5 .. 11 ==========]
                                        7 samples, >= 4 equal values decide

* Start detection: the first tick at which the line reads 0 after a tick at
  which it read 1. That tick is sample 0 of the start bit.
* Bit n (0 = start, 1..8 = data bit n-1, 9 = stop) spans samples 16n ..
  16n+15 counted from detection; its value is the majority of samples 16n+5 ..
  16n+11 (``VoteFirstSample`` .. ``VoteLastSample``, ``VoteWindow`` = 7,
  ``VoteThreshold`` = 4). Sample 8 is mid-bit; detection is at most one tick
  late.
* An isolated glitch of up to 3/16 bit changes at most 3 of the 7 samples and
  cannot change a vote.
* Tolerance: host and block baud rates may differ by up to +/-2 %; the window
  then drifts by at most 3.2 samples by the stop bit and stays inside it.
* Hunting for the next start resumes right after stop sample 11, so a faster
  sender's next start bit is not detected late. It resumes as if the line had
  last been sampled high (the stop bit voted 1): a low level at the first
  hunting tick is a falling edge. So a glitch at the end of a stop bit that
  runs into the next start bit cannot hide that start's edge. The same holds
  after start sample 11 of a false start (the start voted 1): hunting resumes
  at once, again as if the line had last been sampled high.
* Restart: a start bit cannot hold 4 consecutive high samples (one more than
  the longest isolated glitch). A falling edge after such a run, up to and
  including start sample 11, shows that the first edge was a glitch on the idle line: that
  edge is dropped and the new one becomes sample 0, so the character is not
  sampled up to half a bit early.

Outcomes
--------

==============  ===================================  ==================================
outcome         condition                            beat on ``uart_rx_if``
==============  ===================================  ==================================
character       start voted 0, stop voted 1          ``data``
false start     start voted 1                        none; back to idle at sample 11
framing error   stop voted 0, not a break            ``framing_error`` = 1, no data
break           start, all 8 data bits and stop      ``line_break`` = 1, no data
                voted 0 (the line stayed low)
overrun         a character or error completes       the waiting beat stays; the new one
                while the previous beat is not       is lost; the next delivered beat has
                taken                                ``overrun`` = 1
==============  ===================================  ==================================

* A beat is offered from the clock after the tick of stop sample 11 and held
  until ``ready`` (valid/ready; data holds).
* After a framing error or a break the receiver waits for the line to be high
  before it re-arms: 8 consecutive high samples (1/2 bit) re-arm it, so a
  high pulse of up to 3/16 bit does not.
* ``line_active`` = 1 from start detection to the end of the stop bit
  (sample 15), through a false start until sample 11, and while waiting to
  re-arm.
* Out of reset the receiver needs a high-to-low transition: a reset in the
  middle of a character makes at most one garbled byte or line error, and the
  receiver is back in step at the next idle-to-start edge. ``uart_rxd`` must
  be high for the first ``BAUD_DIV`` clocks after ``rst`` falls.
* ``frame_rx`` takes every beat in the clock it is offered, so overrun does
  not occur inside the block; the flag exists for the unit and its tests.

Transmitter (uart_tx)
=====================

8N1 from ``byte_stream_if``: start bit, 8 data bits LSB first, stop bit, each
16 ticks, starting at a tick. A byte waiting at the end of a stop bit starts
at once (no idle between characters). The line is 1 in reset and when idle.
``uart_txd`` is a flop loaded at the edge that ends a tick clock.

Frame format
============

::

   request  :  A5 | CMD    | SEQ | LEN | PAYLOAD[LEN] | CRC_HI | CRC_LO
   response :  5A | STATUS | SEQ | LEN | PAYLOAD[LEN] | CRC_HI | CRC_LO
                   \_________ CRC covers ____________/

* ``SofRequest`` = 0xA5, ``SofResponse`` = 0x5A. Multi-byte fields are
  big-endian.
* SEQ is chosen by the host and echoed in the response.
* ``MaxPayload`` = 34 bytes in a request, ``MaxResponsePayload`` = 32 in a
  response. A NAK has LEN 0.
* Strictly request/response: the host sends one frame and waits for its
  response. It uses a new SEQ for every new command and resends the same frame
  only as a retransmission.

CRC
===

CRC-16/CCITT: polynomial 0x1021 (``CrcPoly``), initial value 0xFFFF
(``CrcInit``), MSB first, no reflection, no final XOR, over CMD..PAYLOAD
(STATUS..PAYLOAD in a response); transmitted CRC_HI first. It equals Python's
``binascii.crc_hqx(data, 0xFFFF)``::

   crc = 0xFFFF
   for each byte:
       crc ^= byte << 8
       repeat 8:  crc = ((crc << 1) ^ 0x1021) & 0xFFFF  if crc & 0x8000
                  else (crc << 1) & 0xFFFF

Check value: CRC of the ASCII string ``123456789`` = 0x29B1.

``crc16`` is a leaf with plain ports, one byte a clock:

============  ===  ==================================================================
port          dir  meaning
============  ===  ==================================================================
``clear``     in   ``crc_out`` = 0xFFFF from the next clock (wins over ``enable``)
``enable``    in   fold ``data_in`` into the CRC; the new value shows in the next clock
``data_in``   in   byte, 8 bits
``crc_out``   out  registered CRC; holds while neither ``clear`` nor ``enable``
============  ===  ==================================================================

Worked example (INFO, SEQ 0x07, core halted, ``RAM_BANKS`` = 2)::

   request CRC over 01 07 00:   after 01 -> F1D1, after 07 -> 5ED9, after 00 -> 623B
   request  frame:  A5 01 07 00 62 3B
   response CRC over 00 07 06 4F 53 01 00 02 02  -> 1A28
   response frame:  5A 00 07 06 4F 53 01 00 02 02 1A 28

More frames, computed the same way:

=======================================  =================================
frame                                    bytes
=======================================  =================================
MMIO_WRITE SEQ 0x10, register 22 = 0x5A  A5 31 10 02 16 5A 90 1E
its ACK                                  5A 00 10 00 CF EF
its NAK ``NakMmioLost``                  5A 0B 10 00 3F 1E
NAK ``NakBadCrc`` for SEQ 0x10           5A 01 10 00 F8 DF
NAK ``NakFramingError`` (SEQ 0)          5A 02 00 00 A2 FC
=======================================  =================================

Frame receiver (frame_rx)
=========================

::

          A5          any       any       LEN = 0
   HUNT -------> CMD -----> SEQ -----> LEN ---------------------> CRC_HI -> CRC_LO -> checks
    ^ ^ other                           |  LEN > 0                 ^                   |
    | | bytes                           +--> PAYLOAD (LEN bytes) --+                   |
    | | ignored                                                                         |
    | +---------------------------- descriptor on cmd_if ------------------------------+
    |
    +-- DISCARD <-- framing error, break (any state) or inter-byte timeout (in a frame):
        discard until idle for IdleGapBits, then hand over one NAK with SEQ 0

* In HUNT only 0xA5 starts a frame; other bytes are ignored. Inside a frame
  0xA5 is data.
* A payload longer than ``MaxPayload`` (LEN > 34) is counted and included in
  the CRC but not stored.
* Check order at the end of a frame: (1) CRC -> ``NakBadCrc``; (2) command
  known -> ``NakUnknownCommand``; (3) LEN legal for the command ->
  ``NakBadLength``. These NAKs carry the received SEQ.
* Inter-byte timeout: in an unfinished frame (from SOF to CRC_HI), more than
  ``InterByteTimeoutBits`` = 30 bit times (480 ticks) from one byte's beat
  without another beat -> ``NakTimeout``. Back-to-back bytes are 10 bit times
  apart, so the host may leave about 20 idle bit times between characters.
* Idle gap: after a framing error, break or timeout, every beat is discarded
  until ``uart_rx`` has been idle (``line_active`` = 0 and no beat) for
  ``IdleGapBits`` = 20 bit times (320 ticks), counted from the error; the
  count restarts on any beat or while ``line_active`` = 1. Then one NAK goes
  out, with SEQ 0 and the code of the first error of the episode.
* An ``overrun`` beat inside a frame is an ordinary byte (a byte was lost, so
  the frame ends in a bad CRC or a timeout).
* Hand-over: ``cmd_if.valid`` for one clock, the clock after the CRC_LO beat
  (frame or frame-level NAK) or the clock after the idle gap ends (line-error
  NAK). If ``cmd_exec`` is not ready in that clock the descriptor is dropped.
  ``frame_rx`` is back in HUNT at once.

.. _payload-ownership:

Payload ownership
-----------------

The payload buffer of ``frame_rx`` has one owner at a time; the ownership
does not rest on character timing.

* ``cmd_exec`` takes the descriptor's header fields (error, command, SEQ,
  LEN, CRC) into its own registers in the ``valid`` clock. It owns the
  payload buffer from the ``valid`` clock of a descriptor it takes, and
  raises ``cmd_if.payload_hold`` from the next clock for as long as it still
  reads the payload (argument checks, REG_WRITE data, PROG_WRITE words).
  ``frame_rx`` owns the buffer whenever ``payload_hold`` is 0 and no
  descriptor is being handed over.
* While ``payload_hold`` is 1, ``frame_rx`` writes nothing into the buffer.
  A payload byte of a new frame that arrives then is counted and folded
  into the CRC, but not stored, and that frame, if it passes the frame
  checks (CRC, command, length), is answered ``NakBusy``: it arrived while
  the block was still executing the previous one. A frame that fails them
  gets that NAK, as in the overall check order. At every
  legal ``BAUD_DIV`` the first payload byte of the next frame comes at least
  four characters (2,560 clocks) after the hand-over, far later than the
  hold (at most about 40 clocks), so the host never sees this.
* A bound assertion checks that no payload byte changes while held.

Commands
========

``cmd_exec`` checks, in order, the argument and then the core state, before
any effect; then executes and answers on ``rsp_if``. Legal LEN per command as
listed (any other LEN is ``NakBadLength``).

Timing: HALT is decoded in the clock of ``cmd_if.valid`` and ``halt_req``
follows in the next clock. Every other command has its arguments checked in
the 1st clock after ``cmd_if.valid`` and the core state in the 2nd, and acts
from the 3rd: ``run_req``, ``step_req``, ``reset_req`` and the MMIO write
strobe are high in the 3rd clock, so a RUN's first Q1 comes in the 4th.
PROG_WRITE drives one word a clock, strobes back to back (`Host load
(PROG_WRITE)`_); it reads the words from the frame receiver's payload buffer,
which it holds meanwhile (`Payload ownership`_).

====  ==============  ===========  ======================================  =================================  ====================
CMD   name            LEN          request payload                         ACK payload                        refused with
====  ==============  ===========  ======================================  =================================  ====================
0x01  INFO            0            \-                                      4F 53 01 00 RAM_BANKS state (6)    \-
0x02  HALT            0            \-                                      PC_hi PC_lo, once halted (2)       \-
0x03  RUN             0            \-                                      \- (0)                             CoreFaulted
0x04  STEP            0            \-                                      PC_hi PC_lo after the step (2)     CoreFaulted,
                                                                                                              CoreRunning
0x05  RESET_CORE      0            \-                                      \- (0)                             \-
0x06  STATUS          0            \-                                      state fault_code fault_pc_hi       \-
                                                                           fault_pc_lo pc_hi pc_lo
                                                                           halt_cause (7)
0x10  REG_READ        3            addr_hi addr_lo count (1..32)           count bytes                        BadArgument,
                                                                                                              RamParity
0x11  REG_WRITE       3            addr_hi addr_lo data                    \- (0)                             BadArgument,
                                                                                                              CoreRunning
0x20  PROG_WRITE      4..34 even   addr_hi addr_lo, N words hi lo          \- (0)                             BadArgument,
                                   (N = (LEN-2)/2, 1..16)                                                     CoreRunning
0x21  PROG_READ       3            addr_hi addr_lo count (1..16)           2 x count bytes, hi then lo        BadArgument,
                                                                                                              CoreRunning
0x30  MMIO_READ       1            index (22..31)                          value (1)                          BadArgument
0x31  MMIO_WRITE      2            index (22..31) data                     \- (0)                             BadArgument,
                                                                                                              MmioLost
====  ==============  ===========  ======================================  =================================  ====================

Package names: ``CmdInfo`` .. ``CmdMmioWrite``; ``LenNone``, ``LenRegRead``,
``LenRegWrite``, ``LenProgWriteMin``/``Max``, ``LenProgRead``,
``LenMmioRead``, ``LenMmioWrite``; ``InfoId0`` = 0x4F, ``InfoId1`` = 0x53,
``VersionMajor`` = 1, ``VersionMinor`` = 0.

State byte (INFO, STATUS): bit 0 running, bit 1 halted, bit 2 faulted, bit 3
in interrupt (INT_EN = 0); bits 7..4 are 0 (``StateRunning`` ..
``StateInInterrupt``). PC is the PC of the next instruction; fault PC and
fault code are 0 when no fault is latched. ``halt_cause`` is the halt-cause
register (``halt_cause_e``, `Halt cause`_), 0..7.

Rules per command:

* HALT: ACK as soon as the core is halted, at once if already halted or
  faulted. The PC is the halted PC (the faulting PC if faulted).
* RUN: resumes a halted core; already running: no change, ACK.
* STEP: one instruction (plus an interrupt entry due at its end); the ACK
  carries the PC after it, also when that instruction faulted (STATUS then
  shows the fault).
* RESET_CORE: any time, ACK after the reset.
* REG_READ: every address addr .. addr+count-1 must be valid
  (`Debug address map`_) and count 1..32, else ``NakBadArgument``.
  Allowed while running. Core registers (0x1000 ..): all ``count`` bytes are
  sampled in one clock from ``reg_view``, one state between two
  instructions, so related registers (PCL and PCH, W and FSR) never tear.
  RAM bytes are read one a free phase and may come from different
  instructions while the core runs. A RAM byte with bad parity
  (`Data RAM parity`_) makes the whole read ``NakRamParity``: no byte is
  returned. RAM reads wait for the end of the RAM initialization.
* REG_WRITE: invalid address, read-only register, or a value out of the
  register's range -> ``NakBadArgument``; running -> ``NakCoreRunning``.
* PROG_WRITE: addr + N > 2048 or any word > 0x3FFF -> ``NakBadArgument``;
  running -> ``NakCoreRunning``. One write strobe per word (`Four-phase cycle`_).
* PROG_READ: count 1..16 and addr + count <= 2048, else ``NakBadArgument``;
  running -> ``NakCoreRunning``.
* MMIO_READ, MMIO_WRITE: any time. MMIO_WRITE that loses to a same-clock CPU
  write of the same register -> ``NakMmioLost``; the host's value was not
  written (the host may send the frame again).

.. _debug-address-map:

Debug address map
=================

REG_READ and REG_WRITE address a 16-bit debug space.

================================  ==============  ============  =========================
address                           register        reads as      REG_WRITE accepts
================================  ==============  ============  =========================
0x0000 .. RAM_BANKS x 128 - 1     data RAM        {bank, row}   0x00..0xFF
0x1000 (``DbgRegW``)              W               0x00..0xFF    0x00..0xFF
0x1001 (``DbgRegStatus``)         STATUS          bit 6 = 0     0x00..0xFF, bit 6 ignored
0x1002 (``DbgRegBank``)           BANK            0..0x1F       0..0x1F
0x1003 (``DbgRegFsr``)            FSR             0x00..0xFF    0x00..0xFF
0x1004 (``DbgRegIntcon``)         INTCON          0x00..0xFF    0x00..0xFF
0x1005 (``DbgRegPcl``)            PC[7:0]         next PC, low  0x00..0xFF
0x1006 (``DbgRegPch``)            PC[10:8]        0..7          0..7
0x1007 (``DbgRegSp``)             SP              0..8          0..8
0x1008 (``DbgRegIntRegL``)        IntReg[7:0]     0x00..0xFF    0x00..0xFF
0x1009 (``DbgRegIntRegH``)        IntReg[10:8]    0..7          0..7
0x100A (``DbgRegIntEn``)          INT_EN          0, 1          0, 1
0x100B (``DbgRegFaultCode``)      fault code      0..6          read only
0x100C (``DbgRegFaultPcL``)       fault PC[7:0]   0x00..0xFF    read only
0x100D (``DbgRegFaultPcH``)       fault PC[10:8]  0..7          read only
0x100E (``DbgRegHaltCause``)      halt cause      0..7          read only
0x100F (``DbgRegParityInject``)   parity arm      0, 1          0, 1 (1 arms, 0 disarms)
0x1010 + 2i, i = 0..7             stack i         low byte      0x00..0xFF
0x1011 + 2i, i = 0..7             stack i         high, 0..7    0..7
0x1020 (``DbgRegBp0L``)           bp0[7:0]        0x00..0xFF    0x00..0xFF
0x1021 (``DbgRegBp0H``)           bp0[10:8]       0..7          0..7
0x1022 (``DbgRegBp1L``)           bp1[7:0]        0x00..0xFF    0x00..0xFF
0x1023 (``DbgRegBp1H``)           bp1[10:8]       0..7          0..7
0x1024 (``DbgRegBpEnable``)       enables         0..3          0..3 (bit i: breakpoint i)
================================  ==============  ============  =========================

``DbgRegBase`` = 0x1000, ``DbgRegStackFirst`` = 0x10, ``DbgRegStackLast`` =
0x1F, ``DbgRegLast`` = 0x24, ``DbgRegCount`` = 37. Every other address
(RAM_BANKS x 128 .. 0x0FFF, 0x1025 .. 0xFFFF) is invalid. PCL/PCH here are
the PC of the next instruction, not the PC+1 seen by the SFRs. The SP write
does not change stack entries. A REG_WRITE to a RAM address stores good
parity, or inverted parity once after ``DbgRegParityInject`` was armed
(`Data RAM parity`_).

Response status codes
=====================

=====  =======================  ==================================================  =========
value  name                     cause                                               SEQ
=====  =======================  ==================================================  =========
0x00   ``StatusAck``            executed                                            received
0x01   ``NakBadCrc``            CRC mismatch                                        received
0x02   ``NakFramingError``      stop bit voted 0, in or outside a frame             0
0x03   ``NakBreak``             a break on the line, in or outside a frame          0
0x04   ``NakUnknownCommand``    CMD not in the command table                        received
0x05   ``NakBadLength``         LEN not legal for CMD (incl. LEN > 34)              received
0x06   ``NakBadArgument``       address, count, index, value or word out of range   received
0x07   ``NakCoreRunning``       REG_WRITE, PROG_WRITE, PROG_READ, STEP while        received
                                running
0x08   ``NakCoreFaulted``       RUN or STEP while faulted                           received
0x09   ``NakTimeout``           inter-byte timeout inside a frame                   0
0x0A   ``NakBusy``              a frame completed while a response was owed, or a   received
                                payload byte came while the buffer was held
0x0B   ``NakMmioLost``          MMIO_WRITE lost to a same-clock CPU write           received
0x0C   ``NakRamParity``         REG_READ met a RAM byte with bad parity             received
=====  =======================  ==================================================  =========

A NAK means the block's state is unchanged by the frame.

Error matrix
============

=================================  ==================  ==========================================  ==========================
cause                              detected in         response                                    state effect
=================================  ==================  ==========================================  ==========================
glitch up to 3/16 bit              uart_rx vote        none: byte received correctly               none
false start                        uart_rx             none                                        none
non-SOF byte outside a frame       frame_rx            none: ignored                               none
framing error                      uart_rx, frame_rx   ``NakFramingError`` after the idle gap      frame abandoned
break                              uart_rx, frame_rx   ``NakBreak`` after the idle gap             frame abandoned
inter-byte timeout                 frame_rx            ``NakTimeout`` after the idle gap           frame abandoned
overrun (not reachable)            uart_rx             none of its own: bad CRC or timeout         none
bad CRC                            frame_rx            ``NakBadCrc``                               none
unknown command                    frame_rx            ``NakUnknownCommand``                       none
bad length                         frame_rx            ``NakBadLength``                            none
frame while a response is owed     cmd_exec            ``NakBusy`` after the current response;     none
                                                       a second such frame: no response
retransmission                     cmd_exec            stored response, resent in full             not executed again
bad argument                       cmd_exec            ``NakBadArgument``                          none
core running                       cmd_exec            ``NakCoreRunning``                          none
core faulted                       cmd_exec            ``NakCoreFaulted``                          none
MMIO write lost to the CPU         mmio_regs,          ``NakMmioLost``                             host value not written
                                   cmd_exec
RAM parity error on a host read    seq_core, cmd_exec  ``NakRamParity``                            none
payload byte while the buffer is   frame_rx            ``NakBusy``                                 none
held
block reset in a frame             \-                  no response to the partial frame            block reset; last frame
                                                                                                   forgotten
=================================  ==================  ==========================================  ==========================

"none" in the state column: core registers, data RAM, program memory and MMIO
registers are as they were before the frame.

Overall check order
===================

1. Line: framing error, break, timeout (``uart_rx``, ``frame_rx``).
2. Frame: CRC, command, length (``frame_rx``).
3. Busy: a response still owed (``cmd_exec``). This applies to every
   descriptor, a frame-level NAK from steps 1 and 2 included: while a
   response is owed the answer is ``NakBusy`` (see `Busy`_).
4. Retransmission: same SEQ and CRC as the last frame executed with ACK.
5. Argument (``NakBadArgument``).
6. Core state (``NakCoreFaulted``, then ``NakCoreRunning``).
7. Execution (ACK, ``NakMmioLost`` or ``NakRamParity``).

Busy
====

A response is owed from the moment ``cmd_exec`` takes a descriptor until
``frame_tx`` has handed the last CRC byte to ``uart_tx`` (``rsp_if.idle`` = 1;
that byte is then still about one character time on the line). A descriptor
handed over while a response is owed (a frame or a frame-level NAK) is not
executed; it is answered ``NakBusy`` with its SEQ after the current response.
One busy NAK can be owed, from the moment it is noted until its last CRC
byte is handed to ``uart_tx``; a further descriptor completing in that time is
dropped without a response (a known limitation). Responses are never
interleaved.

Retransmission
==============

A well-formed frame (it passed the frame checks) whose SEQ and CRC equal those
of the last frame that ``cmd_exec`` executed with ACK is a retransmission: its
response was lost on the line. It is not executed again; the stored response
is resent in full (HALT and STEP with the stored PC). Reads (INFO, STATUS,
REG_READ, PROG_READ, MMIO_READ) simply run again. A NAKed frame is
not remembered, so sending it again executes it. A block reset forgets the
last frame.
