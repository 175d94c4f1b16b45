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
  line; for each companion block a clock-level model written from its chapter
  (``tests/model/<block>_model.py``), and ``binascii.crc32`` for the
  scrubber's CRC-32.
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
line. The read timing is an input of the run, not of the build: the plusarg
``+ROM_SYNC_READ=`` (default the parameter), which ``tests/run.py`` passes
from the bench's parameter and the benches check at their start. Clock period 27.126 ns (36.864 MHz); UART at 115200 baud with
``BAUD_DIV`` = 20 (bit = 320 clocks), or at the bench's ``BAUD_DIV`` (see
`Benches`_). Reachable inside the top: interfaces
``rx_bytes``, ``host_command``, ``response``, ``dbg``, ``core_fetch``,
``host_prog``, ``mmio_cpu``, ``mmio_host``, ``mmio_field``, and the units
``u_uart_rx``, ``u_frame_rx``, ``u_cmd_exec``, ``u_frame_tx``, ``u_uart_tx``,
``u_core``, ``u_mmio_regs``, ``u_prog_mem_port``, ``u_baud_gen``. Where an
interface signal is not reachable from cocotb, the matching port inside the
unit is used.

The system benches of the companion blocks add one level: ``tb_seq_bridge``
puts ``mmio_bridge`` on the MMIO registers and the field port of
``tb_overseer_seq`` (instance ``u_seq``, so the program memory is
``u_harness.u_seq.prog_mem``) and hands the bridge's target ports out.
``tb_system`` instantiates it with ``overseer_wdt`` on target 0 and, with
``SAFE_OUT`` = 1, ``overseer_safe_out`` on target 1; ``tb_icap_system`` with
``overseer_icap`` on target 0; ``tb_dualch_system`` with ``overseer_dualch``
on target 0, each ``pair_irq`` on the sequencer's ``irq`` pin of its number,
and ``overseer_safe_out`` on target 1, each ``pair_fault`` on the driver's
``fault_in`` of its number. Each top names a block's target port
``<block>_reg_addr``, ``_wdata``, ``_write``, ``_read`` and ``_rdata``, which
the shared Python helper of these benches watches. The system programs take
the bridge's read and write routines, and the watchdog's, from two files in
``tests/cases`` through the assembler's ``INCLUDE "file"`` (one level, no
include inside an included file).

``tb_scrub_system`` does not use ``tb_seq_bridge``: it holds the 2048 x 14
program memory itself (asynchronous, or synchronous taking its address at the
edge that ends a read-enable clock or at every edge, chosen at run time), so
that ``overseer_rom_scrub`` sits between the sequencer's program-memory pins
and the memory; ``mmio_bridge`` reaches the scrubber on target 0 and
``overseer_safe_out`` on target 1, whose ``fault_in[0]`` is ``crc_error``. It
binds ``scrub_fetch_monitor``, which asserts that the memory has the
sequencer's address and read enable in every fetch clock (``rom_re`` = 1 and
the clock after it), and that ``mem_we``, ``mem_wdata`` and ``rom_data`` are
wires in every clock.

The companion unit benches run on the block's flat top, except four:
``tb_mmio_bridge`` (the bridge on the sequencer's ``mmio_regs``, the target
read data driven by the bench), ``tb_bridge_reset_window`` (the same with the
bridge and ``mmio_regs`` each on a reset pin of its own), ``tb_rom_scrub`` (the scrubber between a
bench-driven sequencer side and a behavioural program memory, asynchronous or
synchronous; it can also play a running core itself for long runs) and
``tb_overseer_seq_lockstep`` (the lockstep pair with a program memory on the
master's bus and a glitch input on the receive line, as in
``tb_overseer_seq``).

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
                                synchronous ROM); BAUD_DIV    RAM-range, INDF and computed-jump programs
                                4, 20, 5 (no UART)
``core_random_banks2``, 16      ``tb_overseer_seq``           random streams, random IRQ edges, a closing fault
``core_irq_banks1``             ``tb_overseer_seq``           interrupts: IF timing, skip cases, RETFIE, INTCON
                                                              write window, clocks per instruction
``core_irq_halted_banks1``,     ``tb_overseer_seq``,          an IRQ edge at every clock from the halting
and ``_sync``                   RAM_BANKS 1, asynchronous     boundary to the write edge of the stepped or run
                                and synchronous ROM           slot against MOVWF, CLRF and BCF INTCON; a host
                                                              REG_WRITE of INTCON (earlier sets replaced, a set
                                                              at its edge kept); entry due at the write's
                                                              boundary; edges during the RAM initialization
                                                              (strap 0) set IF, cleared by a later slot's write
``core_control_banks2``         ``tb_overseer_seq``           halt, run, step, core reset in each phase; halt
                                                              on a skip; PCL racing a halt; faults; run and
                                                              step during the RAM initialization
``top_commands``                ``tb_overseer_seq``           every command and NAK cause with state read back;
                                BAUD_DIV 4                    retransmission; busy; reset in a frame
``top_halt_latency``            BAUD_DIV 20                   HALT frame latency (``test_halt_latency`` of
                                                              ``test_commands``)
``top_commands_banks16_sync``   RAM_BANKS 16, synchronous     random command sequences; every legal LEN
                                ROM, BAUD_DIV 5
``top_halt_banks16_sync``       RAM_BANKS 16, synchronous     halt latency in all four phases
                                ROM, BAUD_DIV 21
``top_irq_halted``, and         BAUD_DIV 20; RAM_BANKS 16,    an IRQ edge while halted, then STEP or RUN and HALT
``_banks16_sync``               synchronous ROM, BAUD_DIV 5   into MOVWF or CLRF INTCON: INTCON by REG_READ and
                                                              the value the program stores to MMIO 22
``top_races``                   BAUD_DIV 7                    MMIO CPU/host/field races over every alignment;
                                                              PCL and PCH writes racing a HALT frame
