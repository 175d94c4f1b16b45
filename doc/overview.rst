========
Overview
========

The block
=========

One clock domain, ``clk`` at 36.864 MHz (27.127 ns) on sky130hd, at the slow
and the fast corner. Every instruction takes exactly 4 clocks, so the core
runs at 36.864 MHz / 4 = 9.216 MIPS. No pipeline overlap, no branch penalty,
no stall.

::

   uart_rxd -> sync -> uart_rx --> frame_rx --> cmd_exec --> frame_tx --> uart_tx -> uart_txd
                       16x vote    SOF, CRC,     |  |  |     CRC            ^
                          ^        checks        |  |  |                    |
                          +----- baud_gen tick --|--|--|--------------------+
                                                 |  |  |
                      +-------- dbg_if ----------+  |  +------ mmio_host_if ------+
                      v                             |                             v
                  +------------------+              |                  +--------------------+
   irq[3:0]  sync>| seq_core         |--------------|-- mmio_cpu_if -->| mmio_regs 22..31   |<-- field
   boot_halt sync>| 4-phase, decode, |              |                  | CPU > host > field |    write port
                  | ALU, SFRs, PC,   |              | host_prog        +--------------------+--> mmio_value,
                  | stack, IRQ, run  |              |                                            events, lost
                  | control,         |              v
                  | u_data_ram       |--core_fetch->+---------------------+
                  +------------------+              | prog_mem_port       |--> rom_addr, rom_re,
                           |                        | owner = core_halted |    rom_we, rom_wdata
                           |                        +---------------------+<-- rom_data
                           +--> core_running, core_halted, core_faulted, fault_code

All of it sits inside ``overseer_seq_top``, which has flat ports only.

Units
-----

=================  =====================================================================
unit               does
=================  =====================================================================
``baud_gen``       one-clock tick every ``BAUD_DIV`` clocks (16 ticks a bit), shared
``uart_rx``        synchronizer, start detection, 16x sampling, 7-sample vote, false
                   start, framing error, break, overrun
``uart_tx``        8N1 transmitter
``crc16``          CRC-16/CCITT, one byte a clock; one in ``frame_rx``, one in ``frame_tx``
``frame_rx``       SOF hunt, header, payload buffer, CRC and length checks, inter-byte
                   timeout, idle gap, error classification
``cmd_exec``       command rules, argument and state checks, execution on the core,
                   program memory and MMIO, retransmission and busy handling
``frame_tx``       response framing and CRC, one response at a time
``seq_core``       phase generator, decode, ALU, SFRs, PC and stack, interrupts, faults,
                   run control, data RAM instance ``u_data_ram``
``prog_mem_port``  pure multiplexer of the two program-memory masters onto the pins
``mmio_regs``      ten 8-bit registers with three prioritized write ports
lib wrappers       ``sync_2ff``, ``reset_sync``, ``ram_1r1w_flop``: the only places where
                   a synchronizer, the reset conditioner or a RAM array is written
=================  =====================================================================

Units talk through SystemVerilog interfaces with modports (``baud_tick_if``,
``uart_rx_if``, ``byte_stream_if``, ``cmd_if``, ``rsp_if``, ``dbg_if``,
``prog_mem_if``, ``mmio_cpu_if``, ``mmio_host_if``, ``mmio_field_if``).
``crc16`` and the wrappers are leaves with plain ports. The top has flat ports.

Parameters
==========

=============  =========  =======  ====================================================
parameter      range      default  meaning
=============  =========  =======  ====================================================
``RAM_BANKS``  1..16      2        data RAM banks of 128 bytes (2 = 256 bytes)
``BAUD_DIV``   4..1023    20       clocks per 16x tick; baud = f\ :sub:`clk` /
                                   (16 x ``BAUD_DIV``); 20 gives 115200 baud at
                                   36.864 MHz (bit time 320 clocks, 8.68 us)
=============  =========  =======  ====================================================

A value outside its range stops elaboration with an error. Everything else is
fixed by this specification.

Ports
=====

======================  ===  =====  ===================================================
port                    dir  width  description
======================  ===  =====  ===================================================
``clk``                 in   1      36.864 MHz
``rst_n``               in   1      block reset, asynchronous, active low
``boot_halt``           in   1      strap, asynchronous: 1 = stay halted after reset,
                                    0 = run from 0x000