``top_reset_window``            BAUD_DIV 4; its own control   ``rst_n`` falling 1 ps after an edge of a PROG_WRITE
                                file makes the flops it       of four words at 0x123 (two edges before the first
                                deposits into writable        strobe edge, each word's, two after the last), 32
                                                              trials an edge; a flop whose D the fall changed
                                                              takes its new D at that edge or the next, a free
                                                              seeded choice per bit: the host's program-memory
                                                              address, data and strobe registers and the core's
                                                              halted flag when their unit's ``rst`` changed at
                                                              the fall, ``reset_sync``'s ``rst_q`` when its D
                                                              (``~release_meta``) did. Every program-memory write
                                                              after the fall is one word of the command at its
                                                              address, none after the 2nd edge after the fall;
                                                              the writes up to the fall are the control run's
                                                              (no fall), in order; the memory holds what the
                                                              pins wrote and no other change
``top_glitch_a`` .. ``d``       BAUD_DIV 20, ROM async (a,    250 glitched frames each on its own seed (glitch
                                c) and synchronous (b, d)     target)
``release_init_banks1``, 2, 16  RAM_BANKS 1, 2 (synchronous   RAM and stack entries zero after the block reset
                                ROM), 16; BAUD_DIV 4 (16: 5)  from random state (REG_READ of every byte and the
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
``review_probes``               RAM_BANKS 2, BAUD_DIV 5       the strap falling during the RAM initialization:
                                                              taken once, the core stays halted with halt cause
                                                              BOOT; a faulting INCF on a bad-parity byte keeps the
                                                              byte, its bad parity and the parity arm
==============================  ============================  ====================================================

``tests/run.py --list`` prints the set. The functional top-level benches
run at a small legal ``BAUD_DIV`` (4 to 7), as their UART frames take most
of the simulated time: 4 is a multiple of 4 as 20 is, 5 keeps the HALT frames
meeting every phase as 21 does, and 7 is coprime with the 4-, 16- and
20-clock CPU loops of the race sweeps as 21 is. The benches that measure a
figure the specification states at a ``BAUD_DIV`` run at it: the glitch
target and the halt latency at 20, the four-phase halt latency at 21. A bench
can run part of a test module (``tests``) and leave the rest to another
(``skip_tests``); the runner refuses a skipped test that no bench runs.
Benches with the same top, sources and elaboration parameters share one
build: the runner builds each such model once, the models that the longest
benches need first, and starts each bench as soon as its model is built. The
core benches use no UART and take the ``BAUD_DIV`` of top-level benches of
their RAM size (4 at one bank, 20 at two, 5 at sixteen), and
``release_init_banks16`` runs at 5 as ``top_commands_banks16_sync`` does, so
that they share those builds: the 24 benches of ``tb_overseer_seq`` run on 7.

The companion blocks' benches below run each on its own fixed seed, with the
block's checkers bound (in the system benches every block's and the
sequencer's; ``lockstep_pair_faults`` leaves out the copies' own). Each
block's chapter lists what its tests cover and, in its known issues, what
they do not; the system benches reach the blocks through ``mmio_bridge``
(`Harness`_).

==============================  ============================  ====================================================
bench                           level and parameters          checks
==============================  ============================  ====================================================
``mmio_bridge_t4``, t3          ``tb_mmio_bridge``, TARGETS   every command to every target and address bit, reads
                                4 and RETRY_LIMIT 3; TARGETS  of 0x00 and 0xFF; BAD_CMD by value and by target;
                                3 and RETRY_LIMIT 1           RDATA and status writes lost once and
                                                              RETRY_LIMIT + 1 times; OVERRUN in each state of a
                                                              READ; reset in each state; random CPU and host
                                                              sequences; every clock against the bridge model, the
                                                              target port against the register-port rules
``mmio_bridge_reset_window_*``  ``tb_bridge_reset_window``,   the bridge's ``rst_n`` falling in the hold window of
                                TARGETS 4 and RETRY_LIMIT 3   an edge of a command (1,500 trials: WRITE, READ,
                                (t4); 3 and 1 (t3); the MMIO  BAD_CMD by value and by target; the fall 1 ps after
                                registers and the target      one edge from the Idle->Issue edge to the return to
                                models on another reset       IDLE). Zero delay has no window, so it is modelled:
                                                              a flop whose D the fall changed (a register of
                                                              ``bridge_seq`` when the conditioned reset it reads
                                                              changed at the fall, a flop of ``reset_sync`` when
                                                              its own D did) takes the new value at that edge or
                                                              one edge later, a seeded free choice per bit. Every
                                                              target write carries the command's target, register
                                                              and data, every read its target and register, every
                                                              field write RDATA with that read's byte or CMD with
                                                              the command's status byte, each at most once
``wdt_directed``                ``overseer_wdt``              register port and the COUNT snapshot; enable by
                                                              register and by strap; every trip cause and each
                                                              kind of bad key; window edges at -1, 0 and +1 tick
                                                              and at one ``wdt_clk`` edge; the warning point; a
                                                              new configuration at the next service; lock; freeze;
                                                              reset of either domain in operation; EARLY and
                                                              BAD_KEY at one edge
``wdt_reset``                   ``overseer_wdt``              transfers cut by a reset: ``rst_n`` alone during a
                                                              start (ratios 2.6 to 4.4, every offset across four
                                                              ``wdt_clk`` periods); both pins for a clock or less
                                                              after a trip (ratios 5.2 to 6.9, 0 to 200 clocks
                                                              after it); ``rst_n`` shorter than a clock after a
                                                              service (``wdt_clk`` 6.6 to 7.4 times faster);
                                                              outcomes against the model, delivered or dropped
``wdt_handover``                ``overseer_wdt``              ``rst_n`` alone falling at five points of the
                                                              ``wdt_clk`` clock in which a start or a service is
                                                              handed to ``wdt_core`` (``core_link.event_valid``
                                                              = 1), at six ratios (``wdt_clk`` 3.0, 1.45 and 6.2
                                                              times slower, 1.6, 3.0 and 6.7 times faster): the
                                                              event input changes only at ``wdt_clk`` rising
                                                              edges and is taken at the 3rd edge; the event is
                                                              acted on whole at the 4th or dropped, against the
                                                              model
``wdt_reset_window``            ``overseer_wdt``, without     ``wdt_rst_n`` alone falling 1 ps after the ``clk``
                                the ``reset_sync``            edge E that loads the first snapshot showing a trip
                                checkers                      (EARLY, LATE, BAD_KEY; 30 trials each at ratios
                                                              0.6, 1.45 and 3.0), the hold window modelled: each
                                                              flop with an untimed path from the pin to its D,
                                                              found by observation right after the fall (a
                                                              snapshot bit whose reset moved then, a clk-domain
                                                              ``reset_sync``'s ``rst_q`` whose D did), takes its
                                                              new value at E (deposited) or at E + 1, bit by bit
                                                              on the seed. Rule: the clk copy takes TRIPPED and
                                                              CAUSE from one held snapshot, never a partly reset
                                                              one: after the trial STATUS.TRIPPED = 1 (and
                                                              ``trip``) only with CAUSE the trip had, or no trip
                                                              copied; FIGURE with the counts
every bench with a              ``reset_sync_checker``,       the Reset conditioning rule at each instance's
``reset_sync``                  bound by each block's bind    ports, without the windows a zero-delay simulation
                                file to each instance (the    never shows: ``rst`` after an edge is 1 exactly
                                harnesses' in                 when the pin was low at the edge before it or
                                ``cdc_handshake`` and         between the two (1 from E1, 0 from R2, a pulse
                                ``mmio_bridge_t*``); left     shorter than a period included), with
                                out where a bench deposits    ``ASSERT_AT_ONCE`` also 1 from the moment the pin is
                                into ``rst_q`` (the reset-    low; without it ``rst`` changes only at a rising
                                window benches of the         edge of its ``clk`` (``edge_only_checker``), so
                                watchdog and the bridge)      every flop of the domain takes the reset at one
                                                              edge
``wdt_bad_key_reset``           ``overseer_wdt``              ``wdt_rst_n`` alone low for 1 to 5 ``clk`` periods,
                                                              at four phases of a ``clk`` clock, after a bad-key
                                                              trip (strap 1, ``wdt_clk`` 1.5 to 7 times faster,
                                                              120 rounds): ``wdt_trip`` stays 0 after the release,
                                                              ``trip`` and CAUSE stay latched until ``rst_n``,
                                                              after which STATUS.TRIPPED and CAUSE read 0; a new
                                                              bad key trips BAD_KEY at the 3rd ``wdt_clk`` edge;
                                                              against the model
``cdc_handshake``               ``tb_cdc_handshake``: two     16 clock pairs (ratios 1.09 to 7.93, both ways),
                                ``reset_sync`` with           each with 200 reset pulses (40 % shorter than either
                                ``ASSERT_AT_ONCE`` from one   clock, mid-transfer, one clock stopped in 30 %),
                                pin, ``cdc_handshake`` of 8   bursts and sparse loads: every request delivered
                                bits                          whole, once, at the 3rd destination edge (the 4th
                                                              accepted); none from before a reset; no
                                                              ``dst_valid`` in reset. 8 pairs (1.09 to 7.93, both
                                                              ways): the pin falling at 5 points across the clock
                                                              of a take (not delivered) and of ``dst_valid``
                                                              (delivered whole at the next edge), for 2 ps and 3
                                                              slower periods; and ``src_valid`` in every idle
                                                              source clock in reset and in half of those after the
                                                              release (pulses of 2 ps, half a faster period and 3
                                                              slower periods; the crossing idle, in the clock of a
                                                              take, of ``dst_valid``): no load in reset taken or
                                                              delivered, the next request delivered whole once, a
                                                              word loaded in reset reaching ``dst_data`` only at a
                                                              take edge in reset. ``dst_valid`` and ``dst_data``
                                                              change only at ``dst_clk`` rising edges throughout
``wdt_sweep``                   ``overseer_wdt``              clock ratios ``clk`` : ``wdt_clk`` from 1:7 to 7:1
                                                              with a random phase; random configurations with
                                                              random service times, key errors and core halts
``wdt_clock_monitor``           ``overseer_wdt``              clock monitor: a ``wdt_clk`` that stops, slows down
                                                              or speeds up within a window, at several ratios; the
                                                              longest latency after a stop; counts at MIN - 1,
                                                              MIN, MAX and MAX + 1; MIN > MAX, MW = 0 and 1; ON by
                                                              MON_CTRL and by the strap, off only by ``rst_n``;
                                                              the lock; MON_COUNT and its atomic read; CLOCK with
                                                              a watchdog-domain cause in both orders
``safe_out_o8``, o3             ``overseer_safe_out``: 8      register port; readback stuck on and off; a short
                                outputs, safe value 0, 2      between two outputs; settle thresholds and
                                fault inputs (defaults); 3    test-pulse timing at PRESCALE 0 and above; the
                                outputs, safe value 101b, 1   prescaler's extremes; test-pulse faults; every cause
                                fault input                   alone and together; the fault inputs; the software
                                                              request; ``safe_req_n`` pulses shorter than a clock
                                                              at 16 offsets; the asynchronous path with the clock
                                                              stopped; the unlock rules; reset in operation; every
                                                              clock against the model
``safe_out_o8_a5``              8 outputs, safe value 0xA5,   the directed tests of ``safe_out_o8``
                                8 fault inputs
``safe_out_random_o8``, o3      as ``safe_out_o8``, o3        random command sequences: COMMAND, reads,
                                                              configuration and unlock attempts, cause and
                                                              fault-input pulses, sub-clock safe requests,
                                                              software requests, loads that turn slow, stuck or
                                                              shorted, resets; each run must reach unlocks, pulses
                                                              and every cause
``icap_c4``, c1, c8             ``overseer_icap``, CHANNELS   register port; latency; the debounce threshold at
                                4, 1, 8                       D - 1, D and D + 1 tick clocks; bouncing inputs;
                                                              every edge select; overrun; atomic reads across a
                                                              carry; the wrap of TIME[15:0]; reset in operation;
                                                              all channels at once; random sequences
``icap_fifo_c4``, c1, c8        ``overseer_icap``, CHANNELS   event FIFO and 32-bit timebase: the new registers;
                                4, 1, 8                       simultaneous events beyond the depth; a full FIFO
                                                              and EVENT_LOST up to its saturation; FIFO_CLEAR and
                                                              LOST_CLEAR with events in the same clock;
                                                              pop-and-latch; pops racing pushes; TIME_LOAD and the
                                                              wrap at 2^32; ``event_irq`` and EVENT_MASK; reset
                                                              with the FIFO in use; the sustained event rate,
                                                              measured
``icap_c8_d2``                  CHANNELS 8, EVENT_DEPTH 2     the tests of ``icap_c8`` at the smallest FIFO depth
``icap_fifo_c8_d2``             CHANNELS 8, EVENT_DEPTH 2     the FIFO tests at the smallest depth, which one
                                                              clock's events overfill
``lockstep_cmp_default``        ``lockstep_cmp``, groups 8,   register map; COMPARING around each side's release
                                8, 8, 8 bits, DELAY 2         (DELAY - 1, DELAY, DELAY + 1) and resets; latency
                                                              (1 and DELAY + 1 clocks, measured) and syndrome of a
                                                              difference on either side in every group; the
                                                              self-test's pass, abandon and fail paths (mismatch
                                                              signals forced); reset in operation; each reset pin
                                                              falling inside a clock, also in a self-test, with
                                                              COMPARING and the latched status watched for
                                                              changes between edges; a side's reset values just
                                                              after the 2nd edge after its pin falls (the pin at
                                                              the comparator falling at five points in the clock
                                                              or just after the 1st edge, also in a self-test):
                                                              no ERROR, no self-test failure; random sequences;
                                                              every clock against the model
``lockstep_cmp_pair_groups``    the pair's five groups (27,   the same tests
                                1, 80, 21, 6 bits), DELAY 2