``rom_addr``            out  11     program-memory address (registered)
``rom_data``            in   14     program-memory read data
``rom_re``              out  1      read enable, one clock per read (registered)
``rom_we``              out  1      write strobe, one clock per word (registered)
``rom_wdata``           out  14     write data (registered)
``uart_rxd``            in   1      maintenance port receive, asynchronous, idle high
``uart_txd``            out  1      maintenance port transmit, idle high
``irq``                 in   4      interrupt requests, asynchronous, rising edge
``mmio_value``          out  80     ``mmio_value[8*i +: 8]`` = register 22+i
``mmio_write_event``    out  10     bit i: one-clock pulse per CPU or host write of 22+i
``mmio_read_event``     out  10     bit i: one-clock pulse per CPU or host read of 22+i
``field_wr_addr``       in   5      field write address 22..31 (others ignored)
``field_wr_data``       in   8      field write data
``field_wr_strobe``     in   1      field write strobe, synchronous to ``clk``
``field_wr_lost``       out  1      one-clock pulse: a field write lost to CPU or host
``core_running``        out  1      core executing instructions (registered)
``core_halted``         out  1      core halted; also the program-memory bus owner
                                    select (registered)
``core_faulted``        out  1      a fault is latched (registered)
``fault_code``          out  3      latched fault code (``fault_e``), 0 when none
======================  ===  =====  ===================================================

The field write port is driven by on-chip logic in the same clock domain; it
has no synchronizer. All other inputs except ``rom_data`` are asynchronous.

Reset and clocking
==================

::

   rst_n  ~~~\___________________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   clk    _/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\
   rst    _____/~~~~~~~~~~~~~~~~~~~~~~~\______________________________
               ^   ^ every flop takes  ^ falls at the 2nd rising
               |     the reset here      edge after rst_n rises
               rises at the 1st rising edge
               after rst_n falls

* ``reset_sync`` conditions ``rst_n`` into ``rst``, a flop of ``clk``:
  ``rst`` asserts and releases only at rising edges of ``clk``.

  - Assertion: ``rst`` = 1 from the 1st rising edge after ``rst_n`` falls
    (the 2nd if the setup and hold window of the 1st catches the fall, so
    that ``rst`` has a whole clock to resolve before any flop samples it).
    Every other flop so takes its reset at the 2nd rising edge after the
    fall (the 3rd), all at one edge, on a timed path: a register group is
    reset whole.
  - Release: ``rst`` = 0 from the 2nd rising edge after ``rst_n`` rises (the
    3rd after a metastable first stage).
  - A pulse of ``rst_n`` of any width gives at least one reset edge: the
    release flop inside ``reset_sync`` is cleared by the pin at once and
    holds the pulse until the next edge after the pin rises.

  That release flop's clear is the only asynchronous reset in the design
  (the safe-state driver's ``async_pulse_catch`` has an asynchronous set,
  `Companion blocks`_).
* Every other flop resets synchronously on ``rst`` (active high). All control
  state is reset; no flop relies on an initial value.
* Not reset: the data RAM words. After every block reset the hardware
  writes them to zero with good parity, one a clock (`Initialization after
  reset`_); the stack entries are reset with the other registers.
* No other clock, no gated clock, no latch.

State of the outputs from the edge at which every flop takes the reset until
after the release:

=================================  ==========================================
output                             value
=================================  ==========================================
``rom_we``, ``rom_re``             0 (the host side owns the bus, idle)
``uart_txd``                       1
``mmio_value``                     0 (all ten registers reset to 0)
events, ``field_wr_lost``          0
``core_halted``                    1 until the strap is taken (see below)
``core_running``                   0 until the strap is taken
``core_faulted``, ``fault_code``   0
=================================  ==========================================

Synchronizers
=============

=============  =============================  ===========  =======================
input          synchronizer                   reset value  consumer
=============  =============================  ===========  =======================
``uart_rxd``   ``sync_2ff`` inside uart_rx    1 (idle)     16x sampler
``irq[3:0]``   ``sync_2ff`` in the top        0            edge detector in core
``boot_halt``  ``sync_2ff`` in the top        1 (halt)     core boot decision
=============  =============================  ===========  =======================

Boot strap
----------

The strap is static: it must be stable from before ``rst_n`` rises until at
least 4 clocks after ``rst`` falls. The core leaves reset halted. It takes the
strap once, from the synchronizer output, as soon as that output carries the
pin's value (``BootSettleClocks`` = 2 clocks after ``rst`` falls; the
synchronizer resets to 1, so a strap still in flight holds the core):

* strap 0: the core waits for the end of the RAM initialization and is in Q1
  of the instruction at 0x000 in clock ``RAM_BANKS`` x 128 after ``rst``
  falls; ``core_running`` = 1 from then.
* strap 1: the core stays halted until a RUN or STEP command.

Later changes of the pin have no effect until the next block reset. A core
reset from the host (RESET_CORE) leaves the core halted whatever the strap.