``lockstep_cmp_one_bit``        one group of 1 bit, DELAY 3   the same tests
``lockstep_cmp_random_a``, b    widths drawn once on fixed    the same tests
                                seeds: 5 groups, DELAY 1; 8
                                groups (one of 255 bits),
                                DELAY 15
``lockstep_pair``               ``tb_overseer_seq_lockstep``  a command flow against the frame model (every
                                at RAM_BANKS 2, BAUD_DIV 4,   command, a field-port write, a bad-CRC NAK,
                                DELAY 2; every checker        RESET_CORE) and a random program against the ISA
                                                              model, with no mismatch; the self-test's pass and
                                                              fail paths; reset in operation with the pair's
                                                              enable timing (COMPARING to the clock after the
                                                              fall's, and from the clock after edge 5 + DELAY)
``lockstep_pair_faults``        DELAY 3, without the copies'  a flop inverted in each group of the shadow and of
                                checkers                      the master: ``lockstep_error`` after 1 and DELAY + 1
                                                              clocks (measured) with that group's syndrome;
                                                              outputs held by a force (UART line, MMIO registers:
                                                              DELAY + 1 clocks; the master's UART line: 1 clock);
                                                              and the tests of ``lockstep_pair``
``lockstep_pair_commands``      DELAY 2, BAUD_DIV 4           the whole ``top_commands`` module on the pair; a
                                                              rise of ``lockstep_error`` fails the test
``lockstep_pair_irq``           DELAY 2                       IRQ edges into running programs (a counting ISR with
                                                              re-entry; random programs with the interrupt
                                                              prolog): every slot against the ISA model, the whole
                                                              state read back, no mismatch
``rom_scrub_async``, sync       ``tb_rom_scrub``, MEM_SYNC 0  register port; check values and slot timing; passes
                                and 1                         over ranges and the whole memory against
                                                              ``binascii.crc32``; throughput, measured; words cut
                                                              by RESET_CORE, HALT and a fault and read again; STEP
                                                              and RUN after a halt; a pause while halted;
                                                              RANGE_ERR; continuous passes with gaps; SINGLE and
                                                              DONE; LEARN, match and mismatch; LOCK; a program
                                                              load aborting a pass; the self-test; atomic reads;
                                                              reset in operation, ``rst_n`` falling in the Q2
                                                              before a stolen read and in its first and second
                                                              clock; ``rst_n`` falling at seven points inside
                                                              each of those two clocks, the memory pins (from
                                                              value-change times) held between edges, following
                                                              the select rule up to the edge in reset (the 2nd
                                                              after the fall) and given back at it; PASS_COUNT
                                                              wrap; every clock
                                                              against the model and the pass-through rules
``rom_scrub_random_*``          MEM_SYNC 0 (async) and 1      random sequencer and register traffic with soft
                                (sync)                        errors, LEARN, SELFTEST, LOCK and block resets;
                                                              sequencer pins flipped in 5 % of the clocks; every
                                                              clock against the model, every pass against
                                                              ``binascii.crc32``
``dualch_p2``, p1, p4           ``overseer_dualch``, PAIRS 2  register port; every mode and start; bounce and the
                                (default), 1, 4               debounce threshold; a discrepancy just inside and
                                                              just outside its time; a fault and every wrong way
                                                              to clear it; the button limits and rules; release
                                                              dropped at the next clock; interrupts; LOCK;
                                                              configuration writes returning a pair to
                                                              WAIT_DEMAND; 16-bit values; the prescaler reload;
                                                              zero times; reset in operation; random sequences;
                                                              every clock against the model
``system_wdt``                  ``tb_system``, SAFE_OUT 0     a serviced loop; a stalled program (LATE) and an
                                                              early service (EARLY); the clock monitor switched on
                                                              by the program, CLOCK on a stopped ``wdt_clk`` read
                                                              back; the assembler's INCLUDE; every watchdog access
                                                              and output edge against its model
``system_safe_out``             ``tb_system``, SAFE_OUT 1     commanded outputs with test pulses; a watchdog trip,
                                                              a software request and a fault input each forcing
                                                              the safe state, CAUSE read back by the program;
                                                              every clock of the driver against its model
``icap_system``                 ``tb_icap_system``, CHANNELS  the block's ``irq`` outputs on the IRQ pins: the
                                4, EVENT_DEPTH 16             interrupt routine stores every capture through the
                                                              bridge; the records are the model's captures, each
                                                              once, the overrun flagged
``icap_system_fifo``            the same build,               the routine drains the event FIFO: bursts overfill
                                ``event_irq`` on IRQ pin 3    it (EVENT_LOST), later events all stored; the
                                                              records are every entry the model pushed, in order,
                                                              once
``scrub_system_*``              ``tb_scrub_system``,          passes against ``binascii.crc32`` and their period;
                                RAM_BANKS 2, BAUD_DIV 5;      the full pass time with LEARN; a corrupted word
                                async, sync,                  found by the next pass, ``crc_error`` forcing the
                                sync_every_clock memory       driver safe; program loads; stolen reads cut by the
                                                              host's run control; reset of the scrubber alone and
                                                              of the system, falling inside the first and the
                                                              second clock of a stolen read; every slot against
                                                              the ISA model;
                                                              ``_sync_every_clock``: the passes and the corrupted
                                                              word only
``dualch_system``               ``tb_dualch_system``, PAIRS   a program arms two pairs (equivalent and antivalent)
                                2                             with LOCK, copies RELEASE to the driver's COMMAND
                                                              and stores PENDING and the states on each
                                                              ``pair_irq``; a discrepancy's ``pair_fault`` forces
                                                              the driver safe at the third edge; the monitor and
                                                              the driver against their models every clock
==============================  ============================  ====================================================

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
  response resent) and of a read; a STEP sent again after a read of RAM, of a
  core register, STATUS, INFO, program memory or MMIO steps again (the read
  was the last frame executed with ACK);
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
   * - a ``rst_n`` fall in the setup and hold window of a ``clk`` edge of a
       PROG_WRITE burst (`Reset conditioning`_)
     - 0 program-memory writes that are no word of the command
     - trials of ``top_reset_window`` with a bad write, of 256 over 8 edges,
       each flop the fall reaches taking it at the edge or the next
     - make test
     - printed by make test
   * - baud tolerance
     - +/-2 %
     - every byte value at -2 % and +2 %
     - make test
     - printed by make test
   * - lockstep detection latency, single-flop fault in the shadow and in
       the master, each compare group
     - within ``DELAY`` + 1 clocks, the group's syndrome
     - clocks from a flop inverted in a copy of the pair (``DELAY`` 3) to
       ``lockstep_error``; one-clock differences on ``lockstep_cmp``'s ports
       at ``DELAY`` 1, 2, 3 and 15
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

Formal
======

``make formal`` (``scripts/formal.sh``) runs every task of every
``formal/**/*.sby`` with SymbiYosys, as many at a time as ``nproc`` counts
cores (``FORMAL_JOBS``), each
under a time limit (``FORMAL_TIMEOUT``, 600 s), and prints one line per task:
status, file and task, mode, time. It fails on a file with no ``prove`` task,
on a task in any other mode than ``prove`` or ``cover``, and on any status
but PASS: FAIL, UNKNOWN (induction not closed), ERROR or TIMEOUT. A bounded
check alone is never counted. The companion blocks' proofs
(`Companion-block proofs`_, and their chapters) run in the same target.

The sequencer's properties are proved on small harnesses, one per unit or
small group, in ``formal/<harness>/``: the harness instantiates the units
with every input free (SymbiYosys treats the harness ports as arbitrary in
every clock), forces a reset in the first clock and checks every later
clock that is not a reset clock. Internal signals are read by hierarchical
name. Each property is written there as an immediate assertion in a clocked
block (Yosys takes no sequence operators), and as concurrent SVA in the
unit's bound checker, which runs in every ``make test`` bench that holds the unit.

.. list-table:: Sequencer proofs (status and times of one ``make formal`` run on this machine, 8 cores, a layout running)
   :header-rows: 1
   :widths: 30 20 20 30

   * - harness (``formal/``), units
     - engine, length
     - assumptions
     - status, time
   * - ``core/core.sby``: ``seq_core`` at ``RAM_BANKS`` = 1 and 16, program
       memory data, IRQ pins, strap and every ``dbg_if`` input free
     - PDR (``abc pdr``), unbounded
     - at most one of ``halt_req``, ``run_req``, ``step_req``, ``reset_req``
       in a clock (``cmd_exec`` issues one request at a time; its checker
       asserts it)
     - PASS, 10.1 s (1 bank), 57.9 s (16 banks)
   * - ``core_debug/core_debug.sby``: the ``core`` harness
       (``formal/core/core_formal.sv``) with its debug properties
       (``PROVE_DEBUG`` = 1), ``seq_core`` at ``RAM_BANKS`` = 1 and 2, and a
       free watched RAM address, fixed through the trace
     - k-induction, length 8
     - as for ``core``
     - PASS, 9.2 s (1 bank), 31.5 s (2 banks)
   * - ``mmio_regs/mmio_regs.sby``: ``mmio_regs``, all three write ports free
     - PDR, unbounded
     - none
     - PASS, 2.9 s
   * - ``uart_rx/uart_rx.sby``: ``uart_rx``, line, baud tick and ready free
     - PDR, unbounded
     - none
     - PASS, 7.0 s
   * - ``frame_rx/frame_rx.sby``: ``frame_rx``, receiver beats, tick and
       ready free
     - PDR, unbounded
     - none
     - PASS, 14.6 s
   * - ``cmd_exec/cmd_exec.sby``: ``cmd_exec`` with ``frame_tx``;
       descriptors, the core side, the program memory, MMIO and the UART
       transmitter's ready free
     - k-induction (``smtbmc yices``), length 12
     - ``halted`` = not ``running`` (one register in the core; run_ctrl's
       checker asserts it)
     - PASS, 2.9 s
   * - ``host_core/host_core.sby``: ``cmd_exec``, ``seq_core`` (1 bank) and
       ``prog_mem_port``; descriptors, response port, program memory data,
       IRQ pins and strap free
     - k-induction, length 16
     - no descriptor in the first 3,840 clocks after a block reset: the
       shortest request frame, 6 characters at ``BaudDivMin``
       (`Initialization after reset`_). Without it a PROG_WRITE checked in
       the clock the strap starts the core would strobe while it runs, a case
       no frame can reach
     - PASS, 6.7 s

.. list-table:: Sequencer properties
   :header-rows: 1
   :widths: 34 22 44

   * - property
     - harness: assertions
     - concurrent SVA (checker: assertion)
   * - the phase ring is one-hot; it steps Q1..Q4 while running, holds while
       halted, returns to Q1 on a core reset
     - core: ``a_phase_one_hot``, ``a_phase_steps``, ``a_phase_holds``,
       ``a_phase_restart``
     - phase_gen_checker: ``a_one_hot``, ``a_q1_to_q2`` .. ``a_q4_to_q1``
       (``advance`` is ``running``), ``a_hold``, ``a_restart``;
       seq_core_checker: ``a_four_clocks``, ``a_no_advance_halted``
   * - a halted core does not commit and writes neither RAM, MMIO nor the
       stack (the stack and SP change while halted only by a debug write or
       a core reset)
     - core: ``a_halted_no_commit``, ``a_halted_no_core_ram_write``,
       ``a_halted_no_mmio_write``, ``a_halted_stack_kept``
     - seq_core_checker: ``a_halted_no_commit``; regfile_checker:
       ``a_halted_no_core_ram_write``; pc_stack_checker:
       ``a_stack_change_at_commit``, ``a_change_at_commit``
   * - a halt request reaching a running core leads to halted within 4
       clocks
     - core: ``a_halt_latency``
     - run_ctrl_checker: ``a_halt_latency``
   * - the stack pointer stays within 0..8
     - core: ``a_sp_range``
     - pc_stack_checker and seq_core_checker: ``a_sp_range``
   * - ``rom_we`` is high only while the core is halted, and every program
       write and read of ``cmd_exec`` finds the core halted
     - host_core: ``a_rom_we_halted``, ``a_host_write_halted``,
       ``a_host_read_halted``
     - prog_mem_port_checker: ``a_no_write_while_core_owns``;
       cmd_exec_checker: ``a_prog_write_halted``, ``a_prog_read_held``
   * - one response header per descriptor: none without a descriptor to
       answer, at most the executed one and one busy NAK owed; none while
       frame_tx sends a response; no byte on the line outside a response
     - cmd_exec: ``a_header_has_descriptor``, ``a_owed_at_most_two``,
       ``a_no_header_while_busy``, ``a_no_byte_outside_response``
     - cmd_exec_checker: ``a_response_has_descriptor``,
       ``a_owed_at_most_two``; frame_tx_checker:
       ``a_one_response_at_a_time``, ``a_no_byte_outside_response``
   * - a descriptor with an error status, taken for execution, causes no
       debug write (register or RAM), run-control pulse, program write or
       MMIO write before its header, and its NAK header is offered in the
       third clock
     - cmd_exec: ``a_error_no_effect``, ``a_error_answered``
     - cmd_exec_checker: ``a_error_no_effect``, ``a_error_answered``
   * - an instruction at an enabled breakpoint never reaches its boundary
       after a start (RUN, STEP or the strap) unless it is the first
       instruction of that start, at the start PC (the PC of the first
       running clock, so that a debug PC write in the start clock counts)
     - core_debug: ``a_breakpoint_not_executed``
     - breakpoint_checker: ``a_breakpoint_not_executed``
   * - every RAM writer (initialization, core, host) stores good parity
       unless the one-shot inversion is armed; a word written without the arm
       reads back as written, with good parity, until it is written again
     - core_debug: ``a_write_good_parity``, ``a_read_back_as_written``,
       ``a_read_back_good_parity``
     - ram_parity_checker: ``a_write_parity``, ``a_read_as_written``
   * - frame_rx gives ACK only when the frame's last two bytes equal the
       CRC-16 of its CMD..PAYLOAD bytes, computed by the harness with the
       byte-wise formula over the beats since the SOF, and the descriptor
       carries those bytes
     - frame_rx: ``a_ack_only_with_good_crc``, ``a_ack_carries_its_crc``
     - frame_rx_checker: ``a_ack_frame_crc`` (and ``a_ack_crc_matches``)
   * - MMIO: a CPU write to register 0..9 always lands; the host's
       ``write_lost`` is high exactly when a CPU write hits the same register
       in the same clock; the field's ``field_lost`` exactly one clock after
       a field write met a CPU or host write on its register
     - mmio_regs: ``a_cpu_wins``, ``a_host_lost_exact``,
       ``a_field_lost_exact``
     - mmio_regs_checker: ``a_cpu_write``, ``a_write_lost``,
       ``a_field_lost``, ``a_field_lost_only_on_loss``
   * - uart_rx: when the seven samples of a vote window are one level but for
       a single run of 1 to 3 inverted samples, the bit is decided as that
       level: no false start (unless the glitch-ahead restart takes the
       start), the data bit shifted in, no framing error at the stop bit
     - uart_rx: ``a_start_high_kept``, ``a_start_low_kept``,
       ``a_data_high_kept``, ``a_data_low_kept``, ``a_stop_high_kept``,
       ``a_stop_low_kept``
     - uart_rx_checker: ``a_vote_start_high``, ``a_vote_start_low``,
       ``a_vote_data_high``, ``a_vote_data_low``, ``a_vote_stop_high``,
       ``a_vote_stop_low``

Assertions named ``l_*`` in the harnesses are lemmas: relations between the
harness's own counts and the units' registers that make the induction close
(the CRC unit against the harness's CRC, frame_tx's byte count, where each
request register of cmd_exec can be high, the RAM initialization's length,
a slot after the first of a start being off every breakpoint, the stored
watched word). They are proved like the others. The harnesses name the
units' states through probe modules bound into the units
(``*_state_probe.sv``), not through their encodings.

What the proofs cover and what they do not:

* The command properties hold for any descriptor sequence and any core,
  memory and MMIO behaviour, not only for what frame_rx and the core produce;
  ``host_core`` adds the real core for program-memory ownership.
* "One header per descriptor" is proved as a safety property (never a
  header too many). That every descriptor is answered is proved only for
  error descriptors (third clock); for the others it depends on the core
  halting and on grants, and is checked in simulation by cmd_exec_checker's
  ``a_response_in_time``.
* ``core`` runs at ``RAM_BANKS`` = 1 and 16, ``core_debug`` at 1 and 2
  (at 16 it took 5 min 43 s, too long for the target), ``host_core`` at 1
  and ``cmd_exec`` at 2; the other sizes are not proved.
* The parity proof follows one freely chosen word at a time, which covers
  every word. It proves the stored and read-back word; that a core read of a
  bad word faults and a host read is refused is checked in simulation
  (ram_parity_checker), not proved.
* Each harness was run against planted faults on copies outside ``make formal`` (vote
  threshold 3 and 5, a lost flag without the register compare, an ACK on the
  low CRC byte only, a run pulse on an error descriptor, ``hdr_ready`` in
  frame_tx's drain state, a busy slot that never fills, no "core running"
  check on PROG_WRITE, no halt on a breakpoint hit, an inversion arm applied
  to the initialization; and in the harness, a halt latency limit of 3 clocks
  and a glitch run of 4): each made its proof fail (FAIL, or UNKNOWN where
  the first failing clock lies beyond the induction length).

Companion-block proofs
----------------------

Each companion block's proofs are in ``formal/<block>/``, on the block's own
design files with the properties as immediate assertions in ``*_props.sv``
modules bound into its units. Unless the row says otherwise, the harness
asserts reset in the first clock and leaves every input free afterwards.
Where a block's chapter has a section on its checkers and proofs, it names
the bound-checker assertions that restate them as concurrent SVA.

.. list-table:: Companion-block proofs (``formal/``)
   :header-rows: 1
   :widths: 30 18 52

   * - file (tasks): design
     - engine
     - proves
   * - ``lib/cdc_handshake.sby`` (``reset_op``, ``one_reset``, ``cover``):
       ``cdc_handshake`` between two free, unrelated clocks, each side's reset
       from its own ``reset_sync`` with ``ASSERT_AT_ONCE`` of one pin, as the
       handshake takes them; in ``reset_op`` the pin falls
       and rises at any time, any number of times, at any width
     - PDR, multiclock
     - no request or acknowledge seen from a side in reset, from the
       moment the pin falls; the word takes ``src_data`` at every load
       (``src_valid`` with ``src_busy`` = 0, in reset too) and changes at
       no other source edge, never under a request the destination out of
       reset sees; ``req_q`` rises only at a load out of reset (a
       request); since the last pin fall, requests equal the deliveries
       decided (at the edge that sets ``dst_valid``) or lead by one; a
       decision only while a request of that epoch is pending, at an edge
       out of destination reset, with the latest load a request (a load
       in reset is never decided); while ``dst_valid`` = 1, ``dst_data``
       is the word of that load; a pending request keeps ``src_busy``;
       outside resets no load while the destination may sample;
       ``dst_valid`` and ``dst_data`` change only at ``dst_clk`` rising
       edges. Safety only: the clocks may stop, so delivery is not proved
       to come (``one_reset``: the same with one reset at the start;
       ``cover``: deliveries after a reset in operation, after a dropped
       request and after a load in reset, either side released first, a
       reset while a decided word is held and one at the deciding edge, a
       new request under a held word, a take in destination reset loading
       a word loaded in reset)
   * - ``mmio_bridge/bridge_seq.sby``: ``bridge_seq``
     - PDR
     - every command ends with its status write within
       1 + 4 x (``RETRY_LIMIT`` + 1) clocks; target strobes only in ISSUE for
       a good command, never a write and a read together; field strobes only
       in the two STROBE states; retries only after a lost pulse; the status
       byte matches the command and its outcome
   * - ``mmio_bridge/bridge_state.sby`` (``default``, ``t3r1``, ``t1r15``):
       ``bridge_seq`` at ``TARGETS`` / ``RETRY_LIMIT`` 4/3, 3/1 and 1/15
     - PDR
     - after the first (reset) clock ``state_q`` holds one of the six named
       states in every clock: the reason of the coverage exclusion of the
       state case's default arm
   * - ``wdt/wdt_core.sby``: ``wdt_core``
     - k-induction, depth 12
     - no trip without a cause, a trip at every event, the cause is the set
       of events of the trip edge and does not change while tripped (the
       events restated by ``wdt_cause_ref``)
   * - ``wdt/wdt_clock_mon.sby`` (``prove``, ``cover``): ``wdt_regs`` with
       ``wdt_clock_mon``, the synchronized ``wdt_clk`` toggle free (any
       ``wdt_clk``); assumed: a snapshot shows a trip exactly with a cause
       (the ``wdt_core`` proof), the crossings reset with the register
       domain
     - k-induction, depth 4; cover, depth 12
     - a window is flagged exactly when its count, restated by
       ``wdt_clock_mon_ref``, lies outside MIN..MAX, and nothing while the
       monitor is off; a flagged window sets CAUSE.CLOCK and ``trip`` at the
       edge that ends it, and nothing else sets CLOCK; ``trip`` = (CAUSE /= 0);
       cause bits, ``trip`` and ON never fall before ``rst_n``; MW, MIN and MAX
       hold while locked. The cover task reaches a trip on a low and on a high
       count and a window inside the band
   * - ``icap/overseer_icap.sby``: ``overseer_icap`` at ``CHANNELS`` = 4,
       ``EVENT_DEPTH`` = 16
     - k-induction, depth 8
     - no ``irq`` without PENDING and MASK, PENDING only with a capture
       load; a capture only from an event, with that clock's TIME and level;
       OVERRUN only from an event on an unread capture, which it leaves
       unchanged; the debounce rule and the edge select. Event FIFO:
       EVENT_COUNT equals the pushes minus the pops since reset or the last clear (a count
       kept by the harness), is at most ``EVENT_DEPTH`` and is the pointer
       distance; a pop only from a non-empty FIFO; every event of a clock that
       fits is pushed, to consecutive places in channel order with its
       channel, level and TIME, the highest channels dropped; no write to a
       place whose entry stays; no two writes to one word; EVENT_LOST counts
       the dropped events and saturates; ``event_irq`` = FIFO not empty and
       EVENT_MASK[0]; an EVENT_0 read latches the popped entry's timestamp,
       which holds otherwise
   * - ``safe_out/overseer_safe_out.sby`` (``prove``, ``cover``):
       ``overseer_safe_out`` with its synchronizers and ``async_pulse_catch``,
       ``SAFE_VALUE`` = 0xA5, ``FAULT_INPUTS`` = 2
     - k-induction, depth 6; cover, depth 40
     - every output at its safe value in the safe state and while
       ``safe_req_n`` or the gates' reset forces it; no exit while a cause is
       active and none but by the unlock, which comes only from the second key
       byte written while ARMED, in the safe state, settled, with ACTIVE = 0;
       ARMED only in the safe state; ACTIVE equals the causes restated by
       ``safe_out_cause_ref``; CAUSE bit 7 = (FAULT_CAUSE /= 0). The capture
       flop: 1 in every step with ``safe_req_n`` = 0, falls only after a clock
       with its clear (the safe state holds SAFE_REQ and the synchronizer shows
       it) or the reset, and ``caught`` is it two edges later, so no request is
       dropped before it is in CAUSE. The cover task reaches the unlock, a
       pulse, each fault and each request
   * - ``lockstep/lockstep_cmp.sby``: ``lockstep_cmp``, groups of 3, 1 and 4
       bits, ``DELAY`` = 5; the resets conditioned as the specification says
       (plain, the copy of the shadow's at once), checked from the third
       clock; the shadow's reset the master's delayed and a free reset of the
       shadow alone. Task ``equal``: the shadow side equal to the master side
       of ``DELAY`` clocks earlier while the master was out of reset and a
       plain reset of the shadow's pin is 0, free otherwise. Task
       ``differences``: the shadow side free, no self-test
     - k-induction, depth 16
     - ``equal``: neither ``lockstep_error`` nor ``selftest_error`` rises;
       COMPARING follows the enable rule (``DELAY`` edges of the comparator's
       and the master's resets, one of the shadow's copy); in each injection
       clock exactly one bit is injected, inside the expected group, none in
       any other clock; the self-test counters stay in range.
       ``differences``: ``lockstep_error`` and SYNDROME follow the error latch
       (latency c + 1 after a shadow difference, c + ``DELAY`` + 1 after a
       master difference), COMPARING the enable rule
   * - ``lockstep/lockstep_cmp_seq.sby``: the same harness with the pair's
       five groups (27, 1, 80, 21 and 6 bits), ``DELAY`` = 2
     - k-induction, depth 10
     - the same
   * - ``rom_scrub/rom_scrub_select.sby``: ``overseer_rom_scrub``
     - k-induction, depth 4
     - SELECT is never 1 in a clock with ``rom_re`` or ``rom_we`` = 1 or
       ``core_running`` = 0, in the clock after ``rom_re``, or in a clock
       after an edge in reset; ``mem_addr`` and ``mem_re`` then carry the
       sequencer's values; ``mem_we``, ``mem_wdata`` and ``rom_data`` are
       wires in every clock
   * - ``rom_scrub/rom_scrub_edges.sby`` (``prove``, ``cover``):
       ``overseer_rom_scrub``, multiclock, every input (``clk`` and
       ``rst_n`` included) free in every step, any initial state
     - k-induction, depth 4; cover, depth 40
     - ``mem_addr`` and ``mem_re`` change only in a step with a ``clk`` rise
       or a change of ``rom_addr``, ``rom_re``, ``rom_we`` or
       ``core_running``, so a fall of ``rst_n`` never moves them between two
       edges; the cover task reaches such a fall while the shim holds the
       pins, after an edge in reset
   * - ``rom_scrub/rom_scrub_cut.sby``: ``overseer_rom_scrub``
     - k-induction, depth 8
     - a word enters the CRC only in the clock after a clean two-clock read,
       with the memory data of its second clock, never at an abort; the CRC
       input differs from it only by the armed self-test bit
   * - ``rom_scrub/rom_scrub_lock.sby``: ``overseer_rom_scrub``
     - k-induction, depth 4
     - LOCK never falls; once locked, REF, START, END, GAP and CONT do not
       change and no LEARN is armed; a locked ERROR is never cleared;
       ``crc_error`` = (ERROR /= 0)
   * - ``rom_scrub/rom_scrub_pass_state.sby``: ``overseer_rom_scrub`` from
       any initial state, every input (reset included) free
     - PDR
     - ``rom_scrub_pass``'s ``state_q`` holds a named pass state after the
       first clock edge: the reason of the coverage exclusion of the pass
       state case's default arm
   * - ``dualch/dualch_pair.sby``: ``overseer_dualch`` at ``PAIRS`` = 2
     - k-induction, depth 4
     - per pair: ``pair_release`` only in RELEASED and only after a clock
       enabled, OK and free of a fault condition; FAULT entered only by a
       fault condition and left only by a successful clear, to READY with
       CAUSE 0; CAUSE /= 0 exactly in FAULT; DEMAND_SEEN only in FAULT; both
       timers 0 in FAULT
   * - ``dualch/dualch_lock.sby``: ``overseer_dualch`` at ``PAIRS`` = 2
     - k-induction, depth 4
     - LOCK never falls; while locked no configuration write strobe, and
       PRESCALE and every pair's configuration unchanged; PENDING set by every
       state change and short press, and cleared only by an acknowledge;
       ``pair_irq`` = PENDING and MASK, low in the clock after an acknowledge

Coverage
========

``make coverage`` (``scripts/coverage.py``) reports line and branch coverage
of the design's RTL and the cover points above, from the data of the last
``make test``: every bench is built with ``--coverage-line --coverage-user``
and writes ``build/sim/<bench>/coverage.dat``; its cover-point lines are in
``build/sim/<bench>/test.log``. The report is also written to
``build/coverage/report.txt``.

* Design files: every file of a bench's file lists except the checker lists
  (a list whose name contains ``check``), so the checkers, the harnesses and
  the benches are not counted, and a companion block's RTL is counted through
  the lists its benches name. A file of a design list under ``rtl/`` that no
  bench's lists name fails the target.
* Merging: Verilator's points (file, line, column, type, kind) are summed
  over all benches, whatever the instance or the parameters.
* Lines: every source line that one of Verilator's line or branch points
  covers: the line the point starts on (for an ``if``/``else`` pair, the
  line of the ``if``) and the lines of its range; a line is hit when one
  point that covers it has a count above zero. This is the line figure of
  ``verilator_coverage --write-info`` (its ``DA`` records), merged over the
  benches.
* Branches: every arm of a decision, that is every point except a line point
  of kind ``block``: the points Verilator 5.052 types ``branch`` (both arms of
  an ``if``, both arms of ``?:``) and its line points of kind ``if``,
  ``else``, ``elsif`` and ``case`` (the arms of an if/else-if chain and each
  case item).
* ``verilator_coverage --write-info`` on 5.052 is not used for the branch
  figure: its ``BRDA`` records are written for every source line that more
  than one point covers (a ``block`` point and the ``if`` arm that starts on
  its line, for instance) and none for the arms of an else-if chain, so its
  branch count is neither the decisions nor their arms.
* Exclusions: ``tests/coverage_exclusions.txt``, one a line with the file,
  the line, the text the line must still hold and the reason; an exclusion
  removes the points that begin on that line. A stale exclusion (text or
  point gone) fails the target.
* Target: 90 % of lines and 90 % of branches, for the whole design and for
  each file (unit) that has points; a figure below it fails. A companion
  block's files have the same per-file target. Interfaces, packages and flat
  tops that hold only declarations, continuous assignments and instances have
  no Verilator line or branch point, so the report gives them no figure.
* An arm that only the random initial state reaches is excluded with a
  ``make formal`` proof as its reason: the state-case defaults of
  ``bridge_seq`` (reached only in a clock before the block's first reset
  clock) and of ``rom_scrub_pass`` (only before the first clock edge), each
  with the proof that the state register holds a named state
  (``formal/mmio_bridge/bridge_state.sby``,
  ``formal/rom_scrub/rom_scrub_pass_state.sby``; the reasons in
  ``tests/coverage_exclusions.txt``).
* Cover points: ``tests/lib/cover.py`` gives each point of the table its
  bins. A bin is marked where the harness observes the event after its check
  against the model (FRM-1: each NAK received; CMD-1: each command ACKed,
  halted or running; FRM-3: a retransmission answered from the stored
  response; ISA-1: each instruction with d and each flag set or cleared by a
  retired instruction; RUN-4: each fault code taken, in the core benches'
  lock step or read back on the fault pins at the top level; IRQ-1 pins:
  each pin edge of a lock-step run; RUN-3 boot strap: each strap after
  reset; HC-1: each halt cause a STATUS response carries), the others at the
  end of the directed test that checks the case, once its checks have
  passed. For the release additions' points, the bins are the RAM sizes
  (INIT-1), the halt causes (HC-1), and otherwise the directed test of the
  release benches that checks the point, by its name. Each bin is printed
  once per bench as ``COVER <id> <bin> 1``. A point is hit when all its bins
  are; an unhit point fails the target unless the known-issues list below
  names it as ``cover point <id>``.
* The checkers' own ``cover property`` statements are counted and listed
  (hit or not) in the report, outside the target.
* The target fails on missing or stale data (a ``coverage.dat`` older than
  its bench's sources), an unparsed data or cover line, and a cover point or
  bin that the table and ``tests/lib/cover.py`` do not both name.

Make targets
============

==============  ===================================================================================
target          checks
==============  ===================================================================================
``lint``        Verilator ``--lint-only -Wall`` on ``overseer_seq_top`` and on each companion top
                with the waiver files (every waiver with its reason), with the checkers at
                default parameters and without them at other parameters (``RAM_BANKS`` = 16 for
                the sequencer); ``slang -Werror`` likewise; Verible format check
                (``--verify``) of every ``.sv`` file
``test``        ``tests/run.py``: builds each distinct model once and runs every registered bench
                on it on fixed seeds, ``nproc`` jobs at a time, echoes the ``FIGURE`` lines; fails on a failing test not listed in
                ``tests/known_failures.txt``, a crashed or timed-out bench, a bench with no test,
                or a test a bench lists that did not run; builds with coverage for ``coverage``
                and prints wall and CPU seconds and simulated time per bench
``elab``        Yosys ``read_slang`` of each synthesis file list (no checkers), the sequencer at
                ``RAM_BANKS`` = 2 and 16: ``hierarchy -check``, ``proc``, ``flatten``,
                ``check -assert`` (no undriven, multiply driven net or combinational loop), no
                latch cell, no memory cell (the RAM stays in flops); the lockstep pair
                synthesized with both copies kept apart and their cell counts printed
``coverage``    ``scripts/coverage.py`` on the data of the last ``test`` (`Coverage`_): 90 % of
                lines and of branches of the design RTL, whole and per file; every cover point
                hit or named as a known issue; fails on missing, stale or unparsed data
``formal``      ``scripts/formal.sh``: every task of every ``formal/**/*.sby`` to PASS by
                k-induction or PDR, cover tasks included (`Formal`_)
``mutants``     ``scripts/mutants.py``: the 30 deliberate faults below, each in its own copy of the
                tree, run against the tests that caught it last, then its bench (``MUTANT_JOBS``
                at a time, default ``nproc``); writes ``doc/mutants.rst``; fails on a survivor that is neither proved equivalent nor
                waived, on more than two waivers, and on a run that could not be judged
``pnr``         the stock OpenROAD flow on sky130hd for one block, ``BLOCK`` (default ``seq``;
                ``mmio_bridge``, ``lockstep``, ``seq_lockstep``, ``wdt``, ``safe_out``, ``icap``,
                ``rom_scrub``, ``dualch``), with ``flow/<BLOCK>/config.mk`` (which includes the
                shared ``flow/common.mk``) and ``flow/<BLOCK>/constraint.sdc``, work in
                ``build/pnr`` (needs ``$FLOW_HOME``), then ``pnr-report`` for that block; fails at
                once when the block has no ``config.mk`` or the file list it names
                (``OVERSEER_RTL_LIST``) is missing; outside CI
``pnr-all``     ``pnr`` for every block above in turn; fails when one of them fails, after running
                the others
``pnr-report``  for ``BLOCK``: ``scripts/pnr_corners.tcl`` in the flow (worst setup and hold slack
                of each corner with the extracted parasitics, routed signal nets) and
                ``scripts/pnr_report.py build/pnr flow/<BLOCK>/config.mk`` (cells, area, slack,
                nets, router DRC and antenna counts); fails on a missing report, a section it
                cannot parse, negative slack, an unrouted net, a DRC or an antenna violation.
                The lockstep pair's settings name its two copies, whose cells it counts; the
                safe-state driver's and the scrubber's name their pass-through paths, whose
                delay per corner it prints; each register-port block's name its side of the
                port (``OVERSEER_REGPORT``), whose read budget per corner it takes from the
                timing paths and checks against the register port's split (a master's out
                and in budgets with the slave's 0.5 P within one period, a slave's within
                0.5 P)
``gls``         ``tests/gls/gls.py BLOCK NETLIST``: the block's synthesized netlist
                (``GLS_NETLIST``, default
                ``build/pnr/results/sky130hd/<DESIGN_NICKNAME>/base/1_2_yosys.v`` of the block's
                ``config.mk``; the routed ``6_final.v`` when set to it) in Icarus with the kit's
                cell models, running the block's gate-level test (``tests/gls/blocks.py``)
                beside a flop probe generated from the netlist; fails when the netlist or the
                cell models are missing, when the probe finds no flops, and on any flop still
                unknown after reset; outside CI
==============  ===================================================================================


CI (``.ci/run``) installs the pinned Python packages, checks the tools, and
runs ``make lint test elab coverage formal mutants`` (``coverage`` after
``test``, whose data it reads; every target with as many jobs as ``nproc``
counts cores), aiming
at ten minutes for ``lint test elab`` and thirty in all on 8 cores, and at
75 minutes on 2. Measured on clean clones with an empty HOME: pinned to two
CPUs (``taskset -c 0,1``) 32 min 3 s in all, of which ``make test`` 861 s;
on 8 CPUs, with nothing beside it, 11 min 26 s in all, of which ``make
test`` 202 s (the README gives the rest).

Mutation faults
===============

``make mutants`` (``scripts/mutants.py``, which also generates the table
below) plants 30 one-line faults in the RTL, one at a time, each in
a copy of the tree under ``build/mutants/<n>/``; the product is never
modified.

* Candidates: the statements of the design files of ``rtl/overseer_seq.f``;
  not the package, the interfaces,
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
  ``top_commands`` for the host units and the top). It runs first the tests
  that caught it in the table as last generated (the same file, old and new
  text), when they are still tests of its bench, and its bench's tests only
  when it survives those; each run ends at its first failing test, which the
  table then names. Each such run passed first on an unmodified copy (one
  that does not is left out, or fails the target when it is the bench's); its
  copy builds only the model of its bench, with the Verilator runtime library
  shared by all copies. A fault is killed only when a test fails; an
  assertion of a bound checker that stops the simulation counts. A build
  error, a crash or a run past four times the clean run's time (plus one
  minute) is not a kill and fails the target.
* A survivor gets a sharper test or a bench that reaches it
  (``BENCH_OVERRIDE``), or is listed as equivalent with its reason
  (``EQUIVALENT``); a listed one is proved again by ``eqy`` on the whole top,
  the clean copy against the faulty one, each time it survives. At most two
  may be waived (``WAIVED``), each with its reason.

.. include:: mutants.rst

The companion blocks have a draw of their own (``scripts/mutants.py
--companions``, run by ``make mutants`` after the sequencer's): 15 control and
15 datapath lines from the design files of the watchdog, the bridge, the
input capture, the safe-state driver, the lockstep comparator and pair, the
program-memory scrubber and the dual-channel input monitor, with the library
wrappers only they use (``cdc_handshake`` counted with the watchdog,
``ram_1rnw_flop`` with the input capture, ``async_pulse_catch`` with the
safe-state driver); their packages, interfaces and the wrappers they share
with the sequencer are left out. The draw is stratified so that every block
has at least four faults: ``shuf``, with the same seed, first draws two
control and two datapath lines within each block, then the rest of each class
across all blocks from the lines not yet drawn. Same operators and rules as
above. Each fault runs its block's unit benches in turn up to the first
failure (the watchdog's directed and clock-monitor benches, both
input-capture benches at four channels, the scrubber with an asynchronous and
with a synchronous memory), after they passed on an unmodified copy. No
companion fault is waived. A companion survivor listed as equivalent
(``COMPANION_EQUIVALENT``, with its reason) is proved again by ``eqy`` each
time it survives, as the sequencer's are, but on the top of its block (that of
the first file list that names its file, e.g. ``overseer_wdt``), the clean copy
against the faulty one.

.. include:: mutants_companion.rst

Gate-level simulation
=====================

With ``BLOCK=seq`` (the default), ``make gls`` runs
``test_gate_level_session`` on the flow's synthesized netlist in Icarus, with
the kit's ``primitives.v`` and cell models
(``-DFUNCTIONAL -DUNIT_DELAY=#1``), inside the same harness
``tb_overseer_seq`` at its defaults (the netlist is built at ``RAM_BANKS`` 2
and ``BAUD_DIV`` 20; the runner adds these two parameters to the copy it
compiles, since the harness passes them). Every flop and the program memory
start at X; nothing is initialized. The runner generates, from the netlist, a
second simulation root that reads the Q pin of every flop cell: 8 clocks
after the reset pin rises every flop must be 0 or 1, the data RAM's 266
clocks after it (once the initialization has cleared its 256 words), except
the data registers that the RTL leaves without reset (the request payload in
``frame_rx``, the response buffer in ``cmd_exec``); one unknown flop stops the
run with its name. The test itself uses only pins:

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

Sign-off
========

Figures of ``overseer_seq_top`` at ``RAM_BANKS`` = 2 on this commit's RTL,
each from the make target named (the coverage, formal and mutation figures,
the companion blocks included, are in the README):

======================================  ===============================================  ====================
figure                                  measured                                         make target
======================================  ===============================================  ====================
clocks per instruction                  4 for every class, 9.216 MIPS                    ``make test``
halt latency                            at most 4 clocks; HALT frame end to request 2    ``make test``
glitch target                           1000 of 1000 frames, 0 corrupted executed        ``make test``
slow corner setup / hold slack          +6.058 ns / +0.809 ns at 27.127 ns               ``make pnr``
fast corner setup / hold slack          +18.461 ns / +0.251 ns                           ``make pnr``
routing                                 15,714 of 15,714 nets, 0 DRC, 0 antenna          ``make pnr``
area                                    211,534 um^2 of cells, 24,259 instances          ``make pnr``
gate-level test from X                  passes on the synthesized netlist                ``make gls``
======================================  ===============================================  ====================

The layout took three flow settings beyond the stock ones, each with its
reason in ``flow/common.mk`` (which every block's ``config.mk`` includes):
two post-route antenna passes (earlier runs spent their time in repeated antenna re-routes; the lockstep pair's
``config.mk`` takes the flow's default of five, since with two one of its nets kept its violation), one site of cell padding at
30 % core utilization (a run without it kept 14 met1 shorts at dense ALU and
register-file spots through eight detailed-route iterations), and a 10 um
core margin (a run with the default 1 um kept 33 met3 spacing violations
between the pins at the die edge and the power rails). ``flow/seq/constraint.sdc``
states each timing exception with its reason: the asynchronous inputs as false
paths and the program-memory read as a two-cycle path (`External timing
budget`_).

Sign-off of the companion blocks
--------------------------------

``make pnr BLOCK=<block>`` lays out each companion block with the
sequencer's flow settings (``flow/common.mk``), at 36.864 MHz on ``clk`` at
both corners, every port with a delay. Timing exceptions, each with its
reason in its ``flow/<block>/constraint.sdc``: the asynchronous inputs and
resets as false paths into their ``reset_sync`` or ``sync_2ff`` first stages;
for the watchdog the two clocks (both at 27.127 ns) declared asynchronous
with their paths kept, each crossing bounded by one destination period of
maximum delay and hold cut across the domains; for the safe-state driver the
``safe_req_n`` to ``out_drive`` path bounded by the chapter's 10 ns on a
virtual clock of its own; for the scrubber 0.125 P each way through the shim
and ``mem_data`` as a two-cycle path; for the lockstep pair the sequencer's
``rom_data`` two-cycle path, the shadow's delay-line stage included.
``make pnr-report BLOCK=`` adds the pair's cells per copy (within 5 %), the
pass-through delays and the register port's read budgets: the bridge's
constraints leave it 0.25 P to its target pins and 0.25 P from ``tgt_rdata``
(``flow/mmio_bridge/constraint.sdc`` puts 0.75 P outside each), each target's
0.5 P from ``reg_addr`` and ``reg_read`` to ``reg_rdata``, one period in all. The figures, each block on this commit's RTL, are in
the README's release 1.1 table; ``make gls BLOCK=<block>`` passes on each
synthesized netlist listed there (``tests/gls/blocks.py`` names each block's
harness, test and probe settings).

Known issues
============

Each failing test listed in ``tests/known_failures.txt`` also appears here;
today that file lists none.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - issue
     - reason
   * - the companion blocks' own known issues are not repeated here: each
       block's are at the end of its chapter, and those shared by every block
       at the end of `Companion blocks`_
     - each block is a separate IP with its own chapter; its list names the
       block's limits and the gaps of its benches and proofs
   * - ``make pnr-report``'s register-port budget check holds the bridge's
       out and in budgets to one period together with the slave's 0.5 P, not
       each to 0.25 P; a slave's is checked from ``reg_addr`` and ``reg_read``
       to ``reg_rdata`` only; it measures to the ideal clock edges and
       assumes single-cycle paths on the port
     - the write paths end in the slave's flops and are covered by its
       ordinary setup check; the bridge and each target are laid out alone,
       so the assembled path is checked through the shares, not as one path
   * - the halted-IF benches sweep IRQ pin 0 only; the top-level ones
       (``top_irq_halted*``) cannot place an edge at the clock of a host
       REG_WRITE of INTCON
     - the frame model keeps no clock; the core benches
       (``core_irq_halted_banks1*``) place the edge at every clock, the host
       write's own included, through the debug port
   * - ``make lint test elab`` was not timed as one run on this RTL: its
       parts were, on 8 CPUs with nothing beside them (``make test`` 202 s
       inside the CI run, ``make lint`` 12 s and ``make elab`` 17 s after it,
       on the same clone)
     - the CI script runs all six targets as one command
   * - the reset-window benches (``top_reset_window``,
       ``mmio_bridge_reset_window_*``, ``wdt_reset_window``) drop the pin
       1 ps after an edge only: the hold side of the window, not the setup
       side; the window flops they draw are the consumer's group and the
       ``reset_sync`` flops, not every flop of the domain (the watchdog's
       handshake flops on the at-once copies are not drawn)
     - a zero-delay simulation has no window; the benches model it by
       deposits, and a fall just before an edge is, for the flops, the same
       choice of edge as one just after the edge before
   * - the safe-state driver's model and proof give its two ``reset_sync``
       instances one pair of release flops, so their release one clock apart
       (Reset, Safe-state output driver) is neither simulated nor proved; the
       lockstep checker does not assert that the copy of the shadow's reset
       asserts at once
     - the outputs are ``SAFE_VALUE`` either way (``out_q`` holds it until a
       COMMAND after the unlock); the lockstep check would sample a reset pin
       in a clocked assertion (Verilator's SYNCASYNCNET) and is covered by
       the benches' per-clock COMPARING check and a planted fault of the
       proofs (the copy made plain)
   * - the companion blocks' gate-level tests ran on their layouts'
       synthesized netlists (``1_2_yosys.v``), not on the routed ones
     - as for the sequencer: function from X at gate level, timing signed off
       by ``make pnr`` at both corners
   * - two of the 30 deliberate faults are waived: 19 (the host's RAM write
       data not held) and 23 (``frame_tx``'s default arm); faults 6, 15 and
       29 are proved equivalent by ``eqy``
     - the waivers rest on which states are reachable (their reasons are in
       the table), not on a proof: ``eqy``'s induction starts from any state,
       and a sequential equivalence proof from reset is not in the harness
   * - ``make gls`` has run on the layout's synthesized netlist
       (``1_2_yosys.v``), not on the routed netlist (``6_final.v``)
     - the gate-level test checks function from X; timing is signed off by
       ``make pnr`` at both corners
   * - formal: "one response header per descriptor" is proved only as a
       safety property (no header too many); that every descriptor is
       answered is proved only for descriptors with an error status
     - the other answers wait for the core and for RAM grants, which the
       harness leaves free; cmd_exec_checker's ``a_response_in_time`` checks
       them in simulation
   * - formal: the breakpoint proof takes the start PC from the first running
       clock; breakpoint_checker, its SVA mirror, samples it in the last
       halted clock
     - they differ only when a debug PC write and a start come in one clock,
       which cmd_exec never issues (cmd_exec_checker ``a_one_request``)
   * - branches unhit and not excluded: ``pc_stack`` line 135 (the else arm of
       the SP range check on a REG_WRITE), ``frame_rx`` lines 245 and 279
       (a payload byte dropped under the hold, answered busy; the checker's
       ``c_held_busy`` cover is unhit too), ``frame_tx`` line 100 (TX_SOF
       without a byte to load)
     - ``cmd_exec`` answers a REG_WRITE of SP above 8 with NakBadArgument, so
       the host cannot reach the pc_stack arm; at every legal ``BAUD_DIV`` the
       hold ends before the next payload byte can arrive (``release_payload``
       measures it), so the frame_rx path needs a forced hold or a unit bench;
       the frame_tx arm looks unreachable by reading (no byte is pending when
       TX_SOF is entered) but is not proved
   * - of the three ``cmd_exec`` branches once listed as unreachable, the
       unknown command in the execute state and the state-case default are
       excluded with the proof as reason; a STEP the core refuses has no
       branch of its own in the current ``cmd_exec`` (both arms of the step
       wait are hit)
     - no test can reach the first two: the proofs are by reading the RTL
       (frame_rx's verdict; state_q holds only named states after reset), not
       by a formal tool
   * - most cover-point bins are marked at the end of the directed test that
       checks the case, after its checks passed; only FRM-1, CMD-1, FRM-3,
       ISA-1, RUN-4, HC-1, the IRQ-1 pins and the RUN-3 boot straps are observed
       where the harness checks the event
     - the directed tests' own assertions carry the rest; a test that stops
       checking its case would still mark its bin
   * - ``make coverage`` checks that each bench's data is newer than its RTL
       and harness sources, not than its Python tests or the simulation
       control files
     - a change to a test alone needs a new ``make test`` before
       ``make coverage`` means anything
   * - the companion blocks' draw is a draw of its own, apart from the
       sequencer's draw of 30 (its size and spread over the blocks: `Mutation
       faults`_)
     - so that the sequencer's draw and its table stay as they are
   * - the companion draw's strata are blocks with the library wrappers they
       use: the input capture's four faults fell three in ``ram_1rnw_flop`` and
       one in ``icap_regs``; no fault fell in ``overseer_seq_lockstep.sv``
       (all five lockstep faults are in ``lockstep_cmp`` units)
     - the draw guarantees four faults per block, not per unit
   * - the control/datapath split of the mutation candidates comes from file
       and signal-name rules, not from a review of each line; a status bit
       or a mux select can land in either class
     - the rules are in ``scripts/mutants.py`` so that the draw can be made
       again without a hand-made list
   * - ``make gls`` passes on the flow's synthesized netlist of this
       commit's RTL (15,274 cells, synthesis step only): 3,168 flops known
       after reset, then INFO, PROG_WRITE, RUN, the MMIO writes, HALT and
       STATUS; 7.7 ms of block time in 198 s. Not run on a routed netlist
       (``6_final.v``)
     - before the ``uart_rx`` change below, the same netlist step gave 15,416
       cells in which ``u_uart_rx.vote_count_q[2]`` stayed X after reset, and
       the first INFO got no response; the flop probe of ``make gls`` stops
       that netlist 8 clocks after reset, naming the flop
   * - the X after reset came from the mapping of a reset over an enable:
       sky130hd has no flop with a synchronous reset, so synthesis drops the
       enable into a hold path from Q and then the reset into the next-state
       gates; for ``vote_count_q[2]`` these gates give 0 in reset for Q = 0
       and for Q = 1 only through reconverging paths from Q, and the cell
       models kept Q at X (silicon would load 0). ``uart_rx`` now loads the
       vote count on each tick or in reset with the reset value in front of D,
       which maps to an enable flop whose enable the reset sets. Old
       receiver against new, on the whole top: yosys ``equiv_make``,
       ``equiv_simple -seq 5`` proved all 7,310 matched signals equivalent
       (``equiv_status -assert``); ``eqy`` with its SAT strategy proved 3,258
       of 3,259 partitions and left ``vote_count_q`` undecided (the induction
       did not close in 5 steps). The ``uart_rx``, ``uart_rx_glitch`` and
       ``top_commands`` benches pass
     - the other 752 flops with a reset over an enable are still mapped that
       way (plain flops, the hold in the next-state gates). In both netlists
       a three-valued evaluation of the next-state gates of every flop with a
       synchronous reset, from the cell functions with the reset at 1 and
       every other input and every flop at X, run once outside ``make gls``, found no other
       flop whose reset value the reset alone does not decide; but a later
       synthesis can map one differently (the two runs here also gave
       different netlists for five modules whose RTL did not change), and
       only the flop probe of ``make gls`` would catch it
   * - at most one busy NAK can be owed; a further frame completing while one
       is owed is dropped without a response
     - documented limitation of ``cmd_exec``: it stores one busy SEQ
   * - through HALT frames, the halt request meets every core phase only at a
       ``BAUD_DIV`` that is not a multiple of 4; at 20 every frame meets Q2
     - UART beats and core phases are both locked to the clock; the
       four-phase figure comes from ``top_halt_banks16_sync`` (BAUD_DIV
       21) and from ``core_control_banks2`` (requests on ``dbg``)
   * - checkers ignore every clock edge before the first one at which they
       see their reset asserted
     - with random initial state a clock edge can come before the reset has
       reached the flops (at time 0, or in a lockstep copy whose reset input
       starts asserted without an edge); the state is random then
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
   * - the core benches deposit only good-parity RAM images; bad parity is
       planted only through the protocol (``DbgRegParityInject``)
     - the core checkers follow each word's parity through the RAM write port
       and assert that a word reads back as written; a deposit with bad
       parity would trip them
